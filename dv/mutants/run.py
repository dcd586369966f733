#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test.

These are deliberate test bugs: every row is a one-line fault planted in a
copy, never in the product. A mutant is killed when its test fails or its
cycle watchdog fires. A build error or a wall-clock time-out is no kill, and
a row whose line no longer matches is reported so that it leaves the table.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
KNOWN = ROOT / "dv" / "known_issues.txt"
BUILD_ERROR_MARKS = ("%Error", "error:", "Error-", "syntax error")
RAN_MARKS = ("Assertion failed", "Verilog $stop", "Verilog $fatal", "Verilog $finish",
             "S i m u l a t i o n")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns(".git", "build", "__pycache__")
    shutil.copytree(ROOT, dest, ignore=ignore)


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def prove(row, timeout):
    config = PROOFS / f"{row['id']}.eqy"
    if not config.exists():
        return False
    workdir = ROOT / "build" / "mutants" / f"{row['id']}_eqy"
    log = ROOT / "build" / "mutants" / f"{row['id']}_eqy.log"
    # paths relative to the root
    try:
        with open(log, "w") as out:
            rc = subprocess.run(["eqy", "-f", "-j", "1", "-d", str(workdir.relative_to(ROOT)),
                                 str(config.relative_to(ROOT))],
                                cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                timeout=timeout, env={**os.environ, "TMPDIR": "/tmp"}).returncode
    except (subprocess.TimeoutExpired, OSError):
        return False
    return rc == 0 and "DONE (PASS" in log.read_text(errors="replace")


def judge(row, waived, timeout):
    tree = ROOT / "build" / "mutants" / row["id"]
    copy_tree(tree)
    if not apply(tree, row):
        return "broken", f"line gone: {row['file']}:{row['line']}"
    log = ROOT / "build" / "mutants" / f"{row['id']}.log"
    try:
        with open(log, "w") as out:
            rc = subprocess.run(["make", "--no-print-directory", f"test-{row['test']}"],
                                cwd=tree, stdout=out, stderr=subprocess.STDOUT,
                                timeout=timeout, env={**os.environ, "BUILD_DIR": "build"}).returncode
    except subprocess.TimeoutExpired:
        rc = "timeout"
    text = log.read_text(errors="replace")
    lines = text.splitlines()
    passed = rc == 0 and any(line.lstrip().startswith("PASS") for line in lines)
    if rc == "timeout":
        verdict, key = "time-out, no kill", "survived"
    elif passed:
        verdict, key = "survived", "survived"
    elif any(mark in text for mark in BUILD_ERROR_MARKS) \
            and not any(mark in text for mark in RAN_MARKS) \
            and not any(line.lstrip().startswith("FAIL") for line in lines):
        verdict, key = "build error, no kill", "broken"
    else:
        verdict, key = "killed", "killed"
    if key == "survived" and prove(row, timeout):
        verdict, key = "equivalent (eqy proof passes)", "equivalent"
    if key == "survived" and row["id"] in waived:
        verdict, key = f"survived, waived: {waived[row['id']]}", "waived"
    shutil.rmtree(tree, ignore_errors=True)
    return key, verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids to run")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    if not TABLE.exists():
        print("FAIL mutant table missing")
        return 1
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant_id, _, reason = line.partition("\t")
                waived[mutant_id] = reason
    if len(waived) > 2:
        print("FAIL more than two waived mutants")
        return 1

    # A survivor listed in the known issues is reported but does not fail the run
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            name, _, reason = line.strip().partition(" ")
            if name.startswith("mutant-"):
                known[name[len("mutant-"):]] = reason

    selected = [row for row in rows if args.only is None or row["id"] in args.only]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: judge(row, waived, args.timeout), selected))

    results = {"killed": 0, "equivalent": 0, "survived": 0, "known": 0, "waived": 0, "broken": 0}
    for row, (key, verdict) in zip(selected, verdicts):
        if key == "survived" and row["id"] in known:
            key, verdict = "known", f"survived, listed in the known issues: {known[row['id']]}"
        results[key] += 1
        status = {"killed": "PASS", "equivalent": "PASS", "waived": "PASS",
                  "known": "KNOWN"}.get(key, "FAIL")
        print(f"{status} {row['id']} {row['file']}:{row['line']} [{row['test']}] {verdict}")

    print(f"mutants: {results['killed']} killed, {results['equivalent']} equivalent, "
          f"{results['survived']} survived, {results['known']} survived as known issues, "
          f"{results['waived']} waived, {results['broken']} broken")
    return 0 if results["survived"] == 0 and results["broken"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
