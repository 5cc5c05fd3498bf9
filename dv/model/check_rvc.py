#!/usr/bin/env python3
"""Compare the model's RVC expander with the GNU assembler and disassembler"""

import os
import re
import struct
import subprocess
import sys

PREFIX = "riscv64-unknown-elf-"
BRANCHES = {"j", "beqz", "bnez"}
HINTS = {
    "c.li": "addi {0},zero,{1}",
    "c.nop": "addi zero,zero,{0}",
    "c.slli": "slli {0},{0},{1}",
    "c.lui": "lui {0},{1}",
    "c.mv": "add {0},zero,{1}",
    "c.add": "add {0},{0},{1}",
    "c.slli64": "slli {0},{0},0",
    "c.srli64": "srli {0},{0},0",
    "c.srai64": "srai {0},{0},0",
    "mv": "add {0},zero,{1}",
}

# The ISA reserves c.addi16sp with a zero immediate, which the disassembler accepts
RESERVED = {0x6101}


def run(command, **kwargs):
    return subprocess.run(command, check=True, capture_output=True, text=True, **kwargs).stdout


def main():
    model_dir = os.path.dirname(os.path.abspath(__file__))
    work = sys.argv[1]
    os.makedirs(work, exist_ok=True)

    # Expand every encoding with the model
    dump = os.path.join(work, "rvc_dump")
    run(["gcc", "-O2", "-I", model_dir, "-o", dump, os.path.join(model_dir, "lvf_rvc_dump.c"),
         os.path.join(model_dir, "lvf_rvc.c")])
    model = {}
    for line in run([dump]).splitlines():
        value, expansion = line.split()
        model[int(value, 16)] = None if expansion == "-" else int(expansion, 16)

    # Disassemble every encoding with binutils
    binary = os.path.join(work, "rvc_all.bin")
    values = sorted(model)
    with open(binary, "wb") as out:
        out.write(b"".join(struct.pack("<H", value) for value in values))
    listing = run([PREFIX + "objdump", "-D", "-b", "binary", "-m", "riscv:rv64", binary])
    texts = {}
    for line in listing.splitlines():
        match = re.match(r"^\s*([0-9a-f]+):\s+([0-9a-f]{4})\s+(\S+)\s*(.*)$", line)
        if not match:
            continue
        address = int(match.group(1), 16)
        mnemonic, operands = match.group(3), match.group(4).strip()
        value = int(match.group(2), 16)
        if mnemonic in ("unimp", ".insn") or value in RESERVED:
            texts[value] = None
            continue
        args = [arg.strip() for arg in operands.split(",")] if operands else []
        if mnemonic in BRANCHES:
            args[-1] = ". + %d" % (int(args[-1], 16) - address)
        if mnemonic in HINTS:
            text = HINTS[mnemonic].format(*args)
        else:
            text = mnemonic + " " + ",".join(args)
        texts[value] = text

    # Assemble the 32-bit forms
    legal = [value for value in values if texts.get(value)]
    source = os.path.join(work, "rvc_wide.S")
    with open(source, "w") as out:
        out.write(".option norvc\n.text\n")
        for value in legal:
            out.write(texts[value] + "\n")
    obj = os.path.join(work, "rvc_wide.o")
    raw = os.path.join(work, "rvc_wide.bin")
    run([PREFIX + "as", "-march=rv64gc", "-o", obj, source])
    run([PREFIX + "objcopy", "-O", "binary", "-j", ".text", obj, raw])
    with open(raw, "rb") as data:
        wide = struct.unpack("<%dI" % len(legal), data.read())

    mismatches = 0
    for value, encoding in zip(legal, wide):
        if model[value] != encoding:
            mismatches += 1
            if mismatches <= 20:
                print("check_rvc: %04x (%s): model %s, assembler %08x" %
                      (value, texts[value], "illegal" if model[value] is None else "%08x" % model[value],
                       encoding))
    for value in values:
        if value not in texts:
            mismatches += 1
            print("check_rvc: %04x: no disassembly" % value)
        elif texts[value] is None and model[value] is not None:
            mismatches += 1
            if mismatches <= 20:
                print("check_rvc: %04x: model expands a reserved encoding to %08x" % (value, model[value]))
    print("check_rvc: %d encodings compared, %d legal, %d mismatches" % (len(values), len(legal), mismatches))
    print("%d passed, %d failed" % (1 if mismatches == 0 else 0, 1 if mismatches else 0))
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
