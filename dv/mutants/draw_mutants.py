#!/usr/bin/env python3
"""Draw mutant rows for one unit and append them to the table.

Candidate lines are the RTL lines of rtl/UNIT/ to which at least one operator
of the fixed list applies, minus lines already in the table. shuf draws the
lines, half from control logic and half from data, with a random source
seeded by the unit name, so a draw can be repeated. Each line's operator is
picked by shuf as well, seeded by the file and line. Rows are only appended.

Usage:
  draw_mutants.py --unit UNIT --count N --test TEST [--file-test FILE=TEST ...]
                  [--files FILE ...] [--changed-since REF] [--table dv/mutants/mutants.tsv]

--changed-since limits the candidates to lines that git shows as added or
changed since REF, whitespace aside, so that new RTL gets rows of its own.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]

# Lines that declare rather than compute
SKIP = re.compile(
    r"^\s*(module|endmodule|input|output|inout|parameter|localparam|typedef|import|package|"
    r"endpackage|function|endfunction|task|endtask|end\b|begin\b|else\s*$|else\s+begin\s*$|"
    r"`|//|always|initial|generate|endgenerate|for\s*\(|case\s*\(|endcase|default\s*:\s*$|"
    r"\)|\}|logic\s|bit\s|int\s|genvar|assert|assume|cover|property|endproperty|\$)")

# Names that mark a line as control logic
CONTROL_NAMES = re.compile(
    r"\b\w*(valid|ready|enable|_en|full|empty|count|ptr|pointer|head|tail|state|push|pop|"
    r"stall|flush|redirect|kill|hit|miss|select|sel|accept|grant|request|req|ack|busy|"
    r"pending|done|row|victim|we|ren|wen)\w*\b")
CONTROL_SYNTAX = re.compile(r"\bif\s*\(|\?|==|!=|&&|\|\||\bcase\b")


def strip_comment(text):
    return text.split("//", 1)[0]


def balanced_end(text, start):
    """Index after the parenthesis group that opens at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return -1


def op_invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = balanced_end(code, start)
    if end < 0:
        return None
    return code[:start] + "(!" + code[start:end] + ")" + code[end:]


def op_swap_equality(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + swapped + code[match.end():]


def op_swap_logical(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    swapped = "||" if match.group(0) == "&&" else "&&"
    return code[:match.start()] + swapped + code[match.end():]


def op_swap_bitwise(code):
    match = re.search(r"(?<=[\w)\]]) (&|\|) (?=[\w(~!{])", code)
    if not match:
        return None
    swapped = "|" if match.group(1) == "&" else "&"
    return code[:match.start(1)] + swapped + code[match.end(1):]


def op_step_constant(code):
    body_start = assignment_split(code)
    search_from = body_start if body_start is not None else 0
    pattern = re.compile(r"(?<![\w'])(\d+)?'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'])'([01])\b|"
                         r"(?<![\w'.\[])(\d+)(?![\w'.])")
    for match in pattern.finditer(code, search_from):
        if match.group(4) is not None:
            new = "'1" if match.group(4) == "0" else "'0"
        elif match.group(2) is not None:
            size, base, digits = match.group(1) or "", match.group(2), match.group(3)
            radix = {"b": 2, "d": 10, "h": 16}[base]
            value = int(digits.replace("_", ""), radix)
            if size == "1":
                value ^= 1
            else:
                value += 1
            text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
            new = size + "'" + base + text
        else:
            new = str(int(match.group(5)) + 1)
        return code[:match.start()] + new + code[match.end():]
    return None


def op_drop_term(code):
    matches = list(re.finditer(r"\s(&&|\|\|)\s+", code))
    for match in reversed(matches):
        index = match.end()
        while index < len(code) and code[index] in "!~":
            index += 1
        if index < len(code) and code[index] == "(":
            end = balanced_end(code, index)
        else:
            operand = re.match(r"[\w.$]+(\[[^\]]*\])*", code[index:])
            end = index + operand.end() if operand and operand.end() > 0 else -1
        # Drop only a whole term, one that no operator of tighter binding follows
        rest = code[end:].lstrip() if end > 0 else ""
        if end > 0 and (not rest or rest[0] in ");?&|"):
            return code[:match.start()] + code[end:]
    return None


def assignment_split(code):
    """Index where the right side of an assignment starts, if any."""
    match = re.match(r"^\s*(assign\s+)?[\w.\[\]:+\-* ]+?\s(<=|=)\s", code)
    if not match:
        return None
    return match.end()


def op_negate_rhs(code):
    start = assignment_split(code)
    if start is None:
        return None
    end = code.rfind(";")
    if end <= start:
        return None
    return code[:start] + "~(" + code[start:end] + ")" + code[end:]


def op_swap_plus_minus(code):
    match = re.search(r"(?<=[\w)\]]) ([+-]) (?=[\w(])", code)
    if not match:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return code[:match.start(1)] + swapped + code[match.end(1):]


def op_swap_relational(code):
    match = re.search(r"(?<=[\w)\]]) (<|>) (?=[\w(])", code)
    if not match:
        return None
    return code[:match.start(1)] + match.group(1) + "=" + code[match.end(1):]


# The fixed list of operators
OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-equality", op_swap_equality),
    ("swap-logical", op_swap_logical),
    ("swap-bitwise", op_swap_bitwise),
    ("step-constant", op_step_constant),
    ("drop-term", op_drop_term),
    ("negate-rhs", op_negate_rhs),
    ("swap-plus-minus", op_swap_plus_minus),
    ("swap-relational", op_swap_relational),
]


def mutations(line):
    """Every (operator, new line) that applies to the line."""
    code = strip_comment(line).rstrip()
    comment = line[len(code):]
    if not code.strip() or SKIP.match(code) or "\t" in line:
        return []
    found = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            found.append((name, new + comment))
    return found


def elaboration_lines(lines):
    """Numbers of lines that only elaborate: constant functions and generate tests."""
    skipped = set()
    inside_function = False
    for number, line in enumerate(lines, start=1):
        code = strip_comment(line)
        if re.match(r"^\s*function\b", code):
            inside_function = True
        if inside_function or re.search(r"\bbegin\s*:\s*gen_", code):
            skipped.add(number)
        if re.match(r"^\s*endfunction\b", code):
            inside_function = False
    return skipped


def kind_of(line):
    code = strip_comment(line)
    if CONTROL_SYNTAX.search(code) or CONTROL_NAMES.search(code):
        return "control"
    return "data"


def random_source(seed):
    """A file of reproducible random bytes for shuf."""
    handle = tempfile.NamedTemporaryFile(delete=False)
    stream = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", "pass:" + seed, "-nosalt", "-pbkdf2"],
        input=bytes(1 << 16), stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, check=True)
    handle.write(stream.stdout)
    handle.close()
    return handle.name


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    source = random_source(seed)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=" + source],
            input="\n".join(items) + "\n", stdout=subprocess.PIPE, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.split()


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as table:
            for number, text in enumerate(table):
                fields = text.rstrip("\n").split("\t")
                if number == 0 or not fields[0]:
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def changed_lines(path, ref):
    """Numbers of the lines of path that are added or changed since the git ref."""
    diff = subprocess.run(["git", "diff", "--no-color", "--ignore-all-space", "-U0", ref, "--", path],
                          stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    if diff.returncode != 0:
        sys.exit(f"draw_mutants: git diff {ref} failed for {path}: {diff.stderr.strip()}")
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.MULTILINE):
        start = int(hunk.group(1))
        length = 1 if hunk.group(2) is None else int(hunk.group(2))
        numbers.update(range(start, start + length))
    return numbers


