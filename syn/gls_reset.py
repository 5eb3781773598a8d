#!/usr/bin/env python3

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
RESET_CYCLES = 4
CHECK_CYCLES = 32

# Every output must be known after reset except data that a valid, start or
# select output qualifies, named here by the last word of the port name
# (csr.rx_ts, tx.start_lane, and the access fields that bus.sel of a unit
# range qualifies). Datapath registers are not reset, so these may hold X.
QUALIFIED_WORDS = {"ts", "lane", "wdata", "strb", "secure"}

# Ports with words too common to list above are named in full: the range
# request of eu_round, which rng.req_valid qualifies, its FIFO record, which
# fifo.push qualifies, and the head word of eu_result_fifo, which empty
# qualifies.
QUALIFIED_PORTS = {"rng.ra", "rng.rb", "rng.da", "rng.db", "rng.r", "rng.d", "rng.clock_offset",
                   "fifo.record", "pop_data"}

# Inputs stay at zero except a locked PLL (the unit port csr.pll_locked and the
# block port pll_lock), because an unlocked PLL aborts and clears some of the
# state that the reset must clear by itself.
HIGH_INPUTS = {"csr.pll_locked", "pll_lock"}


def ports_of(path, top):
    ports = []
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line):
                inside = True
            elif inside and re.match(r"^\s*endmodule", line):
                break
            elif inside:
                match = PORT.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = abs(int(msb) - int(lsb)) + 1 if msb else 1
                    ports.append((direction, name, width))
    return ports


def is_control(name):
    name = name.lstrip("\\")
    return name not in QUALIFIED_PORTS and name.split(".")[-1].split("_")[-1] not in QUALIFIED_WORDS


def connection(name):
    return f"{name} " if name.startswith("\\") else name


def testbench(top, case, ports):
    inputs = [port for port in ports if port[0] == "input" and port[1] not in ("clk", "rst_n")]
    outputs = [port for port in ports if port[0] == "output"]
    lines = ["`timescale 1ns / 1ps", "module gls_reset_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]

    # SIGNALS
    for index, (_, _, width) in enumerate(inputs):
        lines.append(f"  reg [{width - 1}:0] in_{index};")
    for index, (_, _, width) in enumerate(outputs):
        lines.append(f"  wire [{width - 1}:0] out_{index};")
    lines.append("  integer errors = 0;")
    lines.append("  integer data_x = 0;")
    lines.append("  integer cycle;")

    # UNIT
    bindings = [".clk(clk)", ".rst_n(rst_n)"]
    bindings += [f".{connection(name)}(in_{index})" for index, (_, name, _) in enumerate(inputs)]
    bindings += [f".{connection(name)}(out_{index})" for index, (_, name, _) in enumerate(outputs)]
    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"      {binding}" for binding in bindings))
    lines.append("  );")
    lines.append("  always #2 clk = ~clk;")

    # Inputs change on the falling edge, away from the sampling edge.
    lines.append("  initial begin")
    for index, (_, name, _) in enumerate(inputs):
        value = "'1" if name.lstrip("\\") in HIGH_INPUTS else "'0"
        lines.append(f"    in_{index} = {value};")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    @(negedge clk) rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    for index, (_, name, width) in enumerate(outputs):
        label = name.lstrip("\\")
        if is_control(name):
            lines.append(f"      if (^out_{index} === 1'bx) begin")
            lines.append(f"        $display(\"X on {label} in cycle %0d after reset\", cycle);")
            lines.append("        errors = errors + 1;")
            lines.append("      end")
        else:
            lines.append(f"      if (cycle == 0 && ^out_{index} === 1'bx) data_x = data_x + 1;")
    lines.append("      @(negedge clk);")
    lines.append("    end")
    control_ports = sum(1 for port in outputs if is_control(port[1]))
    data_ports = len(outputs) - control_ports
    lines.append(f"    $display(\"{control_ports} outputs checked, %0d of {data_ports} qualified data "
                 "outputs hold X after reset\", data_x);")
    lines.append(f"    if (errors == 0) $display(\"PASS {case}\");")
    lines.append(f"    else $display(\"FAIL {case}\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--case", required=True, help="name on the PASS or FAIL line")
    args = parser.parse_args()

    ports = ports_of(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    if not {"clk", "rst_n"} <= names or not any(port[0] == "output" for port in ports):
        sys.exit(f"gls_reset: no clk, rst_n or outputs for {args.top} in {args.netlist}")
    if not any(port[0] == "output" and is_control(port[1]) for port in ports):
        sys.exit(f"gls_reset: {args.top} has no output to check")
    sys.stdout.write(testbench(args.top, args.case, ports))
    return 0


if __name__ == "__main__":
    sys.exit(main())
