#!/usr/bin/env python3
import argparse
import fnmatch
import gzip
import re
import sys
from collections import Counter
from pathlib import Path

KEYWORDS = {
    "module", "endmodule", "input", "output", "inout", "wire", "reg", "tri",
    "supply0", "supply1", "assign", "parameter", "localparam", "defparam",
}


def read_text(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def library_cells(paths):
    cells = set()
    for path in paths:
        cells.update(re.findall(r'\bcell\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)', read_text(path)))
    return cells


# statements of a netlist, split at semicolons and after endmodule; escaped
# names run to the next blank and may hold any character
TOKEN = re.compile(r"\\\S+|//[^\n]*|/\*.*?\*/|;|(?<![\w$])endmodule(?![\w$])", re.S)


def statements(text):
    start = 0
    for match in TOKEN.finditer(text):
        token = match.group(0)
        if token == ";" or token == "endmodule":
            yield text[start:match.end()]
            start = match.end()
    yield text[start:]


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def first_word(statement):
    match = re.match(r"\s*(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)", strip_comments(statement))
    return match.group(1) if match else ""


# pins of an instance that carry a net: .A(net) with something inside
def connected_pins(statement):
    body = strip_comments(statement)
    return [pin for pin, net in re.findall(r"\.\s*(\\\S+|\w+)\s*\(([^()]*)\)", body) if net.strip()]


# A cut register leaves both designs. Its state becomes an input of each and
# the nets at its pins become outputs, so the check compares the pins of the
# two copies and feeds both the same state. The cell itself is proved apart,
# against a plain register.
CUT_OUTPUTS = ("clock", "data", "reset", "set")


def cut_ports(bit):
    base = "cut_" + re.sub(r"\W+", "_", bit).strip("_")
    return base, [f"{base}_{role}" for role in CUT_OUTPUTS], f"{base}_state"


# connections .PIN(expr), with escaped names and nested brackets; a value
# keeps a blank at its end, which closes an escaped name
def connections(body):
    result = {}
    index = 0
    pin = re.compile(r"\.\s*(\\\S+|\w+)\s*\(")
    while match := pin.search(body, index):
        depth = 1
        position = match.end()
        while depth:
            char = body[position]
            if char == "\\":
                while not body[position].isspace():
                    position += 1
                continue
            depth += {"(": 1, ")": -1}.get(char, 0)
            position += 1
        result[match.group(1)] = body[match.end():position - 1].strip() + " "
        index = position
    return result


def constant(text):
    match = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F_]+)", text.strip())
    if not match:
        sys.exit(f"cannot read the constant {text}")
    return int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(2)])


def plain_name(text):
    text = text.strip()
    return text[1:] if text.startswith("\\") else text


# the new ports go into the one module, the new logic before its end
def write_cut(path, kept, inputs, outputs, logic):
    modules = [index for index, statement in enumerate(kept) if first_word(statement) == "module"]
    if len(modules) != 1:
        sys.exit(f"{path}: a design is cut only as one flat module")
    text = "".join(kept)
    clashes = sorted(set(re.findall(r"\bcut_\w+", text)))
    if clashes:
        sys.exit(f"{path}: names that begin with cut_ are taken: {', '.join(clashes[:5])}")
    head, tail = kept[modules[0]].rsplit(")", 1)
    declarations = "".join(f"\n  input {name};" for name in inputs)
    declarations += "".join(f"\n  output {name};" for name in outputs)
    kept[modules[0]] = f"{head}, {', '.join(inputs + outputs)}){tail}{declarations}"
    text = "".join(kept)
    end = text.rindex("endmodule")
    Path(path).write_text(text[:end] + "".join(logic) + text[end:])


# $adff registers of the reference; a register written bit by bit has a Q
# such as \name [3]
def cut_registers(path, patterns):
    kept = []
    registers = []
    for statement in statements(read_text(path)):
        word = first_word(statement)
        if word.startswith("\\$") and "dff" in word:
            items = connections(strip_comments(statement))
            target = re.fullmatch(r"(\\\S+|[\w$]+)\s*(?:\[(\d+)\])?\s*", items.get("Q", ""))
            register = plain_name(target.group(1)) if target else items.get("Q", "").strip()
            if any(fnmatch.fnmatchcase(register, pattern) for pattern in patterns):
                if word != "\\$adff" or not target:
                    sys.exit(f"{path}: {register} is not a plain $adff register, and is not cut")
                if constant(items["CLK_POLARITY"]) != 1:
                    sys.exit(f"{path}: {register} is clocked on the falling edge, and is not cut")
                if target.group(2) is not None:
                    if constant(items.get("WIDTH", "32'd1")) != 1:
                        sys.exit(f"{path}: {register} [{target.group(2)}] is not one bit")
                    register = f"{register}[{target.group(2)}]"
                registers.append((register, items))
                continue
        kept.append(statement)

    logic = []
    inputs = []
    outputs = []
    listed = []
    for number, (register, items) in enumerate(registers):
        width = constant(items.get("WIDTH", "32'd1"))
        reset_value = constant(items["ARST_VALUE"])
        data = f"\\{register}$cut_data "
        reset = f"\\{register}$cut_reset "
        logic.append(f"  wire [{width - 1}:0] {data};\n  assign {data} = {items['D']};\n  wire {reset};\n")
        if constant(items["ARST_POLARITY"]):
            logic.append(f"  assign {reset} = {items['ARST']};\n")
        else:
            logic.append(f"  \\$not  #(\n    .A_SIGNED(32'd0),\n    .A_WIDTH(32'd1),\n    .Y_WIDTH(32'd1)\n"
                         f"  ) \\cut$not{number}  (\n    .A({items['ARST']}),\n    .Y({reset})\n  );\n")
        states = []
        for bit in range(width):
            name = register if width == 1 else f"{register}[{bit}]"
            base, (clock_port, data_port, reset_port, set_port), state = cut_ports(name)
            logic.append(f"  assign {clock_port} = {items['CLK']};\n  assign {data_port} = {data}[{bit}];\n"
                         f"  assign {reset_port} = {reset};\n  assign {set_port} = 1'b0;\n")
            outputs += [clock_port, data_port, reset_port, set_port]
            inputs.append(state)
            states.append(state)
            listed.append(f"{name} {base} {(reset_value >> bit) & 1}")
        logic.append(f"  assign {items['Q']} = {{{', '.join(reversed(states))}}};\n")
    return kept, inputs, outputs, logic, sorted(listed)


