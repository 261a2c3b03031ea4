#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run its test against the copy."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "target"]
TIMEOUT_SECONDS = 3600


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run: malformed row: {line!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def make(arguments, log):
    with log.open("a") as out:
        out.write("$ make " + " ".join(arguments) + "\n")
        out.flush()
        try:
            result = subprocess.run(["make", "-C", str(ROOT), "--no-print-directory", *arguments],
                                    stdout=out, stderr=subprocess.STDOUT, timeout=TIMEOUT_SECONDS)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def run_row(row):
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    rtl = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl)

    # apply the fault to the copy only
    target_file = rtl / row["file"]
    lines = target_file.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return "stale", "the line no longer reads as the row's old text"
    lines[index] = row["new"]
    target_file.write_text("\n".join(lines))

    log = work / "run.log"
    common = [f"RTL_DIR={rtl}", f"BUILD_ROOT={work / 'build'}"]
    built = make(["mutant-build", f"MUTANT_UNIT={row['unit']}", *common], log)
    if built != 0:
        return "not built", str(log)
    status = make([row["target"], *common], log)
    # An external time-out (exit 124) is not a kill, unlike the testbench's own watchdog.
    if status is None or "Error 124" in log.read_text():
        return "timeout", str(log)
    return ("killed" if status != 0 else "survived"), str(log)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("ids", nargs="*", help="mutant ids to run")
    args = parser.parse_args()

    rows = read_table()
    if not args.all:
        rows = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"run: no such mutant: {' '.join(sorted(missing))}")
    if not rows:
        sys.exit("run: no mutants to run")

    results = {}
    for row in rows:
        outcome, detail = run_row(row)
        results[row["id"]] = outcome
        print(f"{row['id']}\t{row['kind']}\t{row['file']}:{row['line']}\t{outcome}\t{detail}", flush=True)

    killed = sum(1 for outcome in results.values() if outcome == "killed")
    print(f"{killed} of {len(results)} mutants killed")
    if killed != len(results):
        sys.exit(1)


if __name__ == "__main__":
    main()
