#!/usr/bin/env python3
"""Committed-instruction trace from QEMU's execution log"""

import argparse
import os
import re
import signal
import subprocess
import sys

FINISHER = 0x100000
FINISH_PASS = 0x5555
MASK64 = (1 << 64) - 1
PMPADDR_MASK = (1 << 54) - 1

CSR_SATP = 0x180
CSR_PMPCFG0 = 0x3A0
CSR_PMPADDR0 = 0x3B0

RE_INSN = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s")
RE_EXEC = re.compile(r"^Trace \d+: (\S+) \[[0-9a-f]+/([0-9a-f]+)/([0-9a-f]+)/")
RE_TRAP = re.compile(
    r"^riscv_cpu_do_interrupt: hart:\d+, async:(\d), cause:([0-9a-f]+), "
    r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")
RE_REG = re.compile(r"x(\d+)/\S+\s+([0-9a-f]{16})")
RE_FREG = re.compile(r"f(\d+)/\S+\s+([0-9a-f]{16})")
RE_CSR = re.compile(r"^ (mstatus|medeleg|satp)\s+([0-9a-f]{16})$")


class TraceError(Exception):
    pass


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Record:
    __slots__ = ("pc", "flags", "bits", "regs", "fregs", "mstatus", "medeleg", "satp")

    def __init__(self, pc, flags, bits):
        self.pc = pc
        self.flags = flags
        self.bits = bits
        self.regs = [0] * 32
        self.fregs = None
        self.mstatus = 0
        self.medeleg = 0
        self.satp = 0


def read_events(log_path):
    """Yield ('exec', Record) and ('trap', tuple) events, in log order.

    Instruction bits are found by translation block, not by address, because
    two address spaces can map one virtual address to different code and
    QEMU keeps a block without logging it again.
    """
    blocks = {}
    translated = None
    record = None
    with open(log_path, "r", errors="replace") as log:
        for line in log:
            if line.startswith(" x"):
                if record is not None:
                    for match in RE_REG.finditer(line):
                        record.regs[int(match.group(1))] = int(match.group(2), 16)
                continue
            if line.startswith(" f"):
                if record is not None:
                    for match in RE_FREG.finditer(line):
                        if record.fregs is None:
                            record.fregs = [0] * 32
                        record.fregs[int(match.group(1))] = int(match.group(2), 16)
                continue
            if line.startswith(" "):
                match = RE_CSR.match(line)
                if match and record is not None:
                    setattr(record, match.group(1), int(match.group(2), 16))
                continue
            if line.startswith("0x"):
                match = RE_INSN.match(line)
                if match:
                    translated = (int(match.group(1), 16), int(match.group(2), 16))
                continue
            if line.startswith("Trace"):
                match = RE_EXEC.match(line)
                if not match:
                    raise TraceError("unparsed line: " + line.strip())
                if record is not None:
                    yield ("exec", record)
                host, pc = match.group(1), int(match.group(2), 16)
                if translated is not None and translated[0] == pc:
                    blocks[host] = translated
                    translated = None
                if host not in blocks or blocks[host][0] != pc:
                    raise TraceError("no translation logged for the block at 0x%x" % pc)
                record = Record(pc, int(match.group(3), 16), blocks[host][1])
                continue
            if line.startswith("riscv_cpu_do_interrupt"):
                match = RE_TRAP.match(line)
                if not match:
                    raise TraceError("unparsed line: " + line.strip())
                if record is not None:
                    yield ("exec", record)
                    record = None
                yield ("trap", (int(match.group(1)), int(match.group(2), 16),
                                int(match.group(3), 16), int(match.group(4), 16)))
    if record is not None:
        yield ("exec", record)


def branch_to_next(bits, regs):
    """Return the direction of a branch whose target is the next instruction, else None."""
    if bits & 3 == 3:
        if bits & 0x7F != 0x63:
            return None
        offset = sext(((bits >> 31) << 12) | (((bits >> 7) & 1) << 11) | (((bits >> 25) & 0x3F) << 5) |
                      (((bits >> 8) & 0xF) << 1), 13)
        if offset != 4:
            return None
        first, second = regs[(bits >> 15) & 0x1F], regs[(bits >> 20) & 0x1F]
        funct3 = (bits >> 12) & 7
        if funct3 in (4, 5):
            first, second = sext(first, 64), sext(second, 64)
        outcomes = {0: first == second, 1: first != second, 4: first < second, 5: first >= second,
                    6: first < second, 7: first >= second}
        if funct3 not in outcomes:
            raise TraceError("unknown branch 0x%08x" % bits)
        return int(outcomes[funct3])
    funct3 = (bits >> 13) & 7
    if bits & 3 != 1 or funct3 < 6:
        return None
    offset = sext((((bits >> 12) & 1) << 8) | (((bits >> 10) & 3) << 3) | (((bits >> 5) & 3) << 6) |
                  (((bits >> 3) & 3) << 1) | (((bits >> 2) & 1) << 5), 9)
    if offset != 2:
        return None
    value = regs[8 + ((bits >> 7) & 7)]
    return int(value == 0 if funct3 == 6 else value != 0)


def fp_source(fregs, index, bits):
    if fregs is None:
        raise TraceError("floating-point store 0x%x, whose data needs --fp-registers" % bits)
    return fregs[index]


def store_of(bits, regs, fregs):
    """Return (addr, size, data) when the instruction stores, else None."""
    if bits & 3 == 3:
        opcode = bits & 0x7F
        if opcode == 0x23:
            funct3 = (bits >> 12) & 7
            if funct3 > 3:
                raise TraceError("unknown store 0x%08x" % bits)
            imm = sext(((bits >> 25) << 5) | ((bits >> 7) & 0x1F), 12)
            rs1 = (bits >> 15) & 0x1F
            rs2 = (bits >> 20) & 0x1F
            size = 1 << funct3
            return ((regs[rs1] + imm) & MASK64, size, regs[rs2] & ((1 << (8 * size)) - 1))
        if opcode == 0x27:
            funct3 = (bits >> 12) & 7
            if funct3 not in (1, 2, 3):
                raise TraceError("unknown floating-point store 0x%08x" % bits)
            imm = sext(((bits >> 25) << 5) | ((bits >> 7) & 0x1F), 12)
            rs1 = (bits >> 15) & 0x1F
            size = 1 << funct3
            data = fp_source(fregs, (bits >> 20) & 0x1F, bits) & ((1 << (8 * size)) - 1)
            return ((regs[rs1] + imm) & MASK64, size, data)
        if opcode == 0x2F:
            raise TraceError("atomic 0x%08x is not traced" % bits)
        return None
    quadrant = bits & 3
    funct3 = (bits >> 13) & 7
    if quadrant == 0 and funct3 in (5, 6, 7):
        rs1 = 8 + ((bits >> 7) & 7)
        rs2 = 8 + ((bits >> 2) & 7)
        if funct3 == 6:
            offset = (((bits >> 10) & 7) << 3) | (((bits >> 6) & 1) << 2) | (((bits >> 5) & 1) << 6)
            return ((regs[rs1] + offset) & MASK64, 4, regs[rs2] & 0xFFFFFFFF)
        offset = (((bits >> 10) & 7) << 3) | (((bits >> 5) & 3) << 6)
        data = fp_source(fregs, rs2, bits) if funct3 == 5 else regs[rs2]
        return ((regs[rs1] + offset) & MASK64, 8, data)
    if quadrant == 2 and funct3 in (5, 6, 7):
        rs2 = (bits >> 2) & 0x1F
        if funct3 == 6:
            offset = (((bits >> 9) & 0xF) << 2) | (((bits >> 7) & 3) << 6)
            return ((regs[2] + offset) & MASK64, 4, regs[rs2] & 0xFFFFFFFF)
        offset = (((bits >> 10) & 7) << 3) | (((bits >> 7) & 7) << 6)
        data = fp_source(fregs, rs2, bits) if funct3 == 5 else regs[rs2]
        return ((regs[2] + offset) & MASK64, 8, data)
    return None


class Context:
    def __init__(self):
        self.priv = 3
        self.satp = 0
        self.pmpcfg = [0, 0]
        self.pmpaddr = [0] * 16

    def line(self):
        return "C %x %x %x %x %s" % (
            self.priv, self.satp, self.pmpcfg[0], self.pmpcfg[1],
            " ".join("%x" % value for value in self.pmpaddr))


def csr_update(context, bits, regs):
    """Apply a CSR write to the PMP copy. Return True for a context CSR."""
    funct3 = (bits >> 12) & 7
    source = (bits >> 15) & 0x1F
    csr = bits >> 20
    if funct3 in (2, 3, 6, 7) and source == 0:
        return False
    value = source if funct3 >= 5 else regs[source]
    op = funct3 & 3

    def apply(old):
        if op == 1:
            return value
        if op == 2:
            return old | value
        return old & ~value & MASK64

    if csr == CSR_SATP:
        return True
    if csr in (CSR_PMPCFG0, CSR_PMPCFG0 + 2):
        index = (csr - CSR_PMPCFG0) // 2
        context.pmpcfg[index] = apply(context.pmpcfg[index])
        return True
    if CSR_PMPCFG0 <= csr < CSR_PMPCFG0 + 16:
        raise TraceError("odd pmpcfg register 0x%x written" % csr)
    if CSR_PMPADDR0 <= csr < CSR_PMPADDR0 + 16:
        index = csr - CSR_PMPADDR0
        context.pmpaddr[index] = apply(context.pmpaddr[index]) & PMPADDR_MASK
        return True
    return False


def convert(log_path, entry, out, max_instructions):
    """Write the trace. Return the number of retired instructions."""
    context = Context()
    printed_context = None
    started = False
    pending = None
    retired = 0
    last_medeleg = 0
    finished = False

    def emit_context():
        nonlocal printed_context
        line = context.line()
        if line != printed_context:
            out.write(line + "\n")
            printed_context = line

    def retire(record):
        nonlocal retired, finished
        bits = record.bits
        emit_context()
        out.write("I %x %x\n" % (record.pc, bits))
        direction = branch_to_next(bits, record.regs)
        if direction is not None:
            out.write("D %x\n" % direction)
        retired += 1
        if retired > max_instructions:
            raise TraceError("no finish after %d instructions" % max_instructions)
        store = store_of(bits, record.regs, record.fregs)
        if store:
            out.write("S %x %x %x\n" % store)
            if store[0] == FINISHER:
                if store[2] & 0xFFFF != FINISH_PASS:
                    raise TraceError("program reported failure code 0x%x" % store[2])
                finished = True
                return
        flush = None
        if bits == 0x30200073:
            context.priv = (record.mstatus >> 11) & 3
            flush = (0, 0, 0, 0, 0, 0)
        elif bits == 0x10200073:
            context.priv = (record.mstatus >> 8) & 1
            flush = (0, 0, 0, 0, 0, 0)
        elif bits & 0x707F == 0x100F:
            flush = (1, 0, 0, 0, 0, 0)
        elif bits & 0xFE007FFF == 0x12000073:
            rs1 = (bits >> 15) & 0x1F
            rs2 = (bits >> 20) & 0x1F
            flush = (0, 1, int(rs1 != 0), record.regs[rs1], int(rs2 != 0), record.regs[rs2] & 0xFFFF)
        elif bits & 0x7F == 0x73 and (bits >> 12) & 7 not in (0, 4):
            if csr_update(context, bits, record.regs):
                flush = (0, 0, 0, 0, 0, 0)
        if flush:
            out.write("B %x %x %x %x %x %x\n" % flush)

    for kind, event in read_events(log_path):
        if finished:
            break
        if kind == "exec":
            record = event
            if not started:
                if record.pc != entry:
                    continue
                started = True
            if pending is not None:
                retire(pending)
                if finished:
                    break
            context.satp = record.satp
            check_privilege(context.priv, record)
            last_medeleg = record.medeleg
            pending = record
            continue
        if not started:
            continue
        is_async, cause, epc, tval = event
        if is_async:
            raise TraceError("interrupt at 0x%x: tests run with interrupts off" % epc)
        if cause in (1, 12):
            if pending is not None:
                retire(pending)
                if finished:
                    break
                pending = None
            emit_context()
            out.write("F %x %x %x\n" % (epc, cause, int(tval != epc)))
        else:
            if pending is None or pending.pc != epc:
                raise TraceError("trap cause %d at 0x%x follows no execution" % (cause, epc))
            emit_context()
            out.write("X %x %x %x\n" % (epc, pending.bits, cause))
            pending = None
        if context.priv <= 1 and (last_medeleg >> cause) & 1:
            context.priv = 1
        else:
            context.priv = 3
    # QEMU can stop right after the finisher store, which then has no successor
    if not finished and pending is not None:
        store = store_of(pending.bits, pending.regs, pending.fregs)
        if store and store[0] == FINISHER:
            retire(pending)
    if not finished:
        raise TraceError("program never reached the test finisher (or QEMU was stopped)")
    out.write("E\n")
    return retired


def check_privilege(priv, record):
    """Cross-check the tracked privilege against QEMU's memory index."""
    mem_index = record.flags & 3
    mprv = (record.mstatus >> 17) & 1
    if priv == 3 and not mprv and mem_index != 3:
        raise TraceError("privilege tracking lost at 0x%x" % record.pc)
    if priv == 0 and mem_index != 0:
        raise TraceError("privilege tracking lost at 0x%x" % record.pc)
    if priv == 1 and mem_index not in (1, 2):
        raise TraceError("privilege tracking lost at 0x%x" % record.pc)


def elf_entry(elf_path):
    with open(elf_path, "rb") as elf:
        header = elf.read(32)
    if header[:4] != b"\x7fELF" or header[4] != 2:
        raise TraceError("%s is not a 64-bit ELF file" % elf_path)
    return int.from_bytes(header[24:32], "little")


def run_qemu(elf_path, fifo_path, qemu, fp_registers):
    command = [
        qemu, "-M", "virt", "-m", "128M", "-nographic", "-bios", "none",
        "-kernel", elf_path, "-accel", "tcg,one-insn-per-tb=on",
        "-d", "in_asm,exec,nochain,cpu,%sint" % ("fpu," if fp_registers else ""), "-D", fifo_path,
    ]
    return subprocess.Popen(command, stdin=subprocess.DEVNULL, stdout=subprocess.DEVNULL)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("trace")
    parser.add_argument("--qemu", default="qemu-system-riscv64")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--max-instructions", type=int, default=2000000)
    parser.add_argument("--fp-registers", action="store_true",
                        help="log the FP registers too, which floating-point stores need")
    args = parser.parse_args()

    # Stream the log through a pipe, so that a runaway program costs no disk
    fifo_path = args.trace + ".qemu.fifo"
    if os.path.exists(fifo_path):
        os.remove(fifo_path)
    os.mkfifo(fifo_path)
    process = None
    try:
        print("make_trace: running %s in QEMU" % os.path.basename(args.elf), flush=True)
        process = run_qemu(args.elf, fifo_path, args.qemu, args.fp_registers)
        signal.signal(signal.SIGALRM, lambda *_: process.kill())
        signal.alarm(args.timeout)
        with open(args.trace + ".tmp", "w") as out:
            retired = convert(fifo_path, elf_entry(args.elf), out, args.max_instructions)
        signal.alarm(0)
        os.replace(args.trace + ".tmp", args.trace)
    except TraceError as error:
        print("make_trace: error: %s" % error, file=sys.stderr)
        return 1
    finally:
        if process is not None and process.poll() is None:
            process.kill()
            process.wait()
        os.remove(fifo_path)
    print("make_trace: %d instructions retired, trace in %s" % (retired, args.trace))
    return 0


if __name__ == "__main__":
    sys.exit(main())
