#!/usr/bin/env python3
import re
import sys

# The flop UDP gains a last input, start, whose first step from x to 0 or 1
# loads the state. Every other change of start leaves the state alone.
START_ROWS = [
    "\t\t? ? ? ? (x0) : ? : 0;\n",
    "\t\t? ? ? ? (x1) : ? : 1;\n",
    "\t\t? ? ? ? (0?) : ? : -;\n",
    "\t\t? ? ? ? (1?) : ? : -;\n",
]
UDP_HEADER = "primitive altos_dff (q, v, clk, d, xcr);"
UDP_INPUTS = "input v, clk, d, xcr;"
UDP_INSTANCE = re.compile(r"^(\s*altos_dff \([^)]*)\);\s*$")
MODULE = re.compile(r"^module (\w+)")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: kmc_gls_cells.py SEQ_MODELS OUTPUT")
    with open(sys.argv[1]) as models:
        lines = models.readlines()

    out = []
    in_udp = False
    in_table = False
    module = None
    patched_udps = 0
    patched_cells = []
    for line in lines:
        stripped = line.strip()

        # FLOP PRIMITIVE
        if stripped == UDP_HEADER:
            in_udp = True
            patched_udps += 1
            out.append(line.replace("xcr);", "xcr, start);"))
            continue
        if in_udp and stripped == UDP_INPUTS:
            out.append(line.replace("xcr;", "xcr, start;"))
            continue
        if in_udp and stripped == "table":
            in_table = True
            out.append(line)
            continue
        if in_table and stripped == "endtable":
            out.extend(START_ROWS)
            out.append(line)
            in_table = False
            in_udp = False
            continue
        if in_table and stripped:
            inputs, separator, rest = line.partition(":")
            if not separator:
                sys.exit("cells: unexpected table row: " + stripped)
            out.append(inputs.rstrip() + " ? :" + rest)
            continue

        # FLOP CELLS
        match = MODULE.match(line)
        if match:
            module = match.group(1)
        match = UDP_INSTANCE.match(line)
        if match:
            if module is None:
                sys.exit("cells: flop primitive outside a module")
            out.append("\treg start_value;\n")
            out.append(match.group(1) + ", start_value);\n")
            patched_cells.append(module)
            continue
        if stripped.startswith("altos_dff ") or stripped.startswith("altos_dff("):
            sys.exit("cells: unexpected flop primitive instance: " + stripped)
        out.append(line)

    if patched_udps == 0 or not patched_cells:
        sys.exit("cells: no flop primitive found in " + sys.argv[1])
    with open(sys.argv[2], "w") as output:
        output.writelines(out)
    print("cells: %d flop cells patched" % len(patched_cells))


if __name__ == "__main__":
    main()
