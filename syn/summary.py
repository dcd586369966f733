#!/usr/bin/env python3
"""Print the make synth summary and end with a PASS or FAIL line."""

import argparse
import json
import sys

FLOP_LIMIT_BITS = 4096
PERIOD = 2604.0
ARRIVAL_BUDGET = 2350.0
BUDGET_CORNER = "WC"


def read_data(path, problems):
    records = {
        "corner": [], "path": [], "failing": [], "pair": [],
        "failing_internal": [], "pair_internal": [],
        "area": [], "macro": [], "expect": [], "flops": [], "arrival": [], "margin": [],
    }
    finished = False
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        problems.append(f"timing data not readable ({error})")
        return records
    for line in lines:
        fields = line.split("\t")
        if fields == ["end"]:
            finished = True
        elif fields[0] in records:
            records[fields[0]].append(fields[1:])
        else:
            problems.append(f"unparsed line in timing data: {line!r}")
    if not finished:
        problems.append("timing data ends early")
    return records


def memory_arrays(path, problems):
    try:
        with open(path) as handle:
            design = json.load(handle)
    except (OSError, ValueError) as error:
        problems.append(f"memory list not readable ({error})")
        return []
    arrays = []
    for module, info in design["modules"].items():
        for cell_name, cell in info["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            rows = int(cell["parameters"]["SIZE"], 2)
            width = int(cell["parameters"]["WIDTH"], 2)
            base, _, instance = module.partition("$")
            arrays.append((base, instance or module, cell_name.lstrip("\\$"), rows, width))
    return arrays


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("memories")
    args = parser.parse_args()

    problems = []
    records = read_data(args.data, problems)
    arrays = memory_arrays(args.memories, problems)

    # AREA
    print("Cells and area per unit (synthesized netlist)")
    print(f"  {'unit':<14}{'cells':>9}{'cell um2':>12}{'macros':>8}{'macro um2':>12}")
    units = {}
    for unit, kind, count, area in records["area"]:
        units.setdefault(unit, {"cell": (0, 0.0), "macro": (0, 0.0)})[kind] = (int(count), float(area))
    totals = [0, 0.0, 0, 0.0]
    for unit in sorted(units):
        cells, cell_area = units[unit]["cell"]
        macros, macro_area = units[unit]["macro"]
        totals = [totals[0] + cells, totals[1] + cell_area, totals[2] + macros, totals[3] + macro_area]
        print(f"  {unit:<14}{cells:>9}{cell_area:>12.1f}{macros:>8}{macro_area:>12.1f}")
    print(f"  {'total':<14}{totals[0]:>9}{totals[1]:>12.1f}{totals[2]:>8}{totals[3]:>12.1f}")
    if not units:
        problems.append("no cells found")

    # MACROS
    print()
    print("Macros by type")
    found = {}
    placed = {}
    for unit, name, count in records["macro"]:
        found[name] = found.get(name, 0) + int(count)
        placed.setdefault(name, []).append(f"{unit} {count}")
    expected = {name: count for name, count in records["expect"]}
    if not expected:
        problems.append("no expected macro list")
    for name in sorted(set(found) | set(expected)):
        count = found.get(name, 0)
        want = expected.get(name)
        if want is None:
            verdict = "unexpected"
            problems.append(f"unexpected macro {name} ({count})")
        elif want == "*" or count == int(want):
            verdict = "as expected"
        else:
            verdict = f"expected {want}"
            problems.append(f"{name}: {count} macros, expected {want}")
        where = ", ".join(placed.get(name, []))
        print(f"  {name:<20}{count:>4}  {verdict:<12} {where}")

    # ARRAYS IN FLOPS
    print()
    print(f"Arrays left in flops above {FLOP_LIMIT_BITS} bits")
    allowed = {entry[0] for entry in records["flops"]}
    large = [entry for entry in arrays if entry[3] * entry[4] > FLOP_LIMIT_BITS]
    for base, instance, name, rows, width in large:
        if base in allowed:
            verdict = "kept in flops on purpose"
        else:
            verdict = "should be a macro"
            problems.append(f"{instance} {name} holds {rows * width} bits in flops")
        print(f"  {instance} {name}: {rows}x{width} = {rows * width} bits, {verdict}")
    if not large:
        print("  none")

    # TIMING
    print()
    print("Worst setup slack per corner (ps, before placement)")
    worst = {}
    for corner, slack in records["corner"]:
        if slack == "none":
            problems.append(f"no constrained path at corner {corner}")
            continue
        worst[corner] = float(slack)
        print(f"  {corner}: {float(slack):.1f}")
    if not worst:
        problems.append("no corner was timed")
    for corner in sorted(worst):
        paths = [path for path in records["path"] if path[0] == corner]
        print()
        print(f"Worst {len(paths)} setup endpoints at {corner}, by end unit")
        for unit in sorted({path[4] for path in paths}):
            print(f"  {unit}")
            for _, slack, _, start, end_unit, end in paths:
                if end_unit == unit:
                    print(f"    {float(slack):>8.1f}  {start}  ->  {end}")
        for count_tag, pair_tag, title in (
            ("failing", "pair", "all paths"),
            ("failing_internal", "pair_internal", "paths from registers and macros"),
        ):
            counts = [entry for entry in records[count_tag] if entry[0] == corner]
            if not counts:
                problems.append(f"no failing endpoint count at {corner} ({title})")
                continue
            failing_count, limit = int(counts[0][1]), int(counts[0][2])
            if failing_count >= limit:
                problems.append(f"{limit} or more failing endpoints at {corner}, unit table incomplete")
            print()
            print(f"Failing endpoints at {corner}, {title}: {failing_count}")
            pairs = sorted((float(entry[4]), entry[1], entry[2], int(entry[3]))
                           for entry in records[pair_tag] if entry[0] == corner)
            for slack, start_unit, end_unit, count in pairs:
                print(f"  {start_unit:<12} -> {end_unit:<12}{count:>7} endpoints, worst {slack:.1f}")

    # CLOCK MARGINS
    # A run without setup and hold uncertainty would pass at zero margin
    setup_margin = 0.0
    margins = records["margin"]
    if len(margins) != 1 or margins[0] == ["none"] or len(margins[0]) != 4:
        problems.append("no setup and hold clock uncertainty in the constraints")
    else:
        fields = margins[0]
        values = dict(zip(fields[0::2], (float(value) for value in fields[1::2])))
        setup_margin = values.get("setup", 0.0)
        print()
        print(f"Clock uncertainty (ps): setup {setup_margin:.1f}, hold {values.get('hold', 0.0):.1f}")
        if setup_margin <= 0 or values.get("hold", 0.0) <= 0:
            problems.append("setup or hold clock uncertainty is zero")

    # ARRIVAL BUDGET
    # The plan budgets every path to 90 percent of the period at the slow
    # corner before placement, leaving the rest for wires.
    print()
    print(f"Worst data arrival at {BUDGET_CORNER} (ps, before placement), budget {ARRIVAL_BUDGET:.0f}")
    arrivals = [entry for entry in records["arrival"] if entry[0] == BUDGET_CORNER]
    if not arrivals:
        problems.append(f"no worst arrival at {BUDGET_CORNER}")
    else:
        entry = arrivals[0]
        window = float(entry[2])
        if entry[1] == "below":
            latest = None
            print(f"  every path arrives before {PERIOD - setup_margin - window:.1f}")
        else:
            latest = float(entry[1])
            print(f"  {latest:.1f}  at  {entry[3]}")
            if latest < PERIOD - setup_margin - window:
                problems.append("worst arrival lies before the search window, so it is not the latest")
        if latest is not None and latest > ARRIVAL_BUDGET:
            problems.append(f"worst arrival {latest:.1f} ps at {BUDGET_CORNER} is past the {ARRIVAL_BUDGET:.0f} ps budget")

    failing = {corner: slack for corner, slack in worst.items() if slack < 0}
    for corner, slack in sorted(failing.items()):
        problems.append(f"setup fails at {corner} (worst slack {slack:.1f} ps)")

    print()
    if problems:
        for problem in problems:
            print(f"  {problem}")
        worst_text = ", ".join(f"{corner} {slack:.1f} ps" for corner, slack in sorted(worst.items()))
        print(f"FAIL synth: worst slack {worst_text or 'not measured'}")
        return 1
    worst_text = ", ".join(f"{corner} {slack:.1f} ps" for corner, slack in sorted(worst.items()))
    print(f"PASS synth: timing met, worst slack {worst_text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
