#!/usr/bin/env python3
"""Synthesis results table

Usage: synth_table.py --macros "NAMES" [--out FILE] [--paths N] RUN_DIR...

Exits 1 when a top failed or misses the clock, and 2 when a run record, report
or section is missing or a line cannot be parsed.
"""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_run(path):
    record = {}
    for number, line in enumerate(read_lines(path), 1):
        key, tab, value = line.partition("\t")
        if not tab:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        record[key] = value
    for key in ("top", "target", "started", "seconds", "status", "exit", "reason", "tool"):
        if key not in record:
            raise ReportError(f"{path}: no {key} line")
    if record["status"] not in ("done", "failed"):
        raise ReportError(f"{path}: unknown status {record['status']!r}")
    return record


RESULT_LINES = {
    "cells": re.compile(r"cells (\d+)$"),
    "registers": re.compile(r"registers (\d+)$"),
    "area": re.compile(r"area ([\d.]+)$"),
    "worst slack": re.compile(r"worst slack (-?[\d.]+|none)$"),
    "total negative slack": re.compile(r"total negative slack (-?[\d.]+)$"),
    "cpu": re.compile(r"cpu ([\d.]+) s$"),
    "peak memory": re.compile(r"peak memory (\d+) MB$"),
}


# Printed beside a negative slack
RESULT_NOTE = "slacks are by ideal clocks and wires by fan-out alone"


def parse_results(path):
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("# generated-by:") or line.startswith(RESULT_NOTE):
            continue
        for key, pattern in RESULT_LINES.items():
            match = pattern.match(line)
            if match:
                values[key] = match.group(1)
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
    for key in RESULT_LINES:
        if key not in values:
            raise ReportError(f"{path}: no '{key}' section")
    if values["worst slack"] == "none":
        raise ReportError(f"{path}: no timed path")
    return values


CELL_PATTERNS = (
    re.compile(r"=== (\S+) ===$"),
    re.compile(r"\s*\d+\s+- (ports|port bits)$"),
    re.compile(r"\s*(\d+)\s+([\d.]+)\s+(\S+)$"),
    re.compile(r"\s*Chip area for module '.*': [\d.]+$"),
    re.compile(r"\s*of which used for sequential elements: [\d.]+ \([\d.]+%\)$"),
)


def parse_cells(path, macro_names):
    macros = 0
    modules = 0
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        for index, pattern in enumerate(CELL_PATTERNS):
            match = pattern.match(line)
            if not match:
                continue
            if index == 0:
                modules += 1
            elif index == 2 and match.group(3) in macro_names:
                macros += int(match.group(1))
            break
        else:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
    if modules == 0:
        raise ReportError(f"{path}: no module section")
    return macros