def current_place(row):
    """Where a row applies now, found by its text when edits above have moved it."""
    try:
        with open(row["file"]) as source:
            lines = source.read().split("\n")
    except OSError:
        return (row["file"], row["line"])
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return (row["file"], row["line"])
    matches = [index for index, line in enumerate(lines, start=1) if line == row["old"]]
    if len(matches) == 1:
        return (row["file"], str(matches[0]))
    return (row["file"], row["line"])


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", help="test that runs each drawn line")
    parser.add_argument("--file-test", action="append", default=[],
                        help="FILE=TEST, the test for one file of the unit")
    parser.add_argument("--files", nargs="*", help="draw only from these files of the unit")
    parser.add_argument("--changed-since", metavar="REF",
                        help="draw only lines added or changed since this git ref")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    unit_dir = os.path.join("rtl", args.unit)
    if not os.path.isdir(unit_dir):
        sys.exit(f"draw_mutants: no unit folder {unit_dir}")
    file_tests = dict(pair.split("=", 1) for pair in args.file_test)

    rows = read_table(args.table)
    taken = {current_place(row) for row in rows}

    # Collect the candidate lines of the unit
    names = sorted(name for name in os.listdir(unit_dir) if name.endswith(".sv"))
    if args.files:
        names = [name for name in names if name in args.files]
    candidates = {"control": [], "data": []}
    for name in names:
        path = os.path.join(unit_dir, name)
        with open(path) as source:
            lines = source.read().split("\n")
        skipped = elaboration_lines(lines)
        changed = changed_lines(path, args.changed_since) if args.changed_since else None
        for number, line in enumerate(lines, start=1):
            if changed is not None and number not in changed:
                continue
            if number in skipped or (path, str(number)) in taken or not mutations(line):
                continue
            candidates[kind_of(line)].append(f"{path}:{number}")

    # Draw half the lines from control logic, the rest from data
    control_count = (args.count + 1) // 2
    drawn = shuf(candidates["control"], control_count, f"lavenham-{args.unit}-control")
    drawn += shuf(candidates["data"], args.count - len(drawn), f"lavenham-{args.unit}-data")
    if len(drawn) < args.count:
        print(f"draw_mutants: only {len(drawn)} candidate lines left in {unit_dir}")

    # Pick each line's operator and append the rows
    # Numbers are never reused, also after a row has left the table
    last_path = os.path.join(os.path.dirname(args.table), "last_drawn.txt")
    last_drawn = 0
    if os.path.exists(last_path):
        with open(last_path) as last_file:
            last_drawn = int(last_file.read().strip()[1:])
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + [last_drawn])
    new_rows = []
    for place in drawn:
        path, number = place.rsplit(":", 1)
        with open(path) as source:
            line = source.read().split("\n")[int(number) - 1]
        options = mutations(line)
        names_applicable = [name for name, _ in options]
        chosen = shuf(names_applicable, 1, f"lavenham-{place}")[0]
        new = dict(options)[chosen]
        test = file_tests.get(os.path.basename(path), args.test)
        if not test:
            sys.exit(f"draw_mutants: no test given for {path}")
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": args.unit, "file": path, "line": number,
            "old": line, "new": new, "kind": kind_of(line), "test": test})
        print(f"M{next_id:03d} {place} {chosen} [{kind_of(line)}] -> {test}")
        next_id += 1

    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    if new_rows:
        with open(last_path, "w") as last_file:
            last_file.write(new_rows[-1]["id"] + "\n")
    print(f"draw_mutants: {len(new_rows)} rows appended to {args.table}")


if __name__ == "__main__":
    main()
