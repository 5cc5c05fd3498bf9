#!/usr/bin/env python3
"""Write a program that executes every legal compressed encoding and traps on reserved ones"""

import argparse
import os
import random

from check_rvc_forms import field, model_expansions, reserved_walk

DATA = "rvc_data"
DATA_COPY = 6
SHORT = range(8, 16)

# Next trap site of a reserved chunk. It holds between the traps, because no
# reserved encoding writes a register.
SITES = "s2"

# Offset bits of c.j and of the branches. Each bit but the sign bit is set
# alone forward, and each power of two up to the sign bit is taken back.
JUMP_BITS = range(1, 12)
BRANCH_BITS = range(1, 9)


def classify(value):
    """Return (form, base, written) for a legal encoding, None for a reserved one.

    form is "op", "mem" or the control form, base the address register of a
    load or store, and written the integer register the encoding writes.
    """
    quadrant = value & 3
    funct3 = value >> 13
    rd = field(value, 11, 7)
    rs2 = field(value, 6, 2)
    rd_short = 8 + field(value, 4, 2)
    rs1_short = 8 + field(value, 9, 7)
    imm6 = (field(value, 12, 12) << 5) | rs2
    if quadrant == 0:
        if funct3 == 0:
            return ("op", None, rd_short) if field(value, 12, 5) else None
        if funct3 == 4:
            return None
        if funct3 in (2, 3):
            return ("mem", rs1_short, rd_short)
        return ("mem", rs1_short, None)
    if quadrant == 1:
        if funct3 in (0, 2):
            return ("op", None, rd)
        if funct3 == 1:
            return ("op", None, rd) if rd else None
        if funct3 == 3:
            return ("op", None, rd) if imm6 else None
        if funct3 == 4:
            if field(value, 11, 10) == 3 and field(value, 12, 12) and field(value, 6, 5) >= 2:
                return None
            return ("op", None, rs1_short)
        if funct3 == 5:
            return ("c.j", None, None)
        return ("c.beqz" if funct3 == 6 else "c.bnez", None, None)
    if funct3 == 0:
        return ("op", None, rd)
    if funct3 == 1:
        return ("mem", 2, None)
    if funct3 in (2, 3):
        return ("mem", 2, rd) if rd else None
    if funct3 == 4:
        if rs2:
            return ("op", None, rd)
        if field(value, 12, 12):
            return ("c.jalr", None, None) if rd else ("c.ebreak", None, None)
        return ("c.jr", None, None) if rd else None
    return ("mem", 2, None)


def c_j(offset):
    bits = offset & 0xFFF
    return (0b101 << 13 | field(bits, 11, 11) << 12 | field(bits, 4, 4) << 11 | field(bits, 9, 8) << 9 |
            field(bits, 10, 10) << 8 | field(bits, 6, 6) << 7 | field(bits, 7, 7) << 6 |
            field(bits, 3, 1) << 3 | field(bits, 5, 5) << 2 | 0b01)


def c_branch(funct3, register, offset):
    bits = offset & 0x1FF
    return (funct3 << 13 | field(bits, 8, 8) << 12 | field(bits, 4, 3) << 10 | (register - 8) << 7 |
            field(bits, 7, 6) << 5 | field(bits, 2, 1) << 3 | field(bits, 5, 5) << 2 | 0b01)


class Program:
    def __init__(self):
        self.lines = []
        self.chunks = 0
        self.labels = 0
        self.plain_blocks = 0
        self.tables = []

    def emit(self, text):
        self.lines.append("  " + text)

    def label(self, name):
        self.lines.append(name + ":")

    def fresh(self, stem):
        self.labels += 1
        return "rvc_%s_%d" % (stem, self.labels)

    def loop(self, body, *args):
        """Run what body emits twice.

        The pass count stays in mscratch, because some encoding writes every
        integer and FP register. The first pass is entered by a jump, so that
        its fetch blocks start at the same PCs as those of the second pass,
        which the micro-op cache can then serve.
        """
        self.chunks += 1
        name = "rvc_chunk_%d" % self.chunks
        self.lines.append("")
        self.label(name)
        self.emit("li t0, 2")
        self.emit("csrw mscratch, t0")
        self.emit("j %s_pass" % name)
        self.label(name + "_pass")
        body(self, *args)
        self.emit("csrr t0, mscratch")
        self.emit("addi t0, t0, -1")
        self.emit("csrw mscratch, t0")
        self.emit("bnez t0, %s_pass" % name)


