#!/usr/bin/env python3
# ============================================================================
# lhm_fir_loss.py : FIR MAC rate lost to the monitor
# ============================================================================
"""Usage: lhm_fir_loss.py OFF_REPORT ON_REPORT

Reads the cluster lines of fir_report.py for a run with the monitor off and
one with the monitor at its shortest interval, and prints the share of the
MAC rate that the monitor costs against the 1% target."""
import re
import sys

TARGET = 0.01
RATE = re.compile(r"^fir: cluster: \d+ MACs in \d+ cycles, ([0-9.]+) MAC/cycle")


def rate(report):
    with open(report) as lines:
        for line in lines:
            match = RATE.match(line)
            if match:
                return float(match.group(1))
    sys.exit(f"lhm-fir: no MAC rate in {report}")


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    off, on = rate(sys.argv[1]), rate(sys.argv[2])
    if off <= 0:
        sys.exit("lhm-fir: the run with the monitor off gives no MAC rate")
    loss = 1 - on / off
    print(f"lhm-fir: {off:.1f} MAC/cycle with the monitor off, {on:.1f} at its shortest "
          f"interval, loss {100 * loss:.2f}% (target at most {100 * TARGET:.0f}%)")
    if loss > TARGET:
        print("lhm-fir: target missed")
        sys.exit(1)


if __name__ == "__main__":
    main()
