#!/usr/bin/env python3
"""Layout results table"""

import argparse
import re
import sys
from pathlib import Path

FIGURES = [
    "parasitics", "cells", "macros", "area_um2", "signal_nets", "routed_nets", "wiring_faults",
    "setup_ws_WC", "setup_tns_WC", "hold_ws_WC", "hold_tns_WC",
    "setup_ws_BC", "setup_tns_BC", "hold_ws_BC", "hold_tns_BC",
]
RUN_KEYS = ["top", "started", "seconds", "status", "exit", "reason", "constraints", "tool"]
VERDICTS = ["equivalent", "different", "undecided", "error"]
# Pieces of the proof: synthesized against RTL, routed against synthesized
PIECES = ["rtl", "layout"]
UNIFORM_SDC = "syn/layout/constraints.sdc"
# Settings of the proof that weaken its claim, as the verdict names them
CAVEAT = re.compile(r"^(\d+ registers out of reset chosen after reset|pulses at the ports unchecked"
                    r"|mode replace, as synthesis .*)$")

# Lines of the router's violation report
DRC_START = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs|bbox|layer|comment)\b.*$")


class ReportError(Exception):
    pass


def read_pairs(path, keys):
    """Read tab-separated key and value lines, every key once"""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    pairs = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split("\t")
        if len(parts) != 2 or parts[0] not in keys or parts[0] in pairs:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        pairs[parts[0]] = parts[1]
    missing = [key for key in keys if key not in pairs]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return pairs


def read_figures(path):
    pairs = read_pairs(path, FIGURES)
    parasitics = pairs.pop("parasitics")
    if parasitics not in ("extracted", "estimated"):
        raise ReportError(f"{path}: parasitics are {parasitics!r}")
    figures = {"parasitics": parasitics}
    for key, value in pairs.items():
        try:
            figures[key] = float(value)
        except ValueError:
            raise ReportError(f"{path}: {key} is not a number: {value!r}") from None
    return figures


def count_violations(path):
    """Count the violations in the router's report; an empty report has none"""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_START.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    return count


def read_verdict(path):
    """Read every piece's outcome; the unit is equivalent only if all are"""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    pieces = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split("\t")
        if len(parts) != 3 or parts[0] not in PIECES or parts[0] in pieces or parts[1] not in VERDICTS:
            raise ReportError(f"{path}:{number}: unparsed verdict: {line!r}")
        pieces[parts[0]] = (parts[1], parts[2])
    missing = [piece for piece in PIECES if piece not in pieces]
    if missing:
        raise ReportError(f"{path}: no verdict for {', '.join(missing)}")
    failed = [f"{piece} {pieces[piece][0]}" for piece in PIECES if pieces[piece][0] != "equivalent"]
    outcome = "equivalent" if not failed else ", ".join(failed)
    detail = "; ".join(f"{piece}: {pieces[piece][1]}" for piece in PIECES)
    return outcome, detail


def unit_row(folder):
    run = read_pairs(folder / "run.txt", RUN_KEYS)
    top = run["top"]
    row = {"top": top, "run": run, "target": f"make pnr-{top}"}
    failures = []
    if run["status"] != "done":
        failures.append("layout not finished")
        print(f"pnr {top}: layout {run['status']}: {run['reason']}")
        if not (folder / "figures.txt").is_file():
            row["failures"] = failures
            return row
    figures = read_figures(folder / "figures.txt")
    drc = count_violations(folder / "flow/reports/asap7" / top / "base/5_route_drc.rpt")
    if run["status"] == "done":
        outcome, detail = read_verdict(folder / "equiv/verdict")
    else:
        outcome, detail = "not run", "no final netlist"
    if run["constraints"] == UNIFORM_SDC:
        failures.append("uniform port budgets, not the generated port delays")
    if figures["parasitics"] != "extracted":
        failures.append("timed with estimated parasitics")
    if figures["routed_nets"] != figures["signal_nets"]:
        failures.append(f"{figures['signal_nets'] - figures['routed_nets']:.0f} nets unrouted")
    if figures["wiring_faults"]:
        failures.append(f"{figures['wiring_faults']:.0f} wiring faults")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if figures[f"{check}_ws_{corner}"] < 0:
                failures.append(f"{check} slack {figures[f'{check}_ws_{corner}']:.1f} ps at {corner}")
    if outcome != "equivalent":
        failures.append(f"equivalence {outcome}")
        print(f"pnr {top}: equivalence {outcome}: {detail}")
    caveats = [part for part in detail.split("; ") if CAVEAT.match(part)]
    equivalence = outcome + "".join(f" ({part})" for part in caveats)
    row.update(figures=figures, drc=drc, equivalence=equivalence, failures=failures)
    return row


def slack(value):
    return "none" if abs(value) >= 1e9 else f"{value:.1f}"


def table(rows):
    header = ["Unit", "Target", "Cells", "Area (um2)", "Macros",
              "Setup WNS / TNS WC (ps)", "Setup WNS / TNS BC (ps)",
              "Hold WNS / TNS WC (ps)", "Hold WNS / TNS BC (ps)",
              "DRC", "Routed nets", "Equivalence", "Result"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for cells in [header] + [row_cells(row) for row in rows]:
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    return "\n".join(lines) + "\n"


def row_cells(row):
    result = "met" if not row["failures"] else "; ".join(row["failures"])
    if "figures" not in row:
        return [row["top"], f"``{row['target']}``"] + ["-"] * 10 + [result]
    f = row["figures"]
    pair = lambda check, corner: f"{slack(f[f'{check}_ws_{corner}'])} / {f[f'{check}_tns_{corner}']:.1f}"
    return [row["top"], f"``{row['target']}``", f"{f['cells']:.0f}", f"{f['area_um2']:.1f}",
            f"{f['macros']:.0f}", pair("setup", "WC"), pair("setup", "BC"),
            pair("hold", "WC"), pair("hold", "BC"), str(row["drc"]),
            f"{f['routed_nets']:.0f} of {f['signal_nets']:.0f}", row["equivalence"], result]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path)
    parser.add_argument("folders", nargs="+", type=Path)
    args = parser.parse_args()
    try:
        rows = [unit_row(folder) for folder in args.folders]
    except ReportError as error:
        print(f"pnr table: {error}", file=sys.stderr)
        return 2
    text = table(rows)
    print(text, end="")
    if args.out:
        args.out.write_text(text)
    failed = [row for row in rows if row["failures"]]
    for row in rows:
        print(f"pnr {row['top']}: {'FAIL ' + '; '.join(row['failures']) if row['failures'] else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
