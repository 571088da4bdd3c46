#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merged line and branch coverage of the RTL
# =============================================================================

import argparse
import collections
import pathlib
import re
import subprocess
import sys

import summarize

RTL_ROOT = "rtl/"
RTL_SKIP = ("rtl/macros/",)
EXCLUSION_LINE = re.compile(r"^(\S+?):(\d+)(?:-(\d+))?(?::(line|branch))?\s+(\S.*)$")


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def merge(data_files, merged):
    command = ["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("merge failed: " + result.stderr.strip())


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            fields = {}
            for part in match.group(1).split("\x01"):
                if "\x02" in part:
                    key, value = part.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def kind_of(point):
    page = point.get("page", "")
    if page.startswith("v_line/"):
        return "line"
    if page.startswith("v_branch/"):
        return "branch"
    if page.startswith(("v_user/", "v_covergroup/")):
        return "cover"
    return None


def source_path(name, root):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(root)
        except ValueError:
            return str(path)
    return path.as_posix()


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION_LINE.match(text)
        if not match:
            sys.exit(f"{path}:{number}: exclusion needs 'file:line[-line][:kind] reason'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rules.append({
            "where": f"{path}:{number}",
            "file": match.group(1),
            "lines": range(first, last + 1),
            "kind": match.group(4),
            "reason": match.group(5),
            "used": 0,
        })
    return rules


def excluded(rules, kind, file, line):
    for rule in rules:
        if rule["file"] == file and line in rule["lines"] and rule["kind"] in (None, kind):
            rule["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Run status
# -----------------------------------------------------------------------------
def read_status(folder):
    runs = {}
    for path in sorted(pathlib.Path(folder).glob("*")):
        words = path.read_text().split() + ["FAIL", "0"]
        runs[path.name] = (words[0], int(words[1]) if words[1].isdigit() else 0)
    return runs


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--min", type=float, required=True, help="percent")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--status", required=True, help="folder of run results")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--expect", type=int, required=True, help="number of runs")
    parser.add_argument("--known", help="known-issues document naming failing tests")
    parser.add_argument("--runs", help="folder of the runs' logs")
    parser.add_argument("--sim-error", help="regular expression of a simulation log's error lines")
    parser.add_argument("data", nargs="*")
    args = parser.parse_args()

    root = pathlib.Path.cwd().resolve()
    problems = []

    runs = read_status(args.status)
    if len(runs) != args.expect:
        problems.append(f"{len(runs)} run results for {args.expect} runs")
    failed = [name for name, (state, _) in runs.items() if state != "PASS"]
    # A failing test listed as a known issue still counts its coverage, when it
    # fails only on the checks that its entry names
    listed = summarize.listed_failures(args.known) if args.known else {}
    error_line = re.compile(args.sim_error) if args.sim_error else None
    for name in failed:
        stem, kind = name.rsplit(".", 1)
        test = f"{kind}-{stem}"
        if test not in listed:
            problems.append(f"run {name} failed")
            continue
        try:
            if kind != "case" or not args.runs or error_line is None:
                raise summarize.Rejected("no reading of its logs for a listed run of this kind")
            outdir = pathlib.Path(args.runs) / name
            checks = summarize.judge_listed(
                listed[test], lambda: summarize.case_failures(outdir, error_line))
            print(f"known issue, fails as listed: {test} ({', '.join(checks)})")
        except summarize.Rejected as reason:
            problems.append(f"run {name} failed, listed as a known issue, but {reason}")

    if len(args.data) != args.expect:
        problems.append(f"{len(args.data)} coverage files for {args.expect} runs")
    if not args.data:
        sys.exit("no coverage data")
    merge(args.data, args.merged)

    # Points of one module are merged over its instances
    merged = collections.defaultdict(int)
    for point in read_points(args.merged):
        kind = kind_of(point)
        if kind is None:
            problems.append(f"unknown coverage point {point.get('page')}")
            continue
        file = source_path(point.get("f", ""), root)
        where = (kind, file, int(point.get("l", 0)), point.get("n", ""),
                 point.get("o", point.get("bin", "")), point.get("page", ""))
        if kind == "cover":
            where += (point.get("h", ""),)
        merged[where] += point["count"]

    rules = read_exclusions(args.exclusions)
    table = collections.defaultdict(lambda: collections.Counter())
    misses = []
    covers = collections.Counter()
    cover_misses = []
    for (kind, file, line, *rest), count in sorted(merged.items()):
        if kind == "cover":
            covers["total"] += 1
            covers["hit"] += count > 0
            if count == 0:
                cover_misses.append(f"{file}:{line} {rest[-1]}")
            continue
        if not file.startswith(RTL_ROOT) or file.startswith(RTL_SKIP):
            continue
        if excluded(rules, kind, file, line):
            table[file][kind + "_excluded"] += 1
            continue
        table[file][kind + "_total"] += 1
        if count > 0:
            table[file][kind + "_hit"] += 1
        else:
            misses.append(f"{file}:{line} {kind} {rest[1]}")

    for rule in rules:
        if rule["used"] == 0:
            problems.append(f"{rule['where']}: exclusion matches no point")

    # Table per source file
    print(f"{'File':44} {'Lines':>14} {'%':>6} {'Branches':>14} {'%':>6} {'Excl':>5}")
    sums = collections.Counter()
    for file in sorted(table):
        row = table[file]
        sums.update(row)
        print(f"{file:44} "
              f"{row['line_hit']:>6}/{row['line_total']:<7} {percent(row['line_hit'], row['line_total']):6.1f} "
              f"{row['branch_hit']:>6}/{row['branch_total']:<7} {percent(row['branch_hit'], row['branch_total']):6.1f} "
              f"{row['line_excluded'] + row['branch_excluded']:>5}")
    line_figure = percent(sums["line_hit"], sums["line_total"])
    branch_figure = percent(sums["branch_hit"], sums["branch_total"])
    print(f"{'Total':44} "
          f"{sums['line_hit']:>6}/{sums['line_total']:<7} {line_figure:6.1f} "
          f"{sums['branch_hit']:>6}/{sums['branch_total']:<7} {branch_figure:6.1f} "
          f"{sums['line_excluded'] + sums['branch_excluded']:>5}")
    if not table:
        problems.append("no RTL coverage points")

    pathlib.Path(args.merged).with_suffix(".misses").write_text("\n".join(misses) + "\n")
    print()
    print(f"cover points   {covers['hit']}/{covers['total']} hit")
    for miss in cover_misses:
        print(f"  not hit      {miss}")
    print()
    print(f"{'Run':36} {'Result':>6} {'Seconds':>8}")
    for name, (state, seconds) in runs.items():
        print(f"{name:36} {state:>6} {seconds:>8}")
    print()
    print(f"runs           {len(runs) - len(failed)}/{len(runs)} passed")
    print(f"line coverage   {line_figure:.1f} % (minimum {args.min:.1f} %)")
    print(f"branch coverage {branch_figure:.1f} % (minimum {args.min:.1f} %)")

    if line_figure < args.min:
        problems.append(f"line coverage {line_figure:.1f} % below {args.min:.1f} %")
    if branch_figure < args.min:
        problems.append(f"branch coverage {branch_figure:.1f} % below {args.min:.1f} %")
    if covers["total"] == 0:
        problems.append("no cover points")
    if cover_misses:
        problems.append(f"{len(cover_misses)} cover points not hit")
    for problem in problems:
        print("FAIL " + problem)
    print("coverage: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
