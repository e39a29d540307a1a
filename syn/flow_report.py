#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def find(pattern, text, path):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        raise ReportError(f"{path} has no line matching '{pattern}'")
    return match.group(1)


def run_figures(work, platform, design, variant):
    reports = work / "reports" / platform / design / variant
    logs = work / "logs" / platform / design / variant
    figures = {}

    # Written by syn/final_report.tcl after the stock final report.
    path = reports / "6_signoff.rpt"
    text = read(path)
    figures["cells"] = int(find(r"^cells (\d+)$", text, path))
    figures["macros"] = int(find(r"^macros (\d+)$", text, path))
    for corner in CORNERS:
        figures[f"setup {corner}"] = float(find(rf"^setup {corner} ([-\d.e+]+)$", text, path))
        figures[f"hold {corner}"] = float(find(rf"^hold {corner} ([-\d.e+]+)$", text, path))
    figures["unrouted"] = int(find(r"^unrouted (\d+)$", text, path))

    # The stock report gives the worst setup slack and the worst hold path over both
    # corners, and each must agree with the worst of ours.
    path = reports / "6_finish.rpt"
    text = read(path)
    stock = {"setup": float(find(r"^worst slack max ([-\d.e+]+)", text, path))}
    # The min section holds one path per group (asynchronous and clk_i), worst first
    # within a group only, so the worst of them is taken.
    hold = text.partition("report_checks -path_delay min\n")[2].partition("=====")[0]
    slacks = re.findall(r"^\s*([-\d.]+)\s+slack \((?:MET|VIOLATED)\)", hold, re.MULTILINE)
    if not slacks:
        raise ReportError(f"{path} has no hold path in its min section")
    stock["hold"] = min(float(value) for value in slacks)
    for kind, value in stock.items():
        ours = min(figures[f"{kind} {corner}"] for corner in CORNERS)
        if abs(value - ours) > 0.15:
            raise ReportError(f"{path} gives {kind} slack {value}, the corners give {ours}")

    # The detailed router writes every violation left after its last iteration.
    path = reports / "5_route_drc.rpt"
    figures["drc"] = len(re.findall(r"^\s*violation type:", read(path), re.MULTILINE))

    path = logs / "6_report.log"
    figures["area"] = float(find(r"^Design area ([\d.]+) um\^2", read(path), path))
    return figures


def main():
    parser = argparse.ArgumentParser(
        description="Cells, area, slack per corner, DRC count and unrouted nets of flow runs."
    )
    parser.add_argument("work", type=Path, help="WORK_HOME of the runs")
    parser.add_argument("designs", nargs="+")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="layout")
    args = parser.parse_args()

    columns = ["cells", "macros", "area"]
    columns += [f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")]
    columns += ["drc", "unrouted"]
    print(f"{'run':28}" + "".join(f"{name:>11}" for name in columns) + "  result")

    failures = 0
    for design in args.designs:
        try:
            figures = run_figures(args.work, args.platform, design, args.variant)
        except ReportError as problem:
            failures += 1
            print(f"{design:28}  FAILED: {problem}")
            continue
        faults = [name for name in columns if name.startswith(("setup", "hold")) and figures[name] < 0]
        faults += [name for name in ("drc", "unrouted") if figures[name] > 0]
        failures += bool(faults)
        cells = "".join(
            f"{figures[name]:>11.1f}" if isinstance(figures[name], float) else f"{figures[name]:>11}"
            for name in columns
        )
        print(f"{design:28}{cells}  " + (f"FAILED: {', '.join(faults)}" if faults else "passed"))

    print(f"pnr: {len(args.designs) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
