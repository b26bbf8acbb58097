#!/usr/bin/env python3
# =============================================================================
# lbist_report.py
# Logic test coverage per file and cover points
# =============================================================================
"""Reads Verilator coverage data of the logic test suites.

``lbist_report.py suite DIR`` checks one suite run: its cocotb results, every
error line of its log and its coverage file.

``lbist_report.py params -GNAME=VALUE ...`` prints the parameters again with
every decimal value as a sized literal, because Verilator reads a bare
decimal parameter value as a 32-bit integer.

``lbist_report.py report MERGED`` prints the line and branch figures of each
file of the logic test subsystem after ``lbist_exclusions.txt``, the shared
files that ``bgw_lbist_top`` builds included (TAP, synchronizers, register
port), and the hit count of every cover point in those files, in
``bgw_cover_lbist.sv`` and in the TAP's ``bgw_cover_tap.sv``. It
fails on a file under the target, an unhit cover point, an unused exclusion or
a subsystem file without coverage points.

Lines and branches are counted as by the block's own coverage report: a line
is a source line that a line or branch point lists, hit when one of its points
has a count, and a branch is one arm of a decision (an ``if`` arm and its
``else``, a ``?:`` arm, a ``case`` item with its ``default``, and the first
arm of an ``if``/``else if`` chain, which Verilator files as a line point of
kind ``elsif``).
"""

import argparse
import importlib.util
import re
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

# The block's coverage report reads the same files the same way. It is loaded
# by path, because its module name is also that of a Python package.
_spec = importlib.util.spec_from_file_location("bgw_coverage_report", HERE / "coverage.py")
_block_report = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_block_report)

read_points = _block_report.read_points
span = _block_report.expand
load_known = _block_report.load_known

TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0

# Files of the subsystem in its file list, by name: its own files and the
# shared ones that bgw_lbist_top builds (TAP, synchronizers, register port)
SUBSYSTEM = re.compile(r"^(bgw_lb_\w+|bgw_lbist_top|bgw_reg_port|bgw_clk_gate|bgw_clk_mux|"
                       r"bgw_tap|bgw_tap_core|bgw_sync|bgw_rst_sync|bgw_rst_sync_edge)\.sv$")
# Test plan cover points built in tb_lbist: the subsystem's own, and the TAP's,
# which bgw_cover_tap.sv binds into every bgw_tap
COVER_FILES = ("bgw_cover_lbist.sv", "bgw_cover_tap.sv")
FILE_LIST = ROOT / "rtl" / "bgw_lbist.f"
EXCLUSIONS = HERE / "lbist_exclusions.txt"
LABEL = "coverage-lbist"

# Files that give Verilator no line or branch point at all
NO_POINTS = {
    "bgw_lbist_top.sv": "continuous assignments and instances only",
    "bgw_lb_pshift_pkg.sv": "constant table only",
}

BRANCH_LINE_KINDS = {"case", "elsif"}
FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")
ERROR_LINE = re.compile(r"^\s*(?:\[\d+\]\s*)?%Error")


# -----------------------------------------------------------------------------
# Input files
# -----------------------------------------------------------------------------
def subsystem_files():
    names = []
    for entry in FILE_LIST.read_text().split():
        name = Path(entry).name
        if SUBSYSTEM.match(name):
            names.append(name)
    return names


# -----------------------------------------------------------------------------
# Exclusions: file | text on the point's line | reason. A text that opens a
# conditional block takes the whole block.
# -----------------------------------------------------------------------------
def load_exclusions(path):
    rules = []
    if not path.exists():
        return rules
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise SystemExit(f"{path}:{number}: expected 'file | text | reason'")
        rules.append({"file": fields[0], "text": fields[1], "reason": fields[2], "used": 0})
    return rules


class Source:
    def __init__(self):
        self.cache = {}

    def lines(self, path):
        if path not in self.cache:
            file = Path(path)
            self.cache[path] = file.read_text(errors="replace").splitlines() if file.exists() else []
        return self.cache[path]

    def line(self, path, number):
        lines = self.lines(path)
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def block(self, path, opener, number):
        depth = 0
        start = None
        for index, text in enumerate(self.lines(path), 1):
            word = text.strip()
            if start is None:
                if opener in text:
                    start, depth = index, 1
            elif word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif word.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    if start <= number <= index:
                        return True
                    start = None
        return False


