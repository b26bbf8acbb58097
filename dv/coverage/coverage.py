#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Suite check, coverage table and cover-point check
# =============================================================================
"""Reads Verilator coverage data of the cocotb suites.

``coverage.py suite DIR`` checks one suite run under Verilator: its cocotb
results, the failed assertions in its log and its coverage file.

``coverage.py report MERGED [--scope units]`` reads the merged coverage file,
applies ``exclusions.txt``, prints the lines and branches of each unit and of
each RTL file and the hit count of every test plan cover point, and fails on a
file under the target in lines or in branches, a file without points, an unhit
cover point or a missing suite result.

A line is a source line of ``rtl/`` that belongs to a line or branch point
(the lines a point lists), and it is hit when one of its points has a count.
A branch is one arm of a decision: an ``if`` arm and its ``else`` (also an
``else`` that is not written), a ``?:`` arm, a ``case`` item including its
``default``, and the first arm of an ``if``/``else if`` chain, which Verilator
files under its line type as ``elsif``.
"""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from check_results import load_known  # noqa: E402

TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0

# Files of each unit, by name prefix; the first match wins
UNITS = [
    ("bgw_regs", ("bgw_regs", "bgw_reg_port", "bgw_sched")),
    ("bgw_march", ("bgw_march",)),
    ("bgw_collar", ("bgw_collar",)),
    ("bgw_collect", ("bgw_collect",)),
    ("bgw_analyze", ("bgw_analyze",)),
    ("bgw_repair", ("bgw_repair", "bgw_fuse")),
    ("bgw_tap", ("bgw_tap",)),
    ("bgw_top, wrappers, packages", ("bgw_top", "bgw_pkg", "bgw_sync", "bgw_rst_sync",
                                     "bgw_ram_sp")),
]

BRANCH_LINE_KINDS = {"case", "elsif"}

# Built only in the slice harness, whose suites run in the slice scope alone
SLICE_ONLY_FILES = {"bgw_top.sv", "bgw_tap.sv", "bgw_rst_sync.sv", "bgw_rst_sync_edge.sv"}
SLICE_ONLY_COVERS = {"bgw_cover_tap.sv", "bgw_cover_top.sv"}
# The memory BISR's test plan cover points; the logic test subsystem's file
# bgw_cover_lbist.sv is checked by its own report, dv/coverage/lbist_report.py
BLOCK_COVERS = ("bgw_cover_march.sv", "bgw_cover_collar.sv", "bgw_cover_collect.sv",
                "bgw_cover_analyze.sv", "bgw_cover_fuse_load.sv", "bgw_cover_fuse_prog.sv",
                "bgw_cover_tap.sv", "bgw_cover_top.sv")
COVER_FILES = re.compile(r"^bgw_cover_\w+\.sv$")

# Verilator prints a failed immediate or concurrent assertion as an error
ASSERTION = re.compile(r"^\s*(?:\[\d+\]\s*)?%Error: .*assertion (\S+) failed")
FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")


# -----------------------------------------------------------------------------
# Coverage file
# -----------------------------------------------------------------------------
def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        yield dict(FIELD.findall(key)), int(count)


