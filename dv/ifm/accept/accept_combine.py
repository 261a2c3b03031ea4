#!/usr/bin/env python3
import re
import sys

TARGET_LOSS = {"none": 0.2, "cw": 1.0, "twocw": 1.5, "dme": 1.0, "cwdme": 1.5}
MODEL_DIFF = 0.5
ENGAGE_LIMIT = 20000
CLEAN_BLANKED = 1e-4


def parse(path):
    figures, verdict = None, None
    with open(path) as log:
        for line in log:
            if line.startswith("FIGURES "):
                figures = dict(item.split("=", 1) for item in line.split()[1:])
            elif re.match(r"^(PASS|FAIL) ifm-accept-", line):
                verdict = line.split()[0]
    return figures, verdict


def main():
    seeds = int(sys.argv[1])
    runs = {}
    failures = []
    for path in sys.argv[2:]:
        figures, verdict = parse(path)
        if figures is None or verdict is None:
            failures.append(f"{path}: no figures or no verdict")
            continue
        if verdict != "PASS":
            failures.append(f"{path}: run failed its checks")
        runs.setdefault(figures["case"], []).append(figures)

    print("case   seeds  design loss  bit-exact loss  float loss  largest diff  target  engaged  engage time  blanked")
    for case, target in TARGET_LOSS.items():
        rows = runs.get(case, [])
        if len(rows) != seeds:
            failures.append(f"{case}: {len(rows)} runs with figures, {seeds} expected")
            continue
        dut = sum(float(row["dut_loss"]) for row in rows) / seeds
        flt = sum(float(row["float_loss"]) for row in rows) / seeds
        fixed = sum(float(row["fixed_loss"]) for row in rows) / seeds
        diff = max(abs(float(row["diff"])) for row in rows)
        engage = max(int(row["dut_engage"]) for row in rows)
        masks = sorted({row["dut_mask"] for row in rows})
        blanked = sum(float(row["dut_blanked"]) for row in rows) / seeds
        print(f"{case:6} {seeds:5}  {dut:8.2f} dB  {fixed:11.2f} dB  {flt:7.2f} dB  {diff:9.2f} dB  {target:4.1f} dB"
              f"  {','.join(masks):7}  {engage:11}  {blanked:.2e}")
        if dut > target:
            failures.append(f"{case}: design loss {dut:.2f} dB over {target} dB")
        if flt > target:
            failures.append(f"{case}: floating-point loss {flt:.2f} dB over {target} dB")
        if diff > MODEL_DIFF:
            failures.append(f"{case}: design and floating-point losses {diff:.2f} dB apart")
        if case == "cw" and (engage < 0 or engage > ENGAGE_LIMIT):
            failures.append(f"{case}: engaged after {engage} samples")
        if case == "none" and blanked > CLEAN_BLANKED:
            failures.append(f"{case}: blanked fraction {blanked:.2e}")

    for text in failures:
        print("failed:", text)
    print("PASSED" if not failures else "FAILED")


if __name__ == "__main__":
    main()
