#!/usr/bin/env python3
import collections
import json
import re
import sys

# Hierarchical netlists name each uniquified module with an escaped identifier
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\(\s*$")
OUTPUT_PIN = re.compile(r"^\s*\.(QN?)\s*\(")
# Yosys names a mapped flop after its register bit and its internal cell type
CELL_SUFFIX = re.compile(r"\$_(S?DFF|DFFE|SDFFE|SDFFCE|ALDFF|DFFSR)\w*_$")
BIT_INDEX = re.compile(r"^(.*)\[(\d+)\]$")
ARRAY_INDEX = re.compile(r"(\[\d+\])+$")
ANONYMOUS = re.compile(r"^_\d+_$")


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


def plain(name):
    return name[1:].rstrip() if name.startswith("\\") else name


def walk(modules, name, prefix, rtl_prefix, flops):
    for cell, instance, pin in modules[name]:
        path = prefix + "." + (instance + " " if instance.startswith("\\") else instance)
        rtl_name = (rtl_prefix + "." if rtl_prefix else "") + plain(instance)
        if cell in modules:
            walk(modules, cell, path, rtl_name, flops)
        elif cell.startswith("DFF") or cell.startswith("ASYNC_DFF"):
            if pin is None:
                sys.exit("flops: no Q or QN pin on " + path)
            clear = "$_SDFF" in instance
            flops.append((path + "." + pin, CELL_SUFFIX.sub("", rtl_name).replace(" ", ""), clear))


def read_reset_bits(path):
    """Map every register bit of the RTL to its bit number and whether reset sets it."""
    with open(path) as handle:
        design = json.load(handle)
    module = design["modules"]["kmc_single"]
    bit_names = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0):
            continue
        width = len(net["bits"])
        offset = net.get("offset", 0)
        for position, bit in enumerate(net["bits"]):
            if not isinstance(bit, int):
                continue
            index = offset + (width - 1 - position if net.get("upto", 0) else position)
            label = name if width == 1 else "%s[%d]" % (name, index)
            bit_names.setdefault(bit, []).append(label)
    reset_bits = {}
    for cell in module["cells"].values():
        if cell["type"] != "$dff":
            continue
        connections = cell["connections"]
        for data, output in zip(connections["D"], connections["Q"]):
            is_reset = isinstance(data, str) and data in "01"
            for label in bit_names.get(output, []):
                reset_bits[label] = (output, is_reset)
    return reset_bits


def register_of(rtl_name):
    match = BIT_INDEX.match(rtl_name)
    return match.group(1) if match else rtl_name


