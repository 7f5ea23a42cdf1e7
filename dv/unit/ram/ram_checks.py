"""RAM wrapper checks, run once in each build by test_ram.py."""

import math
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

FLOP_LIMIT = 4096
HALO = 200

# macro tables as in the mapping rule: name, words, bits, outline in 10 nm
ONE_PORT_MACROS = [
    ("fakeram7_64x21", 64, 21, 551, 1120),
    ("fakeram7_64x25", 64, 25, 1311, 600),
    ("fakeram7_64x28", 64, 28, 1463, 600),
    ("fakeram7_64x256", 64, 256, 3325, 4680),
    ("fakeram7_128x64", 128, 64, 1672, 2160),
    ("fakeram7_256x32", 256, 32, 836, 4200),
    ("fakeram7_256x34", 256, 34, 893, 4200),
    ("fakeram7_256x256", 256, 256, 3325, 8400),
    ("fakeram7_2048x39", 2048, 39, 2033, 16660),
]
TWO_PORT_MACROS = [
    ("fakeregfile_32x46", 32, 46, 608, 1680),
    ("fakeregfile_64x64", 64, 64, 836, 2800),
    ("fakeregfile_128x64", 128, 64, 836, 3360),
]

ONE_PORT = [
    ("sp_a", 256, 256),
    ("sp_b", 2048, 163),
    ("sp_c", 1000, 64),
    ("sp_d", 300, 34),
    ("sp_e", 512, 30),
    ("sp_f", 64, 70),
    ("sp_g", 300, 28),
    ("sp_h", 32, 41),
]
TWO_PORT = [
    ("tp_a", 4096, 12),
    ("tp_b", 64, 78),
    ("tp_c", 32, 138),
    ("tp_d", 300, 81),
    ("tp_e", 64, 41),
]
# two-port wrappers with several entries to a word: name, entries, bits, lanes
PACKED = [
    ("pk_a", 4096, 12, 16),
    ("pk_b", 4096, 81, 16),
    ("pk_c", 4096, 11, 16),
    ("pk_d", 300, 20, 8),
    ("pk_e", 64, 41, 2),
]

CYCLES = int(os.environ.get("RAM_CYCLES", "4000"))


