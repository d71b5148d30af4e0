#!/usr/bin/env python3
import argparse
import collections
import csv
import os
import re
import sys

TARGET = 90.0
KINDS = ("line", "branch", "toggle")


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, encoding="latin-1") as data:
        for text in data:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def module_of(fields):
    # Parameterized copies (kmc_bank_timer__W9) count as their module
    page = fields.get("page", "")
    return page.split("/", 1)[-1].split("__")[0]


def point_key(fields):
    # Instances of one module share their points, so the hierarchy is left out
    return (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
            fields.get("t", ""), fields.get("o", ""), module_of(fields))


def load_exclusions(path, build):
    """Rows of build, kind, module, place and reason. A place is a source
    line (rtl/file.v:123), a line range (rtl/file.v:10-20) or a cover point
    name. Every row must give its reason."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(csv.reader(table, delimiter="\t"), 1):
            if not row or row[0].startswith("#") or row[0] == "build":
                continue
            if len(row) != 5 or not row[4].strip():
                sys.exit(f"{path}:{number}: five tab-separated fields with a reason are needed")
            if row[0] in (build, "both"):
                rows.append(row)
    return rows


def excluded(rows, kind, module, source, line, name=None):
    for _, row_kind, row_module, place, _ in rows:
        if row_kind != kind or row_module != module:
            continue
        if name is not None:
            if place == name:
                return True
            continue
        where, _, span = place.rpartition(":")
        if where != source:
            continue
        first, _, last = span.partition("-")
        if int(first) <= int(line) <= int(last or first):
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else None


def show(value):
    return "-" if value is None else f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True, help="merged data of the top-level tests")
    parser.add_argument("--units", nargs="*", default=[], help="data of unit tests of this build")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rows = load_exclusions(args.exclusions, args.build)

    # The top-level testbench instruments every module of the build, so its
    # points are the ones counted. Unit tests add hits to those points only.
    points = {}
    covers = collections.OrderedDict()
    for fields, count in read_points(args.top):
        kind = fields.get("t", "")
        if kind == "user":
            name = fields.get("h", "").split(".")[-1]
            unit = fields.get("page", "").split("/", 1)[-1]
            key = (unit, name)
            covers[key] = covers.get(key, 0) + count
            continue
        if kind not in KINDS or not fields.get("f", "").startswith("rtl/"):
            continue
        key = point_key(fields)
        points[key] = points.get(key, 0) + count
    if not points:
        sys.exit(f"{args.top}: no RTL coverage points")
    for path in args.units:
        for fields, count in read_points(path):
            key = point_key(fields)
            if key in points:
                points[key] += count

    # Tally per module
    tally = collections.defaultdict(lambda: {kind: [0, 0, 0] for kind in KINDS})
    missed = []
    for (source, line, _, kind, comment, module), count in sorted(points.items()):
        entry = tally[module][kind]
        if count == 0 and kind != "toggle" and excluded(rows, kind, module, source, line):
            entry[2] += 1
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        elif kind != "toggle":
            missed.append((module, source, int(line), kind, comment))

    below = []
    report = [f"Coverage of the {args.build} build", "",
              f"{'module':<24} {'line %':>7} {'branch %':>9} {'toggle %':>9} "
              f"{'lines':>11} {'branches':>11} {'excluded':>9}"]
    for module in sorted(tally):
        entry = tally[module]
        line_pct = percent(entry["line"][0], entry["line"][1])
        branch_pct = percent(entry["branch"][0], entry["branch"][1])
        toggle_pct = percent(entry["toggle"][0], entry["toggle"][1])
        short = [kind for kind, value in (("line", line_pct), ("branch", branch_pct))
                 if value is not None and value < TARGET]
        if short:
            below.append((module, short))
        report.append(f"{module:<24} {show(line_pct):>7} {show(branch_pct):>9} {show(toggle_pct):>9} "
                      f"{entry['line'][0]:>5}/{entry['line'][1]:<5} "
                      f"{entry['branch'][0]:>5}/{entry['branch'][1]:<5} "
                      f"{entry['line'][2] + entry['branch'][2]:>9}")

    report += ["", f"Modules below {TARGET:.0f}% of lines or branches:"]
    report += [f"  {module} ({', '.join(short)})" for module, short in below] or ["  none"]

    # Cover points
    unhit = []
    report += ["", "Cover points (hits):"]
    for (unit, name), count in covers.items():
        waived = count == 0 and excluded(rows, "cover", unit, "", 0, name)
        note = "  excluded" if waived else ""
        report.append(f"  {unit}.{name:<32} {count:>10}{note}")
        if count == 0 and not waived:
            unhit.append(f"{unit}.{name}")
    report += ["", "Cover points not hit:"]
    report += [f"  {name}" for name in unhit] or ["  none"]
    if not covers:
        report.append("  no cover point data")

    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    with open(os.path.splitext(args.out)[0] + "_missed.txt", "w", encoding="utf-8") as out:
        for module, source, line, kind, comment in sorted(missed):
            out.write(f"{module}\t{source}:{line}\t{kind}\t{comment}\n")
    print("\n".join(report))

    return 1 if below or unhit or not covers else 0


if __name__ == "__main__":
    sys.exit(main())
