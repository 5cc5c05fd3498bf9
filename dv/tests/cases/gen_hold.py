#!/usr/bin/env python3
"""Write the cold jump chain for redirects that meet line fills, as assembly"""

from jump_chain import chain_order, parse_args, segment_lines, write

SEGMENTS = 2048
SEGMENT_STRIDE = 64


def options(parser):
    parser.add_argument("--offset", type=int, default=0,
                        help="segment start within its 64-byte line, 34 or more for windows that cross a line")


def main():
    args = parse_args(__doc__, options)

    # Chain order over the segments, one 64-byte slot each
    order, following = chain_order(args.seed, SEGMENTS)

    lines = [
        "// Cold jump chain, written by gen_hold.py --seed %d --offset %d" % (args.seed, args.offset),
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
    lines += segment_lines(SEGMENTS, SEGMENT_STRIDE, following, "chain_end", args.offset)
    lines.append("")
    write(args.out, lines)
    print("gen_hold: %d segments written to %s" % (SEGMENTS, args.out))


if __name__ == "__main__":
    main()
