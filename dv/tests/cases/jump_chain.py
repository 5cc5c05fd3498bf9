"""Shared parts of the cold jump chain generators"""

import argparse
import random

SEGMENT_OPS = 8


def parse_args(description, extra=None):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    if extra:
        extra(parser)
    return parser.parse_args()


def chain_order(seed, segments):
    """Shuffle the segments into one chain and map each to the one after it"""
    rng = random.Random(seed)
    order = list(range(segments))
    rng.shuffle(order)
    following = {order[i]: order[i + 1] for i in range(segments - 1)}
    return order, following


def segment_lines(segments, stride, following, exit_label, offset=0):
    """Emit every segment, each ending in a jump to the next, the last to exit_label"""
    lines = []
    for segment in range(segments):
        lines.append("  .balign %d" % stride)
        if offset:
            lines.append("  .skip %d" % offset)
        lines.append("segment_%d:" % segment)
        for _ in range(SEGMENT_OPS - 1):
            lines.append("  addi a1, a1, 1")
        if segment in following:
            lines.append("  j segment_%d" % following[segment])
        else:
            lines.append("  j %s" % exit_label)
    return lines


def write(path, lines):
    with open(path, "w") as out:
        out.write("\n".join(lines))
