#!/usr/bin/env python3
"""Splits the loop predictor's gain in the design against the ahead model by cause.

Both dumps hold one line per conditional branch of the committed path, keyed by its trace step:
the model's from gm_cbp_accuracy --step-dump, the design's from the testbench's --loop-dump. The
gain of a branch is 1 when the loop predictor turned a wrong direction of the conditional
predictor into a right one, -1 for the reverse and 0 otherwise. Every branch whose gain differs
between the two is charged to the cause that the design's lookup shows.
"""
import re
import sys
from collections import defaultdict

CAUSES = [
    ("unseen", "block never stood in the loop check"),
    ("not_looked_up", "branch not in its block's lookup (other or no decode information)"),
    ("no_entry", "no entry at the lookup"),
    ("unsynced_new", "entry not synced since its allocation"),
    ("unsynced_misfetch", "entry out of sync since a misfetched block of its branch trained"),
    ("unsynced_other", "entry out of sync since another block of its branch trained"),
    ("unconfident", "entry not yet confident"),
    ("no_override", "entry confident and synced, no override"),
    ("direction", "both overrode, the design in the other direction"),
    ("cbp", "both overrode alike, the conditional predictors differ"),
    ("design_only", "the design overrode, the model did not"),
    ("other", "neither overrode, delivered direction differs from the lookup"),
]


def read_model(path):
    rows = {}
    with open(path) as lines:
        for line in lines:
            f = line.split()
            if len(f) < 10:
                continue
            step, cbp, final, taken, hit, over = (int(x) for x in f[:6])
            rows[step] = (cbp, final, taken, over)
    return rows


def read_design(path):
    rows = {}
    with open(path) as lines:
        for line in lines:
            f = line.split()
            if len(f) < 12:
                continue
            step, cbp, final, taken, looked, hit, over, synced, confidence = (int(x) for x in f[:9])
            rows[step] = (cbp, final, taken, looked, hit, over, synced, confidence, int(f[11]))
    return rows


def gain(cbp, final, taken):
    return int(cbp != taken) - int(final != taken)


def cause(model, design):
    _, _, _, model_over = model
    cbp, final, _, looked, hit, over, synced, confidence, desync = design
    if over and model_over:
        return "direction" if final != model[1] else "cbp"
    if over:
        return "design_only"
    if not model_over:
        return "other"
    if looked < 0:
        return "unseen"
    if looked == 0:
        return "not_looked_up"
    if not hit:
        return "no_entry"
    if not synced:
        return ("unsynced_new", "unsynced_misfetch", "unsynced_other")[desync]
    if confidence < 3:
        return "unconfident"
    return "no_override"


def main():
    if len(sys.argv) < 3:
        print("usage: lp_gain_shares.py DIR PROGRAM...")
        return 1
    folder = sys.argv[1]
    total = defaultdict(int)
    total_model = total_design = 0.0
    failed = 0
    print("%-12s %8s %8s %8s  %s" % ("program", "model", "design", "lost", "lost by cause (MPKI)"))
    for program in sys.argv[2:]:
        try:
            model = read_model("%s/%s.model.txt" % (folder, program))
            design = read_design("%s/%s.design.txt" % (folder, program))
            with open("%s/%s.ahead.out" % (folder, program)) as out:
                instructions = int(re.search(r"(\d+) instructions", out.read()).group(1))
        except (OSError, AttributeError, ValueError) as error:
            print("%-12s no figure (%s)" % (program, error))
            failed += 1
            continue
        missing = [step for step in model if step not in design]
        if missing:
            print("%-12s no figure: %d of %d branches of the model missing in the design's dump" %
                  (program, len(missing), len(model)))
            failed += 1
            continue
        scale = 1000.0 / instructions
        by_cause = defaultdict(int)
        model_gain = design_gain = 0
        for step, seen in model.items():
            theirs = design[step]
            mine = gain(seen[0], seen[1], seen[2])
            ours = gain(theirs[0], theirs[1], theirs[2]) if theirs[0] >= 0 else 0
            model_gain += mine
            design_gain += ours
            if mine != ours:
                by_cause[cause(seen, theirs)] += mine - ours
        total_model += model_gain * scale
        total_design += design_gain * scale
        parts = ", ".join("%s %.3f" % (key, by_cause[key] * scale) for key, _ in CAUSES if by_cause[key])
        for key, value in by_cause.items():
            total[key] += value * scale
        print("%-12s %8.3f %8.3f %8.3f  %s" % (program, model_gain * scale, design_gain * scale,
                                               (model_gain - design_gain) * scale, parts or "-"))
    print("%-12s %8.3f %8.3f %8.3f" % ("sum", total_model, total_design, total_model - total_design))
    for key, text in CAUSES:
        if total[key]:
            print("  %-14s %7.3f  %s" % (key, total[key], text))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
