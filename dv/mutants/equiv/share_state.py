#!/usr/bin/env python3
# usage: share_state.py MITER.il CONE_LIST REGISTER_LIST MEMORY_LIST OUT.il
import re
import sys

OUTPUT_PORTS = {"\\Y", "\\Q", "\\RD_DATA", "\\CO", "\\X"}
ALIAS = re.compile(r"^  connect (\\mutant\.\S+)( \[[0-9:]+\])? (.*)$")
TOKEN = re.compile(r"\\mutant\.(\S+)")
WRITE_PORTS = ("\\EN", "\\ADDR", "\\DATA")


def read_cells(lines):
    """Split a one-module RTLIL file into loose lines and cell blocks."""
    items = []
    block = None
    for line in lines:
        stripped = line.strip()
        if block is None and stripped.startswith("cell "):
            block = [line]
        elif block is not None:
            block.append(line)
            if stripped == "end":
                items.append(block)
                block = None
        else:
            items.append(line)
    return items


def parameter(block, name):
    for line in block:
        parts = line.strip().split(" ", 2)
        if parts[0] == "parameter" and parts[1] == name:
            return parts[2].strip('"')
    return None


def connection(block, port):
    for line in block:
        parts = line.strip().split(" ", 2)
        if parts[0] == "connect" and parts[1] == port:
            return parts[2]
    return None


def main():
    source, cone_list, register_list, memory_list, target = sys.argv[1:6]
    with open(cone_list) as handle:
        cone = {line.strip().split("/", 1)[1] for line in handle if "/" in line}
    with open(register_list) as handle:
        shared = {line.strip() for line in handle if line.strip()}
    with open(memory_list) as handle:
        memories = {line.strip() for line in handle if line.strip()}
    count = 0

    def rewire(match):
        nonlocal count
        if match.group(1) not in shared:
            return match.group(0)
        count += 1
        return "\\original." + match.group(1)

    def memory_of(block, copy):
        memid = parameter(block, "\\MEMID")
        prefix = "\\\\" + copy + "."
        if memid and memid.startswith(prefix) and memid[len(prefix):] in memories:
            return memid[len(prefix):]
        return None

    # Cells in the input cone of the mutant's flops, outputs and memory
    # writes read the original's registers. The miter's comparators lie
    # outside that cone and keep reading the mutant's own flops.
    items = read_cells(open(source).read().split("\n"))
    out = []
    writes = {"original": {}, "mutant": {}}
    for item in items:
        if isinstance(item, str):
            alias = ALIAS.match(item)
            if alias:
                item = "  connect " + alias.group(1) + (alias.group(2) or "") + " " + TOKEN.sub(rewire, alias.group(3))
            out.append(item)
            continue
        name = item[[line.strip().startswith("cell ") for line in item].index(True)].split()[2]
        if name in cone:
            for index, line in enumerate(item):
                parts = line.strip().split(" ", 2)
                if parts[0] == "connect" and parts[1] not in OUTPUT_PORTS:
                    item[index] = line[: line.index(parts[1]) + len(parts[1])] + " " + TOKEN.sub(rewire, parts[2])
        kind = item[[line.strip().startswith("cell ") for line in item].index(True)].split()[1]

        # A shared memory is kept once. Every read of the mutant's copy goes
        # to the original, its write ports are dropped, and each one is
        # asserted equal to the original's port of the same PORTID instead.
        if kind.startswith("$memrd") and memory_of(item, "mutant"):
            item = [line.replace('"\\\\mutant.', '"\\\\original.', 1) if "\\MEMID" in line else line
                    for line in item]
        elif kind.startswith("$memwr") and memory_of(item, "mutant"):
            key = (memory_of(item, "mutant"), parameter(item, "\\PORTID"))
            writes["mutant"][key] = item
            continue
        elif kind.startswith("$memwr") and memory_of(item, "original"):
            writes["original"][(memory_of(item, "original"), parameter(item, "\\PORTID"))] = item
        out.append(item)

    if count == 0:
        sys.exit("share_state: no read of a mutant register was found")
    checks = []
    for number, (key, mutant_port) in enumerate(sorted(writes["mutant"].items())):
        original_port = writes["original"].get(key)
        if original_port is None:
            sys.exit(f"share_state: memory {key[0]} port {key[1]} of the mutant has no original")
        width = 2 * int(parameter(mutant_port, "\\WIDTH")) + int(parameter(mutant_port, "\\ABITS"))
        both = ["{ " + " ".join(connection(port, name) for name in WRITE_PORTS) + " }"
                for port in (original_port, mutant_port)]
        checks += [
            f"  wire $share$same${number}",
            f"  cell $eq $share$eq${number}",
            "    parameter \\A_SIGNED 0",
            f"    parameter \\A_WIDTH {width}",
            "    parameter \\B_SIGNED 0",
            f"    parameter \\B_WIDTH {width}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {both[0]}",
            f"    connect \\B {both[1]}",
            f"    connect \\Y $share$same${number}",
            "  end",
            f"  cell $check $share$check${number}",
            "    parameter \\TRG_ENABLE 0",
            "    parameter \\TRG_WIDTH 0",
            "    parameter \\TRG_POLARITY 0'x",
            '    parameter \\FLAVOR "assert"',
            '    parameter \\FORMAT ""',
            "    parameter \\ARGS_WIDTH 0",
            "    parameter \\PRIORITY 32'11111111111111111111111111111111",
            "    connect \\EN 1'1",
            "    connect \\TRG { }",
            "    connect \\ARGS { }",
            f"    connect \\A $share$same${number}",
            "  end",
        ]

    lines = []
    for item in out:
        lines += item if isinstance(item, list) else [item]
    last = max(index for index, line in enumerate(lines) if line == "end")
    lines[last:last] = checks
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    print(f"share_state: {count} reads of mutant registers rewired, "
          f"{len(writes['mutant'])} memory write ports asserted equal")


if __name__ == "__main__":
    main()
