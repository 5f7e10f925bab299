#!/usr/bin/env python3
# ============================================================================
# cover_report.py : corner-case counts summed over cluster runs
# ============================================================================
"""Adds the ``cover: NAME COUNT`` lines of every run output under the given
folders and fails when a corner case is missing or has a count of zero."""

import pathlib
import re
import sys

CORNER_CASES = (
    "lrsc_two_partitions",
    "indexed_store_vstart_resume",
    "lane_fence_chained_kernel",
    "commit_under_traffic",
    "axi_ids_exhausted_out_of_order",
)

LINE = re.compile(r"^cover: (\w+) (\d+)\s*$")


def main(folders):
    if not folders:
        print("usage: cover_report.py FOLDER...")
        return 2

    totals = {name: 0 for name in CORNER_CASES}
    runs = {name: 0 for name in CORNER_CASES}
    outputs = 0
    silent = []
    errors = 0

    # every run output of the cluster testbench
    for folder in folders:
        path = pathlib.Path(folder)
        if not path.is_dir():
            print(f"cover_report: {folder} is not a folder")
            errors += 1
            continue
        for output in sorted(path.rglob("*.out")):
            text = output.read_text(errors="replace").splitlines()
            if not any(line.startswith("nk_tb_top: program ") for line in text):
                continue
            outputs += 1
            seen = set()
            for line in text:
                if not line.startswith("cover:"):
                    continue
                match = LINE.match(line)
                if not match or match.group(1) not in totals:
                    print(f"cover_report: {output}: cannot parse '{line}'")
                    errors += 1
                    continue
                seen.add(match.group(1))
                totals[match.group(1)] += int(match.group(2))
                if int(match.group(2)) != 0:
                    runs[match.group(1)] += 1

            # a run cut short before its end summary has no counts to give,
            # and its own check reports that failure
            ended = any(" model mismatches, " in line for line in text)
            if seen != set(CORNER_CASES) and ended:
                silent.append(str(output))
            elif not ended:
                print(f"cover_report: {output} ended before its summary, not counted")

    # a run that ended without its coverage lines cannot count as zero
    for output in silent:
        print(f"cover_report: {output} lacks coverage lines")
        errors += 1

    if outputs == 0:
        print("cover_report: no cluster run output found")
        return 1

    # summary
    print(f"cover_report: {outputs} run outputs")
    print(f"  {'corner case':34s} {'count':>8s} {'runs':>6s}")
    for name in CORNER_CASES:
        print(f"  {name:34s} {totals[name]:8d} {runs[name]:6d}")
        if totals[name] == 0:
            print(f"cover_report: {name} was never reached")
            errors += 1

    print("cover_report: PASS" if errors == 0 else f"cover_report: FAIL ({errors})")
    # one result per corner case, and an unreadable output fails the run
    reached = sum(1 for name in CORNER_CASES if totals[name] != 0)
    missed = len(CORNER_CASES) - reached
    if errors != 0 and missed == 0:
        missed = 1
    print(f"test-cover: {reached} passed, {missed} failed")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
