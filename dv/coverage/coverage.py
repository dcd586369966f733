#!/usr/bin/env python3
import argparse
import collections
import os
import pathlib
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import run_tests  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN = ROOT / "dv" / "known_issues.txt"
PLAN = ROOT / "doc" / "verification.rst"
ARMS = {"if", "else", "elsif", "case"}


# TESTS
# make test runs every test once on the coverage builds and records the verdicts with a
# fingerprint of the sources. The data is used only if it is that of the current sources and
# holds every test asked for, and otherwise the tests are run again here.
def record_current(args, out):
    record = out / "tests.txt"
    if not record.exists():
        return "no test run is recorded"
    lines = record.read_text().splitlines()
    if not lines or lines[0] != f"# sources {run_tests.fingerprint()}":
        return "the sources have changed since the recorded test run"
    names = {line.split()[0] for line in lines[1:] if line.strip()}
    missing = [name for name in args.tests if name not in names]
    if missing:
        return "the recorded test run lacks " + ", ".join(missing)
    return None


def run_all(args, out):
    cmd = [sys.executable, str(ROOT / "dv" / "scripts" / "run_tests.py"), "--kind", "test",
           "--make", args.make, "--timeout", str(args.timeout),
           "--coverage", os.path.relpath(out, ROOT), "--verilator", args.verilator, *args.tests]
    subprocess.run(cmd, cwd=ROOT)


# DATA FILES
def parse_data(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"FAIL coverage: {path}:{number} is not a coverage record")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2))))
    return points