def cut_reference(args):
    kept, inputs, outputs, logic, listed = cut_registers(args.netlist, args.cut)
    if not listed:
        sys.exit(f"{args.netlist}: no register matches {', '.join(args.cut)}")
    write_cut(args.output, kept, inputs, outputs, logic)
    Path(args.cuts).write_text("\n".join(listed) + "\n")
    print(f"{len(listed)} register bits cut from the reference")


# groups such as pin (NAME) { .. } of a Liberty text, nested groups included
def groups(text, kind):
    for match in re.finditer(rf"\b{kind}\s*\(\s*\"?(\w+)\"?\s*\)\s*\{{", text):
        depth = 1
        position = match.end()
        while depth and position < len(text):
            depth += {"{": 1, "}": -1}.get(text[position], 0)
            position += 1
        yield match.group(1), text[match.end():position - 1]


def library_flops(paths):
    flops = {}
    for path in paths:
        for name, body in groups(read_text(path), "cell"):
            flop = re.search(r"\bff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{([^{}]*)\}", body)
            if not flop:
                continue
            first, second, group = flop.groups()
            fields = dict(re.findall(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", group))
            pins = {}
            for pin, pin_body in groups(body, "pin"):
                direction = re.search(r"\bdirection\s*:\s*(\w+)", pin_body)
                function = re.search(r"\bfunction\s*:\s*\"([^\"]*)\"", pin_body)
                pins[pin] = (direction.group(1) if direction else "",
                             function.group(1).replace(" ", "") if function else "")
            flops[name] = (first, second, fields, pins)
    return flops


# "PIN" or "!PIN" as (PIN, active low)
def single_pin(expression, pins):
    expression = expression.replace(" ", "")
    name = expression[1:] if expression.startswith("!") else expression
    return (name, expression.startswith("!")) if name in pins else None


# Pins of a flip-flop cell by role, for a register that resets to a value. The
# cell's first variable may hold the complement of the register (next_state
# !D), and then its clear forces a 1 into the register.
def cell_roles(cell, flop, reset_value):
    first, second, fields, pins = flop
    clock = single_pin(fields.get("clocked_on", ""), pins)
    data = single_pin(fields.get("next_state", ""), pins)
    if not clock or clock[1] or not data:
        sys.exit(f"{cell}: only flip-flops on the rising edge with one data pin are cut")
    complement = data[1]
    controls = {}
    for field, forced in (("clear", 0), ("preset", 1)):
        if field in fields:
            control = single_pin(fields[field], pins)
            if not control:
                sys.exit(f"{cell}: the {field} of the cell is not one pin")
            controls[forced ^ complement] = control
    if reset_value not in controls:
        sys.exit(f"{cell}: no pin forces the reset value {reset_value}")
    outputs = {}
    for pin, (direction, function) in pins.items():
        if direction == "output":
            variable = function.lstrip("!")
            if variable not in (first, second) or function.count("!") > 1:
                sys.exit(f"{cell}: the output {pin} is not the state or its complement")
            outputs[pin] = function.startswith("!") ^ (variable == second) ^ complement
    return {"clock": clock[0], "data": data[0], "reset": controls[reset_value],
            "set": controls.get(1 - reset_value), "outputs": outputs}


def cut_netlist(args, text):
    cuts = {}
    for line in Path(args.cuts).read_text().splitlines():
        if line.strip():
            name, base, value = line.split()
            cuts[name] = int(value)
    flops = library_flops(args.lib)

    kept = []
    found = {}
    for statement in statements(text):
        word = first_word(statement)
        if word in flops:
            body = strip_comments(statement)
            instance = re.match(r"\s*\S+\s+(\\\S+|\w+)", body).group(1)
            register = re.sub(r"\$_[A-Z0-9_]+_$", "", plain_name(instance))
            if register in cuts:
                if register in found:
                    sys.exit(f"{args.netlist}: two cells stand for {register}")
                found[register] = (word, connections(body))
                continue
        kept.append(statement)
    missing = sorted(set(cuts) - set(found))
    if missing:
        sys.exit(f"{args.netlist}: no flip-flop for {', '.join(missing)}")

    logic = []
    inputs = []
    outputs = []
    cells = {}
    for register, (cell, pins) in sorted(found.items()):
        roles = cell_roles(cell, flops[cell], cuts[register])
        cells[(cell, cuts[register])] = roles
        base, (clock_port, data_port, reset_port, set_port), state = cut_ports(register)
        logic.append(f"  assign {clock_port} = {pins[roles['clock']]};\n"
                     f"  assign {data_port} = {pins[roles['data']]};\n")
        for port, control in ((reset_port, roles["reset"]), (set_port, roles["set"])):
            if control:
                logic.append(f"  assign {port} = {'~' if control[1] else ''}{pins[control[0]]};\n")
            else:
                logic.append(f"  assign {port} = 1'b0;\n")
        for pin, complement in roles["outputs"].items():
            if pins.get(pin, "").strip():
                logic.append(f"  assign {pins[pin]} = {'~' if complement else ''}{state};\n")
        outputs += [clock_port, data_port, reset_port, set_port]
        inputs.append(state)

    write_cut(args.output, kept, inputs, outputs, logic)
    print(f"{len(found)} register bits cut from the netlist")
    if args.cells:
        for (cell, reset_value), roles in sorted(cells.items()):
            write_cell_check(Path(args.cells) / f"{cell}_{reset_value}", cell, reset_value, roles)


# the cell, wired by the roles above, and a plain register that it must equal
def write_cell_check(folder, cell, reset_value, roles):
    (folder / "in").mkdir(parents=True, exist_ok=True)
    outputs = sorted(roles["outputs"].items())
    ports = ", ".join(["clock", "data", "reset"] + [f"pin_{pin}" for pin, _ in outputs])
    header = [f"module cut_cell ({ports});", "  input clock;", "  input data;", "  input reset;"]
    header += [f"  output pin_{pin};" for pin, _ in outputs]

    register = header + ["  reg state;", "", "  always @(posedge clock or posedge reset) begin",
                         f"    if (reset) state <= 1'b{reset_value};", "    else state <= data;", "  end", ""]
    register += [f"  assign pin_{pin} = {'~' if complement else ''}state;" for pin, complement in outputs]
    (folder / "register.v").write_text("\n".join(register + ["", "endmodule", ""]))

    pins = [f".{roles['clock']}(clock)", f".{roles['data']}(data)"]
    pin, low = roles["reset"]
    pins.append(f".{pin}({'reset_n' if low else 'reset'})")
    if roles["set"]:
        pin, low = roles["set"]
        pins.append(f".{pin}(1'b{int(low)})")
    pins += [f".{pin}(pin_{pin})" for pin, _ in outputs]
    netlist = header + ["  wire reset_n;", "  assign reset_n = ~reset;", f"  {cell} flop ({', '.join(pins)});"]
    (folder / "in" / "netlist.v").write_text("\n".join(netlist + ["endmodule", ""]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--physical", action="append", default=[],
                        help="name pattern of cells without logic (fill, tap, decap)")
    parser.add_argument("--reference", action="store_true", help="the input is the reference")
    parser.add_argument("--cut", action="append", default=[], help="pattern of register names to cut")
    parser.add_argument("--cuts", help="register bits to cut, written when the reference is cut")
    parser.add_argument("--cells", help="folder for the checks of the cut cells")
    parser.add_argument("--output", required=True)
    parser.add_argument("netlist")
    args = parser.parse_args()

    if args.reference:
        cut_reference(args)
        return

    cells = library_cells(args.lib)
    kept = []
    instances = Counter()
    removed = Counter()
    unknown = Counter()
    for statement in statements(read_text(args.netlist)):
        word = first_word(statement)
        if not word or word in KEYWORDS:
            kept.append(statement)
            continue
        physical = any(fnmatch.fnmatchcase(word, pattern) for pattern in args.physical)
        if physical and word not in cells:
            pins = connected_pins(statement)
            if pins:
                sys.exit(f"{args.netlist}: {word} is taken for a cell without logic, "
                         f"but pins {', '.join(pins)} are connected")
            removed[word] += 1
            continue
        if word not in cells:
            unknown[word] += 1
        instances[word] += 1
        kept.append(statement)

    print(f"{sum(instances.values())} cells, {sum(removed.values())} fill, tap and decap cells removed")
    for word, count in sorted(removed.items()):
        print(f"  removed {count} {word}")
    for word, count in sorted(unknown.items()):
        print(f"  not in the libraries: {count} {word} (a module or an unknown cell)")
    if args.cuts:
        cut_netlist(args, "".join(kept))
    else:
        Path(args.output).write_text("".join(kept))


if __name__ == "__main__":
    main()
