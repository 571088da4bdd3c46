#!/usr/bin/env python3
# =============================================================================
# summarize.py : test results against the known-issues list
# =============================================================================

import argparse
import pathlib
import re
import sys

LISTED = re.compile(r"``test:([A-Za-z0-9_.-]+)``")
EXPECTED = re.compile(r"``fails: ([^`]+)``")
COUNT_LINE = re.compile(r"^(\d+) passed, (\d+) failed$")
TESTBENCH_CHECK = re.compile(r"\bcycle \d+: (.+)$")
TESTBENCH_CLOSE = re.compile(r"\b(\d+) checks failed$")
TESTBENCH_PREFIX = "testbench "

# Lines that a checker prints for the record besides its verdicts
CHECK_RECORD = re.compile(r"^(PASS|INFO|FIGURE) ")
STRESS_RECORD = re.compile(r"^(event |jobs by kind and outcome: |packets with lost symbols "
                           r"|judged by BER: )")
ACQ_RECORD = re.compile(r"^(group +bursts |\S+ +\d+ (rtl|float|known) |     \S)")

# The testbench prints at most this many of its failed checks
TESTBENCH_MESSAGE_LIMIT = 50


class Rejected(Exception):
    pass


# -----------------------------------------------------------------------------
# Known-issues list
# -----------------------------------------------------------------------------
def listed_failures(document):
    """Failing checks named by each test of section 1, the failing tests."""
    text = pathlib.Path(document).read_text()
    match = re.search(r"^1 Failing tests\n=+\n(.*?)^2 [^\n]*\n=+\n", text, re.S | re.M)
    if not match:
        raise SystemExit(f"{document}: no section 1 of failing tests")
    listed = {}
    for row in re.split(r"^   \* - ", match.group(1), flags=re.M)[1:]:
        names = LISTED.findall(row)
        checks = [" ".join(check.split()) for check in EXPECTED.findall(row)]
        for name in names:
            listed[name] = checks
    return listed


# -----------------------------------------------------------------------------
# Log readers, each giving the failed checks of one run
# -----------------------------------------------------------------------------
def read_log(path):
    if not path.is_file():
        raise Rejected(f"{path} missing")
    return path.read_text(errors="replace").splitlines()


def checker_failures(path, record=None):
    """FAIL lines of check.py, stress_check.py or acq_stats.py, which close with
    their own count. Other lines must be of a kind the checker prints."""
    lines = read_log(path)
    failures = []
    count = None
    for line in lines:
        if line.startswith("FAIL "):
            failures.append(("check", line[5:].split(": ", 1)[0]))
        elif COUNT_LINE.match(line):
            count = COUNT_LINE.match(line)
        elif not CHECK_RECORD.match(line) and not (record and record.match(line)):
            raise Rejected(f"{path}: unexpected line '{line[:80]}'")
    if count is None:
        raise Rejected(f"{path}: no closing count, the checker did not finish")
    if int(count.group(2)) != len(failures):
        raise Rejected(f"{path}: {count.group(2)} failed in the count, "
                       f"{len(failures)} FAIL lines")
    return failures


def simulator_failures(path, error_line):
    """Failed checks of the testbench. Any other error of the simulator (an
    assertion, a fatal stop) rejects the run, as does a run that did not reach
    the testbench's closing count (a watchdog is itself a failed check)."""
    lines = read_log(path)
    counts = [COUNT_LINE.match(line) for line in lines if COUNT_LINE.match(line)]
    if len(counts) != 1:
        raise Rejected(f"{path}: no closing count of the testbench")
    failed = int(counts[0].group(2))
    failures = []
    for line in lines:
        if not error_line.search(line):
            continue
        check = TESTBENCH_CHECK.search(line)
        close = TESTBENCH_CLOSE.search(line)
        if check:
            failures.append(("testbench", check.group(1)))
        elif close and int(close.group(1)) == failed:
            continue
        else:
            raise Rejected(f"{path}: simulator error '{line.strip()[:100]}'")
    if failed > TESTBENCH_MESSAGE_LIMIT or len(failures) != failed:
        raise Rejected(f"{path}: {failed} failed checks, {len(failures)} of them printed")
    return failures


def evm_stats_failures(path, name):
    """Groups of evm_report.py stats, one verdict per criterion."""
    lines = read_log(path)
    failures = []
    verdicts = 0
    for line in lines:
        if line.startswith(f"{name} burst: "):
            continue
        match = re.match(rf"^{re.escape(name)} (.+?): (PASS |FAIL )?(.*)$", line)
        if not match:
            raise Rejected(f"{path}: unexpected line '{line[:80]}'")
        if match.group(2) == "FAIL ":
            failures.append(("summary", f"{match.group(1)}: {match.group(3)}"))
        verdicts += match.group(2) is not None
    if verdicts == 0:
        raise Rejected(f"{path}: no verdict")
    return failures


