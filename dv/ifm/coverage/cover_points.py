#!/usr/bin/env python3

import argparse
import collections
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "coverage"))
from coverage_report import read_points  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", required=True, help="file that declares the cover points")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    with open(args.source) as source:
        declared = sorted(set(re.findall(r"^\s*(CP_IFM_[A-Z0-9_]+)\s*:", source.read(), re.M)))
    if not declared:
        print("no cover points declared in %s" % args.source)
        return 1

    hits = collections.defaultdict(int)
    for path in args.data:
        if not os.path.isfile(path):
            print("coverage data %s missing" % path)
            return 1
        for fields, count in read_points(path):
            if fields.get("t") == "user":
                hits[fields.get("o", "")] += count

    missed = 0
    print("front end cover points:")
    for name in declared:
        state = "absent" if name not in hits else "not hit" if hits[name] == 0 else "hit %d" % hits[name]
        print("  %-28s %s" % (name, state))
        missed += not state.startswith("hit")
    print("%d of %d cover points hit" % (len(declared) - missed, len(declared)))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
