"""The software header sw/cvy_regs.h against the shared RTL includes."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
REGS_VH = ROOT / "rtl" / "include" / "cvy_regs.vh"
DEFS_VH = ROOT / "rtl" / "include" / "cvy_defs.vh"
HEADER = ROOT / "sw" / "cvy_regs.h"

LOCALPARAM = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", re.M)
SIZED = re.compile(r"^\s*(\d+)?\s*'\s*([sS]?)([hHdDbBoO])\s*([0-9a-fA-F_]+)\s*$")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}


def verilog_value(text):
    match = SIZED.match(text)
    if match:
        width, _, radix, digits = match.groups()
        value = int(digits.replace("_", ""), RADIX[radix.lower()])
        if width is not None:
            assert value < (1 << int(width)), f"literal {text} overflows its width"
        return value
    text = text.strip()
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def localparams(path):
    params = {}
    for name, text in LOCALPARAM.findall(path.read_text()):
        params[name] = verilog_value(text)
    return params


def compiler():
    for name in ("cc", "gcc", "clang"):
        path = shutil.which(name)
        if path:
            return path
    pytest.fail("no C compiler found, the header cannot be checked")


def object_macros(tmp_path):
    """Names of the header's object-like CVY_ macros, as the preprocessor sees them."""
    result = subprocess.run(
        [compiler(), "-E", "-dM", "-x", "c", str(HEADER)], capture_output=True, text=True, check=True
    )
    names = []
    for line in result.stdout.splitlines():
        match = re.match(r"#define (CVY_\w+)(\(?)", line)
        if match and not match.group(2):
            names.append(match.group(1))
    return sorted(set(names) - {"CVY_REGS_H"})


def evaluate(tmp_path, expressions):
    """Value of each C expression, computed by a program that includes the header."""
    lines = ['#include <stdio.h>', f'#include "{HEADER}"', f'#include "{HEADER}"', "int main(void) {"]
    for index, expression in enumerate(expressions):
        lines.append(f'  printf("%d %llu\\n", {index}, (unsigned long long)({expression}));')
    lines += ["  return 0;", "}"]
    source = tmp_path / "values.c"
    binary = tmp_path / "values"
    source.write_text("\n".join(lines) + "\n")
    subprocess.run(
        [compiler(), "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o", str(binary), str(source)],
        check=True,
    )
    output = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout
    values = {}
    for line in output.splitlines():
        index, value = line.split()
        values[expressions[int(index)]] = int(value)
    return values


@pytest.fixture(scope="module")
def includes():
    regs = localparams(REGS_VH)
    defs = localparams(DEFS_VH)
    unparsed = [name for name, value in regs.items() if value is None]
    assert not unparsed, f"register include values not understood: {unparsed}"
    assert len(regs) > 50
    return regs, defs


@pytest.fixture(scope="module")
def header(tmp_path_factory, includes):
    tmp_path = tmp_path_factory.mktemp("regs")
    names = object_macros(tmp_path)
    return names, evaluate(tmp_path, names), tmp_path


def test_header_compiles_as_c89(tmp_path):
    source = tmp_path / "c89.c"
    source.write_text(f'#include "{HEADER}"\nunsigned long cvy_first = CVY_REG_ID;\n')
    subprocess.run(
        [compiler(), "-std=c89", "-Wall", "-Wextra", "-Werror", "-pedantic", "-c", "-o",
         str(tmp_path / "c89.o"), str(source)],
        check=True,
    )


def test_every_register_constant_in_header(includes, header):
    regs, _ = includes
    names, values, _ = header
    missing = [name for name in regs if f"CVY_{name}" not in names]
    assert not missing, f"not in the header: {missing}"
    wrong = {
        name: (values[f"CVY_{name}"], value) for name, value in regs.items() if values[f"CVY_{name}"] != value
    }
    assert not wrong, f"header differs from the register include (header, include): {wrong}"


def test_every_header_constant_in_includes(includes, header):
    regs, defs = includes
    names, values, _ = header
    unknown = []
    wrong = {}
    for name in names:
        short = name[len("CVY_"):]
        expected = regs.get(short, defs.get(short))
        if expected is None:
            unknown.append(name)
        elif values[name] != expected:
            wrong[name] = (values[name], expected)
    assert not unknown, f"header constants with no counterpart in the includes: {unknown}"
    assert not wrong, f"header differs from the includes (header, include): {wrong}"


