#!/usr/bin/env python3
import argparse
import re
import sys

INSTANCE_START = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
PORT = re.compile(r"^  (input|output) (?:\[(\d+):(\d+)\] )?(\S+);$")


def bits(expression, widths):
    """The bits of a connection, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        items = expression.strip("{} ").split(", ")
    else:
        items = [expression]
    result = []
    for item in items:
        item = item.strip()
        if not item:
            continue
        if re.fullmatch(r"\d+'[bh][0-9a-fA-F]+", item):
            sys.exit(f"constant {item} on a kept pin is not handled")
        if item.startswith("\\") or "[" in item or item not in widths:
            result.append(item)
        else:
            high, low = widths[item]
            result.extend(f"{item}[{index}]" for index in range(high, low - 1, -1))
    return result


def read_netlist(path, top):
    """Port declarations, wire declarations and instances of the top."""
    lines = open(path).read().splitlines()
    if not lines or not lines[0].startswith(f"module {top}("):
        sys.exit(f"{path}: does not begin with module {top}")
    ports = []
    widths = {}
    instances = []
    body = []
    index = 1
    while index < len(lines):
        line = lines[index]
        match = PORT.match(line)
        if match:
            direction, high, low, name = match.groups()
            ports.append((direction, name, line))
            if high is not None:
                widths[name] = (int(high), int(low))
            index += 1
            continue
        match = INSTANCE_START.match(line)
        if match:
            cell, name = match.groups()
            pins = []
            text = [line]
            index += 1
            while lines[index] != "  );":
                pin = PIN.match(lines[index])
                if not pin:
                    sys.exit(f"{path}:{index + 1}: connection not read: {lines[index][:80]}")
                pins.append((pin.group(1), pin.group(2)))
                text.append(lines[index])
                index += 1
            text.append(lines[index])
            instances.append({"cell": cell, "name": name.strip(), "pins": pins, "text": text})
            index += 1
            continue
        if line.startswith("  wire ["):
            sys.exit(f"{path}:{index + 1}: a bus wire is not handled: {line[:80]}")
        if line.startswith("  wire "):
            body.append(line)
        elif line == "endmodule":
            break
        elif line.strip():
            sys.exit(f"{path}:{index + 1}: line not read: {line[:80]}")
        index += 1
    return ports, widths, instances, body


def part_port_name(instance, pin, bit, width):
    """A plain name for the bit of a kept pin, such as step0_o_row_12."""
    match = re.match(r"\\g_step\[(\d+)\]\.u_step", instance)
    prefix = f"step{match.group(1)}" if match else re.sub(r"^u_", "", instance)
    return f"{prefix}_{pin}" if width == 1 else f"{prefix}_{pin}_{bit}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="the QR top with its kept instances")
    parser.add_argument("--top", default="jsd_qrd")
    parser.add_argument("--module", default="jsd_qrd_top", help="name of the cut")
    parser.add_argument("--kept", nargs="+", required=True, help="cells of the kept instances")
    parser.add_argument("--part", required=True, help="file of the cut")
    parser.add_argument("--wrapper", required=True, help="file of the unit's top around the cut")
    arguments = parser.parse_args()

    ports, widths, instances, body = read_netlist(arguments.netlist, arguments.top)
    kept_cell = re.compile("^(" + "|".join(re.escape(cell) for cell in arguments.kept) + ")")
    kept = [inst for inst in instances if kept_cell.match(inst["cell"])]
    rest = [inst for inst in instances if not kept_cell.match(inst["cell"])]
    if not kept:
        sys.exit("no kept instance found")

    # Every signal that a cell of the cut touches
    used = set()
    for inst in rest:
        for _, expression in inst["pins"]:
            used.update(bits(expression, widths))

    port_bits = {}
    for direction, name, _ in ports:
        high, low = widths.get(name, (None, None))
        port_bits[name] = [name] if high is None else [f"{name}[{i}]" for i in range(high, low - 1, -1)]
    unit_inputs = {bit for d, n, _ in ports if d == "input" for bit in port_bits[n]}
    unit_outputs = {bit for d, n, _ in ports if d == "output" for bit in port_bits[n]}

    # Signals driven by kept instances, by the house rule that i_ pins are
    # inputs and o_ pins outputs
    kept_driven = {}
    kept_read = {}
    for inst in kept:
        for pin, expression in inst["pins"]:
            signal_bits = bits(expression, widths)
            if pin.startswith("o_"):
                target = kept_driven
            elif pin.startswith("i_"):
                target = kept_read
            else:
                sys.exit(f"pin {pin} of {inst['name']} has no direction by name")
            for position, signal in enumerate(signal_bits):
                bit = len(signal_bits) - 1 - position
                name = part_port_name(inst["name"], pin, bit, len(signal_bits))
                target.setdefault(signal, name)

    # New inputs carry kept outputs into the cut. New outputs carry signals
    # that the cut drives to kept inputs.
    new_inputs = []
    new_outputs = []
    for signal, name in kept_driven.items():
        if signal in unit_inputs:
            sys.exit(f"kept output drives unit input {signal}")
        if signal in used:
            new_inputs.append((name, signal))
    for signal, name in kept_read.items():
        if signal in kept_driven or signal in unit_inputs:
            continue
        if signal in unit_outputs:
            sys.exit(f"kept input {name} reads unit output {signal}")
        if signal not in used:
            sys.exit(f"kept input {name} reads {signal}, which nothing drives")
        new_outputs.append((name, signal))

    # Ports of the unit that the cut neither reads nor drives are left out
    kept_ports = []
    for direction, name, line in ports:
        touched = any(bit in used for bit in port_bits[name])
        if direction == "output":
            driven_by_kept = [bit for bit in port_bits[name] if bit in kept_driven]
            if driven_by_kept and len(driven_by_kept) != len(port_bits[name]):
                sys.exit(f"output {name} is driven partly by kept instances")
            if driven_by_kept:
                continue
        if touched or name == "i_clk":
            kept_ports.append((direction, name, line))

    # THE CUT
    # A new port takes the place of its wire inside the cut.
    rename = {signal: name for name, signal in new_inputs + new_outputs}
    port_names = [name for _, name, _ in kept_ports] + [name for name, _ in new_inputs + new_outputs]
    with open(arguments.part, "w") as part:
        part.write(f"module {arguments.module}({', '.join(port_names)});\n")
        for _, _, line in kept_ports:
            part.write(line + "\n")
        for name, _ in new_inputs:
            part.write(f"  input {name};\n")
        for name, _ in new_outputs:
            part.write(f"  output {name};\n")
        for line in body:
            wire = line[len("  wire "):].rstrip(";").strip()
            if wire not in rename:
                part.write(line + "\n")
        for inst in rest:
            part.write(inst["text"][0] + "\n")
            for count, (pin, expression) in enumerate(inst["pins"]):
                signal_bits = bits(expression, widths)
                renamed = [rename.get(signal, signal) for signal in signal_bits]
                if renamed != signal_bits:
                    expression = renamed[0] if len(renamed) == 1 else "{ " + ", ".join(renamed) + " }"
                comma = "," if count < len(inst["pins"]) - 1 else ""
                part.write(f"    .{pin}({expression}){comma}\n")
            part.write("  );\n")
        part.write("endmodule\n")

    # THE UNIT AROUND THE CUT
    with open(arguments.wrapper, "w") as wrapper:
        wrapper.write(f"module {arguments.top}({', '.join(name for _, name, _ in ports)});\n")
        for _, _, line in ports:
            wrapper.write(line + "\n")
        for line in body:
            wrapper.write(line + "\n")
        for inst in kept:
            wrapper.write("\n".join(inst["text"]) + "\n")
        connections = [f"    .{name}({name})" for _, name, _ in kept_ports]
        connections += [f"    .{name}({signal})" for name, signal in new_inputs + new_outputs]
        wrapper.write(f"  {arguments.module} u_top (\n" + ",\n".join(connections) + "\n  );\n")
        wrapper.write("endmodule\n")

    print(f"{arguments.module}: {len(rest)} instances, {len(kept_ports)} unit ports, "
          f"{len(new_inputs)} inputs and {len(new_outputs)} outputs at the kept instances")


if __name__ == "__main__":
    main()
