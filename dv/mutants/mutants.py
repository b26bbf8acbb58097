#!/usr/bin/env python3
# =============================================================================
# mutants.py
# Draw and run one-line RTL mutants
# =============================================================================
"""Deliberate one-line faults planted in copies of the RTL.

draw  picks lines with shuf from a fixed random source and adds rows to the
      table; rows already in the table are kept as they are. With --per-unit
      it draws that many lines from each unit of --units, over both classes,
      for units that an earlier draw missed.
run   applies each row of the enabled units to a copy of rtl/ and runs the
      row's test on it, or its whole suite where the row names no test. A
      row whose test fails is killed. A build error, a missing results file
      or a run past the wall-clock limit is reported as such and is never a
      kill.
summary   counts the verdicts that run left for the rows of the enabled
          units, and fails unless every row is killed or waived.
relocate  updates the line numbers of rows whose line was moved by an edit.
          A moved line is found by its exact text where that text occurs
          once in the file, by run as well.
apply     writes a copy of rtl/ with one row applied, for an equivalence proof.

--table picks the memory BISR's table (mutants.tsv), the logic test
subsystem's (mutants_lbist.tsv) or the error logger's (mutants_errlog.tsv);
each has its own units.
"""

import argparse
import csv
import os
from concurrent.futures import ThreadPoolExecutor
import hashlib
import re
import shutil
import signal
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLES = {
    "bisr": Path(__file__).resolve().parent / "mutants.tsv",
    "lbist": Path(__file__).resolve().parent / "mutants_lbist.tsv",
    "errlog": Path(__file__).resolve().parent / "mutants_errlog.tsv",
}
TABLE = TABLES["bisr"]
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "suite", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1\b", "- 1"),
    (r"!(?=[A-Za-z_(])", ""),
    (r"~(?=[A-Za-z_(])", ""),
    (r"'0\b", "'1"),
    (r"(?<![&|])&(?![&=])", "|"),
    (r"(?<![&|])\|(?![|=])", "&"),
]

# A run that outlives its wall-clock limit (--limit) gets no verdict; only
# the testbench's own cycle watchdogs count as kills
WALL_LIMIT_S = 3600

# Process groups of the runs in flight, stopped when the runner is stopped
RUNNING = set()

CONTROL_WORDS = re.compile(
    r"state|valid|ready|req|ack|done|busy|start|enable|_en\b|pending|count|last|"
    r"issue|eos|abort|free|open|frozen|shift|update|err"
)

# Units, their files and the suite and test filter that must catch a mutant
UNITS = {
    "march": ("bgw_march", "march_unit", ""),
    "collar": ("bgw_collar", "collar_unit_pad", ""),
    "collect": ("bgw_collect", "analyze", ""),
    "analyze": ("bgw_analyze", "analyze", ""),
    "regs": ("bgw_regs|bgw_sched", "regs_unit", ""),
    "repair": ("bgw_repair|bgw_fuse", "repair_unit", ""),
    "tap": ("bgw_tap", "tap_tb", ""),
}

# Units of the logic test subsystem, with the suite of each
LBIST_UNITS = {
    "lb_regs": ("bgw_lb_regs", "lb_regs_unit", ""),
    "lb_seq": ("bgw_lb_seq", "lb_seq_unit", ""),
    "lb_occ": ("bgw_lb_occ", "lb_occ_unit", ""),
    "lb_decomp": ("bgw_lb_decomp", "lb_scan_unit", ""),
    "lb_compact": ("bgw_lb_compact", "lb_scan_unit", ""),
}

# Units of the error logger, with the suite of each
ERRLOG_UNITS = {
    "el_ingress": ("bgw_el_ingress", "errlog_top", ""),
    "el_track": ("bgw_el_track", "el_track_unit", ""),
    "el_retire": ("bgw_el_retire", "el_retire_unit", ""),
    "el_log": ("bgw_el_log", "errlog_top", ""),
    "el_regs": ("bgw_el_regs", "errlog_top", ""),
}


def unit_of(path):
    for unit, (pattern, _, _) in UNITS.items():
        if re.match(pattern, path.name):
            return unit
    return None


