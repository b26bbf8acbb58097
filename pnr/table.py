#!/usr/bin/env python3
# =============================================================================
# table.py
# Result table of the routed units
# =============================================================================
"""Reads each unit's layout reports and prints one table.

Usage: table.py PNR_DIR UNIT... ; exits 1 on a missing or unparsed report, a
router DRC violation, an unrouted net, a negative slack or a routed netlist
not proved equal to its RTL.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COLUMNS = ("unit", "cells", "area um2", "setup WC", "hold WC", "setup BC",
           "hold BC", "DRC", "unrouted", "equal", "run s")


def read_unit(pnr_dir, unit):
    """Figures of one unit, and the faults found in its reports."""
    reports = pnr_dir / "reports" / "asap7" / unit / "base"
    figures_file = reports / "bgw_figures.txt"
    drc_file = reports / "5_route_drc.rpt"
    route_log = pnr_dir / "logs" / "asap7" / unit / "base" / "5_2_route.log"
    runtime_file = pnr_dir / unit / "runtime_s"
    equiv_file = pnr_dir / unit / "equiv_rc"
    row = {"unit": unit}
    faults = []

    # Slacks, cells, area and unrouted nets
    if not figures_file.is_file():
        return row, [f"{unit}: no {figures_file.name}"]
    text = figures_file.read_text()
    for corner in CORNERS:
        for check in CHECKS:
            match = re.search(rf"^slack {corner} {check} (-?[0-9.]+)$", text, re.M)
            if not match:
                faults.append(f"{unit}: no {check} slack at {corner}")
                continue
            slack = float(match.group(1))
            row[f"{check} {corner}"] = f"{slack:.1f}"
            if slack < 0:
                faults.append(f"{unit}: {check} slack {slack:.1f} ps at {corner}")
    for key, column in (("cells", "cells"), ("area", "area um2"), ("unrouted", "unrouted")):
        match = re.search(rf"^{key} ([0-9.]+)$", text, re.M)
        if not match:
            faults.append(f"{unit}: no {key} figure")
            continue
        row[column] = match.group(1)
    if row.get("unrouted", "0") != "0":
        faults.append(f"{unit}: {row['unrouted']} unrouted nets")

    # Router DRC violations, by its report and by the last count in its log
    if not drc_file.is_file() or not route_log.is_file():
        faults.append(f"{unit}: no {drc_file.name} or {route_log.name}")
    else:
        count = len(re.findall(r"^\s*violation type:", drc_file.read_text(), re.M))
        logged = re.findall(r"Number of violations = (\d+)", route_log.read_text())
        if not logged:
            faults.append(f"{unit}: no violation count in {route_log.name}")
        else:
            count = max(count, int(logged[-1]))
        row["DRC"] = str(count)
        if count:
            faults.append(f"{unit}: {count} router DRC violations")

    # Equivalence of the routed netlist, where only exit 0 is a proof
    if not equiv_file.is_file():
        faults.append(f"{unit}: no equivalence result")
    else:
        code = equiv_file.read_text().strip()
        row["equal"] = "yes" if code == "0" else f"no ({code})"
        if code != "0":
            faults.append(f"{unit}: routed netlist not proved equal (exit {code})")

    # Run time of the flow
    if runtime_file.is_file():
        row["run s"] = runtime_file.read_text().strip()
    else:
        faults.append(f"{unit}: no run time")
    return row, faults


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    pnr_dir = Path(sys.argv[1])
    rows = []
    faults = []
    for unit in sys.argv[2:]:
        row, unit_faults = read_unit(pnr_dir, unit)
        rows.append(row)
        faults += unit_faults

    # Table
    widths = [max(len(c), *(len(r.get(c, "-")) for r in rows)) for c in COLUMNS]
    lines = ["  ".join(c.rjust(w) for c, w in zip(COLUMNS, widths))]
    for row in rows:
        lines.append("  ".join(row.get(c, "-").rjust(w) for c, w in zip(COLUMNS, widths)))
    table = "\n".join(lines)
    print(table)
    (pnr_dir / "table.txt").write_text(table + "\n")

    for fault in faults:
        print(f"FAIL {fault}")
    print(f"{len(rows) - len({f.split(':')[0] for f in faults})} passed, "
          f"{len({f.split(':')[0] for f in faults})} failed")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
