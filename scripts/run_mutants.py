#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the mutation table.

Every row is applied to its own copy of the last commit, never to the
product, and the table must be committed as it stands. A row is killed when
its test fails there and passes on an unchanged copy. A build error or a
wall-clock time-out is no kill. Survivors fail the run unless they are
proved equivalent or the waiver file names them with a reason.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import tempfile


def read_rows(table):
    rows = []
    for line in pathlib.Path(table).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        identifier, name, number, kind, test, old, new = line.split("\t")
        rows.append(dict(id=identifier, file=name, line=int(number), kind=kind, test=test,
                         old=old, new=new))
    return rows


def read_waivers(path):
    waivers = {}
    if pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line and not line.startswith("#"):
                identifier, reason = line.split("\t", 1)
                waivers[identifier] = reason
    return waivers


def copy_tree(root, destination):
    """The last commit, so that work in progress in the tree takes no part."""
    archive = subprocess.run(["git", "archive", "--format=tar", "HEAD"], cwd=root,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(destination)], input=archive, check=True)


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


# A compile error of the simulator, as opposed to a failed check at run time
COMPILE_ERROR = re.compile(r"^\S+:\d+: error:", re.M)


# First line of a log that tells why a test failed
FAILURE_LINE = re.compile(r"^(FAIL\b.*|.*(ERROR:|%Error|watchdog|\b[1-9][0-9]* failed).*)$", re.M)