def chosen_macro(table, depth, width):
    """Smallest footprint with the halo, then fewest tiles, then table order."""
    best = None
    for name, words, bits, x_size, y_size in table:
        tiles = math.ceil(depth / words) * math.ceil(width / bits)
        cost = tiles * (((x_size + 2 * HALO) * (y_size + 2 * HALO)) // 10000)
        if best is None or cost < best[0] or (cost == best[0] and tiles < best[1]):
            best = (cost, tiles, name, math.ceil(depth / words), math.ceil(width / bits))
    return best[2], best[3], best[4]


def resolved(handle):
    value = handle.value
    return int(value) if value.is_resolvable else None


class Port:
    def __init__(self, dut, name, depth, width, rng):
        self.dut = dut
        self.name = name
        self.depth = depth
        self.width = width
        self.rng = rng
        self.mem = {}
        self.expect = None
        self.known = False
        self.mismatches = 0
        self.checked = 0
        # a few words spread over every tile are used again and again
        self.pool = sorted({0, depth - 1, depth // 2} | {rng.randrange(depth) for _ in range(9)})

    def sig(self, suffix):
        return getattr(self.dut, f"{self.name}_{suffix}")

    def address(self):
        if self.rng.random() < 0.6:
            return self.rng.choice(self.pool)
        return self.rng.randrange(self.depth)

    def check(self, data):
        value = resolved(data)
        if self.known:
            self.checked += 1
            if value != self.expect:
                self.mismatches += 1
                if self.mismatches <= 5:
                    self.dut._log.error("%s read %s, expected %#x", self.name, value, self.expect)
        return "x" if value is None else f"{value:x}"

    def expect_read(self, address):
        self.known = address in self.mem
        self.expect = self.mem.get(address)


class OnePort(Port):
    def idle(self):
        self.sig("en").value = 0
        self.sig("we").value = 0
        self.sig("addr").value = 0
        self.sig("wdata").value = 0

    def drive(self):
        enable = self.rng.random() < 0.8
        write = enable and self.rng.random() < 0.5
        address = self.address()
        data = self.rng.getrandbits(self.width)
        self.sig("en").value = int(enable)
        self.sig("we").value = int(write)
        self.sig("addr").value = address
        self.sig("wdata").value = data
        if write:
            # a write leaves the read data as it was
            self.mem[address] = data
        elif enable:
            self.expect_read(address)

    def sample(self):
        return self.check(self.sig("rdata"))


class TwoPort(Port):
    def idle(self):
        for suffix in ("rd_en", "rd_addr", "wr_en", "wr_addr", "wr_data"):
            self.sig(suffix).value = 0

    def drive(self):
        read = self.rng.random() < 0.7
        write = self.rng.random() < 0.6
        rd_address = self.address()
        wr_address = self.write_address(rd_address)
        data = self.rng.getrandbits(self.width)
        self.sig("rd_en").value = int(read)
        self.sig("rd_addr").value = rd_address
        self.sig("wr_en").value = int(write)
        self.sig("wr_addr").value = wr_address
        self.sig("wr_data").value = data
        # a read of the word written in the same cycle returns the old word
        if read:
            self.expect_read(rd_address)
        if write:
            self.mem[wr_address] = data

    def write_address(self, rd_address):
        return rd_address if self.rng.random() < 0.2 else self.address()

    def sample(self):
        return self.check(self.sig("rd_data"))


class PackedPort(TwoPort):
    """A two-port wrapper whose entries share words, written one lane at a time."""

    def __init__(self, dut, name, depth, width, lanes, rng):
        super().__init__(dut, name, depth, width, rng)
        self.lanes = lanes

    def neighbour(self, address):
        """Another entry of the same word, where the depth allows one."""
        word = address - address % self.lanes
        lanes = [word + lane for lane in range(self.lanes) if word + lane < self.depth]
        return self.rng.choice(lanes)

    def write_address(self, rd_address):
        draw = self.rng.random()
        if draw < 0.2:
            return rd_address
        if draw < 0.5:
            # a write beside the read must keep the entry being read
            return self.neighbour(rd_address)
        return self.address()


def macros_built():
    return os.environ.get("RAM_MACROS", "0") == "1"


@cocotb.test()
async def test_mapping(dut):
    """Each wrapper holds flops or the macro tiles the mapping rule names."""
    problems = []
    # a packed wrapper is tiled as an array of words, each LANES entries wide
    tiled = [(name, depth, width, table, depth, width) for ports, table in
             ((ONE_PORT, ONE_PORT_MACROS), (TWO_PORT, TWO_PORT_MACROS)) for name, depth, width in ports]
    tiled += [(name, depth, width, TWO_PORT_MACROS, math.ceil(depth / lanes), width * lanes)
              for name, depth, width, lanes in PACKED]
    for name, depth, width, table, words, word_width in tiled:
        wrapper = getattr(dut, f"u_{name}")
        if not macros_built() or depth * width <= FLOP_LIMIT:
            if not hasattr(wrapper, "g_array"):
                problems.append(f"{name}: no flop array")
            continue
        macro, rows, cols = chosen_macro(table, words, word_width)
        suffix = "g_" + macro.split("_")[-1]
        block = wrapper.g_macro
        for row in range(rows):
            for col in range(cols):
                tile = block.g_row[row].g_col[col]
                if not hasattr(tile, suffix):
                    problems.append(f"{name}: tile {row},{col} is not {macro}")
        if len(block.g_row) != rows or len(block.g_row[0].g_col) != cols:
            problems.append(f"{name}: {len(block.g_row)} by {len(block.g_row[0].g_col)} tiles, expected {rows} by {cols}")
        dut._log.info("%s (%d x %d): %d x %d %s", name, depth, width, rows, cols, macro)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes, with reads during writes, against a model."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    ports = [OnePort(dut, *config, rng) for config in ONE_PORT]
    ports += [TwoPort(dut, *config, rng) for config in TWO_PORT]
    ports += [PackedPort(dut, *config, rng) for config in PACKED]
    for port in ports:
        port.idle()
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    trace = []
    for _ in range(CYCLES):
        await FallingEdge(dut.clk)
        trace.append(" ".join(port.sample() for port in ports))
        for port in ports:
            port.drive()
    await FallingEdge(dut.clk)
    trace.append(" ".join(port.sample() for port in ports))

    path = os.environ.get("RAM_TRACE")
    if path:
        with open(path, "w") as handle:
            handle.write("\n".join(trace) + "\n")
    for port in ports:
        dut._log.info("%s: %d reads checked", port.name, port.checked)
        assert port.checked > 100, f"{port.name}: only {port.checked} reads checked"
    bad = [f"{port.name} ({port.mismatches})" for port in ports if port.mismatches]
    assert not bad, "read mismatches in " + ", ".join(bad)
