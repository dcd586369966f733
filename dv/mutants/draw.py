#!/usr/bin/env python3
"""Draws RTL lines for mutation and appends them to the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from the rest, and each gets a fault from a fixed list of
operators. Earlier rows are never changed; later draws only add rows, and
each draw's command is appended to draws.txt. A unit is drawn only once its
test passes on the unmutated tree.
"""
import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
DRAWS = ROOT / "dv" / "mutants" / "draws.txt"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Operator list, tried in order on a drawn line; the first that applies is used.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![<>=!])>(?![>=])", "<="),
    (r" \+ 1(?![\d'])", " + 2"),
    (r" - 1(?![\d'])", " + 1"),
    (r" \+ ", " - "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|stall|flush|ptr|count|full|empty|hit|miss|"
    r"grant|select|sel|enable|en|we|wr_en|rd_en|stale|busy|done|kill|fire)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|inout|wire|reg|integer|"
                  r"parameter|localparam|genvar|function|endfunction|begin|end\b|else\s*$|"
                  r"always|assign\s+\w+\s*=\s*\w+\s*;|\)|\.)")


def mutate(text):
    for pattern, replacement in OPERATORS:
        # keep the assignment operator of "x <= y" intact
        body = text
        prefix = ""
        match = re.match(r"^(\s*[\w\[\]:.]+\s*<=)(.*)$", text)
        if match:
            prefix, body = match.group(1), match.group(2)
        new_body, count = re.subn(pattern, replacement, body, count=1)
        if count:
            return prefix + new_body
    return None


def unit_files(pattern):
    """Files of a unit: one or more globs under rtl/, separated by commas."""
    return sorted({path for glob in pattern.split(",") for path in (ROOT / "rtl").glob(glob)})


def candidates(units, held):
    rows = []
    for unit, pattern, test in units:
        for path in unit_files(pattern):
            if str(path.relative_to(ROOT)) in held:
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                new = mutate(code)
                if new is None or new == code:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((unit, str(path.relative_to(ROOT)), number, kind, code, new, test))
    return rows


def shuf(items, seed):
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1000000"],
                            capture_output=True).stdout
    tmp = ROOT / "build" / "mutants"
    tmp.mkdir(parents=True, exist_ok=True)
    (tmp / "random_source").write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={tmp / 'random_source'}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(line)] for line in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--control", type=int, default=None,
                        help="how many of the drawn lines come from control logic")
    parser.add_argument("--unit", action="append", required=True,
                        help="files under rtl/ (globs separated by commas) and the test that "
                             "runs them, as glob:test or name=glob:test; the name defaults to "
                             "the folder")
    parser.add_argument("--new-files", action="store_true",
                        help="draw only from files that hold no row of the table yet")
    parser.add_argument("--no-check", action="store_true",
                        help="draw without first running each unit's test")
    args = parser.parse_args()

    units = []
    for item in args.unit:
        name, _, rest = item.rpartition("=")
        pattern, _, test = rest.partition(":")
        if not pattern or not test:
            parser.error(f"--unit {item} is not glob:test or name=glob:test")
        if not unit_files(pattern):
            parser.error(f"--unit {item} matches no file under rtl/")
        units.append((name or pattern.split("/")[0], pattern, test))

    # A unit joins only once its own test passes on the unmutated tree
    if not args.no_check:
        for test in sorted({test for _, _, test in units}):
            result = subprocess.run(["make", "--no-print-directory", f"test-{test}"], cwd=ROOT,
                                    capture_output=True, text=True)
            if result.returncode != 0 or not any(
                    line.lstrip().startswith("PASS") for line in result.stdout.splitlines()):
                print(result.stdout[-3000:] + result.stderr[-2000:])
                raise SystemExit(f"FAIL draw: test-{test} does not pass, so nothing is drawn")
    existing = []
    if TABLE.exists():
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}
    held = {row["file"] for row in existing} if args.new_files else set()
    pool = [row for row in candidates(units, held) if (row[1], str(row[2])) not in taken]
    drawn = shuf(pool, args.seed)
    control_count = (args.count + 1) // 2 if args.control is None else args.control
    control = [row for row in drawn if row[3] == "control"][:control_count]
    data = [row for row in drawn if row[3] == "data"][: args.count - len(control)]

    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    added = []
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        if not existing:
            writer.writeheader()
        for unit, path, number, kind, old, new, test in control + data:
            writer.writerow({"id": f"M{next_id:02d}", "unit": unit, "file": path,
                             "line": number, "class": kind, "old": old.strip(),
                             "new": new.strip(), "test": test})
            added.append(f"M{next_id:02d}")
            next_id += 1
    if len(added) < args.count:
        print(f"only {len(added)} lines could be drawn")
    units_text = " ".join(f"--unit '{name}={pattern}:{test}'" for name, pattern, test in units)
    control_text = "" if args.control is None else f" --control {args.control}"
    control_text += " --new-files" if args.new_files else ""
    with open(DRAWS, "a") as handle:
        handle.write(f"{' '.join(added)}: dv/mutants/draw.py --seed {args.seed} "
                     f"--count {args.count}{control_text} {units_text}\n")
    print(f"added {', '.join(added) or 'no rows'} to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
