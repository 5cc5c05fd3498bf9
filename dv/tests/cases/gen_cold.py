#!/usr/bin/env python3
"""Write the cold-code program for the prefetcher as assembly"""

import argparse
import random

SEGMENTS = 128
SEGMENT_STRIDE = 128
SEGMENT_OPS = 8
STRAIGHT_OPS = 2048
PASSES = 5
SPIN = 200


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Jump chain order over the segments
    order = list(range(SEGMENTS))
    rng.shuffle(order)
    following = {order[i]: order[i + 1] for i in range(SEGMENTS - 1)}

    lines = [
        "// Cold-code passes for the prefetcher, written by gen_cold.py --seed %d" % args.seed,
        "",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
        "  li s0, %d" % PASSES,
        "pass_loop:",
        "  // Spin so that a CTRL write made at the end of the last pass",
        "  // is in force before this pass is fetched",
        "  li t0, %d" % SPIN,
        "1:",
        "  addi t0, t0, -1",
        "  bnez t0, 1b",
        "  fence.i",
        "  .globl cold_start",
        "cold_start:",
        "  j segment_%d" % order[0],
        "pass_check:",
        "  bnez s0, pass_loop",
        "  li a0, 0",
        "  ret",
        "",
        "  // Jump chain, one block in each of its own lines, then straight code",
        "  .section .cold, \"ax\"",
    ]
    for segment in range(SEGMENTS):
        lines.append("  .balign %d" % SEGMENT_STRIDE)
        lines.append("segment_%d:" % segment)
        for _ in range(SEGMENT_OPS - 1):
            lines.append("  addi a1, a1, 1")
        if segment in following:
            lines.append("  j segment_%d" % following[segment])
        else:
            lines.append("  j pf_straight")
    lines += [
        "  .balign 64",
        "  .globl pf_straight",
        "pf_straight:",
        "  .rept %d" % STRAIGHT_OPS,
        "  addi a2, a2, 1",
        "  .endr",
        "  .globl pf_straight_end",
        "pf_straight_end:",
        "  .globl cold_end",
        "cold_end:",
        "  addi s0, s0, -1",
        "  j pass_check",
        "",
    ]
    with open(args.out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
