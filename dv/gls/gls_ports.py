#!/usr/bin/env python3
import argparse
import re
import sys

DECL = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);")


class PortError(Exception):
    pass


def read_ports(netlist, top):
    with open(netlist) as text:
        source = text.read()
    header = re.search(rf"^\s*module\s+\\?{re.escape(top)}\s*\(([^;]*)\)\s*;", source, re.MULTILINE)
    if not header:
        raise PortError(f"{netlist}: no module {top}")
    names = [name.strip() for name in header.group(1).split(",")]
    body = source[header.end():]
    body = body[: body.find("endmodule")]
    # only the declarations of the header's names count, not those of functions inside
    found = {}
    for line in body.splitlines():
        match = DECL.match(line)
        if not match:
            continue
        direction, msb, lsb, declared = match.groups()
        if msb is not None and int(msb) < int(lsb):
            raise PortError(f"{netlist}: ascending range on {declared}")
        width = int(msb) - int(lsb) + 1 if msb is not None else 1
        for name in declared.split(","):
            name = name.strip()
            if name in names and name not in found:
                found[name] = (direction, name, width)
    missing = [name for name in names if name not in found]
    if missing:
        raise PortError(f"{netlist}: no declaration of {', '.join(missing)}")
    ports = [found[name] for name in names]
    if any(direction == "inout" for direction, _, _ in ports):
        raise PortError(f"{netlist}: inout ports are not replayed")
    if ("input", "clk", 1) not in ports:
        raise PortError(f"{netlist}: no clk input")
    return ports


def split(ports):
    inputs = [(name, width) for direction, name, width in ports if direction == "input" and name != "clk"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    if not inputs or not outputs:
        raise PortError("the top has no data inputs or no outputs")
    return inputs, outputs


def concat(ports):
    return "{" + ", ".join(name for name, _ in ports) + "}"


def slices(ports):
    # the first port of a concatenation holds the top bits
    total = sum(width for _, width in ports)
    result = []
    high = total - 1
    for name, width in ports:
        result.append((name, high, high - width + 1))
        high -= width
    return total, result


def write_bind(path, top, inputs, outputs):
    in_w, _ = slices(inputs)
    out_w, _ = slices(outputs)
    with open(path, "w") as out:
        out.write(f"bind {top} rf_gls_recorder #(\n")
        out.write(f"    .IN_W({in_w}),\n")
        out.write(f"    .OUT_W({out_w}),\n")
        out.write(f"    .RTL_IN_W($bits({concat(inputs)})),\n")
        out.write(f"    .RTL_OUT_W($bits({concat(outputs)}))\n")
        out.write(") u_gls_recorder (\n")
        out.write("    .clk(clk),\n")
        out.write(f"    .in_bits({concat(inputs)}),\n")
        out.write(f"    .out_bits({concat(outputs)})\n")
        out.write(");\n")


def write_replay(path, top, inputs, outputs):
    in_w, in_slices = slices(inputs)
    out_w, out_slices = slices(outputs)
    reset = [low for name, high, low in in_slices if name == "rst_n"]
    with open(path, "w") as out:
        out.write(f"localparam int IN_W = {in_w};\n")
        out.write(f"localparam int OUT_W = {out_w};\n")
        out.write(f"localparam int RESET_BIT = {reset[0] if reset else -1};\n\n")
        out.write("logic [IN_W-1:0] in_bits;\n")
        out.write("wire [OUT_W-1:0] out_bits;\n\n")
        out.write(f"{top} dut (\n")
        connections = ["    .clk(clk)"]
        connections += [f"    .{name}(in_bits[{high}:{low}])" for name, high, low in in_slices]
        connections += [f"    .{name}(out_bits[{high}:{low}])" for name, high, low in out_slices]
        out.write(",\n".join(connections) + "\n);\n\n")
        out.write(f"localparam int PORTS = {len(out_slices)};\n\n")
        out.write("function automatic string port_name(int port);\n")
        out.write("  case (port)\n")
        for number, (name, _, _) in enumerate(out_slices):
            out.write(f"    {number}: return \"{name}\";\n")
        out.write("    default: return \"?\";\n  endcase\nendfunction\n\n")
        out.write("function automatic int port_number(int index);\n")
        for number, (_, high, low) in enumerate(out_slices):
            out.write(f"  if (index >= {low} && index <= {high}) return {number};\n")
        out.write("  return -1;\nendfunction\n\n")
        out.write("function automatic int port_low(int port);\n")
        out.write("  case (port)\n")
        for number, (_, _, low) in enumerate(out_slices):
            out.write(f"    {number}: return {low};\n")
        out.write("    default: return 0;\n  endcase\nendfunction\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--bind", required=True)
    parser.add_argument("--replay", required=True)
    args = parser.parse_args()
    try:
        inputs, outputs = split(read_ports(args.netlist, args.top))
    except (OSError, PortError) as error:
        print(f"gls: {error}", file=sys.stderr)
        return 1
    write_bind(args.bind, args.top, inputs, outputs)
    write_replay(args.replay, args.top, inputs, outputs)
    print(f"gls: {args.top} has {len(inputs)} inputs and {len(outputs)} outputs besides clk")
    return 0


if __name__ == "__main__":
    sys.exit(main())
