#!/usr/bin/env python3
"""Check the layout of the block or of each unit from the flow's reports; a missing figure fails."""
import json
import os
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area_um2", "die_um", "unrouted_nets", "ports_without_delay",
           "unconstrained_endpoints", "reset_pins"] + [
    f"{check}_slack_{corner}" for corner in CORNERS
    for check in ("setup", "hold", "recovery", "removal")
] + [f"{name}_{corner}" for corner in CORNERS for name in ("port_clock", "clock_insertion")]
# worst slack of each kind of path, "none" where a top has no such path
KINDS = ("internal", "input", "output", "through")
KIND_FIGURES = [f"{check}_slack_{kind}_{corner}" for corner in CORNERS
                for check in ("setup", "hold") for kind in KINDS]
# the block times every path; a unit's budgets leave a path from an input to an output no time
# of its own, so a unit passes with those failing, and the layout of the block times them
BLOCK = "gm_ifu"
# the port delays count from the clock at a flop of the unit; the arrival that they add must
# be the flops' own insertion delay at each corner, within this share of it or this many ps
PORT_CLOCK_SHARE = 0.1
PORT_CLOCK_PS = 20.0


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def unit_result(unit_dir):
    unit = os.path.basename(os.path.normpath(unit_dir))
    flow = os.path.join(unit_dir, "flow")
    reports = os.path.join(flow, "reports", PLATFORM, unit, "base")
    logs = os.path.join(flow, "logs", PLATFORM, unit, "base")
    results = os.path.join(flow, "results", PLATFORM, unit, "base")
    result = {"unit": unit, "failures": []}
    failures = result["failures"]

    # synthesis
    stat = read_text(os.path.join(unit_dir, "synth", "stat.txt"))
    match = re.search(r"^\s*(\d+)\s+([\d.]+) cells$", stat or "", re.M)
    if match:
        result["synth_cells"] = int(match.group(1))
    else:
        failures.append("no cell count from synthesis")
    result["params"] = (read_text(os.path.join(unit_dir, "params.txt")) or "").strip()
    result["commit"] = (read_text(os.path.join(unit_dir, "commit.txt")) or "").strip()

    # signoff figures of the routed block
    signoff = read_text(os.path.join(reports, "gm_signoff.rpt"))
    if signoff is None:
        failures.append("no signoff report")
        signoff = ""
    for line in signoff.splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in FIGURES + KIND_FIGURES:
            result[words[0]] = words[1]
    for name in FIGURES + KIND_FIGURES:
        if name not in result:
            failures.append(f"no figure {name}")
    for corner in CORNERS:
        for check in ("recovery", "removal"):
            name = f"{check}_slack_{corner}"
            if name in result and float(result[name]) < 0:
                failures.append(f"{name} {result[name]} ps")
        for check in ("setup", "hold"):
            name = f"{check}_slack_{corner}"
            if name not in result or float(result[name]) >= 0:
                continue
            missed = [kind for kind in KINDS
                      if result.get(f"{check}_slack_{kind}_{corner}", "none") != "none"
                      and float(result[f"{check}_slack_{kind}_{corner}"]) < 0]
            if unit != BLOCK and missed == ["through"]:
                result.setdefault("notes", []).append(
                    f"{check}_slack_through_{corner} {result[f'{check}_slack_through_{corner}']} ps, "
                    "timed in the layout of the block")
            else:
                failures.append(f"{name} {result[name]} ps ({', '.join(missed) or 'no kind'} paths)")
    for corner in CORNERS:
        port, flops = result.get(f"port_clock_{corner}"), result.get(f"clock_insertion_{corner}")
        if port is not None and flops is not None:
            if abs(float(port) - float(flops)) > max(PORT_CLOCK_PS, PORT_CLOCK_SHARE * float(flops)):
                failures.append(f"port delays count from {port} ps at {corner}, the flops see {flops} ps")
    if result.get("unrouted_nets", "0") != "0":
        failures.append(f"{result['unrouted_nets']} unrouted nets")
    for name in ("ports_without_delay", "unconstrained_endpoints"):
        if result.get(name, "0") != "0":
            failures.append(f"{result[name]} {name.replace('_', ' ')}")

    # router violations after the last iteration
    route_log = read_text(os.path.join(logs, "5_2_route.log"))
    counts = re.findall(r"Number of violations = (\d+)", route_log or "")
    if route_log is None or "Complete detail routing" not in route_log or not counts:
        failures.append("no finished detailed route")
    else:
        result["drc"] = int(counts[-1])
        if result["drc"]:
            failures.append(f"{result['drc']} router DRC violations")

    if not os.path.isfile(os.path.join(results, "6_final.gds")):
        failures.append("no GDS")

    # equivalence of the routed netlist
    status = (read_text(os.path.join(unit_dir, "eq", "exit")) or "").strip()
    result["equivalence"] = {"0": "pass", "": "not run"}.get(status, f"exit {status}")
    if status != "0":
        failures.append(f"equivalence {result['equivalence']}")

    # a check in parts passes only with a passing verdict for every part that it names
    parts = read_text(os.path.join(unit_dir, "eq", "parts.txt"))
    if parts is not None:
        verdicts = {}
        for line in (read_text(os.path.join(unit_dir, "eq", "summary.txt")) or "").splitlines():
            match = re.match(r"(\S+) exit (\d+)", line)
            if match:
                verdicts[match.group(1)] = match.group(2)
        names = parts.split()
        for name in names:
            if verdicts.get(name) != "0":
                failures.append(f"equivalence of part {name} {'exit ' + verdicts[name] if name in verdicts else 'not run'}")
        result["equivalence_parts"] = len(names)
    return result


def print_table(results):
    columns = ["unit", "params", "synth_cells", "cells", "area_um2", "macros",
               "setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC",
               "recovery_slack_WC", "removal_slack_BC",
               "port_clock_WC", "port_clock_BC", "drc", "unrouted_nets", "equivalence"]
    print(" | ".join(columns))
    for result in results:
        print(" | ".join(str(result.get(column, "-")) or "-" for column in columns))


def main():
    args = sys.argv[1:]
    if not args:
        sys.exit("usage: pnr_report.py UNIT_DIR.. | --table BUILD UNIT..")
    if args and args[0] == "--table":
        build, units = args[1], args[2:]
        results = []
        for unit in units:
            unit_dir = os.path.join(build, unit)
            if os.path.isdir(unit_dir):
                results.append(unit_result(unit_dir))
            else:
                results.append({"unit": unit, "failures": ["not run"]})
        print_table(results)
    else:
        results = [unit_result(path) for path in args]
    failed = False
    for result in results:
        for failure in result["failures"]:
            print(f"FAIL {result['unit']} {failure}")
            failed = True
        for note in result.get("notes", []):
            print(f"NOTE {result['unit']} {note}")
        if not result["failures"]:
            print(f"PASS {result['unit']}")
    sys.exit(1 if failed or not results else 0)


if __name__ == "__main__":
    main()
