#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, or run the table against the tests."""
import concurrent.futures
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
    (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (" & ", " | "), (" | ", " & "), (" ^ ", " & "), ("~", ""), ("!", ""),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|ptr|state|stall|adv|hit|flush|count|full|empty|poison|epoch")
# the unit testbench that exercises each unit
TESTS = {"itlb": "unit-icache", "dip": "unit-btb", "ijp": "test-top"}
UNITS = ["iag", "ftq", "ghm", "ras", "cbp", "btb", "ijp", "dip", "icache", "itlb", "align", "cfg", "lp", "tpf"]


def mask_assignment(code):
    """Hide the arrow of a non-blocking assignment, so that only operators in the expression change."""
    if re.match(r"^\s*[\w\[\]:+*.\s]+<=", code):
        return re.sub(r"<=", "\x00", code, count=1)
    return code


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
                    # reset conditions and lines whose only operator is a non-blocking assignment make no useful fault
                    if "rst_n" in code:
                        continue
                    code = mask_assignment(code)
                    if any(old in code for old, _ in OPERATORS):
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((unit, path, number, kind))
    return rows


def shuf(lines, count):
    out = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def table_rows():
    if not os.path.exists(TABLE):
        return []
    return [l for l in open(TABLE).read().splitlines()[2:] if l.strip()]


def open_pool(existing):
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing}
    pool = [r for r in candidates() if (r[1], str(r[2])) not in taken]
    return ["\t".join(map(str, r)) for r in pool]