def candidate_lines():
    """Lines of logic in the unit files that some operator changes."""
    out = []
    for path in sorted((ROOT / "rtl").glob("bgw_*.sv")):
        unit = unit_of(path)
        if unit is None or path.name.endswith("_pkg.sv"):
            continue
        in_block_comment = False
        sim_only = 0
        macro_depth = 0
        depth = 0
        reset_depth = None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//", 1)[0]
            # Assertion macros may run over several lines
            if macro_depth or code.strip().startswith("`BGW_"):
                macro_depth += code.count("(") - code.count(")")
                macro_depth = max(macro_depth, 0)
                continue
            # Reset values and loop headers are left out
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            if reset_depth is None and re.search(r"if\s*\(\s*!\s*(rst|por|warm)_n\w*\s*\)", code):
                reset_depth = depth
            depth += opened - closed
            if reset_depth is not None:
                if depth <= reset_depth:
                    reset_depth = None
                continue
            if re.match(r"\s*for\s*\(", code):
                continue
            # Checking logic for simulation only is no RTL fault
            if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
                sim_only += 1
                continue
            if sim_only:
                if re.match(r"\s*`if", code):
                    sim_only += 1
                elif re.match(r"\s*`endif", code):
                    sim_only -= 1
                continue
            if "/*" in code:
                in_block_comment = True
            if in_block_comment:
                if "*/" in code:
                    in_block_comment = False
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith("`") or stripped.startswith("localparam"):
                continue
            if re.match(r"(input|output|logic|parameter|typedef|import|module)\b", stripped):
                continue
            if mutate(code) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            out.append((unit, path.relative_to(ROOT).as_posix(), number, kind, text))
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        new_code, count = re.subn(pattern, replacement, code, count=1)
        if count and new_code != code:
            return new_code + sep + comment
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuf(items, count, seed):
    """shuf with a byte stream made from the seed, so a draw can be repeated."""
    source = ROOT / "build" / "mutants" / f"random_source_{seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                      for block in range(4096))
    source.write_bytes(stream)
    keys = "\n".join(str(index) for index in range(len(items)))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=keys, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for c in candidate_lines() if (c[1], c[2]) not in taken]
    if args.units:
        unknown = sorted(set(args.units) - set(UNITS))
        if unknown:
            print(f"no such unit: {' '.join(unknown)}")
            return 1
        pool = [c for c in pool if c[0] in args.units]
    picked = []
    if args.per_unit:
        for unit in args.units:
            picked += shuf([c for c in pool if c[0] == unit], args.per_unit, args.seed)
    else:
        for kind in ("control", "data"):
            picked += shuf([c for c in pool if c[3] == kind], args.count // 2, args.seed)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for unit, file, number, kind, text in picked:
        _, suite, test = UNITS[unit]
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number,
            "class": kind, "old": text.strip(), "new": mutate(text).strip(),
            "suite": suite, "test": test, "waiver": "",
        })
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")
    return 0


def locate(row, lines):
    """Index of the row's line: at its number, or its one exact match after edits moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def relocate(args):
    """Bring the table's line numbers up to date; a row whose line is gone is only reported."""
    rows = read_table()
    moved = 0
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines()
        index = locate(row, lines)
        if index is None:
            print(f"{row['id']}: line gone ({row['file']}:{row['line']})")
        elif index + 1 != int(row["line"]):
            row["line"] = str(index + 1)
            moved += 1
    write_table(rows)
    print(f"{moved} rows moved")
    return 0


def copy_mutant(row, dest):
    """Copy rtl/ to dest with the row applied; False when its line is gone."""
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest)
    target = dest / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def apply(args):
    """Write a copy of rtl/ with one row applied, for a proof outside the table's tests."""
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"{args.id}: no such row")
        return 1
    if not copy_mutant(rows[0], Path(args.dest).resolve()):
        print(f"{args.id}: line gone ({rows[0]['file']}:{rows[0]['line']})")
        return 1
    return 0


def work_dir(row):
    return ROOT / "build" / "mutants" / TABLE.stem / row["id"]