def plain_chunk(program, encodings):
    # Point the base register at the data before each load or store whose base was written
    holding = set()
    size = 16
    if any(base is not None for _, base, _ in encodings):
        program.emit("la x%d, %s" % (DATA_COPY, DATA))
        holding.add(DATA_COPY)
        size += 8
    for value, base, written in encodings:
        if base is not None and base not in holding:
            if holding:
                program.emit("mv x%d, x%d" % (base, DATA_COPY if DATA_COPY in holding else min(holding)))
                size += 4
            else:
                program.emit("la x%d, %s" % (base, DATA))
                size += 8
            holding.add(base)
        program.emit(".hword 0x%04x" % value)
        holding.discard(written)
        size += 2

    # Count the 32-byte blocks of a pass
    program.plain_blocks += (size + 31) // 32


def reserved_chunk(program, encodings):
    # List each trap site in order for the handler, and check that every one trapped
    table = program.fresh("sites")
    program.emit("la %s, %s" % (SITES, table))
    sites = []
    for value in encodings:
        site = program.fresh("reserved")
        program.label(site)
        program.emit(".hword 0x%04x" % value)
        sites.append(site)
    program.emit("la t0, %s_end" % table)
    program.emit("bne %s, t0, fail" % SITES)
    program.tables += ["", "%s:" % table] + ["  .dword %s" % site for site in sites] + ["%s_end:" % table]


