#!/usr/bin/env python3
"""Prove one mutant table row equal to the design: a miter of the unit against its mutated copy."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("--depth", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    ident = args.ident
    out = os.path.join(ROOT, "build", "formal_mutant", ident)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)

    # the mutated copy, with its module renamed so that both copies elaborate together
    applied = subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "mutants.py"), "copy", ident, out],
                             capture_output=True, text=True)
    found = re.match(r"\S+: (\S+):(\d+)", applied.stdout)
    if applied.returncode != 0 or not found:
        print("FAIL %s-miter row not applied: %s" % (ident, (applied.stdout + applied.stderr).strip()))
        return 1
    path = found.group(1)
    unit = os.path.basename(path)[:-2]
    mutated = os.path.join(out, path)
    text = open(mutated).read()
    open(mutated, "w").write(re.sub(r"^module %s\b" % unit, "module %s_mutant" % unit, text, count=1, flags=re.M))

    with open(os.path.join(HERE, "%s_miter.f" % unit)) as handle:
        files = [line.strip().replace("${GM_ROOT}", ROOT) for line in handle if line.strip()]
    files.append(mutated)
    job = os.path.join(out, "miter.sby")
    with open(job, "w") as handle:
        handle.write("\n".join([
            "[options]",
            "mode prove",
            "depth %d" % args.depth,
            "timeout %d" % args.timeout,
            "",
            "[engines]",
            "smtbmc bitwuzla",
            "",
            "[script]",
            "read_slang -D FORMAL -I %s/rtl/include --top %s_miter %s" % (ROOT, unit, " ".join(files)),
            "prep -top %s_miter" % unit,
            # hierarchical references are joined by flatten, so free values are added after it
            "flatten",
            "setundef -undriven -anyseq",
            "",
        ]))

    start = time.time()
    proc = subprocess.run(["sby", "-f", job], capture_output=True, text=True, cwd=out)
    seconds = time.time() - start
    log = proc.stdout + proc.stderr
    open(os.path.join(out, "sby.log"), "w").write(log)
    status = re.findall(r"DONE \((\w+), rc=", log)
    status = status[-1] if status else "ERROR"
    where = "%s:%s" % (path, found.group(2))
    if status == "PASS":
        print("PASS %s-miter %s equal to the design from reset (unbounded, k-induction depth %d, %.0f s)"
              % (ident, where, args.depth, seconds))
        return 0
    print("FAIL %s-miter %s %s (see %s, %.0f s)" % (ident, where, status.lower(), os.path.join(out, "sby.log"), seconds))
    return 1


if __name__ == "__main__":
    sys.exit(main())
