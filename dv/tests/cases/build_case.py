#!/usr/bin/env python3
"""Build one test program and its committed-instruction trace"""

import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
PREFIX = "riscv64-unknown-elf-"
CFLAGS = [
    "-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-nostdlib", "-nostartfiles",
    "-ffreestanding", "-fno-builtin", "-O2", "-mno-relax", "-I", HERE, "-T", os.path.join(HERE, "link.ld"),
]

# Programs written by a generator: script, its arguments and extra link options
GENERATED = {
    "bench_aligned": ("gen_bench.py", ["--seed", "1"], ["-Wl,--section-start=.bench=0x80100000"]),
    "bench_cross8k": ("gen_bench.py", ["--seed", "2"], ["-Wl,--section-start=.bench=0x80101000"]),
    "bench_shifted": ("gen_bench.py", ["--seed", "3"], ["-Wl,--section-start=.bench=0x80102a40"]),
    "random_1": ("gen_random.py", ["--seed", "1"], []),
    "random_2": ("gen_random.py", ["--seed", "2"], []),
    "random_3": ("gen_random.py", ["--seed", "3", "--blocks", "300"], []),
    "random_far": ("gen_random.py", ["--seed", "11", "--far"], []),
    "pf_cold": ("gen_cold.py", ["--seed", "1"], ["-Wl,--section-start=.cold=0x80040000"]),
    "pair_loop": ("gen_pair_loop.py", ["--seed", "1", "--passes", "800"], []),
    "hold_chain": ("gen_hold.py", ["--seed", "1", "--offset", "44"], ["-Wl,--section-start=.cold=0x80040000"]),
    "rvc_forms": ("gen_rvc_forms.py", ["--seed", "1"], []),
}

# Programs with floating-point stores, whose data the trace takes from QEMU's FP registers
FP_STORES = {"rvc_forms"}

# Checks that read a program's trace, each given the trace and the output folder
TRACE_CHECKS = {
    "rvc_forms": "check_rvc_forms.py",
}


def run(command, **kwargs):
    print("build_case: " + " ".join(os.path.basename(c) if i == 0 else c for i, c in enumerate(command)),
          flush=True)
    subprocess.run(command, check=True, **kwargs)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    elf = os.path.join(args.out, args.case + ".elf")
    trace = os.path.join(args.out, args.case + ".trace")

    # Drop the trace of an earlier build, so that a failed build leaves none
    if os.path.exists(trace):
        os.remove(trace)

    try:
        # Find or generate the source
        link_options = []
        if args.case in GENERATED:
            script, script_args, link_options = GENERATED[args.case]
            source = os.path.join(args.out, args.case + ".S")
            run([sys.executable, os.path.join(HERE, script)] + script_args + ["--out", source])
        else:
            source = None
            for suffix in (".S", ".c"):
                candidate = os.path.join(HERE, args.case + suffix)
                if os.path.exists(candidate):
                    source = candidate
            if source is None:
                print("build_case: no source for case %s" % args.case, file=sys.stderr)
                return 1

        # Compile, list and trace
        run([PREFIX + "gcc"] + CFLAGS + link_options + ["-o", elf, os.path.join(HERE, "crt.S"), source])
        with open(os.path.join(args.out, args.case + ".dis"), "w") as listing:
            run([PREFIX + "objdump", "-d", elf], stdout=listing)
        trace_options = ["--fp-registers"] if args.case in FP_STORES else []
        run([sys.executable, os.path.join(HERE, "make_trace.py"), elf, trace] + trace_options)

        # Check the trace
        if args.case in TRACE_CHECKS:
            run([sys.executable, os.path.join(HERE, TRACE_CHECKS[args.case]), trace, args.out])
    except subprocess.CalledProcessError as error:
        step = error.cmd[1] if error.cmd[0] == sys.executable else error.cmd[0]
        print("build_case: %s failed with exit %d" % (os.path.basename(str(step)), error.returncode),
              file=sys.stderr)
        if os.path.exists(trace):
            os.remove(trace)
        return 1
    except FileNotFoundError as error:
        print("build_case: %s" % error, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