def write_data(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def verilator_coverage(*args):
    result = subprocess.run(["verilator_coverage", *args], cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0:
        sys.exit(f"FAIL coverage: verilator_coverage {' '.join(args)} exited with "
                 f"{result.returncode}\n{result.stderr}")
    return result.stdout


def relative(name):
    return os.path.relpath(name, ROOT) if os.path.isabs(name) else os.path.normpath(name)


# EXCLUSIONS
def load_exclusions(problems):
    entries = []
    if not EXCLUSIONS.exists():
        problems.append("the exclusion list is missing")
        return entries
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            problems.append(f"exclusion line {number} needs a file, a source text and a reason")
            continue
        source = ROOT / parts[0]
        found = [index for index, text in enumerate(source.read_text().splitlines(), 1)
                 if parts[1] in text] if source.exists() else []
        if len(found) != 1:
            problems.append(f"exclusion line {number}: '{parts[1]}' is on {len(found)} lines "
                            f"of {parts[0]}, not one")
            continue
        entries.append({"file": parts[0], "line": found[0], "used": 0, "entry": number})
    return entries


# TEST PLAN COVER POINTS
def plan_cover_points():
    if not PLAN.exists():
        return None
    lines = PLAN.read_text().splitlines()
    names, inside, levels = [], None, []
    for index, line in enumerate(lines):
        under = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"([=\-~^\"'`#*+])\1+", under.strip()) \
                and len(under.strip()) >= len(line.strip()):
            mark = under.strip()[0]
            if mark not in levels:
                levels.append(mark)
            if inside is not None and levels.index(mark) <= levels.index(inside):
                inside = None
            if inside is None and re.search(r"cover points?", line, re.I):
                inside = mark
            continue
        match = re.match(r"[\s|*\-]*``([A-Za-z_][\w.\[\]]*)``", line)
        if inside is not None and match:
            names.append(match.group(1))
    return names


def source_cover_points():
    names = set()
    for path in (ROOT / "dv").rglob("*.sv"):
        text = path.read_text(errors="replace")
        names.update(re.findall(r"(\w+)\s*:\s*cover\s+property\b", text))
        names.update(re.findall(r"\bcovergroup\s+(\w+)", text))
    return names


def report(args, out):
    problems = []
    verdicts = {}
    if (out / "tests.txt").exists():
        verdicts = dict(line.split() for line in (out / "tests.txt").read_text().splitlines()
                        if line.strip() and not line.startswith("#"))
    if args.tests:
        verdicts = {name: verdict for name, verdict in verdicts.items() if name in args.tests}
    files = sorted(path for path in (out / "data").glob("*/*.dat")
                   if not args.tests or path.parent.name in args.tests)
    empty = [name for name in verdicts if not list((out / "data" / name).glob("*.dat"))]
    if not files:
        print("FAIL coverage: no coverage data was written")
        return 1
    if empty:
        problems.append("no coverage data from " + ", ".join(empty))

    # MERGE
    merged = out / "merged.dat"
    verilator_coverage("--write", str(merged), *map(str, files))
    points = parse_data(merged)

    # RTL LINES AND BRANCHES, MERGED OVER INSTANCES AND PARAMETERS
    exclusions = load_exclusions(problems)
    rtl = collections.OrderedDict()
    excluded = 0
    for fields, count in points:
        name = relative(fields.get("f", ""))
        if not name.startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        line = int(fields["l"])
        hit = [entry for entry in exclusions if entry["file"] == name and entry["line"] == line]
        if hit:
            hit[0]["used"] += 1
            excluded += 1
            continue
        module = fields["page"].split("/", 1)[1].split("__")[0]
        key = (name, line, fields["n"], fields["t"], fields.get("o", ""))
        if key not in rtl:
            rtl[key] = [{"f": name, "l": fields["l"], "n": fields["n"], "t": fields["t"],
                         "page": f"v_{fields['t']}/{module}", "o": fields.get("o", ""),
                         "S": fields.get("S", ""), "h": module}, 0]
        rtl[key][1] += count
    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"exclusion line {entry['entry']} matches no coverage point")
    if not rtl:
        print("FAIL coverage: the data holds no RTL line or branch points")
        return 1

    rtl_data = out / "rtl.dat"
    write_data(rtl_data, [(fields, count) for fields, count in rtl.values()])
    summary = verilator_coverage("--report", "summary,hier", str(rtl_data))
    (out / "summary.txt").write_text(summary)
    verilator_coverage("--annotate", str(out / "annotate"), "--annotate-all",
                       "--annotate-min", "1", str(rtl_data))

    # Lines are Verilator's line points; branches are the if and case arms among them plus
    # its branch points (an if without an else, a conditional operator)
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for fields, count in rtl.values():
        for name in (fields["f"], "total"):
            row = totals[name]
            if fields["t"] == "line":
                row[0] += count > 0
                row[1] += 1
            if fields["t"] == "branch" or fields["o"] in ARMS:
                row[2] += count > 0
                row[3] += 1

    # Cross-check against the tool's own summary of the same file
    for kind in ("line", "branch"):
        counted = (sum(1 for fields, count in rtl.values() if fields["t"] == kind and count),
                   sum(1 for fields, _ in rtl.values() if fields["t"] == kind))
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", summary, re.M)
        if not match or (int(match.group(1)), int(match.group(2))) != counted:
            problems.append(f"verilator_coverage's {kind} summary does not match the parsed data")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"\n{'file':36} {'lines':>19} {'branches':>19}")
    below = []
    for name in sorted(totals, key=lambda name: (name == "total", name)):
        hit, total, branch_hit, branch_total = totals[name]
        print(f"{name:36} {hit:6}/{total:<5} {percent(hit, total):5.1f}%"
              f" {branch_hit:6}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
        if name != "total" and min(percent(hit, total),
                                   percent(branch_hit, branch_total)) < args.min:
            below.append(name)
    hit, total, branch_hit, branch_total = totals["total"]
    lines_pct, branches_pct = percent(hit, total), percent(branch_hit, branch_total)
    print(f"\nfiles below {args.min:g}%: {', '.join(below) or 'none'}")
    bare = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.v")
                  if str(path.relative_to(ROOT)) not in totals)
    print(f"files with no coverage points: {', '.join(bare) or 'none'}")
    print(f"excluded: {excluded} points from {len(exclusions)} entries")

    # COVER POINTS
    covers = collections.defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user":
            module = fields.get("page", "/").split("/", 1)[1].split("__")[0]
            covers[f"{module}.{fields.get('o', '')}"] += count
        elif fields.get("t") == "covergroup":
            covers[fields.get("h", "")] += count
    print(f"\ncover points in the data: {len(covers)}, hit {sum(1 for c in covers.values() if c)}")
    for name, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {name} ({count})")
    declared = source_cover_points()
    absent = sorted(name for name in declared if not any(
        key.endswith("." + name) or key.startswith(name + ".") for key in covers))
    if absent:
        print(f"declared in dv/ but in no instrumented build: {', '.join(absent)}")
    planned = plan_cover_points()
    plan_missed = []
    if planned is None:
        problems.append("the test plan (doc/verification.rst) is missing")
    elif not planned:
        problems.append("the test plan lists no cover points")
    else:
        for name in planned:
            found = {key: count for key, count in covers.items()
                     if key == name or key.endswith("." + name) or key.startswith(name + ".")}
            state = "hit" if found and all(found.values()) else "MISS" if found else "ABSENT"
            print(f"  plan {state:6} {name}")
            if state != "hit":
                plan_missed.append(name)
        if plan_missed:
            problems.append(f"{len(plan_missed)} of {len(planned)} planned cover points "
                            f"not hit: {', '.join(plan_missed)}")

    # VERDICT
    failed = [name for name, verdict in verdicts.items() if verdict == "FAIL"]
    known = [name for name, verdict in verdicts.items() if verdict == "KNOWN"]
    print(f"\ntests: {len(verdicts)} run, failed: {', '.join(failed) or 'none'}, "
          f"failed as known issues: {', '.join(known) or 'none'}")
    print(f"annotated sources: {os.path.relpath(out / 'annotate', ROOT)}")
    planned_text = (f"{len(planned) - len(plan_missed)} of {len(planned)} planned cover points hit"
                    if planned else "no planned cover points")
    figures = (f"lines {lines_pct:.1f}% ({hit}/{total}), branches {branches_pct:.1f}% "
               f"({branch_hit}/{branch_total}), {planned_text}")
    if lines_pct < args.min:
        problems.append(f"lines below {args.min:g}%")
    if branches_pct < args.min:
        problems.append(f"branches below {args.min:g}%")
    if problems:
        print(f"FAIL coverage: {figures}; " + "; ".join(problems))
        return 1
    print(f"PASS coverage: {figures}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--make", default="make")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    out = ROOT / args.build
    if not shutil.which("verilator_coverage"):
        print("FAIL coverage: verilator_coverage is not installed")
        return 1
    if not args.report_only:
        stale = record_current(args, out)
        if stale:
            print(f"coverage: {stale}, so the tests run now", flush=True)
            run_all(args, out)
            stale = record_current(args, out)
            if stale:
                print(f"FAIL coverage: {stale}")
                return 1
        else:
            print(f"coverage: using the data of the last make test in {args.build}")
    shutil.rmtree(out / "annotate", ignore_errors=True)
    return report(args, out)


if __name__ == "__main__":
    sys.exit(main())
