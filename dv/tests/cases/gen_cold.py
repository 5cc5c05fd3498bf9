#!/usr/bin/env python3
"""Write the cold-code program for the prefetcher as assembly"""

from jump_chain import chain_order, parse_args, segment_lines, write

SEGMENTS = 128
SEGMENT_STRIDE = 128
STRAIGHT_OPS = 2048
PASSES = 5
SPIN = 200


def main():
    args = parse_args(__doc__)

    # Jump chain order over the segments
    order, following = chain_order(args.seed, SEGMENTS)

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
    lines += segment_lines(SEGMENTS, SEGMENT_STRIDE, following, "pf_straight")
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
    write(args.out, lines)


if __name__ == "__main__":
    main()
