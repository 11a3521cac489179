#!/usr/bin/env python3
"""Search for, or check, the spread of the second tag fold of the gm_cbp tagged tables.

Bit j of the 11-bit tag fold is added to the three tag bits of word j of the table. A table
passes when no set of not-taken outcomes from PATTERNS, moved along the history, gives the same
index fold and tag at two distances. The search is seeded, so it always prints the same table.
"""
import argparse
import itertools
import random
import re
import sys

TAG_W = 12
FOLD2_W = 11
INDEX_W = 10
DISTANCES = 508
PATTERNS = [(0,), (0, 1), (0, 2), (0, 1, 2), (0, 3), (0, 1, 3), (0, 2, 3), (0, 4), (0, 5)]


def collisions(spread, detail=False):
    counts = []
    for pattern in PATTERNS:
        seen = {}
        for distance in range(DISTANCES):
            tag = 0
            index = 0
            for offset in pattern:
                position = distance + offset
                tag ^= (1 << (position % TAG_W)) ^ spread[position % FOLD2_W]
                index ^= 1 << (position % INDEX_W)
            seen.setdefault((index, tag), []).append(distance)
        counts.append(sum(len(group) - 1 for group in seen.values()))
    return counts if detail else sum(counts)


def search():
    rng = random.Random(1)
    weight3 = [sum(1 << b for b in c) for c in itertools.combinations(range(TAG_W), 3)]
    weight2 = [sum(1 << b for b in c) for c in itertools.combinations(range(TAG_W), 2)]
    best = None
    for attempt in range(3000):
        spread = rng.sample(weight3 if attempt % 2 == 0 else weight2, FOLD2_W)
        score = collisions(spread)
        if best is None or score < best[0]:
            best = (score, spread)
    score, spread = best
    for _ in range(3000):
        trial = list(spread)
        word = rng.randrange(FOLD2_W)
        trial[word] = rng.choice(weight3)
        trial_score = collisions(trial)
        if trial_score <= score:
            score, spread = trial_score, trial
    return spread


def read_table(path):
    text = open(path).read()
    match = re.search(r"GM_CBP_TAG2_SPREAD\s*=\s*\{([^}]*)\}", text)
    if not match:
        sys.exit(f"FAIL gm_cbp_tag_spread: no GM_CBP_TAG2_SPREAD in {path}")
    words = [int(w, 16) for w in re.findall(r"12'h([0-9a-fA-F]+)", match.group(1))]
    if len(words) != FOLD2_W:
        sys.exit(f"FAIL gm_cbp_tag_spread: {len(words)} words in {path}, expected {FOLD2_W}")
    return list(reversed(words))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", metavar="DEFS", help="check the table in this include file")
    args = parser.parse_args()
    if args.check:
        spread = read_table(args.check)
        counts = collisions(spread, detail=True)
        shifted = collisions([1 << (j + 1) for j in range(FOLD2_W)], detail=True)
        if any(counts) or any(bin(word).count("1") != 3 for word in spread):
            print(f"FAIL gm_cbp_tag_spread: collisions per pattern {counts}")
            return 1
        print(f"PASS gm_cbp_tag_spread: no collision over {DISTANCES} distances for {len(PATTERNS)} patterns "
              f"(the fold shifted by one bit has {shifted})")
        return 0
    spread = search()
    print("localparam [131:0] GM_CBP_TAG2_SPREAD = {")
    print("  " + ", ".join(f"12'h{word:03x}" for word in reversed(spread)))
    print("};")
    return 0


if __name__ == "__main__":
    sys.exit(main())
