#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test.

These are deliberate test bugs: every row is a one-line fault planted in a
copy, never in the product. A mutant is killed when its test fails or its
cycle watchdog fires. A build error or a wall-clock time-out is no kill, and
a row whose line no longer matches is reported so that it leaves the table.
A survivor with a proof in proofs/ (eqy or sby) is equivalent only when the
proof passes within its time limit.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import signal
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "proofs"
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
    """Runs the row's eqy or sby proof on the mutated copy; a time-out is a failure."""
    eqy = PROOFS / f"{row['id']}.eqy"
    sby = PROOFS / f"{row['id']}.sby"
    out = ROOT / "build" / "mutants"
    log = out / f"{row['id']}_proof.log"
    workdir = out / f"{row['id']}_proof"
    if eqy.exists():
        # eqy configurations name their files from the root
        cmd = ["eqy", "-f", "-j", "1", "-d", str(workdir.relative_to(ROOT)),
               str(eqy.relative_to(ROOT))]
        cwd = ROOT
    elif sby.exists():
        # sby configurations name their files from the proof folder, and one with tasks
        # (for example both variants) gets a folder per task
        tasks = "[tasks]" in sby.read_text()
        cmd = ["sby", "-f", "--prefix" if tasks else "-d", str(workdir), sby.name]
        cwd = PROOFS
    else:
        return None, "no proof"
    start = time.time()
    try:
        with open(log, "w") as handle:
            process = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       env={**os.environ, "TMPDIR": "/tmp"},
                                       start_new_session=True)
            try:
                rc = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return False, f"proof timed out after {timeout} s, log {log.relative_to(ROOT)}"
    except OSError as error:
        return False, f"proof did not run: {error}"
    took = time.time() - start
    if rc == 0 and "DONE (PASS" in log.read_text(errors="replace"):
        return True, f"{cmd[0]} proof passes in {took:.0f} s"
    return False, f"{cmd[0]} proof fails (exit {rc}) after {took:.0f} s, log {log.relative_to(ROOT)}"


def run_test(tree, row, timeout, jobs, verilator):
    log = ROOT / "build" / "mutants" / f"{row['id']}.log"
    with open(log, "w") as out:
        process = subprocess.Popen(["make", "--no-print-directory", f"test-{row['test']}",
                                    f"JOBS={jobs}", f"VERILATOR={verilator}"],
                                   cwd=tree, stdout=out, stderr=subprocess.STDOUT,
                                   env={**os.environ, "BUILD_DIR": "build"},
                                   start_new_session=True)
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                rc = os.waitstatus_to_exitcode(status)
                break
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                rc = "timeout"
                break
            time.sleep(0.2)
    return rc, log.read_text(errors="replace"), usage.ru_utime + usage.ru_stime


def judge(row, waived, args):
    tree = ROOT / "build" / "mutants" / row["id"]
    copy_tree(tree)
    if not apply(tree, row):
        return "broken", f"line gone: {row['file']}:{row['line']}"
    if args.proof_only:
        proved, note = prove(row, args.proof_timeout)
        shutil.rmtree(tree, ignore_errors=True)
        if proved:
            return "equivalent", f"equivalent ({note})"
        return "survived", f"not proved ({note})"
    start = time.time()
    rc, text, cpu = run_test(tree, row, args.timeout, args.build_jobs, args.verilator)
    took = f"{time.time() - start:.0f} s, {cpu:.0f} s of CPU"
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
    if key == "survived":
        proved, note = prove(row, args.proof_timeout)
        if proved:
            verdict, key = f"equivalent ({note})", "equivalent"
        elif proved is False:
            verdict = f"survived, {note}"
    if key == "survived" and row["id"] in waived:
        verdict, key = f"survived, waived: {waived[row['id']]}", "waived"
    shutil.rmtree(tree, ignore_errors=True)
    return key, f"{verdict} ({took})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids to run")
    parser.add_argument("--timeout", type=int, default=900,
                        help="seconds for one mutant's test")
    parser.add_argument("--proof-timeout", type=int, default=120,
                        help="seconds for one proof; a proof that runs out fails")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="mutants run at once")
    parser.add_argument("--verilator", default="verilator",
                        help="Verilator command of the mutant builds")
    parser.add_argument("--proof-only", action="store_true",
                        help="run the proofs of the selected rows without their tests")
    args = parser.parse_args()
    # one build job each when mutants run side by side
    args.build_jobs = 1 if args.jobs > 1 else int(os.environ.get("JOBS", "2"))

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
    if args.proof_only and args.only is None:
        selected = [row for row in selected if any(
            (PROOFS / f"{row['id']}{suffix}").exists() for suffix in (".eqy", ".sby"))]
    # One mutant of each test goes first, so that the object cache holds that test's build
    # before the other mutants of the test start
    tests = set()
    first = [index for index, row in enumerate(selected)
             if row["test"] not in tests and not tests.add(row["test"])]
    order = first + [index for index in range(len(selected)) if index not in first]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {index: pool.submit(judge, selected[index], waived, args) for index in order}
        verdicts = [futures[index].result() for index in range(len(selected))]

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
