#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s*)?(\\?\S+)\s*;", re.M)
CONNECTION = re.compile(r"\.(\\?\S+?)\s*\(([^()]*)\)")


def module_text(netlist, name):
    match = re.search(rf"^module {name}\(.*?^endmodule\n", netlist, re.S | re.M)
    if not match:
        sys.exit(f"module {name} not in the netlist")
    return match.group(0)


def directions(netlist):
    result = {}
    for match in re.finditer(r"^module (cvy_\w+)\(.*?^endmodule", netlist, re.S | re.M):
        for direction, _, port in DECLARATION.findall(match.group(0)):
            result[match.group(1), port] = direction
    return result


# every net of the top's unit instances, as (instance, module, port, bit)
def instance_bits(top):
    result = {}
    for module, instance, body in re.findall(r"^  (cvy_\w+) (u_\w+) \((.*?)\n  \);", top, re.S | re.M):
        for port, nets in CONNECTION.findall(body):
            nets = [net.strip() for net in nets.strip("{} ").split(",")]
            for position, net in enumerate(nets):
                bit = len(nets) - 1 - position if len(nets) > 1 else None
                result.setdefault(net, []).append((instance, module, port, bit))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("unit")
    parser.add_argument("rtl_top")
    parser.add_argument("output")
    args = parser.parse_args()

    netlist = Path(args.netlist).read_text()
    module, instance = f"cvy_{args.unit}", f"u_{args.unit}"
    text = module_text(netlist, module)
    top = module_text(netlist, "cvy_top")
    port_direction = directions(netlist)
    nets = instance_bits(top)
    ties = dict(re.findall(r"TIE(LO|HI)\w* \S+ \(\s*\.[LH]\((\S+)\)", top))
    ties = {net: "1'b0" if kind == "LO" else "1'b1" for kind, net in ties.items()}

    # bit-blasted ports back into vectors
    vectors, extra, assigns = {}, [], []
    for direction, _, port in DECLARATION.findall(text):
        bit = re.fullmatch(r"\\(\w+)\[(\d+)\]", port)
        if bit:
            name, index = bit.group(1), int(bit.group(2))
            high = vectors.get(name, (direction, 0))[1]
            vectors[name] = (direction, max(high, index))
            assigns.append(f"{port} = {name}[{index}]" if direction == "input" else f"{name}[{index}] = {port} ")
        elif port.startswith("_port"):
            extra.append(port)

    # Synthesis added inputs that carry a tie cell or another unit's output
    # bit, reached here by name from the RTL top.
    for port in extra:
        net = next(net for net, uses in nets.items() if (instance, module, port, None) in uses)
        if net in ties:
            assigns.append(f"{port} = {ties[net]}")
            continue
        drivers = [use for use in nets[net] if port_direction.get((use[1], use[2])) == "output"]
        if not drivers:
            sys.exit(f"{module}.{port}: no unit drives {net}")
        other, _, name, bit = drivers[0]
        name = re.sub(r"^\\(\w+)\[(\d+)\]$", r"\1[\2]", name) if bit is None else f"{name}[{bit}]"
        assigns.append(f"{port} = {other}.{name}")

    # ports of the RTL instance that synthesis removed stay unconnected
    rtl = Path(args.rtl_top).read_text()
    rtl_ports = re.search(rf"^\s*{module} {instance} \((.*?)\);", rtl, re.S | re.M).group(1)
    ports = [port for _, _, port in DECLARATION.findall(text) if not port.startswith(("\\", "_port"))]
    removed = [port for port in re.findall(r"\.(\w+)\(", rtl_ports) if port not in ports and port not in vectors]

    header = ", ".join(ports + list(vectors) + removed)
    body = text[text.index(");") + 2:text.rindex("endmodule")]
    body = re.sub(r"^(\s*)(?:input|output)(\s+(?:\\\S+|_port\d+_)\s*;)", r"\1wire\2", body, flags=re.M)
    declarations = [f"  {direction} [{high}:0] {name};" for name, (direction, high) in vectors.items()]
    declarations += [f"  input {port};" for port in removed]
    declarations += [f"  assign {assign};" for assign in assigns]
    Path(args.output).write_text(f"module {module}({header});{body}" + "\n".join(declarations) + "\nendmodule\n")
    print(f"{module}: {len(vectors)} ports regrouped, {len(extra)} added inputs, {len(removed)} removed ports")


if __name__ == "__main__":
    main()
