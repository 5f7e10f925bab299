#!/usr/bin/env python3
# ============================================================================
# fir_report.py : MACs per cycle of the FIR program from a commit log
# ============================================================================
"""Usage: fir_report.py model|cluster PROGRAM.elf COMMIT_LOG

Hart 0 of dv/tests/cases/fir.S loads every hart's figures from fir_result
at the end (mcycle before and after the measured blocks, MACs performed),
so the loaded values appear in the commit log of the model or in the
cluster testbench's +trace output."""
import re
import subprocess
import sys

PEAK = 256
TARGET = 0.80
HARTS = 16
RECORD = 32
LOAD = re.compile(r"^(?:\d+ )?core +0: \d 0x[0-9a-f]+ \(0x[0-9a-f]+\) x\d+ +0x([0-9a-f]+) "
                  r"mem 0x([0-9a-f]+)")


def symbol(elf, name):
    table = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True,
                           text=True).stdout
    for line in table.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    sys.exit(f"fir_report: {elf} has no symbol {name}")


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("model", "cluster"):
        sys.exit(__doc__)
    source, elf, log = sys.argv[1:]
    base = symbol(elf, "fir_result")
    values = {}
    with open(log) as commits:
        for line in commits:
            match = LOAD.match(line)
            if match:
                address = int(match.group(2), 16)
                if base <= address < base + HARTS * RECORD:
                    values[address] = int(match.group(1), 16)

    starts, ends, macs = [], [], []
    for hart in range(HARTS):
        record = base + hart * RECORD
        if any(record + offset not in values for offset in (0, 8, 16)):
            sys.exit(f"fir_report: no figures of hart {hart} in {log}")
        starts.append(values[record])
        ends.append(values[record + 8])
        macs.append(values[record + 16])
        unit = "instructions" if source == "model" else "cycles"
        print(f"fir: hart {hart:2d}: {macs[-1]} MACs in {ends[-1] - starts[-1]} {unit}")

    window = max(ends) - min(starts)
    rate = sum(macs) / window
    if source == "model":
        print(f"fir: model: {sum(macs)} MACs, {window} instructions per hart; the model's mcycle "
              f"counts its hart's instructions, so this gives no MAC rate for the RTL")
        return
    print(f"fir: cluster: {sum(macs)} MACs in {window} cycles, {rate:.1f} MAC/cycle, "
          f"{100 * rate / PEAK:.1f}% of the {PEAK} peak (target {100 * TARGET:.0f}%)")
    if rate < TARGET * PEAK:
        print("fir: target missed")
        sys.exit(1)


if __name__ == "__main__":
    main()
