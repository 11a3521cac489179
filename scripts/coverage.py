#!/usr/bin/env python3
"""Merge the top-level tests' coverage files and check line and branch coverage of the RTL."""
import collections
import glob
import subprocess
import sys

log_dir, minimum = sys.argv[1], float(sys.argv[2])
files = sorted(glob.glob(f"{log_dir}/*.coverage.dat"))
if not files:
    sys.exit("FAIL coverage no coverage files were written")
info = f"{log_dir}/merged.info"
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
verdict = "PASS" if total and btotal and line_pct >= minimum and branch_pct >= minimum else "FAIL"
print(f"{verdict} coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% over {len(files)} tests (target {minimum:.0f}%)")
sys.exit(0 if verdict == "PASS" else 1)
