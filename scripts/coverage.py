#!/usr/bin/env python3
"""Merge the top-level tests' coverage files, check line and branch coverage of the RTL and
check that every named cover point of the checkers was hit."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

# cover points that the top-level rows are not required to hit, each with its reason
EXCLUDED = {
    "gm_tpf_sva.c_trigger_dropped":
        "no top-level row drops a trigger. A drop needs a fifth trigger while four queued triggers "
        "wait for the index port, which the densest stimulus found (tpf_trigger_queue_count) never "
        "reached. unit-tpf hits the point, and its bench writes no coverage file to merge.",
}

parser = argparse.ArgumentParser()
parser.add_argument("log_dir")
parser.add_argument("minimum", type=float)
parser.add_argument("--list", help="test list whose simulator rows must each leave a coverage file")
parser.add_argument("--results", help="runner results, to name tests that failed their checks")
parser.add_argument("--plan", help="test plan whose cover point tables name the points that must be hit")
args = parser.parse_args()

failures = []

# every simulator row must have run far enough to write its coverage
files = sorted(glob.glob(f"{args.log_dir}/*.coverage.dat"))
if args.list:
    for text in open(args.list):
        fields = text.split()
        if not fields or fields[0].startswith("#") or len(fields) < 2 or fields[1] == "model":
            continue
        if not os.path.exists(f"{args.log_dir}/{fields[0]}.coverage.dat"):
            failures.append(f"{fields[0]} wrote no coverage file (see {args.log_dir}/{fields[0]}.log)")
if not files:
    sys.exit("FAIL coverage no coverage files were written")

if args.results and os.path.exists(args.results):
    failed = [line.split()[1] for line in open(args.results) if line.startswith("FAIL")]
    counted = [name for name in failed if os.path.exists(f"{args.log_dir}/{name}.coverage.dat")]
    if counted:
        print(f"note: {len(counted)} tests failed their checks and their coverage is still counted: "
              + " ".join(counted))

# line and branch coverage through the info format
info = f"{args.log_dir}/merged.info"
subprocess.run(["verilator_coverage", "--write-info", info] + files, check=True, capture_output=True)

lines, lines_hit = collections.Counter(), collections.Counter()
branches, branches_hit = collections.Counter(), collections.Counter()
source = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        source = text[3:]
    elif text.startswith("DA:"):
        count = int(text[3:].split(",")[1])
        lines[source] += 1
        lines_hit[source] += count > 0
    elif text.startswith("BRDA:"):
        taken = text[5:].split(",")[3]
        branches[source] += 1
        branches_hit[source] += taken not in ("-", "0")

# the macro models stand in for PDK memories and are not design RTL
design = [name for name in lines if "/rtl/" in name and "/rtl/macros/" not in name]
for name in sorted(design):
    short = name.split("/rtl/")[1]
    print(f"{short:40s} lines {lines_hit[name]:5d}/{lines[name]:<5d} branches {branches_hit[name]:5d}/{branches[name]}")
total = sum(lines[n] for n in design)
hit = sum(lines_hit[n] for n in design)
btotal = sum(branches[n] for n in design)
bhit = sum(branches_hit[n] for n in design)
line_pct = 100.0 * hit / max(total, 1)
branch_pct = 100.0 * bhit / max(btotal, 1)
if not total or not btotal:
    failures.append("no RTL line or branch points were found")
if line_pct < args.minimum or branch_pct < args.minimum:
    failures.append(f"line or branch coverage below {args.minimum:g}%")


# cover properties and covergroup bins, read from the coverage files themselves
def points(path):
    for text in open(path, encoding="latin-1"):
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        kind = fields.get("t")
        if kind == "user":
            # parameterized copies of a checker carry a suffix; their points are merged
            module = fields.get("page", "").split("/", 1)[-1].split("__")[0]
            yield f"{module}.{fields.get('o', fields.get('h', '?'))}", int(count)
        elif kind == "covergroup":
            yield fields.get("h", "?"), int(count)


# names in the first column of the plan's cover point tables: a point, a bin range written as
# "cg.point.bin[0]`` to ``[3]" or every bin of a coverpoint written as "cg.point.*"
def plan_points(path):
    names = []
    lines = open(path).read().split("\n")
    header = table = False
    for number, text in enumerate(lines):
        if text.startswith(".. list-table::"):
            header = True
            table = False
            continue
        row = re.match(r"   \* - (.*)", text)
        if not row:
            continue
        if header:
            header = False
            table = row.group(1).strip() == "Cover point"
            continue
        if not table:
            continue
        cell = row.group(1)
        for more in lines[number + 1:]:
            if not more.startswith("       "):
                break
            cell += " " + more.strip()
        ranges = re.findall(r"``([\w.]+)\[(\d+)\]`` to ``\[(\d+)\]``", cell)
        for stem, low, high in ranges:
            names += [f"{stem}[{index}]" for index in range(int(low), int(high) + 1)]
        cell = re.sub(r"``[\w.]+\[\d+\]`` to ``\[\d+\]``", "", cell)
        names += re.findall(r"``([\w.\[\]*]+)``", cell)
    return names


cover = collections.Counter()
for path in files:
    for name, count in points(path):
        cover[name] += count
if not cover:
    failures.append("no cover points were found (was the build made with --coverage-user?)")

if args.plan:
    planned = plan_points(args.plan)
    if not planned:
        failures.append(f"no cover points were read from {args.plan}")
    for name in planned:
        if name.endswith(".*"):
            found = any(point.startswith(name[:-1]) for point in cover)
        else:
            found = name in cover
        if not found:
            failures.append(f"cover point {name} of the test plan is in no coverage file")

for name, reason in sorted(EXCLUDED.items()):
    if name not in cover:
        failures.append(f"excluded cover point {name} is in no coverage file")
    else:
        state = "hit" if cover[name] else "not hit"
        print(f"excluded cover point {name} ({state}): {reason}")

required = [name for name in cover if name not in EXCLUDED]
missed = sorted(name for name in required if cover[name] == 0)
if missed:
    failures.append(f"{len(missed)} cover points were never hit")
    for name in missed:
        print(f"missed cover point {name}")

verdict = "FAIL" if failures else "PASS"
print(f"{verdict} coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% cover points "
      f"{len(required) - len(missed)}/{len(required)} with {len(cover) - len(required)} excluded over "
      f"{len(files)} tests (target {args.minimum:g}% and every cover point not excluded)")
for reason in failures:
    print(f"  {reason}")
sys.exit(0 if verdict == "PASS" else 1)
