#!/usr/bin/env python3
"""Write the cold jump chain for redirects that meet line fills, as assembly"""

import argparse
import random

SEGMENTS = 2048
SEGMENT_STRIDE = 64
SEGMENT_OPS = 8


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Chain order over the segments, each a line of its own
    order = list(range(SEGMENTS))
    rng.shuffle(order)
    following = {order[i]: order[i + 1] for i in range(SEGMENTS - 1)}

    lines = [
        "// Cold jump chain, written by gen_hold.py --seed %d" % args.seed,
        "",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
        "  j segment_%d" % order[0],
        "  .globl chain_end",
        "chain_end:",
        "  li a0, 0",
        "  ret",
        "",
        "  // Each segment is new to the predictor, so its jump is found by the check stage",
        "  .section .cold, \"ax\"",
    ]
    for segment in range(SEGMENTS):
        lines.append("  .balign %d" % SEGMENT_STRIDE)
        lines.append("segment_%d:" % segment)
        for _ in range(SEGMENT_OPS - 1):
            lines.append("  addi a1, a1, 1")
        lines.append("  j segment_%d" % following[segment] if segment in following else "  j chain_end")
    lines.append("")
    with open(args.out, "w") as out:
        out.write("\n".join(lines))
    print("gen_hold: %d segments written to %s" % (SEGMENTS, args.out))


if __name__ == "__main__":
    main()
