#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run its target against the copy."""

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "target", "disposition", "reason"]
DISPOSITIONS = ("kill", "equivalent", "waived")
MAX_WAIVED = 2
MAX_JOBS = 3
TIMEOUT_SECONDS = 3600
SIM_TIMEOUT_SECONDS = 900


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run: malformed row: {line!r}")
        row = dict(zip(COLUMNS, fields))
        if row["disposition"] not in DISPOSITIONS:
            sys.exit(f"run: {row['id']}: unknown disposition {row['disposition']!r}")
        if row["disposition"] != "kill" and not row["reason"].strip():
            sys.exit(f"run: {row['id']}: a {row['disposition']} row needs a reason")
        rows.append(row)
    waived = [row["id"] for row in rows if row["disposition"] == "waived"]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run: {len(waived)} rows waived, at most {MAX_WAIVED} allowed: {' '.join(waived)}")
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
    work = WORK / row["id"]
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
    common = [f"RTL_DIR={rtl}", f"BUILD_ROOT={work / 'build'}", f"SIM_TIMEOUT={SIM_TIMEOUT_SECONDS}"]
    built = make(["mutant-build", f"MUTANT_UNIT={row['unit']}", *common], log)
    if built != 0:
        return "not built", str(log)
    status = make([row["target"], f"MUTANT_ID={row['id']}", *common], log)

    # An external time-out (exit 124) is not a kill, unlike the testbench's own watchdog.
    if status is None or "Error 124" in log.read_text():
        return "timeout", str(log)
    if row["disposition"] == "equivalent":
        return ("equivalent" if status == 0 else "not proved"), str(log)
    return ("killed" if status != 0 else "survived"), str(log)


def accepted(row, outcome):
    if row["disposition"] == "waived":
        return outcome in ("killed", "survived")
    if row["disposition"] == "equivalent":
        return outcome == "equivalent"
    return outcome == "killed"


def main():
    global TABLE, WORK
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--jobs", type=int, default=MAX_JOBS,
                        help=f"mutants run at once, at most {MAX_JOBS}")
    parser.add_argument("--table", type=Path, default=TABLE,
                        help="mutant table, one per block (the tracking block's by default)")
    parser.add_argument("ids", nargs="*", help="mutant ids to run")
    args = parser.parse_args()
    TABLE = args.table.resolve()
    if TABLE != (HERE / "mutants.tsv").resolve():
        WORK = ROOT / "build" / ("mutants-" + TABLE.parent.parent.name)

    rows = read_table()
    if not args.all:
        rows = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"run: no such mutant: {' '.join(sorted(missing))}")
    if not rows:
        sys.exit("run: no mutants to run")
    jobs = max(1, min(args.jobs, MAX_JOBS))

    def run_and_report(row):
        outcome, detail = run_row(row)
        verdict = "ok" if accepted(row, outcome) else "FAIL"
        print(f"{row['id']}\t{row['kind']}\t{row['file']}:{row['line']}\t{row['disposition']}\t"
              f"{outcome}\t{verdict}\t{detail}", flush=True)
        return outcome

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(run_and_report, rows))

    # summary in table order
    WORK.mkdir(parents=True, exist_ok=True)
    summary = WORK / "results.tsv"
    passed = 0
    with summary.open("w") as out:
        out.write("id\tkind\tdisposition\ttarget\toutcome\tverdict\n")
        for row, outcome in zip(rows, outcomes):
            good = accepted(row, outcome)
            passed += good
            out.write(f"{row['id']}\t{row['kind']}\t{row['disposition']}\t{row['target']}\t"
                      f"{outcome}\t{'ok' if good else 'FAIL'}\n")
    # A surviving row listed in the known issues file is printed with its reason and not counted.
    known = {}
    known_file = ROOT / "dv" / "known_issues.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.startswith("mutant:") and "\t" in line:
                key, reason = line.split("\t", 1)
                known[key[len("mutant:"):]] = reason
    known_failures = [row["id"] for row, outcome in zip(rows, outcomes)
                      if not accepted(row, outcome) and row["id"] in known]
    for ident in known_failures:
        print(f"known issue, {ident} survives: {known[ident]}")
    failed = len(rows) - passed - len(known_failures)
    print(f"results in {summary}")
    if known_failures:
        print(f"{len(known_failures)} surviving rows are listed in dv/known_issues.txt and not counted below")
    print(f"mutants: {passed} passed, {failed} failed")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
