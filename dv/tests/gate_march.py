#!/usr/bin/env python3
# =============================================================================
# gate_march.py
# March C- repair run on the script-driven harness
# =============================================================================
"""Script and check of the long gate-level run on ``tb_gate``."""

import sys
from itertools import combinations
from pathlib import Path
from xml.sax.saxutils import quoteattr

sys.path[:0] = [str(Path(__file__).resolve().parent), str(Path(__file__).resolve().parents[1])]

from model import repair_model as rm  # noqa: E402
from model.march_model import (  # noqa: E402
    FAULT_STUCK0, FAULT_STUCK1, FAULT_TRANS_UP, MARCH_C_MINUS, Fault, MacroModel, geometry,
    latency, session_ops,
)
from model.solver import covers, solve  # noqa: E402
from slice_env import Regs, SliceEnv, TestPathMonitor  # noqa: E402

GROUP = 5
DEPTH = 3
READ_LAT_MAX = 2
BG_MASK = 1
IDLE_POLL = 64
LOAD_TIMEOUT = 40_000
RUN_TIMEOUT = 60_000
TEST_NAME = "test_march_repair_retest"


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
def cell(kind, row, io, mux=0):
    return Fault(kind, row, 4 * io + mux)


# Slot -> faults. Each map has exactly one minimum cover, so the repair that
# the analyzer must choose is known without looking at the design.
FAULTS = {
    1: [cell(FAULT_STUCK1, 33, 3), cell(FAULT_STUCK1, 33, 7)],
    4: [cell(FAULT_STUCK0, row, 5, 1) for row in (7, 9, 200)],
    6: [cell(FAULT_STUCK1, 100, io, 2) for io in (10, 11, 12)]
       + [cell(FAULT_TRANS_UP, row, 20, 3) for row in (180, 181)],
}


def minimum_covers(lines, ar, ac):
    """Every cover of ``lines`` with the fewest spares, by plain enumeration."""
    rows = sorted({r for r, _ in lines})
    best = None
    found = []
    for count in range(min(ar, len(rows)) + 1):
        for chosen in combinations(rows, count):
            ios = frozenset(c for r, c in lines if r not in chosen)
            if len(ios) > ac:
                continue
            total = count + len(ios)
            if best is None or total < best:
                best, found = total, []
            if total == best:
                found.append((frozenset(chosen), ios))
    return found


