#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, or run the table against the tests."""
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
HEADER = ("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n"
          "id\tunit\tfile\tline\tclass\told\tnew\ttest\n")

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (">=", ">"), ("<=", "<"), (" < ", " <= "), (" > ", " >= "),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (" & ", " | "), (" | ", " & "), (" ^ ", " & "), ("~", ""), ("!", ""),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|ptr|state|stall|adv|hit|flush|count|full|empty|poison|epoch")
UNITS = ["iag", "ftq", "ghm", "ras", "cbp", "btb", "ijp", "dip", "icache", "itlb", "align", "cfg"]


def candidates():
    rows = []
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//")[0]
                    if code.strip().startswith(("input", "output", "parameter", "localparam", "wire", "reg", "`")):
                        continue
                    if any(old in code for old, _ in OPERATORS):
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((unit, path, number, kind))
    return rows


def shuf(lines, count):
    out = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def draw(count):
    existing = []
    if os.path.exists(TABLE):
        existing = [l for l in open(TABLE).read().splitlines()[2:] if l.strip()]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing}
    pool = [r for r in candidates() if (r[1], str(r[2])) not in taken]
    keyed = ["\t".join(map(str, r)) for r in pool]
    picked = (shuf([k for k in keyed if k.endswith("control")], count // 2) +
              shuf([k for k in keyed if k.endswith("data")], count - count // 2))
    rows = list(existing)
    for entry in picked:
        unit, path, number, kind = entry.split("\t")
        text = open(os.path.join(ROOT, path)).read().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        for old, new in OPERATORS:
            if old in code:
                mutated = code.replace(old, new, 1)
                break
        test = "unit-" + unit if os.path.exists(os.path.join(ROOT, "dv", "unit", unit, "unit.mk")) else "test-top"
        rows.append("\t".join([f"m{len(rows) + 1:02d}", unit, path, number, kind,
                               code.strip(), mutated.strip(), test]))
    with open(TABLE, "w") as handle:
        handle.write(HEADER + "\n".join(rows) + "\n")


def run(units):
    results = os.path.join(ROOT, "build", "results")
    os.makedirs(results, exist_ok=True)
    lines = []
    for row in open(TABLE).read().splitlines()[2:]:
        if not row.strip():
            continue
        ident, unit, path, number, kind, old, new, test = row.split("\t")
        if units and unit not in units:
            continue
        copy = os.path.join(ROOT, "build", "mutant", ident)
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        target = os.path.join(copy, path)
        text = open(target).read().splitlines(keepends=True)
        line = text[int(number) - 1]
        if old not in line:
            lines.append(f"FAIL {ident} line no longer holds the drawn text")
            continue
        text[int(number) - 1] = line.replace(old, new, 1)
        open(target, "w").writelines(text)
        proc = subprocess.run(["make", "-C", copy, test, f"BUILD={copy}/build"],
                              capture_output=True, text=True)
        log = proc.stdout + proc.stderr
        if proc.returncode != 0 and re.search(r"error:|Error-|syntax error", log) and "passed" not in log:
            lines.append(f"FAIL {ident} build error is no kill")
        elif proc.returncode != 0:
            lines.append(f"PASS {ident} killed by {test}")
        else:
            lines.append(f"FAIL {ident} survived {test}")
        shutil.rmtree(copy, ignore_errors=True)
    with open(os.path.join(results, "mutants.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]))
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        run(sys.argv[2:])
    else:
        sys.exit("usage: mutants.py draw N | run [unit ...]")
