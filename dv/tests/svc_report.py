#!/usr/bin/env python3
# ============================================================================
# svc_report.py : partition shares and victim latency from a commit log
# ============================================================================
"""Usage: svc_report.py share-bank|share-axi|share-flits|latency|commit SOURCE PROGRAM.elf COMMIT_LOG

SOURCE is model or cluster. Hart 0 of the service programs loads every
figure at the end (svc_counts of svc_share_*.S, svc_latency of
svc_latency*.S), so the values appear in the commit log of the model or in
the cluster testbench's +trace output. The bank shares on the cluster are
counted from the testbench's +bank_log lines instead: every word that tile
5's banks read from the target area, by the requester's partition. The
flit shares of svc_share_bytes.S are counted from the same lines, each
access weighted by its charge at the NI. The commit kind reads the worst
read latencies of the partition that part_commit_stores.S leaves out of
its commit, before the commit and while it runs."""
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
OP_WRITE = 2
# Section 9.10 of the specification: a byte store is charged two flits and
# a 64-byte read six, which are eight bank words.
STORE_FLITS = 2
READ_WORD_FLITS = 6 / 8
FLIT_PARTS = [2, 3]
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


def bank_lines(log):
    """Bank accesses of tile 5 from the +bank_log lines."""
    lines = 0
    with open(log) as trace:
        for line in trace:
            match = BANK.match(line)
            if not match:
                continue
            lines += 1
            cycle, tile, op, row, is_hart, hart = (int(field) for field in match.groups())
            if tile == BANK_TILE:
                yield cycle, op, row, is_hart, hart
    if lines == 0:
        sys.exit("svc_report: the log has no bank lines (run with +bank_log)")


def rows(first, end):
    return (first >> 6) & 0x7ff, ((end - 1) >> 6) & 0x7ff


def bank_words(table, log):
    """Words read from the target area per window and partition."""
    first_row, last_row = rows(table["svc_target"], table["svc_target_end"])
    served = {}
    for cycle, op, row, is_hart, hart in bank_lines(log):
        if op != OP_READ or not first_row <= row <= last_row:
            continue
        if not is_hart:
            sys.exit(f"svc_report: a read of the target area at cycle {cycle} names no hart")
        window = served.setdefault(cycle // WINDOW_CYCLES, [0, 0, 0, 0])
        window[hart // 4] += 1
    return served


def bank_flits(table, log):
    """Flits charged for the stores and reads that tile 5's banks performed."""
    read_rows = rows(table["svc_target"], table["svc_target_end"])
    store_rows = rows(table["svc_stores"], table["svc_stores_end"])
    served = {}
    for cycle, op, row, is_hart, hart in bank_lines(log):
        if op == OP_READ and read_rows[0] <= row <= read_rows[1]:
            flits = READ_WORD_FLITS
        elif op == OP_WRITE and store_rows[0] <= row <= store_rows[1]:
            flits = STORE_FLITS
        else:
            continue
        if not is_hart:
            sys.exit(f"svc_report: an access of the areas at cycle {cycle} names no hart")
        window = served.setdefault(cycle // WINDOW_CYCLES, [0, 0, 0, 0])
        window[hart // 4] += flits
    return served


def print_shares(label, first, windows, served, expected=SHARES):
    worst = 0.0
    for window in range(first, windows):
        counts = served.get(window, [0, 0, 0, 0])
        total = sum(counts)
        if total == 0:
            sys.exit(f"svc_report: nothing served in window {window}")
        line = []
        for part, count in enumerate(counts):
            if not expected[part]:
                if count:
                    sys.exit(f"svc_report: partition {part} was served in window {window}")
                continue
            share = count / total
            worst = max(worst, abs(share - expected[part]) / expected[part])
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


def flit_shares(source, table, log):
    if source == "model":
        print("svc: share-flits on the model: the model has no bank log, regulators or arbiters, "
              "so only the run itself is checked there")
        return 0
    rates = [0.0] * 4
    for part in FLIT_PARTS:
        rates[part] = table[f"svc_rate_{part}"] / 256
    expected = [rate / sum(rates) for rate in rates]
    served = bank_flits(table, log)
    worst = print_shares("share-flits flits,", table["svc_first"], table["svc_windows"], served,
                         expected)

    # Each partition has four NIs, each refilled at its MESH_RATE.
    for part in FLIT_PARTS:
        programmed = 4 * rates[part] * WINDOW_CYCLES
        got = [served.get(window, [0] * 4)[part]
               for window in range(table["svc_first"], table["svc_windows"])]
        print(f"svc: share-flits: p{part} served {min(got) / programmed:.3f} to "
              f"{max(got) / programmed:.3f} of its programmed {programmed:.0f} flits a window "
              "(not judged)")
    print(f"svc: share-flits: largest deviation from the programmed share {100 * worst:.1f}% "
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


def commit(source, table, log):
    base = table["commit_latency"]
    values = loaded_values(log, base, base + 64)
    worst = 0.0
    for slot, hart in enumerate((8, 10)):
        figures = [need(values, base + 32 * slot + 8 * i, f"hart {hart} figure {i}")
                   for i in range(4)]
        for name, before, during in (("tile 9", figures[0], figures[1]),
                                     ("DRAM", figures[2], figures[3])):
            print(f"svc: commit: hart {hart} {name} read, worst {before} before the commit, "
                  f"{during} while it runs ({during - before:+d} cycles)")
            if before == 0:
                sys.exit(f"svc_report: hart {hart} took no {name} sample before the commit")
            worst = max(worst, during / before)
    if source == "model":
        print("svc: commit on the model: the model's mcycle counts instructions, so these "
              "figures say nothing about the RTL")
        return 0
    print(f"svc: commit: worst ratio {worst:.2f} (the program fails above {LATENCY_FACTOR:.0f})")
    return 0 if worst <= LATENCY_FACTOR else 1


def main():
    if len(sys.argv) != 5 or \
            sys.argv[1] not in ("share-bank", "share-axi", "share-flits", "latency", "commit") or \
            sys.argv[2] not in ("model", "cluster"):
        sys.exit(__doc__)
    kind, source, elf, log = sys.argv[1:]
    table = symbols(elf)
    if kind == "latency":
        status = latency(source, table, log)
    elif kind == "commit":
        status = commit(source, table, log)
    elif kind == "share-flits":
        status = flit_shares(source, table, log)
    else:
        status = shares(kind, source, table, log)
    if status:
        print("svc: target missed")
    sys.exit(status)


if __name__ == "__main__":
    main()
