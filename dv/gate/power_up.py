#!/usr/bin/env python3
# Power-up values of unreset arrays

import argparse
import random
import re
import sys

INSTANCE = re.compile(r"^\s*(DFF\w+)\s+\\(\S+)\s+\(")


def read_arrays(path):
    arrays = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 2 or not fields[0] or not fields[1].strip():
                sys.exit(f"power_up: {path}:{number}: expected an array path and a reason")
            arrays.append(fields[0])
    if not arrays:
        sys.exit(f"power_up: {path} names no array")
    return arrays


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("table")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--top", default="lr_top_tb.u_dut")
    args = parser.parse_args()

    # find the flops of every array
    arrays = read_arrays(args.table)
    flops = {array: [] for array in arrays}
    with open(args.netlist) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if not match:
                continue
            name = match.group(2)
            for array in arrays:
                if name.startswith(array + "["):
                    flops[array].append(name)
    for array in arrays:
        if not flops[array]:
            sys.exit(f"power_up: no flop of {array} in {args.netlist}")
        print(f"power_up: {array}: {len(flops[array])} flops")

    # force each D pin for the first edge only
    draw = random.Random(args.seed)
    names = [name for array in arrays for name in flops[array]]
    with open(args.output, "w") as out:
        out.write("// Power-up values of unreset arrays, written by dv/gate/power_up.py\n")
        out.write("`timescale 1ns / 1ps\n\n")
        out.write("module lr_gate_power_up;\n\n")
        out.write("  initial begin\n")
        out.write('    if ($test$plusargs("power_up")) begin\n')
        for name in names:
            out.write(f"      force {args.top}.\\{name} .D = 1'b{draw.randint(0, 1)};\n")
        out.write("      @(posedge lr_top_tb.clk);\n")
        out.write("      #0.5;\n")
        for name in names:
            out.write(f"      release {args.top}.\\{name} .D;\n")
        out.write(f'      $display("power-up values in {len(names)} flops of {len(arrays)} arrays, seed {args.seed}");\n')
        out.write("    end\n")
        out.write("  end\n\n")
        out.write("endmodule\n")


if __name__ == "__main__":
    main()
