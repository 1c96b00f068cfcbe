#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

RTL_LIST = "rtl/ppl_fft_top.f"
COVER_FILE = "dv/coverage/ppl_cov.sv"


def fail(problems, text):
    problems.append(text)
    print(f"coverage: {text}")


def read_exclusions(path, problems):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "file":
                continue
            if len(fields) != 4 or not fields[3].strip():
                fail(problems, f"{path}:{number}: an exclusion needs file, from, to and a reason")
                continue
            rows.append({"file": fields[0], "start": re.compile(fields[1]),
                         "end": re.compile(fields[2]) if fields[2] else None,
                         "where": f"{path}:{number}", "used": 0})
    return rows


def excluded_lines(source, rows):
    lines = set()
    try:
        with open(source) as handle:
            text = handle.read().split("\n")
    except OSError:
        return lines
    for row in rows:
        if not fnmatch.fnmatch(source, row["file"]):
            continue
        index = 0
        while index < len(text):
            if row["start"].search(text[index]):
                last = index
                if row["end"]:
                    last += 1
                    while last < len(text) and not row["end"].search(text[last]):
                        last += 1
                lines.update(range(index + 1, last + 2))
                row["used"] += 1
                index = last
            index += 1
    return lines


# lcov records as verilator_coverage writes them
def read_info(path, problems):
    files = defaultdict(lambda: {"lines": defaultdict(int), "branches": defaultdict(int)})
    current = None
    ordinal = defaultdict(int)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith(("TN:", "LF:", "LH:", "BRF:", "BRH:", "FNF:", "FNH:")):
                continue
            if line.startswith("SF:"):
                current = os.path.relpath(line[3:])
                ordinal.clear()
            elif line == "end_of_record":
                current = None
            elif current and (match := re.fullmatch(r"DA:(\d+),(\d+)(,\S+)?", line)):
                files[current]["lines"][int(match[1])] += int(match[2])
            elif current and (match := re.fullmatch(r"BRDA:(\d+),(\d+),([^,]+),(\d+|-)", line)):
                key = (int(match[1]), match[2], match[3])
                ordinal[key] += 1
                count = 0 if match[4] == "-" else int(match[4])
                files[current]["branches"][key + (ordinal[key],)] += count
            elif current and line.startswith(("FN:", "FNDA:")):
                continue
            else:
                fail(problems, f"{path}:{number}: unparsed line '{line}'")
    return files


def read_points(path, problems):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                fail(problems, f"{path}:{number}: unparsed line")
                continue
            items = [item.split("\x02", 1) for item in match[1].split("\x01") if item]
            points.append((items, int(match[2])))
    return points


# The same RTL line is a separate point in every build, instance and parameter set, and
# verilator_coverage --write-info would list each of them as a branch of that line. The
# hierarchy is dropped and the parameter suffix of the page removed, so that a point counts
# once, hit when any run hit it.
def collapse(points, path):
    merged = defaultdict(int)
    for items, count in points:
        fields = dict(items)
        if fields.get("t") == "covergroup":
            continue
        key = tuple((name, re.sub(r"__.*$", "", value) if name == "page" else value)
                    for name, value in items if name != "h")
        merged[key] += count
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in merged.items():
            text = "".join(f"\x01{name}\x02{value}" for name, value in key)
            handle.write(f"C '{text}' {count}\n")


