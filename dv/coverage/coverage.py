#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge, filter and check the top-level coverage
# =============================================================================

import argparse
import fnmatch
import os
import re
import subprocess
import sys

COVERAGE_TOOL = "verilator_coverage"
HEADER        = "# SystemC::Coverage-3\n"
RECORD        = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY       = re.compile(r"^\s+(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")
failures = []


def fail(message):
    failures.append(message)


def run_tool(*args):
    result = subprocess.run([COVERAGE_TOOL, *args], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"FAIL  {COVERAGE_TOOL} {' '.join(args)}\n{result.stdout}{result.stderr}")
    return result.stdout


# =============================================================================
# Case list, coverage files and records
# =============================================================================

def case_names(path):
    names = []
    for line in open(path):
        line = line.split("#", 1)[0].split()
        if line:
            names.append(line[0])
    return names


def case_results(path):
    results = {}
    if os.path.exists(path):
        for line in open(path):
            fields = line.split()
            if len(fields) >= 2:
                results[fields[1]] = fields[0]
    return results


def read_records(path):
    records = []
    for line in open(path, encoding="latin-1"):
        match = RECORD.match(line.rstrip("\n"))
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            records.append((line, fields, int(match.group(2))))
    return records


def write_records(path, records):
    with open(path, "w", encoding="latin-1") as out:
        out.write(HEADER)
        out.writelines(record[0] for record in records)


# =============================================================================
# Exclusions: type, file pattern, pattern of the point's first source line,
# reason
# =============================================================================

def read_exclusions(path):
    rules = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if len(fields) < 4:
            fail(f"{path} line {number}: an exclusion needs a type, a file, a pattern and a reason")
            continue
        rules.append({"type": fields[0], "file": fields[1], "pattern": re.compile(fields[2]),
                      "reason": fields[3].strip(), "points": 0})
    return rules


def excluded(fields, rules, sources):
    for rule in rules:
        if fields["t"] != rule["type"] or not fnmatch.fnmatch(fields["f"], rule["file"]):
            continue
        if fields["f"] not in sources:
            sources[fields["f"]] = open(fields["f"]).read().splitlines()
        text = sources[fields["f"]][int(fields["l"]) - 1]
        if rule["pattern"].search(text):
            rule["points"] += 1
            return True
    return False


# =============================================================================
# Line and branch figures from the coverage tool
# =============================================================================

