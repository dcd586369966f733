#!/usr/bin/env python3
"""Print the make pnr summary of every unit run and end with a PASS or FAIL line."""

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")


def read_data(path, problems):
    run = {"slack": {}, "design": None, "params": "", "parasitics": None, "clock": None, "nets": None,
           "cells": None, "margin": None}
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        problems.append(f"summary data not readable ({error})")
        return run
    finished = False
    for line in lines:
        fields = line.split("\t")
        try:
            if fields == ["end"]:
                finished = True
            elif fields[0] == "design" and len(fields) == 3:
                run["design"], run["params"] = fields[1], fields[2]
            elif fields[0] == "margin" and fields[1:] == ["none"]:
                run["margin"] = "none"
            elif fields[0] == "margin" and len(fields) == 5 and fields[1::2] == ["setup", "hold"]:
                run["margin"] = (float(fields[2]), float(fields[4]))
            elif fields[0] == "parasitics" and len(fields) == 2:
                run["parasitics"] = fields[1]
            elif fields[0] == "clock" and len(fields) == 2 and fields[1] in ("none", "virtual"):
                run["clock"] = fields[1]
            elif fields[0] == "clock" and len(fields) == 2 + 3 * len(CORNERS):
                latency = {}
                for index, corner in enumerate(CORNERS):
                    name, early, late = fields[2 + 3 * index:5 + 3 * index]
                    if name != corner:
                        raise ValueError
                    latency[corner] = (float(early), float(late))
                run["clock"] = (fields[1], latency)
            elif fields[0] == "slack" and len(fields) == 4 and fields[3] == "none":
                run["slack"][(fields[1], fields[2])] = None
            elif fields[0] == "slack" and len(fields) == 6:
                run["slack"][(fields[1], fields[2])] = (float(fields[3]), fields[4], fields[5])
            elif fields[0] == "nets" and len(fields) == 3:
                run["nets"] = (int(fields[1]), int(fields[2]))
            elif fields[0] == "cells" and len(fields) == 6:
                run["cells"] = (int(fields[1]), float(fields[2]), int(fields[3]), float(fields[4]),
                                float(fields[5]))
            else:
                raise ValueError
        except ValueError:
            problems.append(f"unparsed line in summary data: {line!r}")
    if not finished:
        problems.append("summary data ends early")
    return run


def count_drc(path, problems):
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError as error:
        problems.append(f"router DRC report not readable ({error})")
        return None
    return sum(1 for line in text.splitlines() if line.strip().startswith("violation type"))


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def read_logs(folder, problems):
    logs = sorted(glob.glob(os.path.join(folder, "*.log")))
    if not logs:
        problems.append("no flow logs")
        return None, None
    elapsed = 0.0
    peak = 0
    for log in logs:
        with open(log, errors="replace") as handle:
            for line in handle:
                if not line.startswith("Elapsed time:"):
                    continue
                match = ELAPSED.match(line.strip())
                if not match:
                    problems.append(f"unparsed time line in {os.path.basename(log)}: {line.strip()!r}")
                    continue
                elapsed += seconds(match.group(1))
                peak = max(peak, int(match.group(2)))
    for step in ("5_2_route", "6_report"):
        if not os.path.exists(os.path.join(folder, f"{step}.log")):
            problems.append(f"flow step {step} did not run")
    return elapsed, peak


def summarize(work, design):
    problems = []
    base = os.path.join("asap7", design, "base")
    run = read_data(os.path.join(work, "reports", base, "pnr_summary.dat"), problems)
    drc = count_drc(os.path.join(work, "reports", base, "5_route_drc.rpt"), problems)
    elapsed, peak = read_logs(os.path.join(work, "logs", base), problems)

    if run["design"] is not None and run["design"] != design:
        problems.append(f"summary data is of {run['design']}")
    if not os.path.exists(os.path.join(work, "reports", base, "pnr_paths.rpt")):
        problems.append("no path report")
    if run["clock"] is None:
        problems.append("no clock line")
    elif run["clock"] == "virtual":
        problems.append("unit ports still on the virtual clock (clock tree hook did not run)")
    if not isinstance(run["margin"], tuple):
        problems.append("no setup and hold clock uncertainty in the final constraints")
    elif min(run["margin"]) <= 0:
        problems.append("setup or hold clock uncertainty is zero")
    if run["parasitics"] != "spef":
        problems.append(f"slack not from extracted parasitics ({run['parasitics']})")
    for corner in CORNERS:
        for check in CHECKS:
            slack = run["slack"].get((corner, check))
            if slack is None:
                problems.append(f"no {check} path at {corner}")
            elif slack[0] < 0:
                problems.append(f"{check} fails at {corner} by {-slack[0]:.1f} ps ({slack[1]} -> {slack[2]})")
    if run["nets"] is None:
        problems.append("no net count")
    elif run["nets"][1] > 0:
        problems.append(f"{run['nets'][1]} unrouted nets")
    if run["cells"] is None:
        problems.append("no cell count")
    if drc:
        problems.append(f"{drc} router DRC violations")
    return run, drc, elapsed, peak, problems


def cell(value, form):
    return "-" if value is None else format(value, form)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", help="flow work folder of each unit, named after the unit")
    args = parser.parse_args()

    header = (f"{'unit':<15}{'cells':>8}{'cell um2':>10}{'macros':>7}"
              + "".join(f"{corner + ' clock':>9}" for corner in CORNERS)
              + "".join(f"{corner + ' ' + check:>11}" for corner in CORNERS for check in CHECKS)
              + f"{'unrouted':>9}{'DRC':>6}{'time h':>7}{'peak GB':>8}")
    print("Unit layouts (clock arrival at the unit ports' reference sink and slack in ps)")
    print(header)
    failed = []
    details = []
    for work in args.runs:
        design = os.path.basename(os.path.normpath(work))
        run, drc, elapsed, peak, problems = summarize(work, design)
        cells = run["cells"] or (None, None, None, None, None)
        slacks = [run["slack"].get((corner, check)) for corner in CORNERS for check in CHECKS]
        unrouted = run["nets"][1] if run["nets"] else None
        latency = run["clock"][1] if isinstance(run["clock"], tuple) else {}
        print(f"{design:<15}{cell(cells[0], 'd'):>8}{cell(cells[1], '.1f'):>10}{cell(cells[2], 'd'):>7}"
              + "".join(f"{cell(latency.get(corner, (None,))[0], '.1f'):>9}" for corner in CORNERS)
              + "".join(f"{cell(slack and slack[0], '.1f'):>11}" for slack in slacks)
              + f"{cell(unrouted, 'd'):>9}{cell(drc, 'd'):>6}"
              + f"{cell(elapsed and elapsed / 3600, '.2f'):>7}{cell(peak and peak / 1048576, '.1f'):>8}")
        details.append((design, run["params"], run["clock"], run["margin"], problems))
        if problems:
            failed.append(design)

    print()
    for design, params, clock, margin, problems in details:
        print(f"{design}: parameters {params or 'default'}")
        if isinstance(clock, tuple):
            print(f"  unit ports against the clock at {clock[0]}")
        if isinstance(margin, tuple):
            print(f"  clock uncertainty setup {margin[0]:.1f} ps, hold {margin[1]:.1f} ps")
        for problem in problems:
            print(f"  FAIL {design}: {problem}")
    print()
    if failed:
        print(f"FAIL pnr: {', '.join(failed)}")
        return 1
    print(f"PASS pnr: {len(details)} units routed, timing met at {' and '.join(CORNERS)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
