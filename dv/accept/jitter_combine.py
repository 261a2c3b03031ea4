#!/usr/bin/env python3
import math
import re
import sys

LEVELS = (45, 35)
LINE = re.compile(r"^JITTER_RUN cn0 (\d+) seed (\d+) complete (\d) rtl (\S+) float (\S+)")


def main(seeds, logs):
    runs = {}
    for path in logs:
        with open(path) as log:
            passed = any(line.startswith("PASS accept-jitter ") for line in log)
        with open(path) as log:
            for line in log:
                match = LINE.match(line)
                if match:
                    cn0, seed, complete = int(match[1]), int(match[2]), match[3] == "1"
                    runs[(cn0, seed)] = (complete and passed, float(match[4]), float(match[5]))

    ok = True
    for cn0 in LEVELS:
        rtl_power = float_power = 0.0
        for seed in range(1, seeds + 1):
            run = runs.get((cn0, seed))
            if run is None or not run[0]:
                print(f"C/N0 {cn0} seed {seed}: {'missing' if run is None else 'failed or incomplete'}")
                ok = False
                continue
            rtl_power += run[1] ** 2
            float_power += run[2] ** 2
            print(f"C/N0 {cn0} seed {seed}: RTL {run[1]:.6f} chip, float {run[2]:.6f} chip")
        if float_power == 0.0 or rtl_power == 0.0:
            print(f"C/N0 {cn0}: no complete run")
            ok = False
            continue
        excess = 10.0 * math.log10(rtl_power / float_power)
        within = abs(excess) <= 1.0
        ok = ok and within
        print(f"JITTER C/N0 {cn0} dB-Hz: RTL {math.sqrt(rtl_power / seeds):.6f} chip, "
              f"float {math.sqrt(float_power / seeds):.6f} chip, {excess:+.2f} dB "
              f"{'within 1 dB' if within else 'OUTSIDE 1 dB'}")
    print("PASSED" if ok else "FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(int(sys.argv[1]), sys.argv[2:]))