END_LINE = re.compile(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")


def parse_ends(path):
    ends = []
    for number, line in enumerate(read_lines(path), 1):
        match = END_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        ends.append((float(match.group(2)), match.group(3), match.group(1)))
    if not ends:
        raise ReportError(f"{path}: no endpoint")
    return ends


ESTIMATE_LINE = re.compile(
    r"Note: \[FLOW-040\] .*the clock of [\d.]+ ps is "
    r"(?:met with ([\d.]+) ps to spare|missed by ([\d.]+) ps)"
)


def parse_log(path):
    estimate = None
    far_miss = False
    for line in read_lines(path):
        match = ESTIMATE_LINE.match(line)
        if match:
            estimate = float(match.group(1)) if match.group(1) else -float(match.group(2))
        if line.startswith("Note: [FLOW-042]"):
            far_miss = True
        elif line.startswith("Note: [FLOW-040]") and not match:
            raise ReportError(f"{path}: cannot parse {line!r}")
    if estimate is None:
        raise ReportError(f"{path}: no FLOW-040 result line")
    return estimate, far_miss


WARNING_LINE = re.compile(r"Warning: \[([A-Z]+-\d+)(?:/\w+)?\] (.*)$")


def parse_warnings(path):
    warnings = []
    if not path.is_file():
        return warnings
    for line in path.read_text().splitlines():
        match = WARNING_LINE.match(line)
        if match:
            text = re.sub(r"\S*/(rtl/)", r"\1", match.group(2))
            warnings.append((match.group(1), text))
    return warnings


def short(name):
    return re.sub(r"\$_[A-Z0-9_]+", "", name)


def bus(name):
    return re.sub(r"\[\d+\]", "[*]", short(name))


def read_top(directory, macro_names):
    run = parse_run(directory / "run.txt")
    row = {"run": run, "dir": directory, "warnings": parse_warnings(directory / "synth.log")}
    if run["status"] != "done":
        return row
    row["results"] = parse_results(directory / "results.txt")
    row["macros"] = parse_cells(directory / "cells.txt", macro_names)
    row["ends"] = parse_ends(directory / "ends.txt")
    row["estimate"], row["far_miss"] = parse_log(directory / "synth.log")
    return row


def list_table(title, header, rows):
    lines = [f".. list-table:: {title}", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}".rstrip() for cell in row[1:])
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("runs", nargs="+", type=Path)
    parser.add_argument("--macros", required=True)
    parser.add_argument("--paths", type=int, default=10)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()
    macro_names = set(args.macros.split())

    tops = []
    try:
        for directory in args.runs:
            tops.append(read_top(directory, macro_names))
    except ReportError as error:
        print(f"synth table: FAIL {error}", file=sys.stderr)
        return 2

    rows = []
    paths = []
    worst_exit = 0
    for top in tops:
        run = top["run"]
        measured = f"{run['started']} ({run['seconds']} s)"
        if run["status"] != "done":
            rows.append([run["top"], f"``make {run['target']}``", "failed", "", "", "", "",
                         "", "", run["reason"], measured])
            worst_exit = 1
            continue
        results = top["results"]
        slack = float(results["worst slack"])
        slack_end = top["ends"][0]
        met = slack >= 0
        status = "met" if met else "missed"
        if top["far_miss"]:
            status += ", far miss"
        if not met:
            worst_exit = 1
        rows.append([
            run["top"], f"``make {run['target']}``", status, results["cells"],
            results["registers"], str(top["macros"]), f"{float(results['area']):.1f}",
            f"{slack:.0f}", f"{top['estimate']:.0f}",
            f"``{short(slack_end[1])}`` to ``{short(slack_end[2])}``", measured,
        ])
        for slack_value, start, end in top["ends"]:
            paths.append((slack_value, run["top"], start, end))

    # Keep the worst endpoint of each group of bits with the same start and end buses
    groups = {}
    for slack, top, start, end in sorted(paths, key=lambda path: path[0]):
        key = (top, bus(start), bus(end))
        if key in groups:
            groups[key][4] += 1
        else:
            groups[key] = [slack, top, start, end, 1]
    path_rows = [[f"{slack:.0f}", top, f"``{short(start)}``", f"``{short(end)}``", str(count)]
                 for slack, top, start, end, count in list(groups.values())[:args.paths]]

    sections = [list_table("Synthesis at the slow corner", [
        "Top", "Target", "Timing", "Cells", "Flops", "Macros", "Area (um2)",
        "Slack (ps)", "Estimate (ps)", "Worst path", "Measured (UTC)"], rows)]
    if path_rows:
        sections.append(list_table("Worst setup paths",
                                   ["Slack (ps)", "Top", "Start", "End", "Endpoints"],
                                   path_rows))
    else:
        sections.append("No top was synthesized, so no path was timed.")
    warning_rows = [[top["run"]["top"], code, text.replace("`", "'")]
                    for top in tops for code, text in top["warnings"]]
    if warning_rows:
        sections.append(list_table("Synthesis warnings", ["Top", "Code", "Message"],
                                   warning_rows))
    text = "\n\n".join(sections) + "\n"
    print(text, end="")
    if args.out:
        args.out.write_text(text)
    for top in tops:
        run = top["run"]
        if run["status"] != "done":
            print(f"synth {run['top']}: FAIL {run['reason']}")
        elif float(top["results"]["worst slack"]) < 0:
            print(f"synth {run['top']}: FAIL worst slack {top['results']['worst slack']} ps")
        else:
            print(f"synth {run['top']}: PASS worst slack {top['results']['worst slack']} ps")
    return worst_exit


if __name__ == "__main__":
    sys.exit(main())
