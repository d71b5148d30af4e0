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
    """Yield (fields, count) for every point of a coverage data file. Any
    line other than the format header and a point stops the report."""
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage-"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                sys.exit(f"{path}:{number}: not a coverage point")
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
    line (rtl/file.v:123), a line range (rtl/file.v:10-20), the lines of a
    file that contain a piece of code (rtl/file.v:"wr_res_avail &"), a cover
    point name, or the file of a module that has no point at all (kind
    module). Every row must give its reason."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(csv.reader(table, delimiter="\t", quoting=csv.QUOTE_NONE), 1):
            if not row or row[0].startswith("#") or row[0] == "build":
                continue
            if len(row) != 5 or not row[4].strip():
                sys.exit(f"{path}:{number}: five tab-separated fields with a reason are needed")
            if row[0] in (build, "both"):
                rows.append(row)
    return rows


def code_lines(rows, errors):
    """Line numbers of every exclusion that names a piece of code"""
    found = {}
    for index, row in enumerate(rows):
        where, _, code = row[3].partition(":")
        if not (len(code) > 2 and code[0] == code[-1] == '"'):
            continue
        found[index] = set()
        if os.path.isfile(where):
            with open(where, encoding="utf-8") as source:
                found[index] = {number for number, text in enumerate(source, 1) if code[1:-1] in text}
        if not found[index]:
            errors.append(f"exclusion {row[1]} {row[2]} {row[3]} matches no source line")
    return found


def excluded(rows, code, kind, module, source, line, name=None):
    """Index of the first row that excludes the point, or None."""
    for index, (_, row_kind, row_module, place, _) in enumerate(rows):
        if row_kind != kind or row_module != module:
            continue
        if name is not None:
            if place == name:
                return index
            continue
        if index in code:
            if place.partition(":")[0] == source and int(line) in code[index]:
                return index
            continue
        where, _, span = place.rpartition(":")
        if where != source:
            continue
        first, _, last = span.partition("-")
        if int(first) <= int(line) <= int(last or first):
            return index
    return None


def expected_modules(path):
    """(module, file) of every RTL file, each holding one module named as
    the file"""
    names = []
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.strip()
            if text.endswith(".v"):
                names.append((os.path.basename(text)[:-2], text))
    return names


def expected_covers(paths):
    """(module, label) of every cover property in the cover modules."""
    names = []
    for path in paths:
        module = None
        with open(path, encoding="utf-8") as source:
            for text in source:
                match = re.match(r"\s*module\s+(\w+)", text)
                if match:
                    module = match.group(1)
                match = re.match(r"\s*(\w+)\s*:\s*cover\s+property\b", text)
                if match and module:
                    names.append((module, match.group(1)))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else None


def show(value):
    return "-" if value is None else f"{value:.1f}"