def test_arrayed_registers(includes, header):
    regs, defs = includes
    _, _, tmp_path = header
    port_regs = [name for name in regs if name.startswith("REG_TPL_") or name == "REG_PORT_SPEED"]
    expected = {}
    for port in range(defs["NUM_ETH"]):
        for name in port_regs:
            address = regs["REG_PORT_BASE"] + port * regs["REG_PORT_STRIDE"] + regs[name]
            expected[f"CVY_PORT_REG({port}, CVY_{name})"] = address
    for reason in range(1, defs["RSN_EGR_FULL"] + 1):
        expected[f"CVY_DROP_CNT({reason})"] = regs["REG_DROP_CNT_BASE"] + 4 * reason
    for egress in range(defs["NUM_PORT"]):
        expected[f"CVY_TXDROP_CNT({egress})"] = regs["REG_TXDROP_CNT_BASE"] + 4 * egress
    for op, target, index in [(1, 0, 8191), (2, 1, 63), (3, 2, 23), (1, 2, 0)]:
        word = (op << regs["TBL_CMD_OP_LSB"]) | (target << regs["TBL_CMD_TGT_LSB"])
        expected[f"CVY_TBL_CMD({op}u, {target}u, {index}u)"] = word | (index << regs["TBL_CMD_INDEX_LSB"])
    for op, index in [(1, 4183), (2, 0), (2, 1000)]:
        word = (op << regs["ST_CMD_OP_LSB"]) | (index << regs["ST_CMD_INDEX_LSB"])
        expected[f"CVY_ST_CMD({op}u, {index}u)"] = word
    for way, slot, row in [(0, 0, 0), (0, 1, 5), (1, 0, 2047), (1, 1, 2047)]:
        expected[f"CVY_EXACT_INDEX({way}u, {slot}u, {row}u)"] = way * 4096 + slot * 2048 + row
    for profile in range(defs["NUM_PROF"]):
        for name in ("REG_RATE_MODE", "REG_RATE_COST", "REG_RATE_BURST"):
            address = regs["REG_RATE_BASE"] + profile * regs["REG_RATE_STRIDE"] + regs[name]
            expected[f"CVY_RATE_REG({profile}u, CVY_{name})"] = address
        for name in ("REG_SEC_CFG", "REG_SEC_WINDOW"):
            address = regs["REG_SEC_BASE"] + profile * regs["REG_SEC_STRIDE"] + regs[name]
            expected[f"CVY_SEC_REG({profile}u, CVY_{name})"] = address
    for mac_len, fresh_len, fresh_bits in [(3, 0, 0), (16, 4, 32), (31, 7, 63), (8, 2, 12)]:
        word = (mac_len << regs["SEC_CFG_MAC_LEN_LSB"]) | (fresh_len << regs["SEC_CFG_FRESH_LEN_LSB"])
        expected[f"CVY_SEC_CFG({mac_len}u, {fresh_len}u, {fresh_bits}u)"] = (
            word | fresh_bits << regs["SEC_CFG_FRESH_BITS_LSB"])
    for index in (0, 17, 63):
        expected[f"CVY_KEY_CMD({index}u)"] = index << regs["KEY_CMD_INDEX_LSB"]
    values = evaluate(tmp_path, list(expected))
    wrong = {text: (values[text], value) for text, value in expected.items() if values[text] != value}
    assert not wrong, f"arrayed register macros (header, expected): {wrong}"


def test_map_has_no_overlap(includes):
    regs, defs = includes
    addresses = {}
    singles = [
        name
        for name in regs
        if name.startswith("REG_") and not any(block in name for block in ("PORT", "TPL", "RATE", "SEC"))
    ]
    for name in singles:
        if name.endswith("_BASE"):
            continue
        addresses.setdefault(regs[name], []).append(name)
    port_regs = [name for name in regs if name.startswith("REG_TPL_") or name == "REG_PORT_SPEED"]
    for port in range(defs["NUM_ETH"]):
        for name in port_regs:
            address = regs["REG_PORT_BASE"] + port * regs["REG_PORT_STRIDE"] + regs[name]
            addresses.setdefault(address, []).append(f"{name}[{port}]")
        assert max(regs[name] for name in port_regs) < regs["REG_PORT_STRIDE"]
    rate_regs = [name for name in regs if name.startswith("REG_RATE_") and name not in ("REG_RATE_BASE", "REG_RATE_STRIDE")]
    for profile in range(defs["NUM_PROF"]):
        for name in rate_regs:
            address = regs["REG_RATE_BASE"] + profile * regs["REG_RATE_STRIDE"] + regs[name]
            addresses.setdefault(address, []).append(f"{name}[{profile}]")
    assert max(regs[name] for name in rate_regs) < regs["REG_RATE_STRIDE"]
    sec_regs = ["REG_SEC_CFG", "REG_SEC_WINDOW"]
    assert sorted(name for name in regs if name.startswith("REG_SEC_")) == sorted(
        sec_regs + ["REG_SEC_BASE", "REG_SEC_STRIDE"])
    for profile in range(defs["NUM_PROF"]):
        for name in sec_regs:
            address = regs["REG_SEC_BASE"] + profile * regs["REG_SEC_STRIDE"] + regs[name]
            addresses.setdefault(address, []).append(f"{name}[{profile}]")
    assert max(regs[name] for name in sec_regs) < regs["REG_SEC_STRIDE"]
    for klass in range(defs["DELAY_CLASSES"]):
        addresses.setdefault(regs["REG_DELAY_BASE"] + 4 * klass, []).append(f"DELAY[{klass}]")
    for reason in range(1, defs["RSN_EGR_FULL"] + 1):
        addresses.setdefault(regs["REG_DROP_CNT_BASE"] + 4 * reason, []).append(f"DROP_CNT[{reason}]")
    for egress in range(defs["NUM_PORT"]):
        addresses.setdefault(regs["REG_TXDROP_CNT_BASE"] + 4 * egress, []).append(f"TXDROP_CNT[{egress}]")
    shared = {hex(address): names for address, names in addresses.items() if len(names) > 1}
    assert not shared, f"registers share an address: {shared}"
    unaligned = [hex(address) for address in addresses if address % 4]
    assert not unaligned, f"unaligned registers: {unaligned}"


