#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))


def read_checks(path):
    checks = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            unit, prop, mode, depth = line[:4]
            engine = " ".join(line[4:]) or "smtbmc yices"
            checks.append((unit, prop, mode, int(depth), engine))
    return checks


def read_filelist(unit, root):
    files = []
    with open(os.path.join(HERE, "gm_%s_fv.f" % unit)) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                files.append(line.replace("${GM_ROOT}", root))
    return files


def write_job(unit, prop, mode, depth, engine, root, out, timeout):
    top = "gm_%s_fv" % unit
    files = read_filelist(unit, root)
    defines = "-D FORMAL -D GM_FV_%s" % prop.upper()
    text = "\n".join([
        "[options]",
        "mode %s" % mode,
        "depth %d" % depth,
        "timeout %d" % timeout,
        "",
        "[engines]",
        "\n".join(part.strip() for part in engine.split("|")),
        "",
        "[script]",
        "read_slang %s -I %s/rtl/include --top %s %s" % (defines, root, top, " ".join(files)),
        "prep -top %s" % top,
        "setundef -undriven -anyseq",
        # keep the checked property and the helper invariants only
        "chformal -remove %s/a_* %s/a_%s %%d" % (top, top, prop),
        "",
    ])
    os.makedirs(out, exist_ok=True)
    job = os.path.join(out, "%s_%s.sby" % (unit, prop))
    with open(job, "w") as handle:
        handle.write(text)
    return job


def reason(log):
    for pattern in (r"Assert failed in \S+: (.*)", r"(Unreached cover statement.*)",
                    r"(ERROR: .*)", r"(Timeout.*)", r"(failed assertion .*)"):
        found = re.search(pattern, log)
        if found:
            return found.group(1).strip()
    return "no result"


def run(job, unit, prop, mode, depth):
    start = time.time()
    proc = subprocess.run(["sby", "-f", job], capture_output=True, text=True)
    seconds = time.time() - start
    log = proc.stdout + proc.stderr
    status = re.findall(r"DONE \((\w+), rc=", log)
    status = status[-1] if status else "ERROR"
    name = "%s.%s" % (unit, prop)
    if status == "PASS" and mode == "prove":
        return "PASS %s (unbounded, %.0f s)" % (name, seconds)
    if status == "PASS":
        return "PASS %s (bounded, depth %d, %.0f s)" % (name, depth, seconds)
    if status == "FAIL":
        return "FAIL %s counterexample: %s (%.0f s)" % (name, reason(log), seconds)
    return "FAIL %s %s: %s (%.0f s)" % (name, status.lower(), reason(log), seconds)


def simulate(unit, root, out, sim, seeds, cycles):
    # one line per concurrent twin, from two seeds of the wrapper's own testbench
    source = os.path.join(HERE, "gm_%s_fv.sv" % unit)
    labels = re.findall(r"^\s*(a_\w+_sva)\s*:", open(source).read(), re.M)
    files = [f for f in read_filelist(unit, root) if not f.endswith("gm_ram_sp_fv.v")]
    if unit == "icache":
        common = os.path.join(root, "rtl", "common")
        files = [os.path.join(common, name) for name in ("gm_ram_sp.v", "gm_ram_sp_flops.v", "gm_ram_sp_tiled.v")] + \
            ["-f", os.path.join(root, "rtl", "macros.f")] + files
    work = os.path.join(out, "sim_%s" % unit)
    build = sim.split() + ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "+incdir+%s/rtl/include" % root, "+incdir+%s" % HERE] + files + \
        [os.path.join(HERE, "tb_gm_%s_fv.sv" % unit), "--top-module", "tb_gm_%s_fv" % unit, "-Mdir", work, "-o", "tb"]
    start = time.time()
    proc = subprocess.run(build, capture_output=True, text=True)
    if proc.returncode != 0:
        return ["FAIL %s.%s simulation build failed" % (unit, label) for label in labels]
    failed = {}
    finished = 0
    for seed in seeds:
        run = subprocess.run([os.path.join(work, "tb"), "+seed=%d" % seed, "+cycles=%d" % cycles,
                              "+verilator+error+limit+1000000"], capture_output=True, text=True)
        log = run.stdout + run.stderr
        finished += " done" in log
        for label in re.findall(r"Assertion failed in \S*\.(a_\w+_sva)", log):
            failed.setdefault(label, seed)
    seconds = time.time() - start
    lines = []
    for label in labels:
        name = "%s.%s" % (unit, label)
        if finished != len(seeds):
            lines.append("FAIL %s simulation did not finish" % name)
        elif label in failed:
            lines.append("FAIL %s simulation assertion failed with seed %d" % (name, failed[label]))
        else:
            lines.append("PASS %s (simulation, %d cycles, %d seeds, %.0f s)" % (name, cycles, len(seeds), seconds))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=os.environ.get("GM_ROOT", os.path.dirname(os.path.dirname(HERE))))
    parser.add_argument("--out", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=180)
    parser.add_argument("--only", default="")
    parser.add_argument("--sim", default="", help="simulator build command; the twins are skipped without it")
    parser.add_argument("--cycles", type=int, default=4000)
    args = parser.parse_args()

    checks = read_checks(os.path.join(HERE, "checks.txt"))
    if args.only:
        checks = [c for c in checks if re.search(args.only, "%s.%s" % (c[0], c[1]))]
    jobs = [(write_job(u, p, m, d, e, args.root, args.out, args.timeout), u, p, m, d) for u, p, m, d, e in checks]

    units = sorted(set(c[0] for c in checks)) if args.sim else []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        sims = [pool.submit(simulate, u, args.root, args.out, args.sim, (1, 2), args.cycles) for u in units]
        lines = list(pool.map(lambda j: run(*j), jobs))
        for future in sims:
            lines += future.result()

    passed = sum(line.startswith("PASS") for line in lines)
    failed = len(lines) - passed
    if not lines:
        failed = 1
    os.makedirs(os.path.dirname(args.results), exist_ok=True)
    with open(args.results, "w") as handle:
        for line in lines:
            handle.write(line + "\n")
        handle.write("formal: %d passed, %d failed\n" % (passed, failed))
    sys.stdout.write(open(args.results).read())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
