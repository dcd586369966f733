#!/usr/bin/env python3
"""Fails unless every named cover property was hit in a Verilator coverage data file."""
import argparse
import pathlib
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="coverage data file of the run")
    parser.add_argument("--test", required=True)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    if not args.names:
        print(f"FAIL {args.test}: no cover properties are named for the internal cases")
        return 1
    path = pathlib.Path(args.data)
    if not path.is_file():
        print(f"FAIL {args.test}: no coverage data in {path}")
        return 1
    counts = {}
    for line in path.read_text(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if fields.get("t") == "user" and "o" in fields:
            counts[fields["o"]] = counts.get(fields["o"], 0) + int(match.group(2))
    missed = []
    for name in args.names:
        print(f"  cover {name}: {counts.get(name, 'not in the data')}")
        if counts.get(name, 0) == 0:
            missed.append(name)
    if missed:
        print(f"FAIL {args.test}: cover properties not hit: {' '.join(missed)}")
        return 1
    print(f"PASS {args.test}: {len(args.names)} cover properties hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
