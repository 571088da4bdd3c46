#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines and faults into the table
# =============================================================================
"""Draw one-line RTL faults for the mutation run.

Lines are drawn with shuf from the units' RTL, half from control logic and
half from data paths, and each gets a fault from a fixed operator list. New
rows are appended to the table; rows already in it are never redrawn.
"""

import argparse
import difflib
import hashlib
import pathlib
import re
import subprocess
import sys

TABLE_HEADER = (
    "# Deliberate test bugs. Each row is applied to a copy of the tree by\n"
    "# scripts/run_mutants.py and must be caught by the test it names.\n"
    "# Columns: id, file, line, kind, test, old text, new text (tab separated).\n"
)

# Fixed operator list, in the order the faults are tried
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|ptr|pointer|pending|busy|enable|first|final|last|lost|done|"
    r"full|empty|abort|flush|start|stall|phase|slot|tag|window|release|push|pop|armed|hold"
)

SKIP_LINE = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|"
    r"wire|reg|genvar|function|endfunction|task|endtask|case|endcase|default|begin|end|"
    r"else\s*$|for\s*\(|if\s*\(|always|assert|assume|cover|a_|c_|\)|\.)"
)

# Unit tests that catch faults in each file, by file name prefix
TEST_OF_PREFIX = [
    ("pcn_fine", "unit-fine"),
    ("pcn_cordic", "unit-cordic"),
    ("pcn_fft", "unit-fft"),
    ("pcn_specbuf", "unit-specbuf"),
    ("pcn_reader", "unit-reader"),
    ("pcn_nco", "unit-reader"),
    ("pcn_ifo", "unit-ifo"),
    ("pcn_log2", "unit-ifo"),
    ("pcn_chest", "unit-chest"),
    ("pcn_track", "unit-chest"),
    ("pcn_mrc", "unit-demap"),
    ("pcn_recip", "unit-demap"),
    ("pcn_demap", "unit-demap"),
    ("pcn_llr_out", "unit-demap"),
    ("pcn_csr", "unit-csr"),
    ("pcn_capture", "unit-capture"),
    ("pcn_condition", "unit-capture"),
    ("pcn_listen", "unit-capture"),
    ("pcn_frontend", "unit-capture"),
    ("pcn_fe_", "unit-capture"),
    ("pcn_agc", "unit-capture"),
    ("pcn_gain", "unit-capture"),
    ("pcn_sequencer", "case-second_burst_n1"),
    ("pcn_job_queue", "case-queue_full"),
]


def test_for(path):
    for prefix, test in TEST_OF_PREFIX:
        if path.name.startswith(prefix):
            return test
    return None


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_assertions = False
    for number, text in enumerate(lines, start=1):
        if text.strip().startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if text.strip().startswith("`endif"):
                in_assertions = False
            continue
        if SKIP_LINE.match(text):
            continue
        if not any(old in text for old, _ in OPERATORS):
            continue
        code = text.split("//")[0]
        if not code.strip() or "<=" not in code and "=" not in code:
            continue
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        yield number, text, kind


def fault_for(text, key):
    code = text.split("//")[0]
    options = []
    for old, new in OPERATORS:
        if old == "!" and ("!=" in code or "!" not in code):
            continue
        if old == " < " and " <= " in code:
            continue
        if old in code:
            options.append((old, new))
    if not options:
        return None
    digest = int(hashlib.sha256(key.encode()).hexdigest(), 16)
    old, new = options[digest % len(options)]
    position = code.index(old)
    return text[:position] + new + text[position + len(old):]


def shuf(items, seed):
    """Whole pool in shuf's order. Its first n lines are what shuf -n n gives."""
    if not items:
        return []
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input="\n".join(sorted(items)) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def git_lines(commit, name):
    result = subprocess.run(["git", "show", f"{commit}:{name}"], capture_output=True, text=True)
    return result.stdout.splitlines() if result.returncode == 0 else None


def table_commit(table):
    result = subprocess.run(["git", "log", "-1", "--format=%H", "--", str(table)],
                            capture_output=True, text=True)
    return result.stdout.strip() or None


