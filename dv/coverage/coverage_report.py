#!/usr/bin/env python3
"""Coverage report of the shipped RTL"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

TARGET = 90.0

# Units of the report, by folder. The interfaces are listed by common.f.
UNITS = ["bpu", "ftq", "commit", "mem", "ifu", "uop", "regs", "common", "top"]
UNIT_OF_FOLDER = {f"rtl/{u}": u for u in UNITS}
UNIT_OF_FOLDER["rtl/if"] = "common"

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
LINE_KINDS = BRANCH_KINDS | {"block"}
COVER_FOLDER = "dv/coverage/"
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read_exclusions(path, root):
    """Read the exclusion file: scopes, lines and tests, each with a reason"""
    scopes, lines, tests = [], [], {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [f.strip() for f in text.split("\t") if f.strip()]
            kind = fields[0]
            where = f"{path}:{number}"
            if kind == "scope" and len(fields) == 3:
                scopes.append((fields[1], fields[2]))
            elif kind == "line" and len(fields) == 4:
                source = os.path.join(root, fields[1])
                if not os.path.isfile(source):
                    fail(f"{where}: no file {fields[1]}")
                with open(source) as src:
                    found = [n for n, s in enumerate(src, 1) if fields[2] in s]
                if not found:
                    fail(f"{where}: {fields[1]} has no line holding '{fields[2]}'")
                lines.append((kind, fields[1], set(found), fields[2], fields[3]))
            elif kind == "function" and len(fields) == 4:
                source = os.path.join(root, fields[1])
                if not os.path.isfile(source):
                    fail(f"{where}: no file {fields[1]}")
                with open(source) as src:
                    text_lines = src.read().split("\n")
                start = re.compile(r"^\s*function\b.*\b" + re.escape(fields[2]) + r"\s*\(")
                first = [n for n, s in enumerate(text_lines, 1) if start.search(s)]
                if len(first) != 1:
                    fail(f"{where}: {fields[1]} has {len(first)} functions named {fields[2]}")
                last = next((n for n in range(first[0], len(text_lines) + 1)
                             if re.match(r"^\s*endfunction\b", text_lines[n - 1])), None)
                if last is None:
                    fail(f"{where}: function {fields[2]} of {fields[1]} has no end")
                lines.append((kind, fields[1], set(range(first[0], last + 1)), fields[2], fields[3]))
            elif kind == "test" and len(fields) == 3:
                tests[fields[1]] = fields[2]
            else:
                fail(f"{where}: cannot read '{text}' (scope, line, function or test, its fields and a reason, by tabs)")
    return scopes, lines, tests


def read_known(path):
    known = set()
    with open(path) as handle:
        for text in handle:
            text = text.split("#", 1)[0].split()
            if text:
                known.add(text[0])
    return known


def read_results(paths, known):
    """Judge each run and list its coverage file"""
    runs, problems = [], []
    for path in paths:
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            problems.append(f"{path}: no result written")
            continue
        with open(path) as handle:
            fields = handle.readline().rstrip("\n").split("\t")
        if len(fields) != 5 or fields[0] not in ("PASS", "FAIL"):
            fail(f"{path}: cannot read the result line")
        status, name, seed = fields[:3]
        data = os.path.join(os.path.dirname(path), "coverage.dat")
        listed = name in known or f"{name}:{seed}" in known
        if status != "PASS" and not listed:
            problems.append(f"{name} seed={seed} failed: {fields[4]}")
        if os.path.isfile(data):
            runs.append((name, seed, status, data))
        elif status == "PASS":
            problems.append(f"{name} seed={seed} passed but wrote no coverage.dat")
        else:
            runs.append((name, seed, status, None))
    return runs, problems


def merge(runs, out):
    """Merge the runs with verilator_coverage and annotate the sources"""
    merged = os.path.join(out, "merged.dat")
    datas = [r[3] for r in runs if r[3]]
    for args in (["--write", merged], ["--write-info", os.path.join(out, "merged.info")]):
        done = subprocess.run(["verilator_coverage", *args, *datas], capture_output=True, text=True)
        if done.returncode != 0:
            fail(f"verilator_coverage {args[0]} failed: {done.stderr.strip()[:300]}")
    annotate = os.path.join(out, "annotate")
    done = subprocess.run(["verilator_coverage", "--annotate", annotate, merged],
                          capture_output=True, text=True)
    if done.returncode != 0:
        fail(f"verilator_coverage --annotate failed: {done.stderr.strip()[:300]}")
    return merged


def parse_points(path):
    """Read the points of a coverage data file"""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        first = handle.readline().rstrip("\n")
        if first != "# SystemC::Coverage-3":
            fail(f"{path}: unknown header '{first}'")
        for number, text in enumerate(handle, 2):
            match = pattern.match(text.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: cannot read the line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: cannot read the key '{item}'")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    fail(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(point, where):
    """Source lines of a point, from its S field, else its own line"""
    span = point.get("S", point["l"])
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            fail(f"{where}: cannot read the line span '{span}'")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("results", nargs="*")
    args = parser.parse_args()

    root = os.path.realpath(".")
    os.makedirs(args.out, exist_ok=True)
    report = []

    def say(text=""):
        print(text, flush=True)
        report.append(text)

    problems = []
    try:
        scopes, excluded_lines, skipped = read_exclusions(args.exclusions, root)
        known = read_known(args.known)
        if not args.results:
            fail("no runs were given")
        print(f"coverage: reading {len(args.results)} runs", flush=True)
        runs, run_problems = read_results(args.results, known)
        problems += run_problems
        written = sum(1 for r in runs if r[3])
        if not written:
            fail("no run wrote coverage data")
        print(f"coverage: merging {written} coverage files", flush=True)
        points = parse_points(merge(runs, args.out))

        # Sort the points into units and cover points
        lines = {}
        branches = {}
        covers = {}
        for point in points:
            path = os.path.realpath(point["f"])
            relative = os.path.relpath(path, root)
            where = f"{relative}:{point['l']}"
            kind, name = point["t"], point.get("o", "")
            if kind == "user":
                if relative.startswith(COVER_FOLDER):
                    key = (relative, name)
                    covers[key] = covers.get(key, 0) + point["count"]
                continue
            unit = UNIT_OF_FOLDER.get(os.path.dirname(relative))
            if unit is None:
                scope = next((s for s in scopes if fnmatch.fnmatch(relative, s[0])), None)
                if scope is None:
                    fail(f"{where}: {kind} point in a file outside the units and the excluded scopes")
                continue
            if kind not in ("line", "branch") or (kind == "line" and name not in LINE_KINDS):
                fail(f"{where}: unknown point '{kind}' '{name}'")
            span = span_lines(point, where)
            rule = next((e for e in excluded_lines if e[1] == relative and e[2] & span), None)
            if rule is not None:
                continue
            for line in span:
                key = (unit, relative, line)
                lines[key] = lines.get(key, 0) + point["count"]
            if kind == "branch" or name in BRANCH_KINDS:
                key = (unit, relative, point["l"], point.get("n", ""), name)
                branches[key] = branches.get(key, 0) + point["count"]

        # List the lines and branches never reached
        with open(os.path.join(args.out, "holes.txt"), "w") as handle:
            sources = {}
            for unit, relative, line in sorted(k for k, c in lines.items() if c == 0):
                if relative not in sources:
                    with open(os.path.join(root, relative)) as src:
                        sources[relative] = src.read().split("\n")
                handle.write(f"line    {relative}:{line}: {sources[relative][line - 1].strip()}\n")
            for unit, relative, line, _, name in sorted(k for k, c in branches.items() if c == 0):
                handle.write(f"branch  {relative}:{line}: {name}\n")

        # Figures per unit and for the block
        say(f"{'Unit':<12}{'Lines':>18}{'':>9}{'Branches':>18}")
        failed_units = []
        totals = [0, 0, 0, 0]
        for unit in UNITS + ["block"]:
            if unit == "block":
                line_hit, line_all, branch_hit, branch_all = totals
            else:
                unit_lines = [c for k, c in lines.items() if k[0] == unit]
                unit_branches = [c for k, c in branches.items() if k[0] == unit]
                if not unit_lines:
                    say(f"{unit:<12}{'no points':>18}")
                    problems.append(f"unit rtl/{unit} has no line points")
                    continue
                line_hit = sum(1 for c in unit_lines if c > 0)
                line_all = len(unit_lines)
                branch_hit = sum(1 for c in unit_branches if c > 0)
                branch_all = len(unit_branches)
                for i, value in enumerate((line_hit, line_all, branch_hit, branch_all)):
                    totals[i] += value
            line_pct = 100.0 * line_hit / line_all
            branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
            mark = "" if line_pct >= TARGET and branch_pct >= TARGET else "  under 90%"
            if mark:
                failed_units.append(unit)
            branch_text = f"{branch_hit:>10} / {branch_all:<6}{branch_pct:6.1f}%" if branch_all else f"{'none':>18}"
            say(f"{unit:<12}{line_hit:>8} / {line_all:<6}{line_pct:6.1f}%{branch_text}{mark}")
        for unit in failed_units:
            problems.append(f"{unit}: line or branch coverage under {TARGET:.0f}%")

        # Cover points, each named by its label in the cover modules
        say()
        say(f"{'Cover point':<44}{'Count':>10}")
        labels = []
        cover_sources = sorted(f for f in os.listdir(COVER_FOLDER) if f.endswith(".sv"))
        if not cover_sources:
            fail(f"no cover modules in {COVER_FOLDER}")
        for source in cover_sources:
            with open(os.path.join(COVER_FOLDER, source)) as handle:
                labels += [(COVER_FOLDER + source, label) for label in COVER_LABEL.findall(handle.read())]
        for key in labels:
            if key not in covers:
                problems.append(f"cover point {key[1]} ({key[0]}) is missing from the coverage data")
                say(f"{key[1]:<44}{'missing':>10}")
                continue
            say(f"{key[1]:<44}{covers[key]:>10}")
            if covers[key] == 0:
                problems.append(f"cover point {key[1]} was never hit")
        for key in covers:
            if key not in labels:
                problems.append(f"cover point {key[1]} in the data has no label in {key[0]}")
        hit = sum(1 for key in labels if covers.get(key, 0) > 0)
        say(f"Cover points hit: {hit} of {len(labels)}")

        # Runs and exclusions the figures stand on
        say()
        say(f"Runs: {written} of {len(args.results)} wrote coverage data")
        for name, seed, status, data in runs:
            if status != "PASS" and data:
                say(f"  {name} seed={seed} failed as a known issue, its coverage is counted")
            elif status != "PASS":
                say(f"  {name} seed={seed} failed as a known issue and wrote no coverage data")
        for name, reason in sorted(skipped.items()):
            say(f"  not run: {name} ({reason})")
        for kind, relative, found, text, reason in excluded_lines:
            if kind == "function":
                say(f"  excluded: function {text} of {relative}, lines {min(found)} to {max(found)}")
            else:
                say(f"  excluded: {relative} line {','.join(map(str, sorted(found)))}, '{text}'")
            say(f"    {reason}")
    except ReportError as error:
        problems.append(str(error))
    except OSError as error:
        problems.append(f"{error.filename}: {error.strerror}")

    say()
    for problem in problems:
        say(f"FAIL  {problem}")
    say("coverage: " + ("FAIL" if problems else "PASS"))
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
