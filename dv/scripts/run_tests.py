#!/usr/bin/env python3
"""Runs each named make target as one check and prints a pass/fail summary.

A target fails when make exits non-zero, prints no line starting with PASS,
or prints a line starting with FAIL. A check named in dv/known_issues.txt
still runs; its failure is reported as known and does not fail the run.

With --jobs above one, the prerequisites that make knows for each target (the
simulator builds and programs) are built first, by one make, and the targets
then run side by side. A target whose prerequisites fail to build fails
without running.

With --coverage, every test is built with the coverage Verilator command in
its own build folder and each run writes its data under that folder, so one
run of each test gives both its verdict and its coverage. The verdicts and a
fingerprint of the sources are recorded there for make coverage.
"""
import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "dv" / "known_issues.txt"
SOURCES = ("Makefile", "rtl", "dv", "mk", "sw")
# files no test reads
UNREAD = ("dv/mutants", "dv/formal", "dv/model", "dv/known_issues.txt", "dv/coverage/exclusions.txt")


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


def fingerprint():
    digest = hashlib.sha256()
    for top in SOURCES:
        path = ROOT / top
        files = [path] if path.is_file() else sorted(
            item for item in path.rglob("*") if item.is_file() and "__pycache__" not in item.parts)
        for item in files:
            if str(item.relative_to(ROOT)).startswith(UNREAD):
                continue
            digest.update(str(item.relative_to(ROOT)).encode())
            digest.update(item.read_bytes())
    return digest.hexdigest()


def run(cmd, log, env, timeout, mode="w"):
    """Exit status and CPU seconds of the command and everything it waited for."""
    # A session of its own, so that a time-out stops the simulator under make as well
    with open(log, mode) as handle:
        process = subprocess.Popen(cmd, cwd=ROOT, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                return "timeout", usage.ru_utime + usage.ru_stime
            time.sleep(0.2)


def prerequisites(make_cmd, names, kind, variables):
    """Prerequisites of each target, from make's database (question mode runs no recipe)."""
    result = subprocess.run(make_cmd + ["-pq", "--no-print-directory", "clean", *variables],
                            cwd=ROOT, capture_output=True, text=True)
    wanted = {f"{kind}-{name}": name for name in names}
    found = {name: [] for name in names}
    for line in result.stdout.splitlines():
        target, colon, rest = line.partition(":")
        if colon and target in wanted and not rest.startswith("="):
            found[wanted[target]] = rest.split("|")[0].split()
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kind", required=True)
    parser.add_argument("--make", default="make")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage", metavar="BUILD",
                        help="build folder of the coverage builds and their data")
    parser.add_argument("--verilator", default="verilator",
                        help="Verilator command of the coverage builds")
    parser.add_argument("--jobs", type=int, default=1, help="targets run at once")
    parser.add_argument("--first", default="",
                        help="checks started ahead of the others, in this order")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    known = load_known()
    if args.coverage:
        out = ROOT / args.coverage
        for folder in ("data", "logs", "annotate"):
            subprocess.run(["rm", "-rf", str(out / folder)], check=True)
        (out / "tests.txt").unlink(missing_ok=True)
        log_dir = out / "logs"
        sources = fingerprint()
    else:
        log_dir = ROOT / os.environ.get("BUILD_DIR", "build") / "logs" / args.kind
    log_dir.mkdir(parents=True, exist_ok=True)
    passed, failed, known_failed = [], [], []
    verdicts = {}

    if not args.names:
        print(f"{args.kind}: no checks are defined")
        print("0 passed, 1 failed")
        return 1

    variables = []
    env = dict(os.environ)
    if args.coverage:
        variables = [f"BUILD_DIR={args.coverage}", f"VERILATOR={args.verilator}"]
    make_cmd = args.make.split()

    def check(name, prebuilt_rc=0):
        log = log_dir / f"{name}.log"
        cmd = make_cmd + ["--no-print-directory", f"{args.kind}-{name}", *variables]
        run_env = dict(env)
        if args.coverage:
            data = out / "data" / name
            data.mkdir(parents=True, exist_ok=True)
            run_env["DMI_COVERAGE_DIR"] = str(data.resolve())
        start = time.time()
        if prebuilt_rc != 0:
            rc, cpu = prebuilt_rc, 0.0
            with open(log, "a") as handle:
                handle.write(f"FAIL {name}: its prerequisites did not build\n")
        else:
            rc, cpu = run(cmd, log, run_env, args.timeout)
        return rc, time.time() - start, cpu

    # PREREQUISITES
    # One make builds them all side by side and carries on past a failure. After a failure each
    # target's prerequisites are built again alone, so that only the targets behind it fail.
    built = {name: 0 for name in args.names}
    total_cpu = 0.0
    if args.jobs > 1:
        needs = prerequisites(make_cmd, args.names, args.kind, variables)
        # The prerequisites of the long checks (the top-level builds) are started first too
        every = []
        for name in args.first.split() + sorted(args.names):
            for need in needs.get(name, []):
                if need not in every:
                    every.append(need)
        all_built = 0
        if every:
            start = time.time()
            cmd = make_cmd + ["--no-print-directory", "-k", f"-j{args.jobs}", *variables, *every]
            all_built, cpu = run(cmd, log_dir / "prerequisites.log", env, args.timeout)
            total_cpu += cpu
            print(f"prerequisites built in {time.time() - start:.0f} s, {cpu:.0f} s of CPU")
            sys.stdout.flush()
        for name in args.names:
            if needs[name] and all_built != 0:
                log = log_dir / f"{name}.log"
                cmd = make_cmd + ["--no-print-directory", *variables, *needs[name]]
                built[name], cpu = run(cmd, log, env, args.timeout)
                total_cpu += cpu

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # Long checks start first, so that none of them runs on alone at the end
        order = [name for name in args.first.split() if name in built]
        order += [name for name in args.names if name not in order]
        futures = {name: pool.submit(check, name, built[name]) for name in order}
        for name in args.names:
            rc, took, cpu = futures[name].result()
            total_cpu += cpu
            log = log_dir / f"{name}.log"
            text = log.read_text(errors="replace")
            lines = [line.lstrip() for line in text.splitlines()]
            ok = (rc == 0 and any(line.startswith("PASS") for line in lines)
                  and not any(line.startswith("FAIL") for line in lines))
            if ok:
                passed.append(name)
                verdicts[name] = "PASS"
                print(f"PASS  {name}  ({took:.0f} s, {cpu:.0f} s of CPU)")
            elif name in known:
                known_failed.append(name)
                verdicts[name] = "KNOWN"
                print(f"KNOWN {name}  ({took:.0f} s, {cpu:.0f} s of CPU, exit {rc}): {known[name]}")
            else:
                failed.append(name)
                verdicts[name] = "FAIL"
                print(f"FAIL  {name}  ({took:.0f} s, {cpu:.0f} s of CPU, exit {rc}), "
                      f"log {log.relative_to(ROOT)}")
                for line in text.splitlines()[-25:]:
                    print(f"      {line}")
            sys.stdout.flush()

    if args.coverage:
        (out / "tests.txt").write_text(
            f"# sources {sources}\n" + "".join(f"{n} {v}\n" for n, v in verdicts.items()))

    print(f"{args.kind}: {len(passed)} passed, {len(failed)} failed, "
          f"{len(known_failed)} failed as listed in the known issues, "
          f"{total_cpu / 60:.1f} CPU minutes")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
