#!/usr/bin/env python3
"""Compare two sets of unit port delays"""

import argparse
import pathlib
import re
import sys

DELAY = re.compile(
    r"^set_(input|output)_delay -(max|min) (-?[0-9.]+) -clock clk "
    r"-reference_pin \$reference \[get_ports \{([^}]+)\}\]$")
THROUGH = re.compile(
    r"^# through (\S+) to (\S+), (-?[0-9.]+) ps, slack (-?[0-9.]+) ps(.*)$")
CUT = re.compile(r", ends cut by ([0-9.]+) ps")
PERIOD = re.compile(r"^create_clock -name clk -period ([0-9.]+) ")
UNCERTAINTY = re.compile(r"^set_clock_uncertainty -setup ([0-9.]+) ")


def read_unit(path):
    """Delays by (direction, side, port), paths through the unit, time left"""
    delays = {}
    through = []
    period = None
    uncertainty = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("set_input_delay") or line.startswith("set_output_delay"):
            match = DELAY.match(line)
            if not match:
                sys.exit(f"compare: {path.name}:{number}: cannot read: {line}")
            direction, side, value, port = match.groups()
            delays[(direction, side, port)] = float(value)
            continue
        match = THROUGH.match(line)
        if match:
            in_port, out_port, delay, slack, rest = match.groups()
            cut = CUT.search(rest)
            through.append((in_port, out_port, float(delay), float(slack),
                            float(cut.group(1)) if cut else 0.0))
        elif line.startswith("# through "):
            sys.exit(f"compare: {path.name}:{number}: cannot read: {line}")
        match = PERIOD.match(line)
        if match:
            period = float(match.group(1))
        match = UNCERTAINTY.match(line)
        if match:
            uncertainty = float(match.group(1))
    if not delays:
        sys.exit(f"compare: {path.name}: no port delay")
    if period is None or uncertainty is None:
        sys.exit(f"compare: {path.name}: no clock period or setup uncertainty")
    return delays, through, period - uncertainty


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("before", type=pathlib.Path)
    parser.add_argument("after", type=pathlib.Path)
    parser.add_argument("--units", required=True, help="unit names, space separated")
    parser.add_argument("--setup-margin", type=float, default=100)
    parser.add_argument("--hold-margin", type=float, default=20)
    args = parser.parse_args()

    failed = False
    for unit in args.units.split():
        before_file = args.before / f"{unit}.sdc"
        after_file = args.after / f"{unit}.sdc"
        for path in (before_file, after_file):
            if not path.is_file():
                sys.exit(f"compare: {path} is missing")
        before, _, _ = read_unit(before_file)
        after, through, time_left = read_unit(after_file)
        through_ports = {port for pair in through for port in pair[:2]}
        cut_of = {}
        for in_port, out_port, _, _, cut in through:
            for port in (in_port, out_port):
                cut_of[port] = cut_of.get(port, 0.0) + cut / 2
        if set(before) != set(after):
            print(f"compare: {unit}: the two sets constrain different ports")
            failed = True

        # List the paths through the unit
        if through:
            for in_port, out_port, delay, slack, cut in through:
                total = after[("input", "max", in_port)] + after[("output", "max", out_port)]
                left = time_left - total - delay
                print(f"compare: {unit}: through {in_port} to {out_port}, {delay:.0f} ps,"
                      f" {left:.0f} ps left at that delay")
                if cut > 0 and left > args.setup_margin + 1:
                    print(f"compare: {unit}: FAIL ends cut below one margin of spare time")
                    failed = True
        else:
            print(f"compare: {unit}: no path through the unit")

        # Check every looser delay
        looser = 0
        for key in sorted(set(before) & set(after)):
            direction, side, port = key
            change = after[key] - before[key]
            if side == "max":
                loosened = -change
                allowed = args.setup_margin / 2 + cut_of.get(port, 0.0)
            else:
                loosened, allowed = change, args.hold_margin / 2
            if loosened <= 0:
                continue
            looser += 1
            text = f"{direction} {port} -{side} {before[key]:.0f} to {after[key]:.0f} ps"
            if port not in through_ports:
                print(f"compare: {unit}: FAIL {text}, not on a path through the unit")
                failed = True
            elif loosened > allowed + 0.5:
                print(f"compare: {unit}: FAIL {text}, more than half the margin and the cut")
                failed = True
            else:
                print(f"compare: {unit}: {text}")
        print(f"compare: {unit}: {looser} delays looser, {len(after)} in all")

    print("compare: FAIL" if failed else "compare: pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