def run_test(copy, test, timeout):
    """Runs one test in a copy. Returns killed/survived for a test that ran, or
    the reason it did not, and the first line of its logs that tells a failure."""
    build = copy / "build"
    try:
        subprocess.run(["make", "--no-print-directory", f"BUILD={build}", test],
                       cwd=copy, capture_output=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out", ""
    result = build / "results" / test
    if not result.exists():
        return "no result", ""
    kind, name = test.split("-", 1)
    folder = build / ("unit" if kind == "unit" else "cases") / name
    log = folder / "sim.log"
    if log.exists() and COMPILE_ERROR.search(log.read_text(errors="replace")):
        return "no build", ""
    if result.read_text().strip() != "FAIL":
        return "passed", ""
    evidence = ""
    for name in ("sim.log", "check.log", "gen.log"):
        path = folder / name
        match = FAILURE_LINE.search(path.read_text(errors="replace")) if path.exists() else None
        if match:
            evidence = match.group(0).strip()[:100]
            break
    return "failed", evidence


def run_baseline(root, test, timeout):
    """The test on an unchanged copy. A test that fails there kills nothing."""
    with tempfile.TemporaryDirectory(prefix=f"mutant_base_{test}_") as folder:
        copy = pathlib.Path(folder)
        copy_tree(root, copy)
        return test, run_test(copy, test, timeout)[0]


def run_row(root, row, timeout):
    with tempfile.TemporaryDirectory(prefix=f"mutant_{row['id']}_") as folder:
        copy = pathlib.Path(folder)
        copy_tree(root, copy)
        if not apply(copy, row):
            return row, "line gone"
        if not builds(copy, row["test"]):
            return row, "no build"
        outcome, evidence = run_test(copy, row["test"], timeout)
        row["evidence"] = evidence
        return row, {"failed": "killed", "passed": "survived"}.get(outcome, outcome)


EQUIVALENCE_SCRIPT = """[gold]
read_slang {package} gold.sv --top {top}
prep -top {top}

[gate]
read_slang {package} gate.sv --top {top}
prep -top {top}

[strategy simple]
use sat
depth 5
"""


def prove_equivalent(root, row, timeout):
    """A survivor listed as equivalent must be proved so by eqy on its module."""
    with tempfile.TemporaryDirectory(prefix=f"mutant_{row['id']}_eqy_") as folder:
        work = pathlib.Path(folder)
        source = root / row["file"]
        lines = subprocess.run(["git", "show", f"HEAD:{row['file']}"], cwd=root,
                               capture_output=True, text=True,
                               check=True).stdout.splitlines(keepends=True)
        index = row["line"] - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            return row, "line gone"
        (work / "gold.sv").write_text("".join(lines))
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        (work / "gate.sv").write_text("".join(lines))
        (work / "pcn_pkg.sv").write_text(subprocess.run(
            ["git", "show", "HEAD:rtl/common/pcn_pkg.sv"], cwd=root, capture_output=True,
            text=True, check=True).stdout)
        (work / "proof.eqy").write_text(EQUIVALENCE_SCRIPT.format(
            package=work / "pcn_pkg.sv", top=source.stem))
        try:
            result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, capture_output=True,
                                    text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return row, "proof time-out"
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        return row, "equivalent" if proved else "not proved"


def builds(copy, test):
    kind, name = test.split("-", 1)
    if kind == "unit":
        file_list, top = f"dv/unit/{name}/files.f", f"tb_{name}"
    else:
        file_list, top = "dv/tb/tb.f", "tb_top"
    check = subprocess.run(["slang", "--top", top, "-f", file_list, "--error-limit", "1"],
                           cwd=copy, capture_output=True)
    return check.returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--tests", default="dv/mutants/ci_tests.txt",
                        help="tests whose mutants run; the others are listed only")
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2))),
                        help="rows run at once (default MUTANT_JOBS, else half the cores)")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="comma-separated row ids to run")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv",
                        help="rows proved equivalent instead of killed")
    arguments = parser.parse_args()

    root = pathlib.Path(".").resolve()
    committed = subprocess.run(["git", "show", f"HEAD:{arguments.table}"], cwd=root,
                               capture_output=True, text=True)
    if committed.returncode != 0 or committed.stdout != pathlib.Path(arguments.table).read_text():
        print(f"{arguments.table} differs from the last commit: commit the table before a run")
        print("0 passed, 1 failed")
        return 1
    rows = read_rows(arguments.table)
    waivers = read_waivers(arguments.waivers)
    tests = set(pathlib.Path(arguments.tests).read_text().split()) \
        if pathlib.Path(arguments.tests).exists() else set()
    selected = [row for row in rows if row["test"] in tests]
    if arguments.only:
        wanted = set(arguments.only.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    if not selected:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1

    equivalent = read_waivers(arguments.equivalent)
    if len(waivers) > 2 or not all(reason.strip() for reason in waivers.values()):
        print("at most two survivors may be waived, each with its reason")
        print("0 passed, 1 failed")
        return 1
    baseline_tests = sorted({row["test"] for row in selected if row["id"] not in equivalent})
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        baselines = [pool.submit(run_baseline, root, test, arguments.timeout)
                     for test in baseline_tests]
        futures = [pool.submit(prove_equivalent if row["id"] in equivalent else run_row,
                               root, row, arguments.timeout) for row in selected]
        baseline = dict(future.result() for future in baselines)
        for future in concurrent.futures.as_completed(futures):
            outcomes.append(future.result())

    # A kill counts only against a test that passes on the unchanged tree
    for test, outcome in baseline.items():
        print(f"baseline {test:<24} {outcome}")
    outcomes = [(row, "baseline " + baseline[row["test"]])
                if row["test"] in baseline and baseline[row["test"]] != "passed"
                and outcome == "killed" else (row, outcome)
                for row, outcome in outcomes]

    passed = failed = 0
    for row, outcome in sorted(outcomes, key=lambda item: item[0]["id"]):
        waived = row["id"] in waivers
        good = outcome in ("killed", "equivalent") or (outcome == "survived" and waived)
        passed += good
        failed += not good
        note = f" (waived: {waivers[row['id']]})" if waived and outcome == "survived" else ""
        print(f"{row['id']}  {row['test']:<20} {row['kind']:<8} {outcome}{note}  "
              f"{row['file']}:{row['line']}")
        if outcome == "killed" and row.get("evidence"):
            print(f"     {row['evidence']}")
    waiting = [row for row in rows if row["test"] not in tests]
    print(f"{len(waiting)} rows wait for their unit's tests")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