def run_one(row, limit=WALL_LIMIT_S):
    """Apply one row to a copy of rtl/ and run its test; returns (verdict, text)."""
    work = work_dir(row)
    if work.exists():
        shutil.rmtree(work)
    if not copy_mutant(row, work / "rtl"):
        return "broken", f"{row['id']}: line gone ({row['file']}:{row['line']})"
    # A row's test is one test of its suite, matched by its whole name
    test_filter = rf"\.{re.escape(row['test'])}\b" if row["test"] else ""
    command = ["make", "--no-print-directory", f"test-{row['suite']}",
               f"RTL_DIR={work / 'rtl'}", f"BUILD={work / 'build'}",
               f"TEST_FILTER={test_filter}"]
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    RUNNING.add(process.pid)
    try:
        process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait()
        return "broken", f"{row['id']}: no verdict within {limit} s, not a kill"
    finally:
        RUNNING.discard(process.pid)
    result = process
    results = work / "build" / row["suite"] / "results.xml"
    if not results.exists():
        return "broken", f"{row['id']}: no results (build error or crash), not a kill"
    if not ET.parse(results).getroot().findall(".//testcase"):
        return "broken", f"{row['id']}: no test of {row['suite']} matched '{row['test']}', not a kill"
    test = row["test"] or "(whole suite)"
    if result.returncode != 0:
        return "killed", f"{row['id']}: killed by {row['suite']} {test}"
    if row["waiver"]:
        return "waived", f"{row['id']}: survived, waived: {row['waiver']}"
    return "survived", f"{row['id']}: SURVIVED {row['file']}:{row['line']}: {row['new']}"


def stop(signum, frame):
    """Stop the runs in flight, which run in sessions of their own."""
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    sys.exit(128 + signum)


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    counts = {"killed": 0, "survived": 0, "broken": 0, "waived": 0}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (verdict, text) in zip(rows, pool.map(lambda r: run_one(r, args.limit), rows)):
            counts[verdict] += 1
            (work_dir(row) / "verdict").write_text(f"{verdict}\n{text}\n")
            print(text, flush=True)
    if not rows:
        print("mutants: no row for the enabled units")
        return 1
    if not args.only or len(rows) > 1:
        print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
              f"{counts['waived']} waived, {counts['broken']} not run")
    return 1 if counts["survived"] or counts["broken"] else 0


def summary(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    counts = {"killed": 0, "survived": 0, "broken": 0, "waived": 0}
    for row in rows:
        path = work_dir(row) / "verdict"
        verdict = path.read_text().split()[0] if path.exists() else "broken"
        counts[verdict] += 1
        if verdict in ("survived", "broken"):
            print(f"{row['id']}: {verdict if path.exists() else 'no verdict'}")
    print(f"mutants ({TABLE.name}): {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['waived']} waived, {counts['broken']} not run, {len(rows)} rows")
    return 1 if counts["survived"] or counts["broken"] or not rows else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", choices=sorted(TABLES), default="bisr")
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="1")
    p_draw.add_argument("--units", nargs="+")
    p_draw.add_argument("--per-unit", type=int, default=0)
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", nargs="+", required=True)
    p_run.add_argument("--only", nargs="*")
    p_run.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    p_run.add_argument("--limit", type=int, default=WALL_LIMIT_S)
    p_summary = sub.add_parser("summary")
    p_summary.add_argument("--units", nargs="+", required=True)
    sub.add_parser("relocate")
    p_apply = sub.add_parser("apply")
    p_apply.add_argument("id")
    p_apply.add_argument("dest")
    args = parser.parse_args()
    global TABLE, UNITS
    TABLE = TABLES[args.table]
    if args.table == "lbist":
        UNITS = LBIST_UNITS
    elif args.table == "errlog":
        UNITS = ERRLOG_UNITS
    if args.command == "draw":
        if args.per_unit and not args.units:
            parser.error("--per-unit needs --units")
        return draw(args)
    if args.command == "relocate":
        return relocate(args)
    if args.command == "apply":
        return apply(args)
    if args.command == "summary":
        return summary(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
