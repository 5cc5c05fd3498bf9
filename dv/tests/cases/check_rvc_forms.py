#!/usr/bin/env python3
"""Check that a trace executes every legal compressed encoding and traps on the reserved walk"""

import argparse
import os
import subprocess
import sys

from make_trace import sext

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(HERE, "..", "..", "model")
EBREAK = 0x00100073
SHORT = range(8, 16)

# Control cases: single-bit offsets forward and back, and the jump registers
JUMP_OFFSETS = [1 << bit for bit in range(1, 11)] + [-(1 << bit) for bit in range(1, 12)]
BRANCH_OFFSETS = [1 << bit for bit in range(1, 8)] + [-(1 << bit) for bit in range(1, 9)]
LINK_REGISTERS = range(1, 32)

ILLEGAL_INSTRUCTION = 2
PASSES = 2


class CheckError(Exception):
    pass


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def model_expansions(work):
    """Expansion of every compressed encoding by the model, None where reserved."""
    dump = os.path.join(work, "rvc_forms_dump")
    subprocess.run(["gcc", "-O2", "-I", MODEL, "-o", dump, os.path.join(MODEL, "lvf_rvc_dump.c"),
                    os.path.join(MODEL, "lvf_rvc.c")], check=True)
    output = subprocess.run([dump], check=True, capture_output=True, text=True).stdout
    expansions = {}
    for line in output.splitlines():
        value, expansion = line.split()
        expansions[int(value, 16)] = None if expansion == "-" else int(expansion, 16)
    if len(expansions) != 3 * 16384:
        raise CheckError("the model's dump lists %d encodings, not 49152" % len(expansions))
    return expansions


def reserved_walk(expansions):
    """Reserved encodings to execute, by (quadrant, funct3).

    The bits that vary over the reserved encodings of a quadrant and funct3
    are the fields of that class. The walk takes them all clear, each set
    alone and all set.
    """
    groups = {}
    for value in sorted(expansions):
        if expansions[value] is None:
            groups.setdefault((value & 3, value >> 13), []).append(value)
    walk = {}
    for key, values in sorted(groups.items()):
        fields = 0
        for value in values:
            fields |= value ^ values[0]
        base = values[0] & ~fields
        chosen = {base, base | fields} | {base | 1 << bit for bit in range(16) if fields >> bit & 1}
        legal = sorted(value for value in chosen if expansions[value] is not None)
        if legal:
            raise CheckError("quadrant %d funct3 %d: the reserved walk reaches the legal encoding %04x" %
                             (key[0], key[1], legal[0]))
        walk[key] = sorted(chosen)
    return walk


def is_control(inst):
    return inst & 0x7F in (0x6F, 0x63, 0x67) or inst == EBREAK


def read_trace(path):
    """Executed instructions as [pc, bits, trapped, direction, cause], in order."""
    executed = []
    ended = False
    with open(path) as trace:
        for number, line in enumerate(trace, 1):
            words = line.split()
            if not words or len(words[0]) != 1 or words[0] not in "CIXFSBDE":
                raise CheckError("%s line %d is not understood: %s" % (path, number, line.strip()))
            if words[0] in "IX":
                cause = int(words[3], 16) if words[0] == "X" else None
                executed.append([int(words[1], 16), int(words[2], 16), words[0] == "X", None, cause])
            elif words[0] == "F":
                executed.append([int(words[1], 16), None, True, None, int(words[2], 16)])
            elif words[0] == "D":
                if not executed:
                    raise CheckError("%s line %d gives a direction before any instruction" % (path, number))
                executed[-1][3] = int(words[1], 16)
            elif words[0] == "E":
                ended = True
    if not ended:
        raise CheckError("%s has no end record" % path)
    return executed


def control_reach(executed, expansions):
    """The control cases that the trace reaches."""
    reached = set()
    for index, (pc, bits, trapped, direction, _) in enumerate(executed):
        if bits is None or bits & 3 == 3 or expansions.get(bits) is None:
            continue
        inst = expansions[bits]
        if inst == EBREAK:
            if trapped:
                reached.add(("c.ebreak",))
            continue
        if trapped or index + 1 == len(executed):
            continue
        next_pc = executed[index + 1][0]
        opcode = inst & 0x7F
        if opcode == 0x6F and field(inst, 11, 7) == 0:
            offset = sext(field(inst, 31, 31) << 20 | field(inst, 19, 12) << 12 | field(inst, 20, 20) << 11 |
                          field(inst, 30, 21) << 1, 21)
            if next_pc == pc + offset:
                reached.add(("c.j", offset))
        elif opcode == 0x63:
            offset = sext(field(inst, 31, 31) << 12 | field(inst, 7, 7) << 11 | field(inst, 30, 25) << 5 |
                          field(inst, 11, 8) << 1, 13)
            name = "c.beqz" if field(inst, 14, 12) == 0 else "c.bnez"
            # A branch of +2 reaches the next parcel either way, and its direction record tells
            if offset == 2:
                taken = direction
            elif next_pc in (pc + offset, pc + 2):
                taken = next_pc == pc + offset
            else:
                continue
            if taken is not None:
                reached.add((name, field(inst, 19, 15), offset, "taken" if taken else "not taken"))
        elif opcode == 0x67 and field(inst, 11, 7) in (0, 1):
            reached.add(("c.jr" if field(inst, 11, 7) == 0 else "c.jalr", field(inst, 19, 15)))
    return reached