def main():
    if len(sys.argv) != 6:
        sys.exit("usage: kmc_gls_flops.py NETLIST TOP INSTANCE RTL_RESET_JSON FLOP_LIST")
    netlist, top, root, reset_json, flop_list = sys.argv[1:]
    modules = read_modules(netlist)
    if top not in modules:
        sys.exit("flops: no module " + top + " in " + netlist)
    flops = []
    walk(modules, top, root, "", flops)
    if not flops:
        sys.exit("flops: no flops under " + top)
    reset_bits = read_reset_bits(reset_json)

    # A flop is matched to its RTL register bit by name. Synthesis may lay out
    # a memory of registers in other words than the RTL, so a flop of such a
    # memory is matched to the register as a whole when all of its bits are
    # of one class.
    register_classes = collections.defaultdict(set)
    for rtl_name, (_, reset) in reset_bits.items():
        register_classes[ARRAY_INDEX.sub("", rtl_name)].add(reset)
    classes = []
    anonymous = []
    unmatched = []
    matched_bits = set()
    for pin, rtl_name, clear in flops:
        whole = register_classes.get(ARRAY_INDEX.sub("", rtl_name), set())
        if rtl_name in reset_bits:
            matched_bits.add(reset_bits[rtl_name][0])
            classes.append((pin, rtl_name, reset_bits[rtl_name][1], clear, ""))
        elif rtl_name + "[0]" in reset_bits:
            matched_bits.add(reset_bits[rtl_name + "[0]"][0])
            classes.append((pin, rtl_name, reset_bits[rtl_name + "[0]"][1], clear, ""))
        elif len(whole) == 1:
            classes.append((pin, rtl_name, next(iter(whole)), clear, ""))
        elif ANONYMOUS.match(rtl_name.rsplit(".", 1)[-1]):
            anonymous.append((pin, rtl_name, clear))
        else:
            unmatched.append((pin, rtl_name, clear))

    # Yosys names a flop by number only where it re-encodes a state register
    # that it extracts as an FSM. Such a flop stands for the registers of its
    # instance that no flop of the netlist matched, and takes their class
    # when all of them have one.
    missing = collections.defaultdict(list)
    for rtl_name, (bit, reset) in reset_bits.items():
        if bit not in matched_bits:
            missing[bit].append(rtl_name)
    for pin, rtl_name, clear in anonymous:
        scope = rtl_name.rsplit(".", 1)[0] + "."
        registers = set()
        found = set()
        for bit, names in missing.items():
            inside = sorted(name for name in names if name.startswith(scope))
            if inside:
                named = [name for name in inside if "_reg" in name] or inside
                registers.add(register_of(named[0]))
                found.add(reset_bits[inside[0]][1])
        if len(found) == 1:
            classes.append((pin, rtl_name, next(iter(found)), clear, " ".join(sorted(registers))))
        else:
            unmatched.append((pin, rtl_name, clear))

    # A flop that still has no class is counted apart and never assumed to
    # have a reset
    with open(flop_list, "w") as listing:
        for pin, rtl_name, reset, clear, source in classes:
            listing.write("%s %s %s%s\n" % ("reset" if reset else "other", "clear" if clear else "plain", rtl_name,
                                             " from " + source if source else ""))
        for pin, rtl_name, clear in unmatched:
            listing.write("unmatched %s %s\n" % ("clear" if clear else "plain", rtl_name))
    if len(unmatched) == len(flops):
        sys.exit("flops: no flop matches an RTL register bit")

    groups = collections.OrderedDict()
    for pin, rtl_name, reset, clear, _ in classes:
        groups.setdefault((register_of(rtl_name), reset), []).append((pin, clear))

    print("task check_flops;")
    print("  begin")
    print("    reset_flops = %d;" % sum(1 for _, _, reset, _, _ in classes if reset))
    print("    other_flops = %d;" % sum(1 for _, _, reset, _, _ in classes if not reset))
    print("    reset_unknown = 0;")
    print("    other_unknown = 0;")
    # Synthesis also tags a flop with a plain synchronous clear as reset, so
    # the unknown flops with that tag are counted apart for the record.
    for (register, reset), pins in groups.items():
        print("    register_unknown = 0;")
        print("    register_clear = 0;")
        for pin, clear in pins:
            if clear:
                print("    if (%s === 1'bx) begin" % pin)
                print("      register_unknown = register_unknown + 1;")
                print("      register_clear = register_clear + 1;")
                print("    end")
            else:
                print("    if (%s === 1'bx) register_unknown = register_unknown + 1;" % pin)
        if reset:
            print("    reset_unknown = reset_unknown + register_unknown;")
            print("    if (register_unknown != 0) $display(\"unknown after reset: %s, %%0d of %d bits\", "
                  "register_unknown);" % (register, len(pins)))
        else:
            print("    other_unknown = other_unknown + register_unknown;")
            print("    if (register_unknown != 0 && show_other) $display(\"unknown without reset: %s, "
                  "%%0d of %d bits, %%0d tagged with a clear\", register_unknown, register_clear);"
                  % (register, len(pins)))
    print("    unmatched_flops = %d;" % len(unmatched))
    print("    unmatched_unknown = 0;")
    for pin, rtl_name, clear in unmatched:
        print("    if (%s === 1'bx) unmatched_unknown = unmatched_unknown + 1;" % pin)
    print("  end")
    print("endtask")

    print("`ifdef KMC_GLS_RANDOM")
    print("task start_flops;")
    print("  begin")
    for pin, rtl_name, reset, _, _ in classes:
        if not reset:
            cell = pin.rsplit(".", 1)[0]
            print("    %s.start_value = $random(start_seed) >>> 16;" % cell)
    print("  end")
    print("endtask")
    print("`endif")


if __name__ == "__main__":
    main()
