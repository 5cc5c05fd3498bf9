#!/usr/bin/env python3
"""Write the throughput benchmark loop as assembly"""

import argparse
import random

SEGMENTS = 63
FULL = 32
SHORT = 16
ITERATIONS = 14
REGISTERS = ["t3", "t4", "t5", "t6", "a4", "a5", "a6", "a7"]
OPERATIONS = ["add", "sub", "xor", "or", "and"]


def filler(rng):
    op = rng.choice(OPERATIONS)
    rd, rs1, rs2 = (rng.choice(REGISTERS) for _ in range(3))
    return "  %s %s, %s, %s" % (op, rd, rs1, rs2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Execution order: a shuffle of the full segments, then the short one
    order = list(range(SEGMENTS - 1))
    rng.shuffle(order)
    order.append(SEGMENTS - 1)
    following = {order[i]: order[i + 1] for i in range(SEGMENTS - 1)}

    lines = [
        "// Throughput benchmark loop, written by gen_bench.py --seed %d" % args.seed,
        "",
        "  .text",
        "  .globl main",
        "main:",
        "  li s0, %d" % ITERATIONS,
        "  la t0, bench_loop",
        "  jr t0",
        "",
        "  .section .bench, \"ax\"",
        "  .option push",
        "  .option norvc",
    ]
    # Place the first segment just before the short one, so that the bne reaches it
    placement = [s for s in range(SEGMENTS - 1) if s != order[0]] + [order[0], SEGMENTS - 1]
    for segment in placement:
        lines.append("  .align 5")
        if segment == order[0]:
            lines.append("  .globl bench_loop")
            lines.append("bench_loop:")
        lines.append("segment_%d:" % segment)
        if segment == SEGMENTS - 1:
            lines.extend(filler(rng) for _ in range(SHORT - 2))
            lines.append("  addi s0, s0, -1")
            lines.append("  bnez s0, bench_loop")
        else:
            lines.extend(filler(rng) for _ in range(FULL - 1))
            lines.append("  j segment_%d" % following[segment])
    lines += ["  li a0, 0", "  ret", "  .option pop", ""]
    with open(args.out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
