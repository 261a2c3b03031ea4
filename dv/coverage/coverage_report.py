#!/usr/bin/env python3

import argparse
import collections
import os
import re
import subprocess
import sys

CROSS_PAGE = "v_covergroup/cg_command"
TYPES = ("line", "branch")


def parse_key(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def make_key(fields):
    return "".join("\x01%s\x02%s" % (name, value) for name, value in fields.items())


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if match:
                points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as data:
        data.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            data.write("C '%s' %d\n" % (make_key(fields), count))


def tool_summary(tool, path):
    """Runs the coverage tool on one data file and returns {type: (hit, total)}."""
    result = subprocess.run([tool, path], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("%s %s failed: %s" % (tool, path, result.stderr.strip()))
    figures = {}
    for line in result.stdout.splitlines():
        match = re.match(r"\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", line)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in TYPES:
        if kind not in figures:
            raise RuntimeError("no %s figure in the summary of %s" % (kind, path))
    return figures


def read_exclusions(path):
    """Each entry: file, type, text on the point's line, reason, separated by ' | '."""
    entries = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 4 or not all(parts):
                raise ValueError("%s:%d: expected 'file | type | text | reason'" % (path, number))
            if parts[1] not in TYPES + ("any", "cross"):
                raise ValueError("%s:%d: unknown type %s" % (path, number, parts[1]))
            entries.append({"file": parts[0], "type": parts[1], "text": parts[2],
                            "reason": parts[3], "where": "%s:%d" % (path, number), "matched": 0,
                            "lines": set(), "hits": 0})
    return entries


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", help="test plan; its cover points and the command cross are checked")
    parser.add_argument("--label", default="", help="build name put before every problem")
    parser.add_argument("--scope", action="append", default=[], metavar="DATA",
                        help="count only the RTL points present in these data files (one build)")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--known", help="known issues list; entries 'coverage:<problem>' do not fail")
    parser.add_argument("--run", nargs=4, action="append", default=[],
                        metavar=("NAME", "DATA", "LOG", "PASS_REGEX"))
    args = parser.parse_args()

    root = os.path.realpath(args.root)
    rtl_dir = os.path.join(root, "rtl") + os.sep
    os.makedirs(args.out, exist_ok=True)
    problems = []

    # RUNS
    data_files = []
    for name, data, log, pattern in args.run:
        if not os.path.isfile(data):
            problems.append("run %s: no coverage data %s" % (name, data))
            continue
        if not os.path.isfile(log):
            problems.append("run %s: no log %s" % (name, log))
        else:
            with open(log, errors="replace") as text:
                if not any(re.search(pattern, line) for line in text):
                    print("run %s did not pass, see %s" % (name, log))
                    problems.append("run %s: test did not pass" % name)
        data_files.append(data)
    if not data_files:
        print("coverage: no coverage data found")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    subprocess.run([args.tool, "--write", merged] + data_files, check=True,
                   stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # SCOPE
    # A build's own data names the RTL it contains, so code that the build leaves out is not
    # counted against it.
    def source_key(fields):
        return (os.path.realpath(fields.get("f", "")), fields.get("l"), fields.get("n", ""),
                fields.get("t"), fields.get("o", ""))

    scope = None
    scope_files = set()
    for data in args.scope:
        if not os.path.isfile(data):
            problems.append("scope data %s missing" % data)
            continue
        scope = scope if scope is not None else set()
        for fields, _ in read_points(data):
            if fields.get("t") in TYPES and os.path.realpath(fields.get("f", "")).startswith(rtl_dir):
                scope.add(source_key(fields))
                scope_files.add(os.path.relpath(os.path.realpath(fields["f"]), root))
    if args.scope and not scope:
        print("coverage: no RTL points in the scope data")
        return 1

    # EXCLUSIONS
    exclusions = read_exclusions(args.exclusions)
    source_lines = {}

    def line_text(path, number):
        if path not in source_lines:
            with open(path, errors="replace") as source:
                source_lines[path] = source.read().splitlines()
        lines = source_lines[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def excluded(fields, kind, count):
        relative = os.path.relpath(os.path.realpath(fields["f"]), root)
        for entry in exclusions:
            if entry["file"] != relative:
                continue
            if entry["type"] == "cross":
                if kind == "covergroup" and re.fullmatch(entry["text"], fields.get("bin", "")):
                    entry["matched"] += 1
                    entry["hits"] += count
                    return True
                continue
            if entry["type"] not in ("any", kind):
                continue
            if entry["text"] in line_text(fields["f"], int(fields["l"])):
                entry["matched"] += 1
                entry["lines"].add(int(fields["l"]))
                entry["hits"] += count
                return True
        return False

    # SOURCE POINTS
    # Points are merged by source position, so a line or branch counts as covered when any
    # instance of its module executed it in any run.
    by_source = collections.OrderedDict()
    cross_bins = collections.OrderedDict()
    cover_points = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        path = os.path.realpath(fields.get("f", ""))
        if kind == "covergroup" and fields.get("page") == CROSS_PAGE and fields.get("cross"):
            if not excluded(fields, "covergroup", count):
                cross_bins[fields["bin"]] = cross_bins.get(fields["bin"], 0) + count
            continue
        if kind == "user":
            cover_points[fields.get("o", "")] += count
            continue
        if kind not in TYPES or not path.startswith(rtl_dir):
            continue
        if scope is not None and source_key(fields) not in scope:
            continue
        if excluded(fields, kind, count):
            continue
        unit = os.path.relpath(path, rtl_dir).split(os.sep)[0]
        source = (path, fields["l"], fields.get("n", ""), kind, fields.get("o", ""))
        if source not in by_source:
            module = fields.get("page", "").split("/")[-1].split("__")[0]
            by_source[source] = [unit, {"f": path, "l": fields["l"], "n": fields.get("n", ""),
                                        "t": kind, "page": "v_%s/%s" % (kind, module),
                                        "o": fields.get("o", ""), "S": fields.get("S", ""),
                                        "h": module}, 0]
        by_source[source][2] += count

    # FIGURES FROM THE COVERAGE TOOL
    units = sorted({unit for unit, _, _ in by_source.values()})
    rows = []
    for unit in units + ["all"]:
        selected = [(fields, count) for u, fields, count in by_source.values()
                    if unit in ("all", u)]
        path = os.path.join(args.out, "rtl_%s.dat" % unit)
        write_points(path, selected)
        rows.append((unit, tool_summary(args.tool, path)))
    subprocess.run([args.tool, "--annotate", os.path.join(args.out, "annotated"),
                    os.path.join(args.out, "rtl_all.dat")], check=True, stdout=subprocess.DEVNULL)

    print("%-8s %18s %18s" % ("unit", "line", "branch"))
    for unit, figures in rows:
        print("%-8s %18s %18s" % (unit, *("%5.1f %% %5d/%-5d" % (percent(*figures[k]), *figures[k])
                                          for k in TYPES)))
    overall = dict(rows)["all"]
    for kind in TYPES:
        if percent(*overall[kind]) < args.target:
            problems.append("%s coverage %.1f %% is below the %.0f %% target"
                            % (kind, percent(*overall[kind]), args.target))

    print("\nexclusions:")
    for entry in exclusions:
        if scope is not None and entry["type"] != "cross" and entry["file"] not in scope_files:
            print("  %-32s %-6s not in this build" % (entry["file"], entry["type"]))
            continue
        if entry["type"] == "cross" and not args.plan:
            continue
        print("  %-32s %-6s %4d points  %s" % (entry["file"], entry["type"], entry["matched"],
                                               entry["reason"]))
        if entry["matched"] == 0:
            problems.append("exclusion %s matches no coverage point" % entry["where"])
        if entry["hits"]:
            problems.append("exclusion %s covers points that were hit %d times"
                            % (entry["where"], entry["hits"]))
        if len(entry["lines"]) > 1:
            problems.append("exclusion %s matches lines %s, it must name one line"
                            % (entry["where"], sorted(entry["lines"])))

    if args.plan:
        # COMMAND CROSS
        missed = [name for name, count in cross_bins.items() if count == 0]
        print("\ncommand cross: %d of %d bins hit" % (len(cross_bins) - len(missed), len(cross_bins)))
        for name in missed:
            print("  missed %s" % name)
        if not cross_bins:
            problems.append("no command cross bins in the coverage data")
        elif missed:
            problems.append("command cross: %d bins missed" % len(missed))

        # TEST PLAN COVER POINTS
        with open(args.plan) as plan:
            planned = sorted(set(re.findall(r"\bCP_[A-Z0-9_]+\b", plan.read())))
        if not planned:
            problems.append("no cover points found in the test plan")
        print("\ntest plan cover points:")
        for name in planned:
            if name not in cover_points:
                state = "absent"
            elif cover_points[name] == 0:
                state = "not hit"
            else:
                state = "hit %d" % cover_points[name]
            print("  %-24s %s" % (name, state))
            if not state.startswith("hit"):
                problems.append("cover point %s %s" % (name, state))

    # KNOWN ISSUES
    # A problem listed in the known issues file is printed with its reason and does not fail.
    known = {}
    if args.known:
        with open(args.known) as listing:
            for line in listing:
                if line.startswith("coverage:") and "\t" in line:
                    key, reason = line.rstrip("\n").split("\t", 1)
                    known[key[len("coverage:"):]] = reason
    if args.label:
        problems = ["%s: %s" % (args.label, problem) for problem in problems]
    problems_all = list(problems)

    # A coverage shortfall may be listed without its figure, which moves with every RTL change.
    def known_key(problem):
        if problem in known:
            return problem
        bare = re.sub(r" coverage [0-9.]+ % is below", " coverage is below", problem)
        return bare if bare in known else None

    for problem in [p for p in problems if known_key(p)]:
        print("known issue, %s: %s" % (problem, known[known_key(problem)]))
    problems = [p for p in problems if not known_key(p)]

    if problems:
        print("\ncoverage target not met:")
        for problem in problems:
            print("  " + problem)
        return 1
    known_hits = [p for p in problems_all if known_key(p)]
    print("\ncoverage target met" + (" apart from the known issues above" if known_hits else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
