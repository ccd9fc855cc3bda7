#!/usr/bin/env python3
"""Layout results per unit from the flow's reports: pnr_report.py PNR_DIR RUN..."""
import argparse
import glob
import os
import re
import sys

CELL_LIMIT = 40000
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"{path} not found")
    with open(path, errors="replace") as file:
        return file.read()


def last_match(pattern, text, path, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise Missing(f"no {what} in {path}")
    return found[-1]


def unit_figures(run_dir):
    bases = glob.glob(os.path.join(run_dir, "reports", "asap7", "*", "base"))
    if len(bases) != 1:
        raise Missing(f"no single report folder under {run_dir}/reports/asap7")
    reports = bases[0]
    logs = reports.replace(os.sep + "reports" + os.sep, os.sep + "logs" + os.sep)
    figures = {}

    path = os.path.join(reports, "synth_stat.txt")
    figures["cells"] = int(last_match(r"^\s*(\d+)\s+\S+\s+cells$", read(path), path, "cell count"))

    # Final area and utilization, as the finish step printed them
    path = os.path.join(logs, "6_report.log")
    area, util = last_match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", read(path), path,
                            "design area")
    figures["area"] = float(area)
    figures["util"] = float(util)

    # The router's count after its last pass, and the markers it wrote out
    path = os.path.join(logs, "5_2_route.log")
    figures["drc"] = int(last_match(r"Number of violations = (\d+)", read(path), path,
                                    "violation count"))
    path = os.path.join(reports, "5_route_drc.rpt")
    if os.path.isfile(path):
        markers = len(re.findall(r"^\s*violation type", read(path), re.MULTILINE))
        figures["drc"] = max(figures["drc"], markers)

    path = os.path.join(reports, "sec_signoff.txt")
    text = read(path)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = last_match(rf"^{kind}_slack_ps {corner} (-?[\d.]+)$", text, path,
                               f"{kind} slack at {corner}")
            figures[f"{kind}_{corner}"] = float(value)
    figures["unrouted"] = int(last_match(r"^unrouted_nets (\d+)$", text, path, "unrouted count"))
    return figures


def misses(figures):
    found = []
    if figures["cells"] >= CELL_LIMIT:
        found.append(f"{figures['cells']} cells")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_{corner}"] < 0:
                found.append(f"{kind} at {corner}")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    columns = ["unit", "cells", "area um2", "util %", "setup WC ps", "setup BC ps", "hold WC ps",
               "hold BC ps", "DRC", "unrouted", "result"]
    rows = []
    failed = False
    for run in args.runs:
        try:
            figures = unit_figures(os.path.join(args.pnr_dir, run))
        except Missing as error:
            rows.append([run] + ["-"] * 9 + [f"FAIL ({error})"])
            failed = True
            continue
        found = misses(figures)
        failed = failed or bool(found)
        rows.append([
            run,
            f"{figures['cells']:,}",
            f"{figures['area']:,.0f}",
            f"{figures['util']:.0f}",
            f"{figures['setup_WC']:+.1f}",
            f"{figures['setup_BC']:+.1f}",
            f"{figures['hold_WC']:+.1f}",
            f"{figures['hold_BC']:+.1f}",
            str(figures["drc"]),
            str(figures["unrouted"]),
            "FAIL (" + ", ".join(found) + ")" if found else "pass",
        ])

    widths = [max(len(row[i]) for row in rows + [columns]) for i in range(len(columns))]
    for row in [columns] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