def data_files(tests, args, errors, notes):
    """Data files of the tests that passed. A failed test must be a known
    issue, and its counts are left out."""
    paths = []
    for test in tests:
        status = "MISSING"
        result = os.path.join(args.results, test + ".result")
        if os.path.isfile(result):
            with open(result, encoding="utf-8") as text:
                status = text.readline().strip() or "EMPTY"
        if status != "PASS":
            if test in args.known:
                notes.append(f"{test} is a known issue ({status}), its counts are left out")
            else:
                errors.append(f"{test} did not pass ({status}), its counts are left out")
            continue
        path = os.path.join(args.data, test + ".dat")
        if os.path.isfile(path):
            paths.append(path)
        else:
            errors.append(f"{path}: no coverage data")
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--data", required=True, help="folder of the coverage data files")
    parser.add_argument("--results", required=True, help="folder of the test result files")
    parser.add_argument("--top", nargs="+", required=True, help="top-level tests of this build")
    parser.add_argument("--units", nargs="*", default=[], help="unit tests of this build")
    parser.add_argument("--known", nargs="*", default=[], help="tests listed as known issues")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", required=True, help="RTL file list of the build")
    parser.add_argument("--covers", nargs="*", default=[], help="cover modules of the build")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    errors = []
    notes = []
    rows = load_exclusions(args.exclusions, args.build)
    code = code_lines(rows, errors)
    tops = data_files(args.top, args, errors, notes)
    units = data_files(args.units, args, errors, notes)

    # The top-level testbench instruments every module of the build, so its
    # points are the ones counted. Unit tests add hits to those points only.
    points = {}
    covers = collections.OrderedDict()
    for path in tops:
        found = False
        for fields, count in read_points(path):
            kind = fields.get("t", "")
            if kind == "user":
                # Covers of the formal property modules are not test plan points
                if not fields.get("f", "").startswith("dv/cover/"):
                    continue
                name = fields.get("h", "").split(".")[-1]
                unit = module_of(fields)
                key = (unit, name)
                covers[key] = covers.get(key, 0) + count
                continue
            if kind not in KINDS or not fields.get("f", "").startswith("rtl/"):
                continue
            found = True
            key = point_key(fields)
            points[key] = points.get(key, 0) + count
        if not found:
            errors.append(f"{path}: no RTL coverage points")
    if not points:
        sys.exit("no RTL coverage points in the top-level data")
    for path in units:
        found = False
        for fields, count in read_points(path):
            if fields.get("t", "") not in KINDS or not fields.get("f", "").startswith("rtl/"):
                continue
            found = True
            key = point_key(fields)
            if key in points:
                points[key] += count
        if not found:
            errors.append(f"{path}: no RTL coverage points")

    # Every module of the build and every cover point must be in the data. A
    # module of instances and continuous assignments alone has no line or
    # branch point, and must be excluded by name.
    used = set()
    empty = []
    present = {key[5] for key in points if key[3] != "toggle"}
    for module, path in expected_modules(args.filelist):
        if module in present:
            continue
        row = excluded(rows, code, "module", module, "", 0, path)
        if row is None:
            errors.append(f"module {module} has no line or branch point")
        else:
            used.add(row)
            empty.append(module)
    for module, name in expected_covers(args.covers):
        if (module, name) not in covers:
            errors.append(f"cover point {module}.{name} has no coverage data")

    # Tally per module
    tally = collections.defaultdict(lambda: {kind: [0, 0, 0] for kind in KINDS})
    missed = []
    for (source, line, _, kind, comment, module), count in sorted(points.items()):
        entry = tally[module][kind]
        row = excluded(rows, code, kind, module, source, line) if count == 0 and kind != "toggle" else None
        if row is not None:
            used.add(row)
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

    report += ["", "Modules without line or branch points (excluded):"]
    report += [f"  {module}" for module in empty] or ["  none"]
    report += ["", f"Modules below {TARGET:.0f}% of lines or branches:"]
    report += [f"  {module} ({', '.join(short)})" for module, short in below] or ["  none"]

    # Cover points
    unhit = []
    report += ["", "Cover points (hits):"]
    for (unit, name), count in covers.items():
        row = excluded(rows, code, "cover", unit, "", 0, name) if count == 0 else None
        waived = row is not None
        if waived:
            used.add(row)
        note = "  excluded" if waived else ""
        report.append(f"  {unit}.{name:<32} {count:>10}{note}")
        if count == 0 and not waived:
            unhit.append(f"{unit}.{name}")
    report += ["", "Cover points not hit:"]
    report += [f"  {name}" for name in unhit] or ["  none"]
    if not covers:
        report.append("  no cover point data")

    # An exclusion that excludes nothing is stale
    for index, row in enumerate(rows):
        if index not in used:
            errors.append(f"exclusion {row[1]} {row[2]} {row[3]} matches no uncovered point")
    report += ["", "Tests left out:"]
    report += [f"  {text}" for text in notes] or ["  none"]
    report += ["", "Errors:"]
    report += [f"  {text}" for text in errors] or ["  none"]

    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    with open(os.path.splitext(args.out)[0] + "_missed.txt", "w", encoding="utf-8") as out:
        for module, source, line, kind, comment in sorted(missed):
            out.write(f"{module}\t{source}:{line}\t{kind}\t{comment}\n")
    print("\n".join(report))

    return 1 if below or unhit or errors or not covers else 0


if __name__ == "__main__":
    sys.exit(main())
