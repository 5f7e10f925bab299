#!/usr/bin/env python3
# ============================================================================
# svc_report.py : partition shares and victim latency from a commit log
# ============================================================================
"""Usage: svc_report.py share-bank|share-axi|latency SOURCE PROGRAM.elf COMMIT_LOG

SOURCE is model or cluster. Hart 0 of the service programs loads every
figure at the end (svc_counts of svc_share_*.S, svc_latency of
svc_latency*.S), so the values appear in the commit log of the model or in
the cluster testbench's +trace output. The bank shares on the cluster are
counted from the testbench's +bank_log lines instead: every word that tile
5's banks read from the target area, by the requester's partition."""
import re
import subprocess
import sys

# Section 11.8 of the specification: partition p holds tiles 4p to 4p + 3,
# and its programmed share of the scenario's resource is SHARES[p]. The
# programs count reads in 1/256 of a read.
SHARES = [0.4, 0.3, 0.2, 0.1]
SHARE_TOLERANCE = 0.05
LATENCY_FACTOR = 2.0
TAKING_PART = {"share-bank": [0, 1, 2, 3, 5, 8, 9, 10, 11, 12, 13, 14, 15],
               "share-axi": list(range(16))}
BANK = re.compile(r"^nk_tb_bank: (\d+) (\d+) \d+ \d+ (\d+) (\d+) (\d+) (\d+)$")
BANK_TILE = 5
OP_READ = 0
WINDOW_CYCLES = 4096
LOAD = re.compile(r"^(?:\d+ )?core +0: \d 0x[0-9a-f]+ \(0x[0-9a-f]+\) x\d+ +0x([0-9a-f]+) "
                  r"mem 0x([0-9a-f]+)")


class Symbols(dict):
    def __missing__(self, name):
        sys.exit(f"svc_report: the program has no symbol {name}")


def symbols(elf):
    table = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True,
                           text=True).stdout
    return Symbols({fields[2]: int(fields[0], 16) for fields in
                    (line.split() for line in table.splitlines()) if len(fields) == 3})


def loaded_values(log, first, last):
    values = {}
    with open(log) as commits:
        for line in commits:
            match = LOAD.match(line)
            if match and first <= int(match.group(2), 16) < last:
                values[int(match.group(2), 16)] = int(match.group(1), 16)
    return values


def need(values, address, what):
    if address not in values:
        sys.exit(f"svc_report: no value of {what} in the log")
    return values[address]


def bank_words(table, log):
    """Words read from the target area per window and partition."""
    first_row = (table["svc_target"] >> 6) & 0x7ff
    last_row = ((table["svc_target_end"] - 1) >> 6) & 0x7ff
    served = {}
    lines = 0
    with open(log) as trace:
        for line in trace:
            match = BANK.match(line)
            if not match:
                continue
            lines += 1
            cycle, tile, op, row, is_hart, hart = (int(field) for field in match.groups())
            if tile != BANK_TILE or op != OP_READ or not first_row <= row <= last_row:
                continue
            if not is_hart:
                sys.exit(f"svc_report: a read of the target area at cycle {cycle} names no hart")
            window = served.setdefault(cycle // WINDOW_CYCLES, [0, 0, 0, 0])
            window[hart // 4] += 1
    if lines == 0:
        sys.exit("svc_report: the log has no bank lines (run with +bank_log)")
    return served


def print_shares(label, first, windows, served):
    worst = 0.0
    for window in range(first, windows):
        counts = served.get(window, [0, 0, 0, 0])
        total = sum(counts)
        if total == 0:
            sys.exit(f"svc_report: nothing served in window {window}")
        line = []
        for part, count in enumerate(counts):
            share = count / total
            worst = max(worst, abs(share - SHARES[part]) / SHARES[part])
            line.append(f"p{part} {count:7.1f} {share:.3f}")
        print(f"svc: {label} window {window}: " + ", ".join(line))
    return worst


def shares(kind, source, table, log):
    base, first, windows = table["svc_counts"], table["svc_first"], table["svc_windows"]
    values = loaded_values(log, base, base + 16 * windows * 8)
    credited = {}
    for window in range(first, windows):
        served = credited.setdefault(window, [0, 0, 0, 0])
        for hart in TAKING_PART[kind]:
            served[hart // 4] += need(values, base + (hart * windows + window) * 8,
                                      f"hart {hart} window {window}") / 256
    worst = print_shares(f"{kind} reads credited,", first, windows, credited)

    # The program credits the eight reads of a load when the load completes,
    # so a window's count is off by up to one read per hart. With four harts
    # of a partition in step that is several percent of a low-rate share, so
    # the bank shares are judged on the words the banks read.
    if kind == "share-bank" and source == "cluster":
        print(f"svc: {kind}: reads credited by the program, largest deviation "
              f"{100 * worst:.1f}% (not judged)")
        worst = print_shares(f"{kind} bank words,", first, windows, bank_words(table, log))
    if source == "model":
        print(f"svc: {kind} on the model: the model's mcycle counts instructions and it has no "
              "regulators or arbiters, so these shares say nothing about the RTL")
        return 0
    print(f"svc: {kind}: largest deviation from the programmed share {100 * worst:.1f}% "
          f"(target {100 * SHARE_TOLERANCE:.0f}%)")
    return 0 if worst <= SHARE_TOLERANCE else 1


def latency(source, table, log):
    base, samples = table["svc_latency"], table["svc_samples"]
    values = loaded_values(log, base, base + 2 * samples * 8)
    phases = []
    for phase in range(2):
        phases.append([need(values, base + (phase * samples + i) * 8, f"sample {i}")
                       for i in range(samples)])
    unloaded, loaded = max(phases[0]), max(phases[1])
    print(f"svc: latency: unloaded worst {unloaded}, mean {sum(phases[0]) / samples:.1f}; "
          f"loaded worst {loaded}, mean {sum(phases[1]) / samples:.1f} cycles")
    if source == "model":
        print("svc: latency on the model: the model's mcycle counts instructions, so these "
              "figures say nothing about the RTL")
        return 0
    ratio = loaded / unloaded
    print(f"svc: latency: loaded worst is {ratio:.2f} times the unloaded worst "
          f"(target {LATENCY_FACTOR:.0f})")
    return 0 if ratio <= LATENCY_FACTOR else 1


def main():
    if len(sys.argv) != 5 or sys.argv[1] not in ("share-bank", "share-axi", "latency") or \
            sys.argv[2] not in ("model", "cluster"):
        sys.exit(__doc__)
    kind, source, elf, log = sys.argv[1:]
    table = symbols(elf)
    status = latency(source, table, log) if kind == "latency" else shares(kind, source, table, log)
    if status:
        print("svc: target missed")
    sys.exit(status)


if __name__ == "__main__":
    main()