# covergroup bins, named by their hierarchy
def read_bins(points):
    bins = defaultdict(int)
    for items, count in points:
        fields = dict(items)
        if fields.get("t") == "covergroup" and fields.get("f", "").endswith(COVER_FILE):
            bins[fields["h"]] += count
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--start", type=float, required=True, help="data older than this is stale")
    parser.add_argument("--limit", type=float, required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()
    problems = []

    for path in args.data:
        if not os.path.isfile(path):
            fail(problems, f"missing data file {path}")
        elif os.path.getmtime(path) + 1 < args.start:
            fail(problems, f"data file {path} is older than this run")
    present = [path for path in args.data if os.path.isfile(path)]
    if not present:
        return 1
    for path in present:
        read_points(path, problems)

    # merge
    merged = os.path.join(args.work, "merged.dat")
    collapsed = os.path.join(args.work, "collapsed.dat")
    info = os.path.join(args.work, "merged.info")
    if subprocess.run(["verilator_coverage", "--write", merged, *present]).returncode != 0:
        fail(problems, "verilator_coverage --write failed")
        return 1
    points = read_points(merged, problems)
    collapse(points, collapsed)
    if subprocess.run(["verilator_coverage", "--write-info", info, collapsed]).returncode != 0:
        fail(problems, "verilator_coverage --write-info failed")
        return 1

    rows = read_exclusions(args.exclude, problems)
    files = read_info(info, problems)
    bins = read_bins(points)

    with open(RTL_LIST) as handle:
        rtl = [line.strip() for line in handle if line.strip()]
    modules = []
    for source in rtl:
        with open(source) as handle:
            if re.search(r"^module\s", handle.read(), re.MULTILINE):
                modules.append(source)
    for source in modules:
        if source not in files:
            fail(problems, f"no coverage data for {source}")

    # per module figures
    total = {"lines": [0, 0], "branches": [0, 0]}
    missed = []
    table = []
    for source in sorted(name for name in files if name in rtl):
        skip = excluded_lines(source, rows)
        with open(source) as handle:
            text = handle.read().split("\n")
        lines = {line: count for line, count in files[source]["lines"].items() if line not in skip}
        branches = {key: count for key, count in files[source]["branches"].items()
                    if key[0] not in skip}
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        total["lines"][0] += line_hit
        total["lines"][1] += len(lines)
        total["branches"][0] += branch_hit
        total["branches"][1] += len(branches)
        name = os.path.basename(source)[:-3]
        table.append((name, line_hit, len(lines), branch_hit, len(branches)))
        for line in sorted(line for line, count in lines.items() if not count):
            missed.append(f"{source}:{line}: line: {text[line - 1].strip()}")
        for key in sorted(key for key, count in branches.items() if not count):
            missed.append(f"{source}:{key[0]}: branch {key[2]}: {text[key[0] - 1].strip()}")

    for row in rows:
        if not row["used"]:
            fail(problems, f"{row['where']}: the exclusion matches no line")

    print(f"{'module':28} {'lines':>15} {'branches':>15}")
    for name, line_hit, line_total, branch_hit, branch_total in table:
        print(f"{name:28} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f} % "
              f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f} %")
    line_rate = percent(*total["lines"])
    branch_rate = percent(*total["branches"])
    print(f"{'total':28} {total['lines'][0]:5}/{total['lines'][1]:<5} {line_rate:5.1f} % "
          f"{total['branches'][0]:5}/{total['branches'][1]:<5} {branch_rate:5.1f} %")

    with open(os.path.join(args.work, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")
    print(f"coverage: {len(missed)} lines and branches not hit, listed in {args.work}/missed.txt")

    # every module and the total
    for name, line_hit, line_total, branch_hit, branch_total in \
            table + [("total", *total["lines"], *total["branches"])]:
        for kind, rate in (("lines", percent(line_hit, line_total)),
                           ("branches", percent(branch_hit, branch_total))):
            if rate < args.limit:
                fail(problems, f"{name}: {kind} {rate:.1f} % below {args.limit:.0f} %")

    # cover points
    if not bins:
        fail(problems, f"no covergroup data from {COVER_FILE}")
    unhit = sorted(name for name, count in bins.items() if not count)
    for name in unhit:
        print(f"coverage: cover point {name} not hit")
    print(f"cover points: {len(bins) - len(unhit)} of {len(bins)} bins hit")
    if unhit:
        fail(problems, f"{len(unhit)} cover point bins not hit")

    print(f"coverage: {'FAIL' if problems else 'PASS'}, lines {line_rate:.1f} %, "
          f"branches {branch_rate:.1f} %, {len(bins) - len(unhit)} of {len(bins)} bins")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
