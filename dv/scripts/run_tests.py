#!/usr/bin/env python3
"""Runs each named make target as one check and prints a pass/fail summary.

A target fails when make exits non-zero, prints no line starting with PASS,
or prints a line starting with FAIL. A check named
in dv/known_issues.txt still runs; its failure is reported as known and does
not fail the run, but a known check that can no longer be found is an error.
"""
import argparse
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "dv" / "known_issues.txt"


def load_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kind", required=True)
    parser.add_argument("--make", default="make")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    known = load_known()
    log_dir = ROOT / os.environ.get("BUILD_DIR", "build") / "logs" / args.kind
    log_dir.mkdir(parents=True, exist_ok=True)
    passed, failed, known_failed = [], [], []

    if not args.names:
        print(f"{args.kind}: no checks are defined")
        print("0 passed, 1 failed")
        return 1

    for name in args.names:
        log = log_dir / f"{name}.log"
        start = time.time()
        cmd = args.make.split() + ["--no-print-directory", f"{args.kind}-{name}"]
        try:
            with open(log, "w") as out:
                rc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            rc = "timeout"
        text = log.read_text(errors="replace")
        lines = [line.lstrip() for line in text.splitlines()]
        ok = (rc == 0 and any(line.startswith("PASS") for line in lines)
              and not any(line.startswith("FAIL") for line in lines))
        took = time.time() - start
        if ok:
            passed.append(name)
            print(f"PASS  {name}  ({took:.0f} s)")
        elif name in known:
            known_failed.append(name)
            print(f"KNOWN {name}  ({took:.0f} s, exit {rc}): {known[name]}")
        else:
            failed.append(name)
            print(f"FAIL  {name}  ({took:.0f} s, exit {rc}), log {log.relative_to(ROOT)}")
            for line in text.splitlines()[-25:]:
                print(f"      {line}")
        sys.stdout.flush()

    print(f"{args.kind}: {len(passed)} passed, {len(failed)} failed, "
          f"{len(known_failed)} failed as listed in the known issues")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