def test_log_registers(includes):
    regs, defs = includes
    log_regs = {name: value for name, value in regs.items() if name.startswith("REG_LOG_")}
    assert len(log_regs) == 6, sorted(log_regs)
    outside = {name: hex(value) for name, value in log_regs.items() if not 0x0800 <= value <= 0x08FF}
    assert not outside, f"drop log registers outside 0x0800 to 0x08FF: {outside}"
    intruders = [
        name for name, value in regs.items()
        if name.startswith("REG_") and name not in log_regs and 0x0800 <= value <= 0x08FF
    ]
    assert not intruders, f"other registers in the drop log block: {intruders}"
    assert len(set(log_regs.values())) == len(log_regs)
    assert all(value % 4 == 0 for value in log_regs.values())
    assert regs["REG_LOG_ENTRY1"] == regs["REG_LOG_ENTRY0"] + 4
    assert regs["REG_LOG_ENTRY2"] == regs["REG_LOG_ENTRY1"] + 4

    # entry fields of LOG_ENTRY0 are disjoint and fit in 32 bits
    fields = {
        "VALID": (regs["LOG_ENTRY_VALID_BIT"], 1),
        "REASON": (regs["LOG_ENTRY_REASON_LSB"], defs["REASON_W"]),
        "SOURCE": (regs["LOG_ENTRY_SOURCE_LSB"], defs["PORT_W"]),
        "STATE_IDX": (regs["LOG_ENTRY_STATE_IDX_LSB"], defs["STATE_IDX_W"]),
    }
    used = 0
    for name, (lsb, width) in fields.items():
        mask = ((1 << width) - 1) << lsb
        assert mask < 1 << 32, f"LOG_ENTRY0.{name} past bit 31"
        assert not used & mask, f"LOG_ENTRY0.{name} overlaps another field"
        used |= mask
    assert defs["NUM_STATE"] <= 1 << defs["STATE_IDX_W"]

    # the ring is addressed by a pointer, and LOG_COUNT holds 0 to the depth
    depth = regs["LOG_DEPTH"]
    assert depth & (depth - 1) == 0 and depth == 256


def test_irq_bits(includes):
    regs, _ = includes
    bits = {name: value for name, value in regs.items() if name.startswith("IRQ_") and name.endswith("_BIT")}
    assert sorted(bits) == ["IRQ_CMD_DONE_BIT", "IRQ_DROP_LOGGED_BIT", "IRQ_KEY_DONE_BIT", "IRQ_LOG_OVERFLOW_BIT",
                            "IRQ_TIME_STEP_BIT"]
    assert sorted(bits.values()) == [0, 1, 2, 3, 4], bits


def test_security_registers(includes):
    regs, defs = includes
    # the interface specification places profile n at 0x0500 + 0x10 n and the key block at 0x0600
    assert (regs["REG_SEC_BASE"], regs["REG_SEC_STRIDE"]) == (0x0500, 0x0010)
    assert (regs["REG_SEC_CFG"], regs["REG_SEC_WINDOW"]) == (0x0000, 0x0004)
    keys = [regs[f"REG_KEY_VALUE{word}"] for word in range(4)]
    assert keys == [0x0600, 0x0604, 0x0608, 0x060C]
    assert regs["REG_KEY_CMD"] == 0x0610
    assert regs["STATUS_KEY_BUSY_BIT"] == 4 and regs["IRQ_KEY_DONE_BIT"] == 4
    assert regs["REG_SEC_BASE"] + defs["NUM_PROF"] * regs["REG_SEC_STRIDE"] <= keys[0]

    # SEC_CFG fields are disjoint, in 32 bits, and as wide as the shared widths
    fields = {
        "MAC_LEN": (regs["SEC_CFG_MAC_LEN_LSB"], defs["MAC_LEN_W"]),
        "FRESH_LEN": (regs["SEC_CFG_FRESH_LEN_LSB"], defs["FRESH_LEN_W"]),
        "FRESH_BITS": (regs["SEC_CFG_FRESH_BITS_LSB"], defs["FRESH_BITS_W"]),
    }
    assert fields == {"MAC_LEN": (0, 5), "FRESH_LEN": (8, 3), "FRESH_BITS": (16, 6)}
    assert defs["MAC_LEN_MAX"] < 1 << defs["MAC_LEN_W"]
    assert 8 * defs["FRESH_LEN_MAX"] < 1 << defs["FRESH_BITS_W"]
    assert defs["NUM_KEY"] == 1 << defs["KEY_IDX_W"]
