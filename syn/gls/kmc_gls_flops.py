#!/usr/bin/env python3
import re
import sys

# Hierarchical netlists name each uniquified module with an escaped identifier
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\(\s*$")
OUTPUT_PIN = re.compile(r"^\s*\.(QN?)\s*\(")


def read_modules(path):
    modules = {}
    current = None
    instance = None
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                current = line.split()[1].split("(")[0]
                modules[current] = []
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                instance = [match.group(1), match.group(2).rstrip(), None]
                modules[current].append(instance)
                continue
            match = OUTPUT_PIN.match(line)
            if match and instance is not None and instance[2] is None:
                instance[2] = match.group(1)
    return modules


def walk(modules, name, prefix, flops):
    for cell, instance, pin in modules[name]:
        path = prefix + "." + (instance + " " if instance.startswith("\\") else instance)
        if cell in modules:
            walk(modules, cell, path, flops)
        elif cell.startswith("DFF") or cell.startswith("ASYNC_DFF"):
            if pin is None:
                sys.exit("flops: no Q or QN pin on " + path)
            flops.append((path + "." + pin, "$_SDFF" in instance))


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: kmc_gls_flops.py NETLIST TOP INSTANCE")
    netlist, top, root = sys.argv[1:]
    modules = read_modules(netlist)
    if top not in modules:
        sys.exit("flops: no module " + top + " in " + netlist)
    flops = []
    walk(modules, top, root, flops)
    if not flops:
        sys.exit("flops: no flops under " + top)

    # A flop counts as reset when synthesis found a synchronous reset on it
    print("task check_flops;")
    print("  begin")
    print("    reset_flops = %d;" % sum(1 for _, reset in flops if reset))
    print("    other_flops = %d;" % sum(1 for _, reset in flops if not reset))
    print("    reset_unknown = 0;")
    print("    other_unknown = 0;")
    for pin, reset in flops:
        if reset:
            print("    if (%s === 1'bx) begin" % pin)
            print("      reset_unknown = reset_unknown + 1;")
            print("      if (reset_unknown <= SHOW_LIMIT) $display(\"unknown after reset: %s\");"
                  % pin.replace("\\", "\\\\"))
            print("    end")
        else:
            print("    if (%s === 1'bx) other_unknown = other_unknown + 1;" % pin)
    print("  end")
    print("endtask")


if __name__ == "__main__":
    main()
