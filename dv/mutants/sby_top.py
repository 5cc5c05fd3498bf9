#!/usr/bin/env python3
"""Write the top of an open-tool mutant proof.

Usage: sby_top.py MITER.il REGISTERS UNPAIRED TOP.sv

Prints the number of asserts, assumes and covers written and of paired
registers.
"""

import re
import sys


def read_list(path):
    """Read wire names from the output of yosys' select -list."""
    names = set()
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line:
                names.add(line.split("/", 1)[1])
    return names


def read_ports(path):
    """Read the ports of module miter: name -> (direction, width)."""
    ports = {}
    inside = False
    pattern = re.compile(r"\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$")
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = line.split()[1] == "\\miter"
                continue
            match = pattern.match(line) if inside else None
            if match:
                ports[match.group(3)] = (match.group(2), int(match.group(1) or 1))
    return ports


def escape(name):
    return "\\" + name + " "


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__.split("\n\n")[1])
    miter, registers_file, unpaired_file, top = sys.argv[1:]

    registers = read_list(registers_file)
    unpaired = read_list(unpaired_file)
    ports = read_ports(miter)
    if not ports:
        sys.exit(f"sby_top: no module miter in {miter}")

    # Sort the ports into cut registers, free inputs and compared outputs
    cut = {name[3:-2] for name in ports if name.startswith("in_") and name.endswith(".i")}
    inputs = sorted(name for name, (direction, _) in ports.items()
                    if direction == "input" and not (name.startswith("in_") and name[3:-2] in cut))
    outputs = sorted(name for name, (direction, _) in ports.items()
                     if direction == "output" and name != "trigger")
    compared = [name[4:] for name in outputs if name.startswith("cmp_")]

    # Every register is either paired through a cut or listed as unpaired
    loose = sorted(registers - cut - unpaired)
    if loose:
        sys.exit("sby_top: registers neither paired nor unpaired: " + " ".join(loose))
    hidden = sorted(unpaired - set(compared))
    if hidden:
        sys.exit("sby_top: unpaired registers not exposed: " + " ".join(hidden))

    # Write the top
    asserts = assumes = covers = 0
    with open(top, "w") as handle:
        handle.write("// Mutant proof top, written by dv/mutants/sby_top.py\n\n")
        handle.write("module mutant_proof (\n")
        handle.write(",\n".join(f"    input [{ports[name][1] - 1}:0] {escape(name)}"
                                for name in inputs))
        handle.write("\n);\n\n")
        for name in outputs:
            handle.write(f"  wire [{ports[name][1] - 1}:0] {escape(name)};\n")
        handle.write("\n  miter u_miter (\n")
        connections = [f"      .{escape(name)}({escape(name)})" for name in inputs + outputs]

        # Feed the paired registers of both copies from the original's, so
        # that the copies step from one state. The copy's own registers are
        # then compared with the original's like any output.
        connections += [f"      .{escape('in_' + name + '.i')}({escape('gold_' + name)})"
                        for name in sorted(cut)]
        handle.write(",\n".join(connections))
        handle.write("\n  );\n\n")

        # Unpaired registers keep a value of their own in each copy and need
        # only start equal
        handle.write("  always @* begin\n")
        for name in compared:
            signal = escape("cmp_" + name)
            if name in cut or name in unpaired:
                handle.write(f"    if ($initstate) assume ({signal});\n")
                assumes += 1
            if name in unpaired:
                handle.write(f"    cover (!{signal});\n")
                covers += 1
            else:
                handle.write(f"    assert ({signal});\n")
                asserts += 1
        handle.write("  end\n\nendmodule\n")

    print(f"{asserts} {assumes} {covers} {len(cut)}")


if __name__ == "__main__":
    main()