def stream_evm_failures(path, name):
    lines = read_log(path)
    match = re.match(rf"^{re.escape(name)} EVM against float: .*, (\d+) failed$",
                     lines[0] if len(lines) == 1 else "")
    if not match:
        raise Rejected(f"{path}: no verdict")
    return [("summary", "EVM against float")] if int(match.group(1)) else []


def fresh(first, later):
    """The later step wrote its log after the earlier one, so it ran in this run."""
    if not later.is_file() or later.stat().st_mtime < first.stat().st_mtime:
        raise Rejected(f"{later} was not written after {first.name}")


def case_failures(outdir, error_line):
    """Failed checks of a top-level case: the testbench's, or when the simulation
    passed its own checks, those of check.py, which runs only after such a run."""
    gen = outdir / "gen.log"
    sim = outdir / "sim.log"
    read_log(gen)
    fresh(gen, sim)
    failures = simulator_failures(sim, error_line)
    if failures:
        return failures
    check = outdir / "check.log"
    fresh(sim, check)
    return checker_failures(check)


def run_failures(name, build, error_line):
    """Failed checks of one run, read from the logs that its make target leaves."""
    kind, _, stem = name.partition("-")
    if kind in ("case", "random") and stem:
        return case_failures(build / {"case": "cases", "random": "random"}[kind] / stem,
                             error_line)
    if kind == "stream" and stem:
        outdir = build / "streams" / stem
        failures = case_failures(outdir, error_line)
        if any(source == "testbench" for source, _ in failures):
            return failures
        evm = outdir / "evm.log"
        fresh(outdir / "check.log", evm)
        return failures + stream_evm_failures(evm, name)
    if kind == "stress" and stem:
        # The stress checker also runs after a failed simulation
        outdir = build / "stress" / stem
        gen, sim, check = outdir / "gen.log", outdir / "sim.log", outdir / "check.log"
        read_log(gen)
        fresh(gen, sim)
        fresh(sim, check)
        return simulator_failures(sim, error_line) + checker_failures(check, STRESS_RECORD)
    if name.startswith("acq_stats"):
        return checker_failures(build / f"{name}.log", ACQ_RECORD)
    if name.startswith("evm_stats"):
        return evm_stats_failures(build / f"{name}.log", name)
    raise Rejected("no reading of its logs for a listed test of this kind")


# -----------------------------------------------------------------------------
# Judgement of a listed test
# -----------------------------------------------------------------------------
def named(failure, checks):
    """The entry's check that covers one failure. A checker's FAIL line is named
    by its whole label, the others by the start of their text."""
    source, text = failure
    for check in checks:
        if source == "check":
            if text == check:
                return check
            continue
        wanted = check
        if source == "testbench":
            if not check.startswith(TESTBENCH_PREFIX):
                continue
            wanted = check[len(TESTBENCH_PREFIX):]
        if text == wanted or text.startswith((wanted + " ", wanted + ":")):
            return check
    return None


def judge(failures, checks):
    """Names of the listed checks that failed, or Rejected."""
    if not failures:
        raise Rejected("no check of its logs failed")
    seen = []
    for failure in failures:
        check = named(failure, checks)
        if check is None:
            label = TESTBENCH_PREFIX + failure[1] if failure[0] == "testbench" else failure[1]
            raise Rejected(f"unlisted failure '{label[:100]}'")
        if check not in seen:
            seen.append(check)
    return seen


def judge_listed(checks, read_failures):
    """Judges a failed run that the known-issues list names."""
    if not checks:
        raise Rejected("its entry names no failing check")
    return judge(read_failures(), checks)


def figures(build):
    folder = build / "figures"
    if not folder.is_dir():
        return []
    return [line for path in sorted(folder.iterdir()) for line in path.read_text().splitlines()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", help="folder of PASS or FAIL per test")
    parser.add_argument("known", help="known-issues list")
    parser.add_argument("--sim-error", required=True,
                        help="regular expression of a simulator log's error lines")
    args = parser.parse_args()

    results = pathlib.Path(args.results)
    build = results.parent
    listed = listed_failures(args.known)
    error_line = re.compile(args.sim_error)
    statuses = {path.name: path.read_text().strip() for path in sorted(results.iterdir())}

    if not statuses:
        print("no test ran")
        print("0 passed, 1 failed")
        return 1

    passed = [name for name, status in statuses.items() if status == "PASS"]
    failed = [name for name, status in statuses.items() if status != "PASS"]
    unexpected = []
    for name in failed:
        if name not in listed:
            unexpected.append(f"FAILED: {name}")
            continue
        try:
            checks = judge_listed(listed[name],
                                  lambda: run_failures(name, build, error_line))
            print(f"known issue, fails as listed: {name} ({', '.join(checks)})")
        except Rejected as reason:
            unexpected.append(f"FAILED: {name}, listed as a known issue, but {reason}")
    for name in passed:
        if name in listed:
            print(f"listed as a known issue but passes: {name}")
    for line in unexpected:
        print(line)

    for line in figures(build):
        print(line)
    print(f"{len(passed)} passed, {len(unexpected)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