def figures(data, scratch):
    found = {}
    for line in run_tool("--annotate", scratch, "--annotate-min", "1", data).splitlines():
        match = SUMMARY.match(line)
        if match:
            found[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if len(found) != 2:
        sys.exit(f"FAIL  no line and branch summary from {COVERAGE_TOOL} for {data}")
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(pair):
    return f"{pair[0]:5d}/{pair[1]:<5d}{percent(*pair):6.1f} %" if pair[1] else f"{'-':>19}"


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases",      required=True)
    parser.add_argument("--case-dir",   required=True)
    parser.add_argument("--results",    required=True)
    parser.add_argument("--rtl-list",   required=True)
    parser.add_argument("--testplan",   required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out",        required=True)
    parser.add_argument("--points",     action="append", default=[],
                        help="coverage file of another build, cover points only")
    parser.add_argument("--line-min",   type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Coverage file of every case
    results = case_results(args.results)
    inputs = []
    notes = []
    for name in case_names(args.cases):
        data = os.path.join(args.case_dir, name, "coverage.dat")
        if os.path.exists(data):
            inputs.append(data)
        elif results.get(name) == "XFAIL":
            notes.append(f"case {name} is an expected failure and is left out of the coverage")
        else:
            fail(f"case {name} ({results.get(name, 'not run')}) wrote no coverage file")
    if not inputs:
        for message in failures:
            print(f"FAIL  {message}")
        sys.exit("FAIL  no coverage file to merge")

    # Cover points of other builds. Verilator keys a line point by its
    # hierarchy, so the RTL points of another build would count as new lines.
    for number, data in enumerate(args.points):
        if not os.path.exists(data):
            fail(f"coverage file {data} of another build is missing")
            continue
        points = [r for r in read_records(data) if r[1]["t"] == "covergroup"]
        if not points:
            fail(f"coverage file {data} of another build holds no cover point")
            continue
        inputs.append(os.path.join(args.out, f"points{number}.dat"))
        write_records(inputs[-1], points)

    # Merge and split
    merged = os.path.join(args.out, "merged.dat")
    run_tool("--write", merged, *inputs)
    records = read_records(merged)
    rules = read_exclusions(args.exclusions)
    sources = {}
    rtl, dropped = [], []
    for record in records:
        fields = record[1]
        if fields["f"].startswith("rtl/") and fields["t"] in ("line", "branch"):
            (dropped if excluded(fields, rules, sources) else rtl).append(record)
    write_records(os.path.join(args.out, "rtl.dat"), rtl)
    write_records(os.path.join(args.out, "excluded.dat"), dropped)
    for rule in rules:
        if rule["points"] == 0:
            fail(f"exclusion '{rule['type']} {rule['file']} {rule['pattern'].pattern}' matches no point")

    # Per file table
    scratch = os.path.join(args.out, "scratch")
    print(f"\n{'RTL file':28s}{'line':>19s}   {'branch':>19s}   excluded")
    for path in sorted(f.strip() for f in open(args.rtl_list) if f.strip().startswith("rtl/")):
        points = [r for r in rtl if r[1]["f"] == path]
        removed = sum(1 for r in dropped if r[1]["f"] == path)
        if not points:
            print(f"{os.path.basename(path):28s}{'no points':>19s}")
            continue
        data = os.path.join(args.out, "file.dat")
        write_records(data, points)
        found = figures(data, scratch)
        print(f"{os.path.basename(path):28s}{cell(found['line'])}   {cell(found['branch'])}   {removed:8d}")
    total = figures(os.path.join(args.out, "rtl.dat"), os.path.join(args.out, "annotate"))
    print(f"{'total':28s}{cell(total['line'])}   {cell(total['branch'])}   {len(dropped):8d}")
    for rule in rules:
        print(f"excluded {rule['points']:4d} {rule['type']} points: {rule['reason']}")
    for kind, minimum in (("line", args.line_min), ("branch", args.branch_min)):
        if total[kind][1] == 0:
            fail(f"no RTL {kind} point in the coverage data")
        elif percent(*total[kind]) < minimum:
            fail(f"RTL {kind} coverage {percent(*total[kind]):.1f} % is below {minimum:g} %")

    # Cover points of the test plan
    text = open(args.testplan).read()
    section = text.split("Cover points", 1)[1].split("\n6. ", 1)[0]
    planned = re.findall(r"^((?:cp|x)_\w+)\s", section, re.M)
    if not planned:
        fail("no cover point found in the test plan")
    bins = {}
    for _, fields, count in records:
        if fields["t"] == "covergroup":
            _, point, name = fields["h"].split(".", 2)
            bins.setdefault(point, []).append((name, count))
    print(f"\n{'cover point':20s}{'bins hit':>10s}   bins never hit")
    for point in planned:
        if point not in bins:
            fail(f"cover point {point} of the test plan is not in the coverage data")
            continue
        missed = [name for name, count in bins[point] if count == 0]
        hit = len(bins[point]) - len(missed)
        print(f"{point:20s}{hit:>4d} of {len(bins[point]):<3d}   {' '.join(missed)}")
        if missed:
            fail(f"cover point {point}: bins never hit: {' '.join(missed)}")

    print(f"\nannotated RTL in {os.path.join(args.out, 'annotate')}\n")
    for message in notes:
        print(f"NOTE  {message}")
    for message in failures:
        print(f"FAIL  {message}")
    if failures:
        print(f"coverage: {len(failures)} failures")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
