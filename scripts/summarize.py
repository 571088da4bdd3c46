#!/usr/bin/env python3
# =============================================================================
# summarize.py : test results against the known-issues list
# =============================================================================

import pathlib
import re
import sys


def known_failures(document):
    text = pathlib.Path(document).read_text() if pathlib.Path(document).exists() else ""
    return set(re.findall(r"``test:([A-Za-z0-9_.-]+)``", text))


def figures(results):
    folder = results.parent / "figures"
    if not folder.is_dir():
        return []
    return [line for path in sorted(folder.iterdir()) for line in path.read_text().splitlines()]


def main():
    results = pathlib.Path(sys.argv[1])
    known = known_failures(sys.argv[2])
    statuses = {path.name: path.read_text().strip() for path in sorted(results.iterdir())}

    if not statuses:
        print("no test ran")
        print("0 passed, 1 failed")
        return 1

    passed = [name for name, status in statuses.items() if status == "PASS"]
    failed = [name for name, status in statuses.items() if status != "PASS"]
    expected = [name for name in failed if name in known]
    unexpected = [name for name in failed if name not in known]
    fixed = [name for name in passed if name in known]

    for name in expected:
        print(f"known issue, fails as listed: {name}")
    for name in fixed:
        print(f"listed as a known issue but passes: {name}")
    for name in unexpected:
        print(f"FAILED: {name}")

    for line in figures(results):
        print(line)
    print(f"{len(passed)} passed, {len(unexpected)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