def taken_forward(program, value, distance):
    # Fill the gap with illegal parcels, so that a wrong landing traps
    program.emit(".hword 0x%04x" % value)
    program.emit(".fill %d, 2, 0" % ((distance - 2) // 2))


def taken_backward(program, value, distance):
    # Enter at the site and leave from its target to the code after the site
    site, target, after = program.fresh("site"), program.fresh("target"), program.fresh("after")
    program.emit("j %s" % site)
    program.label(target)
    if distance == 2:
        program.emit(".hword 0x%04x" % c_j(4))
    else:
        program.emit("j %s" % after)
        program.emit(".fill %d, 2, 0" % ((distance - 4) // 2))
    program.label(site)
    program.emit(".hword 0x%04x" % value)
    program.label(after)


def jump_chunk(program, bits, backward):
    for bit in bits:
        if backward:
            taken_backward(program, c_j(-(1 << bit)), 1 << bit)
        else:
            taken_forward(program, c_j(1 << bit), 1 << bit)


def branch_chunk(program, funct3, register):
    # Take each offset, then fall through each
    taken_value = 0 if funct3 == 6 else 1
    program.emit("li x%d, %d" % (register, taken_value))
    for bit in BRANCH_BITS[:-1]:
        taken_forward(program, c_branch(funct3, register, 1 << bit), 1 << bit)
    for bit in BRANCH_BITS:
        taken_backward(program, c_branch(funct3, register, -(1 << bit)), 1 << bit)
    program.emit("li x%d, %d" % (register, 1 - taken_value))
    for bit in BRANCH_BITS[:-1]:
        program.emit(".hword 0x%04x" % c_branch(funct3, register, 1 << bit))
    for bit in BRANCH_BITS:
        program.emit(".hword 0x%04x" % c_branch(funct3, register, -(1 << bit)))


def register_jump_chunk(program, base_value):
    # Skip an illegal parcel, so that falling through traps
    for register in range(1, 32):
        target = program.fresh("target")
        program.emit("la x%d, %s" % (register, target))
        program.emit(".hword 0x%04x" % (base_value | register << 7))
        program.emit(".hword 0")
        program.label(target)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--chunk", type=int, default=384, help="encodings per chunk")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Take the reserved walk from the model's expander
    walk = reserved_walk(model_expansions(os.path.dirname(os.path.abspath(args.out))))
    reserved = [value for key in sorted(walk) for value in walk[key]]

    # Sort the legal encodings: loads and stores by base register, then the rest
    by_base = {}
    others = []
    for value in range(0x10000):
        if value & 3 == 3:
            continue
        form = classify(value)
        if form is None or form[0] not in ("op", "mem"):
            continue
        if form[0] == "mem":
            by_base.setdefault(form[1], []).append((value,) + form[1:])
        else:
            others.append((value,) + form[1:])
    ordered = []
    for base in sorted(by_base):
        rng.shuffle(by_base[base])
        ordered += by_base[base]
    rng.shuffle(others)
    ordered += others

    program = Program()
    program.lines += [
        "// Generated by gen_rvc_forms.py --seed %d --chunk %d" % (args.seed, args.chunk),
        "",
        "#include \"lvf_test.h\"",
        "",
        "  .option norvc",
        "  .text",
        "  .globl main",
        "main:",
    ]

    # Turn on the FP unit for the FP loads and stores
    program.emit("li t0, 0x2000")
    program.emit("csrs mstatus, t0")

    # Run the control forms
    program.loop(jump_chunk, JUMP_BITS[:-1], False)
    program.loop(jump_chunk, JUMP_BITS[:-1], True)
    program.loop(jump_chunk, JUMP_BITS[-1:], True)
    for funct3 in (6, 7):
        for register in SHORT:
            program.loop(branch_chunk, funct3, register)
    program.loop(register_jump_chunk, 0x8002)
    program.loop(register_jump_chunk, 0x9002)

    # Run every other form
    for start in range(0, len(ordered), args.chunk):
        program.loop(plain_chunk, ordered[start:start + args.chunk])

    # Trap on each reserved encoding
    for start in range(0, len(reserved), args.chunk):
        program.loop(reserved_chunk, reserved[start:start + args.chunk])

    # Trap once on c.ebreak. The handler steps over it and each reserved parcel.
    program.lines += [
        "",
        "  .globl rvc_ebreak",
        "rvc_ebreak:",
        "  .hword 0x9002",
        "  j pass",
        "",
        "  .align 2",
        "  .globl trap_entry",
        "trap_entry:",
        "  csrr t0, mcause",
        "  csrr t1, mepc",
        "  li t2, 2",
        "  beq t0, t2, rvc_reserved_trap",
        "  li t2, 3",
        "  bne t0, t2, fail",
        "  la t2, rvc_ebreak",
        "  bne t1, t2, fail",
        "  j rvc_trap_return",
        "rvc_reserved_trap:",
        "  ld t2, 0(%s)" % SITES,
        "  bne t1, t2, fail",
        "  addi %s, %s, 8" % (SITES, SITES),
        "rvc_trap_return:",
        "  addi t1, t1, 2",
        "  csrw mepc, t1",
        "  mret",
        "",
        "  .section .rodata",
        "  .balign 8",
    ] + program.tables + [
        "",
        "  .data",
        "  .balign 64",
        "%s:" % DATA,
        "  .zero 1024",
    ]
    with open(args.out, "w") as out:
        out.write("\n".join(program.lines) + "\n")
    print("gen_rvc_forms: %d encodings in %d chunks, %d of them loads and stores" %
          (len(ordered), program.chunks, sum(len(group) for group in by_base.values())))
    print("gen_rvc_forms: a pass of the chunks without control forms spans %d blocks of 32 bytes" %
          program.plain_blocks)
    print("gen_rvc_forms: %d reserved encodings in %d classes, each trapping as an illegal instruction" %
          (len(reserved), len(walk)))


if __name__ == "__main__":
    main()
