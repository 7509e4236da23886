#!/usr/bin/env python3
# Layout summary

import re
import sys
from pathlib import Path

STAGE_LOGS = ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]
ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.?$", re.MULTILINE)
SIGNOFF_LINES = {
    "nets": re.compile(r"^nets (\d+) unrouted (\d+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "die": re.compile(r"^die ([0-9.]+) ([0-9.]+) utilization ([0-9.]+)$"),
    "corner": re.compile(r"^corner (\w+) setup (-?[0-9.]+) hold (-?[0-9.]+)$"),
    "reset": re.compile(r"^reset (\w+) (recovery|removal) (-?[0-9.]+|none)$"),
}
CORNERS = ["WC", "BC"]


class Unparsed(Exception):
    pass


def seconds(text):
    total = 0.0
    for field in text.split(":"):
        total = total * 60 + float(field)
    return total


def read_logs(log_dir):
    # Sum the run time of every stage and take the largest peak memory
    if not log_dir.is_dir():
        raise Unparsed(f"no log folder {log_dir}")
    running = sorted(path.name for path in log_dir.glob("*.tmp.log"))
    if running:
        raise Unparsed(f"stage crashed or still running: {', '.join(running)}")
    for stage in STAGE_LOGS:
        if not (log_dir / f"{stage}.log").is_file():
            raise Unparsed(f"no log of stage {stage}")
    elapsed = 0.0
    peak = 0
    for log in sorted(log_dir.glob("*.log")):
        found = False
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line.strip())
            if match:
                elapsed += seconds(match.group(1))
                peak = max(peak, int(match.group(2)))
                found = True
        if not found and log.name.startswith(tuple(STAGE_LOGS)):
            raise Unparsed(f"no run time in {log.name}")
    return elapsed, peak


def read_drc(log_dir, report_dir):
    # Take the router's last violation count and check the DRC report agrees
    counts = VIOLATIONS.findall((log_dir / "5_2_route.log").read_text(errors="replace"))
    if not counts:
        raise Unparsed("no violation count in 5_2_route.log")
    drc_report = report_dir / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise Unparsed("no 5_route_drc.rpt")
    listed = sum(1 for line in drc_report.read_text(errors="replace").splitlines()
                 if line.startswith("violation type:"))
    if listed != int(counts[-1]):
        raise Unparsed(f"router log gives {counts[-1]} violations, 5_route_drc.rpt lists {listed}")
    return listed


def read_signoff(report_dir):
    path = report_dir / "6_kn_signoff.rpt"
    if not path.is_file():
        raise Unparsed("no 6_kn_signoff.rpt")
    figures = {"corner": {}, "reset": {}}
    for line in path.read_text().splitlines():
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise Unparsed(f"unparsed line in 6_kn_signoff.rpt: {line!r}")
        if key == "nets":
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif key == "cells":
            figures["cells"] = int(match.group(1))
        elif key == "die":
            figures["die"] = f"{float(match.group(1)):.0f}x{float(match.group(2)):.0f}"
            figures["utilization"] = float(match.group(3))
        elif key == "corner":
            figures["corner"][match.group(1)] = (float(match.group(2)), float(match.group(3)))
        else:
            figures["reset"][(match.group(1), match.group(2))] = match.group(3)
    for corner in CORNERS:
        if corner not in figures["corner"]:
            raise Unparsed(f"no slack of corner {corner}")
        for check in ("recovery", "removal"):
            if (corner, check) not in figures["reset"]:
                raise Unparsed(f"no reset {check} line of corner {corner}")
    if "nets" not in figures or "cells" not in figures or "die" not in figures:
        raise Unparsed("no net count, cell count or die size")
    return figures


def unit_row(build, unit):
    base = build / f"pnr_{unit}"
    log_dir = base / "logs" / "asap7" / f"kn_{unit}" / "base"
    report_dir = base / "reports" / "asap7" / f"kn_{unit}" / "base"
    elapsed, peak = read_logs(log_dir)
    drc = read_drc(log_dir, report_dir)
    figures = read_signoff(report_dir)

    # Judge the figures
    failures = []
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} DRC violations")
    for corner in CORNERS:
        setup, hold = figures["corner"][corner]
        if setup < 0:
            failures.append(f"{corner} setup {setup:.1f} ps")
        if hold < 0:
            failures.append(f"{corner} hold {hold:.1f} ps")
        for check in ("recovery", "removal"):
            if figures["reset"][(corner, check)] == "none":
                failures.append(f"reset not timed ({corner} {check})")

    cells = [f"kn_{unit}", f"{figures['cells']:,}", figures["die"], f"{figures['utilization']:.0f}%",
             f"{figures['nets']:,}", str(figures["unrouted"]), str(drc)]
    for corner in CORNERS:
        cells += [f"{value:+.1f}" for value in figures["corner"][corner]]
    cells += [f"{elapsed / 60:.0f} min", f"{peak / 1048576:.1f} GB"]
    return cells, failures


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py BUILD_DIR UNIT...")
        return 2
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ["unit", "cells", "die (um)", "util", "nets", "unrouted", "DRC", "WC setup", "WC hold",
              "BC setup", "BC hold", "run time", "peak memory"]
    widths = [10, 9, 9, 5, 9, 8, 5, 9, 9, 9, 9, 9, 11]
    print("  ".join(f"{name:>{width}}" for name, width in zip(header, widths)) + "  result")
    status = 0
    for unit in units:
        print(f"reading the layout reports of kn_{unit}", file=sys.stderr)
        try:
            cells, failures = unit_row(build, unit)
        except (Unparsed, OSError, ValueError) as error:
            print(f"{'kn_' + unit:>10}  FAIL: {error}")
            status = 1
            continue
        verdict = "pass" if not failures else "FAIL: " + ", ".join(failures)
        if failures:
            status = 1
        print("  ".join(f"{cell:>{width}}" for cell, width in zip(cells, widths)) + "  " + verdict)
    return status


if __name__ == "__main__":
    sys.exit(main())
