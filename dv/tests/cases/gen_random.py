#!/usr/bin/env python3
"""Write a random program of dense mixed-size code with calls and branches"""

import argparse
import random

WORK = ["a0", "a1", "a2", "a3", "a4", "a5", "s2", "s3", "t0", "t1", "t2"]
SHORT = ["a0", "a1", "a2", "a3", "a4", "a5"]


def alu(rng):
    """One instruction that touches no memory and no control flow."""
    rd, rs1, rs2 = rng.choice(WORK), rng.choice(WORK), rng.choice(WORK)
    short_rd, short_rs = rng.choice(SHORT), rng.choice(SHORT)
    choices = [
        lambda: "%s %s, %s, %s" % (rng.choice(["add", "sub", "xor", "or", "and", "addw", "mul"]), rd, rs1, rs2),
        lambda: "%s %s, %s, %d" % (rng.choice(["addi", "xori", "ori", "andi"]), rd, rs1, rng.randint(-2048, 2047)),
        lambda: "%s %s, %s, %d" % (rng.choice(["slli", "srli", "srai"]), rd, rs1, rng.randint(0, 63)),
        lambda: "c.addi %s, %d" % (rd, rng.choice([i for i in range(-32, 32) if i])),
        lambda: "c.li %s, %d" % (rd, rng.randint(-32, 31)),
        lambda: "c.mv %s, %s" % (rd, rs1),
        lambda: "c.add %s, %s" % (rd, rs1),
        lambda: "%s %s, %s" % (rng.choice(["c.sub", "c.xor", "c.or", "c.and"]), short_rd, short_rs),
        lambda: "c.slli %s, %d" % (rd, rng.randint(1, 63)),
        lambda: "%s %s, %d" % (rng.choice(["c.srli", "c.srai"]), short_rd, rng.randint(1, 63)),
        lambda: "c.andi %s, %d" % (short_rd, rng.randint(-32, 31)),
        lambda: "c.lui %s, %d" % (rd, rng.randint(1, 31)),
        lambda: "c.addiw %s, %d" % (rd, rng.randint(-32, 31)),
        lambda: "c.nop",
        lambda: "lui %s, %d" % (rd, rng.randint(0, 0xFFFFF)),
    ]
    return choices[rng.randrange(len(choices))]()


def fused(rng):
    """A pair that the fusion rules join."""
    rd, rs = rng.choice(WORK), rng.choice(WORK)
    kind = rng.randrange(3)
    if kind == 0:
        return ["lui %s, %d" % (rd, rng.randint(1, 0xFFFFF)), "addi %s, %s, %d" % (rd, rd, rng.randint(-2048, 2047))]
    if kind == 1:
        return ["c.lui %s, %d" % (rd, rng.randint(1, 31)), "c.addiw %s, %d" % (rd, rng.randint(-32, 31))]
    amount = rng.randint(1, 63)
    if rd in SHORT:
        return ["slli %s, %s, %d" % (rd, rs, amount), "c.srli %s, %d" % (rd, amount)]
    return ["slli %s, %s, %d" % (rd, rs, amount), "srli %s, %s, %d" % (rd, rd, amount)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=120)
    parser.add_argument("--passes", type=int, default=8)
    parser.add_argument("--functions", type=int, default=12)
    parser.add_argument("--far", action="store_true")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = [
        "// Random program, written by gen_random.py --seed %d --blocks %d%s" %
        (args.seed, args.blocks, " --far" if args.far else ""),
        "",
        "#include \"lvf_test.h\"",
        "",
        "  .text",
        "  .globl main",
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        "  li s0, %d" % args.passes,
        "  li s1, 0x%x" % rng.randint(1, 0xFFFFFFFF),
        "pass:",
    ]

    # Blocks form a chain with forward branches, so every pass ends
    for block in range(args.blocks):
        if rng.random() < 0.3:
            lines.append("  .balign %d" % rng.choice([4, 8, 32]))
            if rng.random() < 0.5:
                lines.append("  c.nop")
        lines.append("block_%d:" % block)
        for _ in range(rng.randint(1, 10)):
            if rng.random() < 0.15:
                lines.extend("  " + text for text in fused(rng))
            else:
                lines.append("  " + alu(rng))

        # Step the generator that drives the branches
        if rng.random() < 0.5:
            lines += ["  slli t3, s1, 13", "  xor s1, s1, t3", "  srli t3, s1, 7", "  xor s1, s1, t3"]
        end = rng.random()
        remaining = args.blocks - block - 1
        if remaining >= 2 and end < 0.4:
            skip = rng.randint(2, min(6, remaining))
            bit = rng.randint(0, 20)
            lines.append("  srli t3, s1, %d" % bit)
            lines.append("  andi t3, t3, 1")
            lines.append("  %s t3, block_%d" % (rng.choice(["bnez", "beqz"]), block + skip))
        elif remaining >= 2 and end < 0.5:
            lines.append("  j block_%d" % (block + rng.randint(2, min(4, remaining))))
        elif end < 0.75:
            lines.append("  call function_%d" % rng.randrange(args.functions))
        elif end < 0.85:
            lines.append("  andi t3, s1, 3")
            lines.append("  slli t3, t3, 3")
            lines.append("  la t4, table_%d" % block)
            lines.append("  add t4, t4, t3")
            lines.append("  ld t4, 0(t4)")
            lines.append("  jr t4")
            lines.append("table_%d_return:" % block)
    lines += [
        "block_%d:" % args.blocks,
        "  addi s0, s0, -1",
        "  beqz s0, finish",
        "  j pass",
        "finish:",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  li a0, 0",
        "  ret",
        "",
    ]

    # Indirect jump targets and their tables
    tables = [line[len("table_"):-len("_return:")] for line in lines if line.startswith("table_")]
    for index in tables:
        for target in range(4):
            lines.append("table_%s_%d:" % (index, target))
            for _ in range(rng.randint(0, 3)):
                lines.append("  " + alu(rng))
            lines.append("  j table_%s_return" % index)

    # Leaf and nested functions, some far away
    for function in range(args.functions):
        if args.far and function % 2:
            lines.append("  .section .far, \"ax\"")
        else:
            lines.append("  .text")
        lines.append("  .balign %d" % rng.choice([2, 4, 32]))
        lines.append("function_%d:" % function)
        nested = function + 1 < args.functions and rng.random() < 0.3
        if nested:
            lines += ["  addi sp, sp, -16", "  sd ra, 8(sp)"]
        for _ in range(rng.randint(1, 8)):
            lines.append("  " + alu(rng))
        if nested:
            lines.append("  call function_%d" % rng.randrange(function + 1, args.functions))
            lines += ["  ld ra, 8(sp)", "  addi sp, sp, 16"]
        lines.append("  " + rng.choice(["ret", "c.jr ra"]))
    lines += ["  .text", "", "  .section .rodata", "  .align 3"]
    for index in tables:
        lines.append("table_%s:" % index)
        lines.append("  .dword " + ", ".join("table_%s_%d" % (index, target) for target in range(4)))
    lines.append("")
    with open(args.out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
