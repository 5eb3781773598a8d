#!/usr/bin/env python3

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\w+)\s*\(", re.M)
PRIMITIVE = re.compile(r"^\s*(and|or|not|buf)\s*\(([^;]*)\)\s*;", re.M)
DIRECTION = re.compile(r"^\s*(input|output)\s+([^;]*);", re.M)
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OPERATOR = {"and": " & ", "or": " | "}

# Rising-edge flops of the library: output pin and whether it is inverted.
# Their models are UDPs behind specify-driven nets, which Verilator ignores.
FLOPS = {
    "DFFHQx4_ASAP7_75t_R": ("Q", False),
    "DFFHQNx1_ASAP7_75t_R": ("QN", True),
    "DFFHQNx2_ASAP7_75t_R": ("QN", True),
    "DFFHQNx3_ASAP7_75t_R": ("QN", True),
}


# Single-output combinational cells only. Flops, latches and two-output
# cells have no entry and stay instances.
def cell_functions(paths):
    functions = {}
    for path in paths:
        with open(path) as models:
            text = models.read()
        for block in re.split(r"^endmodule", text, flags=re.M):
            match = MODULE.search(block)
            if not match:
                continue
            ports = {}
            for direction, names in DIRECTION.findall(block):
                for name in names.split(","):
                    ports[name.strip()] = direction
            outputs = [name for name, direction in ports.items() if direction == "output"]
            primitives = PRIMITIVE.findall(block)
            if len(outputs) != 1 or not primitives or "table" in block:
                continue

            # Nets are replaced by their drivers in the order the model lists them.
            nets = {}
            for kind, terminals in primitives:
                target, *sources = [terminal.strip() for terminal in terminals.split(",")]
                terms = [nets.get(source, source) for source in sources]
                if kind == "not":
                    nets[target] = f"~{terms[0]}"
                elif kind == "buf":
                    nets[target] = terms[0]
                else:
                    nets[target] = "(" + OPERATOR[kind].join(terms) + ")"
            if outputs[0] in nets:
                inputs = [name for name, direction in ports.items() if direction == "input"]
                functions[match.group(1)] = (outputs[0], inputs, nets[outputs[0]])
    return functions


def substitute(expression, pins):
    def pin(match):
        name = match.group(0)
        return f"({pins[name]} )" if name in pins else name

    return re.sub(r"\b[A-Za-z]\w*\b", pin, expression)


def rewrite(netlist, functions, out):
    converted = 0
    attributes = []
    block = None
    with open(netlist) as lines:
        for line in lines:
            stripped = line.strip()
            if block is not None:
                block.append(line)
                if stripped == ");":
                    cell = INSTANCE.match(block[0].rstrip("\n")).group(1)
                    pins = {}
                    for pin_line in block[1:-1]:
                        match = PIN.match(pin_line.rstrip("\n"))
                        pins[match.group(1)] = match.group(2).strip()
                    instance = INSTANCE.match(block[0].rstrip("\n")).group(2)
                    if cell in FLOPS:
                        output, inverted = FLOPS[cell]
                        state = "\\flop." + instance.lstrip("\\") + " "
                        data = ("~" if inverted else "") + f"({pins['D']} )"
                        out.write(f"  reg {state};\n")
                        out.write(f"  always @(posedge {pins['CLK']} ) {state} <= {data};\n")
                        if pins.get(output):
                            out.write(f"  assign {pins[output]} = {state};\n")
                        converted += 1
                    else:
                        output, inputs, expression = functions[cell]
                        if pins.get(output):
                            if any(not pins.get(name) for name in inputs):
                                sys.exit(f"gls_cells: open input on {block[0].strip()}")
                            out.write(f"  assign {pins[output]} = {substitute(expression, pins)};\n")
                        converted += 1
                    block = None
                continue
            if stripped.startswith("(*") and stripped.endswith("*)"):
                attributes.append(line)
                continue
            match = INSTANCE.match(line.rstrip("\n"))
            if match and (match.group(1) in functions or match.group(1) in FLOPS):
                attributes = []
                block = [line]
                continue
            out.writelines(attributes)
            attributes = []
            out.write(line)
    return converted


# Each cell model against its written function, over all input patterns
def testbench(functions, case):
    width = max(len(inputs) for _, inputs, _ in functions.values())
    lines = ["module gls_cells_tb;", f"  reg [{max(width, 1) - 1}:0] value;", "  integer errors = 0;",
             "  integer pattern;"]
    checks = []
    for index, (cell, (output, inputs, expression)) in enumerate(sorted(functions.items())):
        pins = {name: f"value[{bit}]" for bit, name in enumerate(inputs)}
        bindings = [f".{name}(value[{bit}])" for bit, name in enumerate(inputs)] + [f".{output}(model_{index})"]
        lines.append(f"  wire model_{index};")
        lines.append(f"  wire written_{index} = {substitute(expression, pins)};")
        lines.append(f"  {cell} cell_{index} ({', '.join(bindings)});")
        checks.append(f"      if (model_{index} !== written_{index}) begin")
        checks.append(f"        $display(\"{cell} differs at inputs %b\", value);")
        checks.append("        errors = errors + 1;")
        checks.append("      end")
    lines.append("  initial begin")
    lines.append(f"    for (pattern = 0; pattern < {1 << width}; pattern = pattern + 1) begin")
    lines.append("      value = pattern;")
    lines.append("      #1;")
    lines += checks
    lines.append("    end")
    lines.append(f"    $display(\"{len(functions)} cells over {1 << width} input patterns\");")
    lines.append(f"    if (errors == 0) $display(\"PASS {case}\");")
    lines.append(f"    else $display(\"FAIL {case}\");")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", nargs="?")
    parser.add_argument("--cells", nargs="+", required=True, help="cell model files")
    parser.add_argument("--testbench", metavar="CASE", help="write the check of the functions instead")
    args = parser.parse_args()

    functions = cell_functions(args.cells)
    if not functions:
        sys.exit("gls_cells: no combinational cell in the models")
    if args.testbench:
        sys.stdout.write(testbench(functions, args.testbench))
        return 0
    if not args.netlist:
        sys.exit("gls_cells: no netlist")
    converted = rewrite(args.netlist, functions, sys.stdout)
    print(f"gls_cells: {converted} cells written as assignments and flops", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