def earlier_identifiers(table):
    """Every row identifier the table has held, so that none is used twice."""
    result = subprocess.run(["git", "log", "-p", "--format=", "--", str(table)],
                            capture_output=True, text=True)
    return [int(match) for match in re.findall(r"^[-+ ]M(\d+)\t", result.stdout, re.M)]


def follow_diff(old_lines, new_lines, number):
    """Line of new_lines that the diff pairs with line number of old_lines."""
    matcher = difflib.SequenceMatcher(None, old_lines, new_lines, autojunk=False)
    for tag, old_first, old_last, new_first, _ in matcher.get_opcodes():
        if tag == "equal" and old_first < number <= old_last:
            return new_first + number - old_first
    return None


def relocate(rows, commit):
    """Follows each row's line to where the RTL moved it. Text that stands once
    in its file is followed directly. Text that stands more than once is
    followed through the diff from the file as the table's last commit saw it.
    A row whose line is gone leaves the table."""
    kept, dropped = [], []
    for row in rows:
        fields = row.split("\t")
        path = pathlib.Path(fields[1])
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(fields[2])
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == fields[5]]
        if len(places) == 1:
            fields[2] = str(places[0])
        elif len(places) > 1:
            old_lines = git_lines(commit, fields[1]) if commit else None
            if old_lines is None or not (0 < number <= len(old_lines)
                                         and old_lines[number - 1].strip() == fields[5]):
                if number not in places:
                    dropped.append(fields[0])
                    continue
            else:
                moved = follow_diff(old_lines, lines, number)
                if moved not in places:
                    dropped.append(fields[0])
                    continue
                fields[2] = str(moved)
        else:
            dropped.append(fields[0])
            continue
        kept.append("\t".join(fields))
    return kept, dropped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="pecan")
    parser.add_argument("--relocate", action="store_true",
                        help="follow moved lines and drop rows whose line is gone")
    parser.add_argument("--history", default=None,
                        help="committed table whose history gives the base of --relocate "
                             "and the identifiers used so far (default: --table)")
    parser.add_argument("files", nargs="+")
    arguments = parser.parse_args()

    table = pathlib.Path(arguments.table)
    existing = []
    if table.exists():
        existing = [row for row in table.read_text().splitlines() if row and not row.startswith("#")]
    history = pathlib.Path(arguments.history or arguments.table)
    used = [int(row.split("\t")[0][1:]) for row in existing] + earlier_identifiers(history)
    next_number = 1 + max(used or [0])
    if arguments.relocate:
        existing, dropped = relocate(existing, table_commit(history))
        for identifier in dropped:
            print(f"{identifier} leaves the table: its line is gone")
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in existing}

    pool = {"control": [], "data": []}
    for name in arguments.files:
        path = pathlib.Path(name)
        if test_for(path) is None:
            continue
        for number, text, kind in candidate_lines(path):
            if (str(path), str(number)) not in taken:
                pool[kind].append(f"{path}:{number}")

    # Top each half back up to its share of the count
    held = {kind: sum(row.split("\t")[3] == kind for row in existing) for kind in pool}
    wanted = {
        "control": max(0, arguments.count // 2 + arguments.count % 2 - held["control"]),
        "data": max(0, arguments.count // 2 - held["data"]),
    }
    if not wanted["control"] and not wanted["data"]:
        print(f"table already holds {len(existing)} rows")

    rows = list(existing)
    for kind in ("control", "data"):
        added = 0
        for pick in shuf(pool[kind], f"{arguments.seed}-{kind}"):
            if added == wanted[kind]:
                break
            name, number = pick.rsplit(":", 1)
            path = pathlib.Path(name)
            text = path.read_text().splitlines()[int(number) - 1]
            mutated = fault_for(text, pick)
            if mutated is None or mutated == text:
                continue
            identifier = f"M{next_number:02d}"
            next_number += 1
            added += 1
            rows.append("\t".join([identifier, name, number, kind, test_for(path), text.strip(),
                                   mutated.strip()]))
        if added < wanted[kind]:
            print(f"only {added} of {wanted[kind]} {kind} lines could be drawn")

    table.parent.mkdir(parents=True, exist_ok=True)
    table.write_text(TABLE_HEADER + "\n".join(rows) + "\n")
    print(f"table holds {len(rows)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