def excluded(rules, source, path, number):
    name = Path(path).name
    for rule in rules:
        if rule["file"] != name:
            continue
        if rule["text"].startswith(("`ifdef", "`ifndef")):
            hit = source.block(path, rule["text"], number)
        else:
            hit = rule["text"] in source.line(path, number)
        if hit:
            rule["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Suite check
# -----------------------------------------------------------------------------
def check_suite(folder):
    folder = Path(folder)
    known = load_known(ROOT / "dv" / "known_failures.txt")
    passed = failed = 0
    problems = []
    results = folder / "results.xml"
    if not results.exists():
        problems.append(f"{results}: no results file (crash or build error)")
    else:
        count = 0
        for case in ET.parse(results).getroot().iter("testcase"):
            count += 1
            name = case.get("name")
            bad = case.find("failure") is not None or case.find("error") is not None
            if case.find("skipped") is not None:
                problems.append(f"{name}: skipped")
            elif not bad:
                passed += 1
            elif name in known:
                failed += 1
                print(f"known failure: {name}")
            else:
                failed += 1
                problems.append(f"{name}: failed")
        if count == 0:
            problems.append(f"{results}: no test ran")

    # Assertions, the clock monitor and every other $error of the run
    log = folder / "sim.log"
    for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
        if ERROR_LINE.match(line):
            match = re.search(r"assertion (\S+) failed", line)
            if match and f"assert:{match.group(1)}" in known:
                print(f"known failure: {line.strip()}")
            else:
                problems.append(line.strip())
    if not (folder / "coverage.dat").exists():
        problems.append(f"{folder / 'coverage.dat'}: no coverage file")
    for problem in problems:
        print(f"ERROR: {problem}")
    seconds = (folder / "run.time").read_text().strip() if (folder / "run.time").exists() else "?"
    print(f"{folder.name}: {passed} passed, {failed} failed, {seconds} s")
    return 1 if problems else 0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    if not args.merged.exists():
        print(f"ERROR: no merged coverage file {args.merged}")
        print(f"{LABEL}: failed")
        return 1
    rules = load_exclusions(args.exclusions)
    source = Source()
    wanted = subsystem_files()
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = defaultdict(int)
    misses = defaultdict(set)
    excluded_points = 0

    for fields, count in read_points(args.merged):
        path = fields.get("f", "")
        name = Path(path).name
        kind = fields.get("t")
        if kind == "user" and (name in COVER_FILES or name in wanted):
            covers[(name, fields.get("o"))] += count
            continue
        if name not in wanted or kind not in ("line", "branch"):
            continue
        number = int(fields["l"])
        if excluded(rules, source, path, number):
            excluded_points += 1
            continue
        for line in span(fields.get("S")):
            line_hits[(name, line)] += count
        if kind == "branch" or fields.get("o") in BRANCH_LINE_KINDS:
            branch_hits[(name, number, fields["n"], fields["o"])] += count

    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, line), count in line_hits.items():
        table[name][0] += count > 0
        table[name][1] += 1
        if not count:
            misses[name].add(line)
    for (name, line, *_), count in branch_hits.items():
        table[name][2] += count > 0
        table[name][3] += 1
        if not count:
            misses[name].add(line)

    problems = []
    print(f"{'File':24s} {'Lines hit':>10s} {'of':>5s} {'%':>6s} "
          f"{'Branches hit':>13s} {'of':>5s} {'%':>6s}")
    for name in wanted:
        row = table.get(name)
        if row is None:
            reason = NO_POINTS.get(name)
            print(f"{name:24s} {'-':>10s} {'-':>5s} {'-':>6s} {'-':>13s} {'-':>5s} {'-':>6s}"
                  f"   no point: {reason or 'not built'}")
            if reason is None:
                problems.append(f"no coverage point in {name}")
            continue
        lines = percent(row[0], row[1])
        branches = percent(row[2], row[3])
        print(f"{name:24s} {row[0]:10d} {row[1]:5d} {lines:6.1f} "
              f"{row[2]:13d} {row[3]:5d} {branches:6.1f}")
        if lines < TARGET_LINES:
            problems.append(f"{name}: line coverage {lines:.1f}% under {TARGET_LINES:.0f}%")
        if branches < TARGET_BRANCHES:
            problems.append(f"{name}: branch coverage {branches:.1f}% under {TARGET_BRANCHES:.0f}%")
    print(f"({excluded_points} points excluded by {args.exclusions.name})")

    if args.misses:
        print()
        print("Lines with a missed line or branch point:")
        for name in wanted:
            if misses.get(name):
                print(f"  {name}: {', '.join(str(line) for line in sorted(misses[name]))}")

    for rule in rules:
        if not rule["used"]:
            problems.append(f"exclusion matches no point: {rule['file']} | {rule['text']}")

    # Every cover point of the test plan file and of the units, also one that
    # no model elaborated
    for path in ([ROOT / "dv" / "tb" / name for name in COVER_FILES]
                 + [ROOT / "rtl" / name for name in wanted]):
        text = path.read_text() if path.exists() else ""
        for name in re.findall(r"`BGW_COVER\(\s*(\w+)", text):
            covers.setdefault((path.name, name), 0)
        for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.M):
            covers.setdefault((path.name, name), 0)

    print()
    print("Cover points:")
    for name, point in sorted(covers):
        count = covers[(name, point)]
        print(f"  {count:10d}  {name}: {point}{'' if count else '   <- not hit'}")
        if not count:
            problems.append(f"cover point not hit: {name}: {point}")

    print()
    for problem in problems:
        print(f"ERROR: {problem}")
    print(f"{LABEL}: " + ("failed" if problems else "passed"))
    return 1 if problems else 0


def sized_params(params):
    words = []
    for param in params:
        name, _, value = param.partition("=")
        if value.isdigit():
            value = f"{max(32, int(value).bit_length())}'d{value}"
        words.append(f"{name}={value}")
    print(" ".join(words))
    return 0


def main():
    if sys.argv[1:2] == ["params"]:
        return sized_params(sys.argv[2:])
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    suite = sub.add_parser("suite")
    suite.add_argument("folder")
    rep = sub.add_parser("report")
    rep.add_argument("merged", type=Path)
    rep.add_argument("--exclusions", type=Path, default=EXCLUSIONS)
    rep.add_argument("--misses", action="store_true", help="list the lines with missed points")
    args = parser.parse_args()
    if args.command == "suite":
        return check_suite(args.folder)
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