def expand(spec):
    lines = set()
    for part in (spec or "").split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def structural(path):
    """True for a source without processes, functions or ?: outside comments."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", Path(path).read_text(), flags=re.S)
    return re.search(r"\b(always\w*|initial|function|task)\b|\?", text) is None


def unit_of(name):
    for unit, prefixes in UNITS:
        if name.startswith(prefixes):
            return unit
    return None


# -----------------------------------------------------------------------------
# Exclusions: file | text on the point's line | reason. The file * stands for
# every file, and a text that opens a conditional block takes the whole block.
# -----------------------------------------------------------------------------
def load_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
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
        self.spans = {}

    def line(self, path, number):
        if path not in self.cache:
            text = Path(path).read_text(errors="replace") if Path(path).exists() else ""
            self.cache[path] = text.splitlines()
        lines = self.cache[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def regions(self, path, opener):
        """Line spans from each line holding opener to its matching endif."""
        if (path, opener) in self.spans:
            return self.spans[(path, opener)]
        self.line(path, 1)
        spans = []
        depth = 0
        start = None
        for number, text in enumerate(self.cache[path], 1):
            word = text.strip()
            if start is None:
                if opener in text:
                    start, depth = number, 1
            elif word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif word.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    spans.append((start, number))
                    start = None
        self.spans[(path, opener)] = spans
        return spans


def excluded(rules, source, path, point):
    name = Path(path).name
    number = int(point["l"])
    text = source.line(path, number)
    for rule in rules:
        if rule["file"] not in (name, "*"):
            continue
        if rule["text"].startswith(("`ifdef", "`ifndef")):
            hit = any(low <= number <= high for low, high in source.regions(path, rule["text"]))
        else:
            hit = rule["text"] in text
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
    passed = failed = known_failed = 0
    problems = []
    results = folder / "results.xml"
    if not results.exists():
        problems.append(f"{results}: no results file (crash or build error)")
    else:
        count = 0
        for case in ET.parse(results).getroot().iter("testcase"):
            count += 1
            bad = case.find("failure") is not None or case.find("error") is not None
            if case.find("skipped") is not None:
                problems.append(f"{case.get('name')}: skipped")
            elif not bad:
                passed += 1
            elif case.get("name") in known:
                known_failed += 1
                print(f"known failure: {case.get('name')}")
            else:
                failed += 1
                print(f"FAILED: {case.get('name')}")
        if count == 0:
            problems.append(f"{results}: no test ran")
    log = folder / "sim.log"
    for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
        match = ASSERTION.match(line)
        if match is None:
            continue
        if f"assert:{match.group(1)}" in known:
            known_failed += 1
            print(f"known failure: {line.strip()}")
        else:
            failed += 1
            print(f"FAILED: {line.strip()}")
    if not (folder / "coverage.dat").exists():
        problems.append(f"{folder / 'coverage.dat'}: no coverage file")
    for problem in problems:
        print(f"ERROR: {problem}")
    print(f"{folder.name}: {passed} passed, {failed + known_failed} failed")
    return 1 if failed or problems else 0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report(args):
    rules = load_exclusions(args.exclusions)
    source = Source()
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = defaultdict(int)
    excluded_points = 0

    for fields, count in read_points(args.merged):
        path = fields.get("f", "")
        name = Path(path).name
        kind = fields.get("t")
        if COVER_FILES.match(name):
            if name not in BLOCK_COVERS:
                continue
            if kind == "user":
                covers[f"{name}: {fields.get('o')}"] += count
            elif kind == "covergroup":
                covers[f"{name}: {fields.get('h')}"] += count
            continue
        if Path(path).parent.name != "rtl" or kind not in ("line", "branch"):
            continue
        if excluded(rules, source, path, fields):
            excluded_points += 1
            continue
        for number in expand(fields.get("S")):
            line_hits[(name, number)] += count
        if kind == "branch" or fields.get("o") in BRANCH_LINE_KINDS:
            branch_hits[(name, fields["l"], fields["n"], fields["o"])] += count

    # Per unit and per file
    table = defaultdict(lambda: [0, 0, 0, 0])
    files = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        for row in (table[unit_of(name)], files[name]):
            row[0] += count > 0
            row[1] += 1
    for (name, *_), count in branch_hits.items():
        for row in (table[unit_of(name)], files[name]):
            row[2] += count > 0
            row[3] += 1

    # Every shipped RTL file must have points and meet both targets, except
    # in the unit scope the files that only the slice builds. A file of
    # instances, continuous assignments and types alone has no points.
    shipped = set()
    for listing in ("bgw.f", "bgw_collar.f"):
        for entry in (ROOT / "rtl" / listing).read_text().split():
            if entry.endswith(".sv"):
                shipped.add(Path(entry).name)
    unmeasured = []
    for name in sorted(shipped - set(files)):
        if structural(ROOT / "rtl" / name):
            print(f"no procedural code, so no points: {name}")
        else:
            unmeasured.append(name)
    slice_scope = args.scope == "slice"
    skipped = set() if slice_scope else SLICE_ONLY_FILES

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'Unit':30s} {'Lines hit':>10s} {'of':>6s} {'%':>6s} "
          f"{'Branches hit':>13s} {'of':>6s} {'%':>6s}")
    total = [0, 0, 0, 0]
    for unit, _ in UNITS:
        row = table.get(unit, [0, 0, 0, 0])
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:30s} {row[0]:10d} {row[1]:6d} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:13d} {row[3]:6d} {percent(row[2], row[3]):6.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'Total':30s} {total[0]:10d} {total[1]:6d} {line_pct:6.1f} "
          f"{total[2]:13d} {total[3]:6d} {branch_pct:6.1f}")
    print(f"({excluded_points} points excluded by {args.exclusions.name})")

    # Each file against the targets
    problems = []
    print()
    print(f"{'File':30s} {'Lines hit':>10s} {'of':>6s} {'%':>6s} "
          f"{'Branches hit':>13s} {'of':>6s} {'%':>6s}")
    for name in sorted(files):
        row = files[name]
        lines = percent(row[0], row[1])
        branches = percent(row[2], row[3])
        low = name in shipped and (lines < TARGET_LINES or branches < TARGET_BRANCHES)
        print(f"{name:30s} {row[0]:10d} {row[1]:6d} {lines:6.1f} "
              f"{row[2]:13d} {row[3]:6d} {branches:6.1f}{'   <- under target' if low else ''}")
        if name in shipped and lines < TARGET_LINES:
            problems.append(f"{name}: line coverage {lines:.1f}% under {TARGET_LINES:.0f}%")
        if name in shipped and branches < TARGET_BRANCHES:
            problems.append(f"{name}: branch coverage {branches:.1f}% under "
                            f"{TARGET_BRANCHES:.0f}%")

    for name in unmeasured:
        if name in skipped:
            print(f"not measured in the unit scope: {name} (built only in the slice)")
        else:
            problems.append(f"no coverage point in {name}")
    for rule in rules:
        if not slice_scope and rule["file"] in SLICE_ONLY_FILES:
            continue
        if not rule["used"]:
            problems.append(f"exclusion matches no point: {rule['file']} | {rule['text']}")

    # Test plan cover points, every one must be hit, also one that no model
    # elaborated and so has no counter
    for cover_file in BLOCK_COVERS:
        path = ROOT / "dv" / "tb" / cover_file
        if not path.exists():
            problems.append(f"cover file missing: {cover_file}")
            continue
        text = path.read_text()
        for name in re.findall(r"`BGW_COVER\(\s*(\w+)", text):
            covers.setdefault(f"{path.name}: {name}", 0)
        for group in re.findall(r"covergroup\s+(\w+)", text):
            if not any(key.startswith(f"{path.name}: {group}.") for key in covers):
                covers.setdefault(f"{path.name}: {group}", 0)

    print()
    print("Cover points:")
    for name in sorted(covers):
        if not slice_scope and name.split(":")[0] in SLICE_ONLY_COVERS:
            print(f"  {'-':>10s}  {name}   <- slice scope only, not measured here")
            continue
        mark = "" if covers[name] else "   <- not hit"
        print(f"  {covers[name]:10d}  {name}{mark}")
        if not covers[name]:
            problems.append(f"cover point not hit: {name}")
    if not covers:
        problems.append("no cover point found in the merged coverage")

    if line_pct < TARGET_LINES:
        problems.append(f"line coverage {line_pct:.1f}% under {TARGET_LINES:.0f}%")
    if branch_pct < TARGET_BRANCHES:
        problems.append(f"branch coverage {branch_pct:.1f}% under {TARGET_BRANCHES:.0f}%")
    if total[1] == 0 or total[3] == 0:
        problems.append("no RTL line or branch found in the merged coverage")

    print()
    for problem in problems:
        print(f"ERROR: {problem}")
    print("coverage: " + ("failed" if problems else "passed"))
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    suite = sub.add_parser("suite")
    suite.add_argument("folder")
    rep = sub.add_parser("report")
    rep.add_argument("merged", type=Path)
    rep.add_argument("--exclusions", type=Path,
                     default=Path(__file__).resolve().parent / "exclusions.txt")
    rep.add_argument("--scope", choices=("units", "slice"), default="slice",
                     help="units: the suites without the slice harness")
    args = parser.parse_args()
    if args.command == "suite":
        return check_suite(args.folder)
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
