#!/usr/bin/env python3
import argparse
import pathlib
import sys

SYNTH_KEYS = ("cells", "registers", "macros", "slack", "estimate_slack")
LAYOUT_KEYS = ("setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC",
               "route_drc", "unrouted_nets", "instances")


class Missing(Exception):
    pass


def read_pairs(path, keys):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    words = path.read_text().split()
    pairs = dict(zip(words[0::2], words[1::2]))
    absent = [key for key in keys if key not in pairs]
    if absent:
        raise Missing(f"{path} lacks {', '.join(absent)}")
    return pairs


def read_lines(path, keys):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    pairs = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2:
            pairs[fields[0]] = fields[1]
    absent = [key for key in keys if key not in pairs]
    if absent:
        raise Missing(f"{path} lacks {', '.join(absent)}")
    return pairs


def proof(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    words = path.read_text().split()
    if not words:
        raise Missing(f"{path} is empty")
    return "proved" if words[0] == "proved" else "not proved (exit " + " ".join(words[1:]) + ")"


def signed(value):
    number = float(value)
    return f"{number:+.1f} ps"


def synth_table(build, units):
    rows = ["| unit | worst slack, ideal clocks | by the layout estimate | cells | registers | macros |",
            "| --- | --- | --- | --- | --- | --- |"]
    for unit in units:
        folder = build / "syn" / unit
        figures = read_pairs(folder / "figures.txt", SYNTH_KEYS)
        label = unit[len("full-"):] if unit.startswith("full-") else f"{unit} build"
        rows.append(f"| {label} | {signed(figures['slack'])} | {signed(figures['estimate_slack'])} | "
                    f"{int(figures['cells']):,} | {int(figures['registers']):,} | {figures['macros']} |")
    return rows


def layout_table(build, blocks):
    rows = ["| block | setup / hold, slow | setup / hold, fast | router DRC | unrouted nets | "
            "instances | synthesized netlist | routed netlist |",
            "| --- | --- | --- | --- | --- | --- | --- | --- |"]
    for block in blocks:
        signoff = build / "pnr" / block / "reports" / "asap7" / block / "base" / "signoff.txt"
        figures = read_lines(signoff, LAYOUT_KEYS)
        synth_proof = proof(build / "syn" / block / "eq" / "result.txt")
        routed_proof = proof(build / "pnr" / block / "eq" / "result.txt")
        rows.append(f"| {block} | {signed(figures['setup_slack_WC'])} / {signed(figures['hold_slack_WC'])} | "
                    f"{signed(figures['setup_slack_BC'])} / {signed(figures['hold_slack_BC'])} | "
                    f"{figures['route_drc']} | {figures['unrouted_nets']} | "
                    f"{int(figures['instances']):,} | {synth_proof} | {routed_proof} |")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=pathlib.Path)
    parser.add_argument("--synth", nargs="*", default=[], help="synthesis folders below syn/")
    parser.add_argument("--layout", nargs="*", default=[], help="blocks laid out below pnr/")
    args = parser.parse_args()

    try:
        lines = []
        if args.synth:
            lines += synth_table(args.build, args.synth) + [""]
        if args.layout:
            lines += layout_table(args.build, args.layout)
    except Missing as error:
        print(f"figures: {error}", file=sys.stderr)
        return 1
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
