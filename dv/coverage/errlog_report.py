#!/usr/bin/env python3
# =============================================================================
# errlog_report.py
# Error logger coverage per file and cover points
# =============================================================================
"""Error logger coverage report, the logic test report with the logger's files.

The commands and rules are those of ``lbist_report.py``: ``suite DIR``,
``params -GNAME=VALUE ...`` and ``report MERGED``. The report takes every file
of ``rtl/bgw_errlog.f``, the exclusions of ``errlog_exclusions.txt`` and the
cover points of ``bgw_cover_errlog.sv`` and of the logger's own files.
"""

import importlib.util
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

_spec = importlib.util.spec_from_file_location("bgw_lbist_report", HERE / "lbist_report.py")
base = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(base)

base.FILE_LIST = ROOT / "rtl" / "bgw_errlog.f"
base.EXCLUSIONS = HERE / "errlog_exclusions.txt"
base.LABEL = "coverage-errlog"
base.SUBSYSTEM = re.compile(r"^(bgw_el_\w+|bgw_errlog_top|bgw_ram_1r1w|bgw_sync|bgw_warm_sync|"
                            r"bgw_rst_sync)\.sv$")
base.COVER_FILES = ("bgw_cover_errlog.sv",)
base.NO_POINTS = {
    "bgw_el_pkg.sv": "types, constants and functions that no process calls",
    "bgw_errlog_top.sv": "continuous assignments and instances only",
}

if __name__ == "__main__":
    sys.exit(base.main())
