#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routing, DRC and corner slack of layout pieces
# =============================================================================
"""Reads the flow's reports of one or more layout pieces and checks them.

    python3 scripts/pnr_report.py PIECE_DIR [PIECE_DIR ...]

A piece folder is the working folder of one flow run for ASAP7.  The
figures come from the flow's own logs and from the corner report that
syn/pnr_corners.tcl writes at the end of the flow.  A piece passes when
every signal net is routed, the router leaves no DRC violation and the
worst setup and hold slack of both corners is zero or more, and both
supply nets reach every instance.  A piece counts only when its run has
finished (its done file), and a piece that failed before the flow names
the reason in its status file.  The exit status is 0 when every piece
passes, 1 on a miss and 2 when a run, a report or one of its sections is
missing.
"""

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
FLOW = pathlib.Path("asap7") / "osd" / "base"


class MissingReport(Exception):
    pass


def read(path):
    if not path.is_file():
        raise MissingReport(f"{path}: missing")
    return path.read_text(errors="replace")


def field(text, name, path):
    match = re.search(rf"^{re.escape(name)}\s+(-?[0-9.]+)\s*$", text, re.M)
    if match is None:
        raise MissingReport(f"{path}: no {name}")
    return float(match.group(1))


# -----------------------------------------------------------------------------
# One piece
# -----------------------------------------------------------------------------
def piece(folder):
    status = folder / "status"
    if not (folder / "done").is_file():
        reason = status.read_text().strip() if status.is_file() else "not laid out"
        raise MissingReport(reason.splitlines()[-1] if reason else "not laid out")
    reports = folder / "reports" / FLOW
    logs = folder / "logs" / FLOW
    row = {"piece": folder.name}

    # Nets, cells and slack
    path = reports / "6_osd_corners.rpt"
    text = read(path)
    for name in ("signal_nets", "routed_nets", "cells", "cell_area_um2", "macros",
                 "macro_area_um2", "supply_VDD", "supply_VSS"):
        row[name] = field(text, name, path)
    for corner in CORNERS:
        row[f"setup_{corner}"] = field(text, f"setup_ws_{corner}", path)
        row[f"hold_{corner}"] = field(text, f"hold_ws_{corner}", path)

    # Violations left by the detailed router, an empty report for none
    row["drc"] = len(re.findall(r"^\s*violation type", read(reports / "5_route_drc.rpt"), re.M))

    # Run time and peak memory of every step
    steps = sorted(logs.glob("[1-6]_*.log"))
    if not any(step.name.startswith("6_report") for step in steps):
        raise MissingReport(f"{logs}: no final report log")
    seconds = 0.0
    peak_kb = 0
    for step in steps:
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*?"
                                 r"Peak memory: (\d+)KB", read(step)):
            hours, minutes, secs, kb = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(kb))
    if seconds == 0.0:
        raise MissingReport(f"{logs}: no step times")
    row["minutes"] = seconds / 60.0
    row["peak_mb"] = peak_kb / 1024.0
    return row


def misses(row):
    found = []
    if row["routed_nets"] != row["signal_nets"]:
        found.append(f"{row['signal_nets'] - row['routed_nets']:.0f} nets not routed")
    for net in ("VDD", "VSS"):
        if row[f"supply_{net}"] != 1:
            found.append(f"supply net {net} not connected")
    if row["drc"] != 0:
        found.append(f"{row['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if row[f"{check}_{corner}"] < 0.0:
                found.append(f"{check} slack {row[f'{check}_{corner}']:.1f} ps at {corner}")
    return found


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main(folders):
    header = ("piece", "cells", "area", "macros", "nets", "routed", "drc", "setup WC",
              "hold WC", "setup BC", "hold BC", "minutes", "peak MB")
    print(("{:<20}" + " {:>9}" * (len(header) - 1)).format(*header))
    status = 0
    for folder in folders:
        try:
            row = piece(pathlib.Path(folder))
        except MissingReport as error:
            print(f"{pathlib.Path(folder).name:<20} report incomplete: {error}")
            status = 2
            continue
        print(("{:<20}" + " {:>9.0f}" * 3 + " {:>9.0f}" * 3 + " {:>9.1f}" * 4 + " {:>9.1f} {:>9.0f}")
              .format(row["piece"], row["cells"], row["cell_area_um2"] + row["macro_area_um2"],
                      row["macros"], row["signal_nets"], row["routed_nets"], row["drc"],
                      row["setup_WC"], row["hold_WC"], row["setup_BC"], row["hold_BC"],
                      row["minutes"], row["peak_mb"]))
        for miss in misses(row):
            print(f"{'':<20} FAIL {miss}")
            status = max(status, 1)
    return status


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    sys.exit(main(sys.argv[1:]))