def control_cases():
    cases = [("c.j", offset) for offset in JUMP_OFFSETS]
    for name in ("c.beqz", "c.bnez"):
        for register in SHORT:
            for offset in BRANCH_OFFSETS:
                cases += [(name, register, offset, outcome) for outcome in ("taken", "not taken")]
    for name in ("c.jr", "c.jalr"):
        cases += [(name, register) for register in LINK_REGISTERS]
    return cases + [("c.ebreak",)]


def report_missing(kind, missing, show):
    for item in missing[:20]:
        print("check_rvc_forms: missing %s %s" % (kind, show(item)))
    if len(missing) > 20:
        print("check_rvc_forms: and %d more missing of that kind" % (len(missing) - 20))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("work", help="folder for the model's dump program")
    args = parser.parse_args()

    try:
        print("check_rvc_forms: expanding every encoding with the model", flush=True)
        expansions = model_expansions(args.work)
        legal = {value for value, inst in expansions.items() if inst is not None}
        plain = {value for value in legal if not is_control(expansions[value])}

        print("check_rvc_forms: reading %s" % os.path.basename(args.trace), flush=True)
        executed = read_trace(args.trace)
        compressed = {entry[1] for entry in executed if entry[1] is not None and entry[1] & 3 != 3}

        # Count the legal encodings other than control forms
        missing_plain = sorted(plain - compressed)
        print("check_rvc_forms: %d compressed instructions executed, %d distinct encodings" %
              (sum(1 for entry in executed if entry[1] in compressed), len(compressed)))
        print("check_rvc_forms: %d of %d legal non-control encodings executed, %d missing" %
              (len(plain) - len(missing_plain), len(plain), len(missing_plain)))
        report_missing("encoding", missing_plain, lambda value: "%04x" % value)

        # Count the illegal-instruction traps of the reserved walk
        walk = reserved_walk(expansions)
        chosen = {value for values in walk.values() for value in values}
        traps = {}
        wrong = []
        for _, bits, trapped, _, cause in executed:
            if bits is None or bits & 3 == 3 or bits in legal:
                continue
            if not trapped:
                wrong.append((bits, "retired without a trap"))
            elif cause != ILLEGAL_INSTRUCTION:
                wrong.append((bits, "trapped with cause %d" % cause))
            elif bits not in chosen:
                wrong.append((bits, "trapped outside the walk"))
            else:
                traps[bits] = traps.get(bits, 0) + 1
        short = sorted(value for value in chosen if traps.get(value, 0) < PASSES)
        print("check_rvc_forms: %d of %d reserved encodings in %d classes trapped as illegal at least %d times, "
              "%d traps in all" % (len(chosen) - len(short), len(chosen), len(walk), PASSES, sum(traps.values())))
        report_missing("reserved trap", short, lambda value: "%04x (%d traps)" % (value, traps.get(value, 0)))
        for bits, outcome in wrong[:20]:
            print("check_rvc_forms: reserved encoding %04x %s" % (bits, outcome))

        # Match the control cases
        cases = control_cases()
        reached = control_reach(executed, expansions)
        missing_control = [case for case in cases if case not in reached]
        print("check_rvc_forms: %d of %d control cases reached (c.j, c.beqz, c.bnez offsets and outcomes, "
              "c.jr, c.jalr registers, c.ebreak)" % (len(cases) - len(missing_control), len(cases)))
        report_missing("control case", missing_control, lambda case: " ".join(str(part) for part in case))
    except (CheckError, OSError, subprocess.CalledProcessError, ValueError) as error:
        print("check_rvc_forms: error: %s" % error, file=sys.stderr)
        return 1

    failed = bool(missing_plain or short or wrong or missing_control)
    print("check_rvc_forms: %s" % ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