def expected_repairs():
    """macro -> (rows, ios) from the solver, each checked to be the only minimum cover."""
    words, bits, _ = geometry(GROUP)
    repairs = {}
    for slot, faults in FAULTS.items():
        lines = {(f.row, f.col // 4) for f in faults}
        assert all(r < words // 4 and c < bits for r, c in lines)
        solution = solve(lines, rm.SPARE_ROWS, rm.SPARE_IOS)
        assert solution.repairable and covers(lines, solution.rows, solution.ios)
        alternatives = minimum_covers(lines, rm.SPARE_ROWS, rm.SPARE_IOS)
        assert alternatives == [(solution.rows, solution.ios)], (
            f"slot {slot}: the minimum cover is not unique: {alternatives}")
        repairs[8 * GROUP + slot] = (sorted(solution.rows), sorted(solution.ios))
    return repairs


def group_macros():
    return range(8 * GROUP, 8 * GROUP + 8)


# -----------------------------------------------------------------------------
# Script
# -----------------------------------------------------------------------------
def script():
    regs = Regs()
    lines = ["clear"]
    for word in range(rm.FUSE_WORDS):
        lines += [f"fuse {word:x} 0", f"refuse {word:x} 0"]
    lines += ["reset 5", "cycles 4"]

    def write(offset, data):
        lines.append(f"write {offset:x} {data:x}")

    def idle(timeout):
        lines.append(f"idle {regs.STATUS_OFFSET:x} {regs.STATUS_BUSY:x} {timeout:x} {IDLE_POLL:x}")

    # Fuse load of the blank store
    lines.append("mark load")
    write(regs.CMD_OFFSET, regs.CMD_FUSE_LOAD)
    idle(LOAD_TIMEOUT)

    # Faults, repair registers before the run, March C-
    for slot, faults in FAULTS.items():
        for index, fault in enumerate(faults):
            lines.append(f"inject {8 * GROUP + slot:x} {index:x} {fault.kind:x} {fault.row:x} "
                         f"{fault.col:x} {fault.arow:x} {fault.acol:x} {fault.param:x}")
    lines += [f"probe {macro:x}" for macro in group_macros()]
    for index, element in enumerate(MARCH_C_MINUS):
        write(regs.ELEM_OFFSET(index), element.to_word())
    write(regs.PROG_LEN_OFFSET, len(MARCH_C_MINUS) - 1)
    write(regs.BG_MASK_OFFSET, BG_MASK)

    # Run with soft repair
    lines.append("mark run")
    write(regs.GROUP_MASK_OFFSET, 1 << GROUP)
    write(regs.CTRL_OFFSET, regs.CTRL_REPAIR_EN)
    write(regs.CMD_OFFSET, regs.CMD_RUN)
    idle(RUN_TIMEOUT)

    # Outcome
    lines.append("mark results")
    lines.append(f"read {regs.SUMMARY_OFFSET:x}")
    for macro in group_macros():
        lines += [f"read {regs.WIN_OFFSET(macro, word):x}" for word in range(8)]
    lines += [f"probe {macro:x}" for macro in group_macros()]
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
class LogEnv:
    """What SliceEnv.check_session_reports needs, from the logs of a run."""

    def __init__(self, monitor):
        self.mon = monitor
        self.latency = latency(DEPTH, READ_LAT_MAX)


def read_log(path):
    events = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields:
            events.append(fields)
    return events


def check_stream(session, program, problems):
    """Operation stream, group and marker of one session against the model."""
    words, _, _ = geometry(session.group)
    expected = session_ops(program, BG_MASK, words)
    if session.gaps:
        problems.append(f"session at {session.first_cycle}: {len(session.gaps)} cycles without "
                        f"an operation, first at {session.gaps[0]}")
    if len(session.ops) != len(expected):
        problems.append(f"session at {session.first_cycle}: {len(session.ops)} operations, "
                        f"expected {len(expected)}")
    wrong = 0
    for index, (req, op) in enumerate(zip(session.ops, expected)):
        seen = (req.write, req.addr, req.bg, req.inverse, req.group, req.active)
        want = (op.write, op.addr, op.bg, op.inverse, session.group, 1)
        last = index == len(expected) - 1
        if seen != want or req.eos != last or req.abort:
            wrong += 1
            if wrong <= 5:
                problems.append(f"op {index} cycle {req.cycle}: seen {req}, expected {op}")
    if wrong > 5:
        problems.append(f"session at {session.first_cycle}: {wrong} operations differ in all")


def check(run_dir):
    run_dir = Path(run_dir)
    regs = Regs()
    problems = []
    events = read_log(run_dir / "gate.log")
    kinds = [e[0] for e in events]
    if "end" not in kinds:
        return [f"the harness log ends early, last line {events[-1] if events else None}"]

    marks = {e[2]: int(e[1]) for e in events if e[0] == "mark"}
    reset_cycle = next(int(e[1]) for e in events if e[0] == "reset")
    idles = [e for e in events if e[0] == "idle"]
    reads = [e for e in events if e[0] == "read"]
    probes = [e for e in events if e[0] == "probe"]
    unknown = [e for e in events if e[0] == "X"]

    # APB responses and unknown control outputs
    for e in events:
        if e[0] in ("write", "read", "idle") and e[4 if e[0] != "idle" else 3] != "0":
            problems.append(f"{' '.join(e)}: PSLVERR or X")
    if unknown:
        problems.append(f"control outputs unknown in {len(unknown)} cycles after reset, "
                        f"first {' '.join(unknown[0])}")
    errors = next(int(e[1]) for e in events if e[0] == "fuse_protocol_errors")
    if errors:
        problems.append(f"fuse model counted {errors} port protocol errors")

    # Fuse load and run status
    if len(idles) != 2:
        return problems + [f"{len(idles)} idle waits in the log, expected 2"]
    for what, e in zip(("fuse load", "run"), idles):
        if "x" in e[2]:
            problems.append(f"{what}: STATUS {e[2]}")
            return problems
    load_status, run_status = (int(e[2], 16) for e in idles)
    if load_status & regs.STATUS_BUSY or not load_status & regs.STATUS_IMAGE_VALID:
        problems.append(f"fuse load: STATUS 0x{load_status:08x}, expected IMAGE_VALID and not BUSY")
    if (run_status & regs.STATUS_BUSY or not run_status & regs.STATUS_PASS
            or run_status & regs.STATUS_ERROR):
        problems.append(f"run: STATUS 0x{run_status:08x}, expected PASS without BUSY or ERROR")

    # Model of the image: blank load, then the solver's repairs
    store = rm.FuseStore()
    image = rm.RepairImage()
    image.fuse_load(store)
    repairs = expected_repairs()
    for macro in group_macros():
        image.macros[macro].outcome = rm.RES_NO_FAULT
    for macro, (rows, ios) in repairs.items():
        image.apply(macro, rows=rows, ios=ios, outcome=rm.RES_NO_FAULT)

    # Sessions: the test, then the retest with the new repairs
    monitor = TestPathMonitor(None, str(run_dir / "slice_monitor.log"))
    monitor._file = open(monitor.path)  # noqa: SIM115
    env = LogEnv(monitor)
    words, bits, _ = geometry(GROUP)
    models = {slot: MacroModel(words, bits, faults, 0) for slot, faults in FAULTS.items()}
    sessions = monitor.sessions(since=marks["run"])
    seen = [(s.group, s.marker is not None and not s.aborted) for s in sessions]
    if seen != [(GROUP, True), (GROUP, True)]:
        problems.append(f"sessions (group, complete) {seen}, expected two of group {GROUP}")
    else:
        for index, session in enumerate(sessions):
            if index == 1:
                for slot, model in models.items():
                    model.idle()
                    model.set_repair(image.register(8 * GROUP + slot))
            check_stream(session, MARCH_C_MINUS, problems)
            problems += SliceEnv.check_session_reports(env, session, models, MARCH_C_MINUS,
                                                       BG_MASK)
        print(f"sessions from cycle {sessions[0].first_cycle} and {sessions[1].first_cycle}, "
              f"retest marker at {sessions[1].marker.cycle}")
    late = [c for c in monitor.unknown if c > reset_cycle]
    if late:
        problems.append(f"X on the request or report probes in {len(late)} cycles after reset, "
                        f"first at cycle {late[0]}")

    # Summary, windows and repair registers
    summary = int(reads[0][3], 16) if "x" not in reads[0][3] else None
    want = regs.SUMMARY_FAULT | regs.SUMMARY_REPAIRED | (1 << regs.SUMMARY_RETESTS_SHIFT)
    if summary != want:
        problems.append(f"SUMMARY {reads[0][3]}, expected 0x{want:08x}")
    for position, macro in enumerate(group_macros()):
        want_words = image.windows(macro)
        for word in range(8):
            got = reads[1 + 8 * position + word][3]
            if "x" in got or int(got, 16) != want_words[word]:
                problems.append(f"macro {macro} window word {word}: {got}, "
                                f"expected {want_words[word]:08x}")
    before = probes[:8]
    after = probes[-8:]
    for position, macro in enumerate(group_macros()):
        for when, entry, want_reg in (("before the run", before[position], 0),
                                      ("after the run", after[position], image.register(macro))):
            for name, got in (("shift", entry[3]), ("active", entry[4])):
                if "x" in got or int(got, 16) != want_reg:
                    problems.append(f"macro {macro} {name} register {when}: {got}, "
                                    f"expected {want_reg:019x}")

    cycles = int(events[-1][1])
    print(f"fuse load from cycle {marks['load']} to {idles[0][1]}, run from cycle "
          f"{marks['run']} to {idles[1][1]}, harness ended at cycle {cycles}")
    return problems


def write_results(run_dir, problems):
    failure = ""
    if problems:
        message = quoteattr(f"{len(problems)} problems, first: {problems[0]}")
        body = "\n".join(problems).replace("&", "&amp;").replace("<", "&lt;")
        failure = f"<failure message={message}>{body}</failure>"
    text = ("<testsuites><testsuite name=\"gate_march\">"
            f"<testcase classname=\"gate_march\" name=\"{TEST_NAME}\">{failure}</testcase>"
            "</testsuite></testsuites>\n")
    (Path(run_dir) / "results.xml").write_text(text)


def main(argv):
    if len(argv) == 3 and argv[1] == "script":
        Path(argv[2]).write_text(script())
        return 0
    if len(argv) == 3 and argv[1] == "check":
        problems = check(argv[2])
        for line in problems[:40]:
            print(f"problem: {line}")
        write_results(argv[2], problems)
        print(f"{TEST_NAME}: {'FAIL' if problems else 'PASS'}")
        return 0
    print("usage: gate_march.py script FILE | check DIR")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
