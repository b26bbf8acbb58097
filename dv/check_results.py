#!/usr/bin/env python3
# =============================================================================
# check_results.py
# Fail a cocotb run on any unexpected failure or no test
# =============================================================================
"""Reads cocotb result files and prints one 'N passed, N failed' line.

Every error line of the run's sim.log counts as a failure: a failed
assertion of the project's macros, a failed assertion without an action
block, and a plain $error or $fatal. Tests named in dv/known_failures.txt,
and assertions named there as assert:NAME, are reported but do not fail the
run.
"""

import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


# The simulator reports every error on a line of its own; the project's
# assertion macros name the assertion in it
ERROR_LINE = re.compile(r"^(ERROR|FATAL): ")
ASSERTION = re.compile(r"^ERROR: .*: assertion (\S+) failed")


def load_known(path):
    known = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)
    return known


def main():
    known = load_known(Path(__file__).resolve().parent / "known_failures.txt")
    passed = failed = known_failed = 0
    problems = []
    for name in sys.argv[1:]:
        path = Path(name)
        if not path.exists():
            problems.append(f"{name}: no results file (simulator crash or build error)")
            continue
        cases = ET.parse(path).getroot().iter("testcase")
        count = 0
        for case in cases:
            count += 1
            test = case.get("name")
            bad = case.find("failure") is not None or case.find("error") is not None
            if case.find("skipped") is not None:
                problems.append(f"{test}: skipped")
            elif not bad:
                passed += 1
            elif test in known:
                known_failed += 1
                print(f"known failure: {test}")
            else:
                failed += 1
                print(f"FAILED: {test}")
        if count == 0:
            problems.append(f"{name}: no test ran")
        log = path.with_name("sim.log")
        for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
            if ERROR_LINE.match(line) is None:
                continue
            match = ASSERTION.match(line)
            if match is not None and f"assert:{match.group(1)}" in known:
                known_failed += 1
                print(f"known failure: {line.strip()}")
            else:
                failed += 1
                print(f"FAILED: {line.strip()}")
    for problem in problems:
        print(f"ERROR: {problem}")
    print(f"{passed} passed, {failed + known_failed} failed")
    if known_failed:
        print(f"({known_failed} of the failures are listed known issues)")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