def draw(count, kind=None, unit=None):
    existing = table_rows()
    keyed = open_pool(existing)
    # a unit that joins later draws its share from its own lines
    if unit:
        keyed = [k for k in keyed if k.split("\t")[0] == unit]
    # a replacement row keeps the class of the row it replaces
    if kind:
        picked = shuf([k for k in keyed if k.endswith(kind)], count)
    else:
        picked = (shuf([k for k in keyed if k.endswith("control")], count // 2) +
                  shuf([k for k in keyed if k.endswith("data")], count - count // 2))
    add_rows(existing, picked)


def draw_lines(path, numbers):
    """Add a row for each named line of one file that takes a fault, for lines a change added."""
    existing = table_rows()
    wanted = {(path, str(number)) for number in numbers}
    picked = [k for k in open_pool(existing) if tuple(k.split("\t")[1:3]) in wanted]
    for number in numbers:
        if (path, str(number)) not in {tuple(k.split("\t")[1:3]) for k in picked}:
            print(f"{path}:{number} takes no fault from the operator list or has a row already")
    add_rows(existing, picked)


def add_rows(existing, picked):
    last = max([int(r.split("\t")[0][1:]) for r in existing] + [0])
    rows = list(existing)
    for entry in picked:
        unit, path, number, kind = entry.split("\t")
        text = open(os.path.join(ROOT, path)).read().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        masked = mask_assignment(code)
        for old, new in OPERATORS:
            if old in masked:
                mutated = masked.replace(old, new, 1).replace("\x00", "<=")
                break
        test = TESTS.get(unit, "unit-" + unit)
        if not os.path.exists(os.path.join(ROOT, "dv", "unit", test[5:], "unit.mk")):
            test = "test-top"
        last += 1
        rows.append("\t".join([f"m{last:02d}", unit, path, number, kind,
                               code.strip(), mutated.strip(), test]))
    with open(TABLE, "w") as handle:
        handle.write(HEADER + "\n".join(rows) + "\n")


def apply(row, copy):
    """Apply one row to the file in the copy; return the line number used, or None when it is gone."""
    ident, unit, path, number, kind, old, new, test = row.split("\t")
    target = os.path.join(copy, path)
    text = open(target).read().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(text) or text[index].split("//")[0].strip() != old:
        # the line may have moved since the draw; take the nearest line that holds the same text
        places = [i for i, t in enumerate(text) if t.split("//")[0].strip() == old]
        if not places:
            return None
        index = min(places, key=lambda i: abs(i - (int(number) - 1)))
    text[index] = text[index].replace(old, new, 1)
    open(target, "w").writelines(text)
    return index + 1


def run_one(row):
    ident, unit, path, number, kind, old, new, test = row.split("\t")
    copy = os.path.join(ROOT, "build", "mutant", ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    if apply(row, copy) is None:
        return f"FAIL {ident} drawn line {path}:{number} is gone and the row must leave the table"
    env = dict(os.environ, GM_ROOT=copy)
    # several benches report a build that failed as a failed test, so a copy that does not
    # elaborate is caught here before its test runs
    try:
        check = subprocess.run(["slang", "-f", "rtl/gm_ifu.f", "-f", "rtl/macros.f", "--top", "gm_ifu",
                                "--error-limit", "0", "-q"], cwd=copy, env=env,
                               capture_output=True, text=True, timeout=300)
    except (OSError, subprocess.TimeoutExpired) as error:
        return f"FAIL {ident} elaboration check did not run ({error})"
    if check.returncode != 0:
        with open(os.path.join(ROOT, "build", "mutant", ident + ".log"), "w") as handle:
            handle.write(check.stdout + check.stderr)
        shutil.rmtree(copy, ignore_errors=True)
        return f"FAIL {ident} does not elaborate, which is no kill"
    try:
        proc = subprocess.run(["make", "-C", copy, test, f"BUILD={copy}/build"], env=env,
                              capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return f"FAIL {ident} wall-clock time-out is no kill"
    log = proc.stdout + proc.stderr
    with open(os.path.join(ROOT, "build", "mutant", ident + ".log"), "w") as handle:
        handle.write(log)
    shutil.rmtree(copy, ignore_errors=True)
    # the testbenches print a closing count; without it the mutant did not build or run
    if proc.returncode == 0:
        return f"FAIL {ident} survived {test}"
    if not re.search(r"\d+ passed, \d+ failed", log):
        return f"FAIL {ident} did not build or run, which is no kill"
    return f"PASS {ident} killed by {test}"


def copy_rtl(ident, folder):
    """Write the RTL with one row applied to folder/rtl, for a proof against the design."""
    rows = [r for r in open(TABLE).read().splitlines()[2:] if r.split("\t")[0] == ident]
    if not rows:
        sys.exit(f"no row {ident} in the mutant table")
    shutil.rmtree(os.path.join(folder, "rtl"), ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    number = apply(rows[0], folder)
    if number is None:
        sys.exit(f"the drawn line of {ident} is gone")
    print(f"{ident}: {rows[0].split(chr(9))[2]}:{number}")


def run(tests, results_file=None):
    results = os.path.join(ROOT, "build", "results")
    os.makedirs(os.path.join(ROOT, "build", "mutant"), exist_ok=True)
    os.makedirs(results, exist_ok=True)
    rows = [r for r in open(TABLE).read().splitlines()[2:] if r.strip()]
    chosen = [r for r in rows if r.split("\t")[7] in tests]
    for row in rows:
        if row not in chosen:
            print(f"SKIP {row.split(chr(9))[0]} ({row.split(chr(9))[1]}): its test {row.split(chr(9))[7]} does not pass yet")
    # rows at a time; each builds its test in a copy of the tree
    workers = int(os.environ.get("MUTANT_JOBS", "0")) or max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        lines = list(pool.map(run_one, chosen))
    with open(results_file or os.path.join(results, "mutants.txt"), "w") as handle:
        handle.write("".join(line + "\n" for line in lines))


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3] if len(sys.argv) > 3 else None)
    elif len(sys.argv) == 4 and sys.argv[1] == "draw-unit":
        draw(int(sys.argv[3]), None, sys.argv[2])
    elif len(sys.argv) >= 4 and sys.argv[1] == "draw-lines":
        draw_lines(sys.argv[2], [int(number) for number in sys.argv[3:]])
    elif len(sys.argv) >= 4 and sys.argv[1:3] == ["run", "--results"]:
        run(sys.argv[4:], sys.argv[3])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        run(sys.argv[2:])
    elif len(sys.argv) == 4 and sys.argv[1] == "copy":
        copy_rtl(sys.argv[2], sys.argv[3])
    else:
        sys.exit("usage: mutants.py draw N [control|data] | draw-unit UNIT N | draw-lines FILE LINE.. | run [--results FILE] [passing test target ...] | "
                 "copy ID FOLDER")
