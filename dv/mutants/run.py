#!/usr/bin/env python3
# ============================================================================
# run.py : plant each drawn fault in a copy and run its test
# ============================================================================
# Usage: run.py [--all] [--unit NAME] [ID...]
# Rows of the units listed in ci_units.txt run by default. A row is killed
# when its test fails; a build failure is reported as such and is no kill.
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
WORK = os.path.join(ROOT, "build", "mutants")
TIMEOUT = 900

# A test-top row gets a cluster build of its own and runs the cluster checks
# of a short program list (top_programs.txt), which take longer than a unit
# test. The cycle watchdog of each run still ends a hang.
TOP_TIMEOUT = 3600


def load_rows():
    rows = []
    with open(os.path.join(HERE, "mutants.tsv")) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test", "status"], fields)))
    return rows


def load_top_programs():
    programs = {}
    with open(os.path.join(HERE, "top_programs.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                programs[fields[0]] = fields[1:]
    return programs


def plant(copy, row):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, text in enumerate(lines) if text == row["old"]]
    if not hits:
        return "line gone"
    target = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[target] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


# ---------------------------------------------------------------- one row
def commands(row, top_programs):
    """Build and test command lines of a row, and the test's time limit."""
    jobs = [f"JOBS={os.environ.get('JOBS', '3')}"]
    test, _, named = row["test"].partition(":")
    if test != "test-top":
        unit = test.replace("test-", "")
        return [f"build-{unit}"] + jobs, [test], TIMEOUT
    programs = named.split("+") if named else top_programs.get(row["unit"], [])
    if not programs:
        return None, None, None
    # One program at a time, so that the first failing run ends the row and
    # the others are never started.
    run = ["test-top", f"TOP_PROGS={' '.join(programs)}", "TOP_KINDS=cluster", "SIM_JOBS=1"]
    return ["build-cluster"] + jobs, run, TOP_TIMEOUT


def run(row, top_programs):
    started = time.monotonic()
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    if os.path.exists(copy + ".time"):
        os.remove(copy + ".time")
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    problem = plant(copy, row)
    if problem:
        return row, problem, time.monotonic() - started
    build_args, test_args, limit = commands(row, top_programs)
    if build_args is None:
        return row, "no program list", time.monotonic() - started
    env = dict(os.environ, MAKEFLAGS="", NK_FIRST_FAIL="1")
    timed = ["/usr/bin/time", "-q", "-a", "-f", "%U %S", "-o", copy + ".time", "make", "-C", copy]
    build = subprocess.run(timed + build_args, capture_output=True, env=env)
    if build.returncode != 0:
        return row, "no build", time.monotonic() - started
    try:
        test = subprocess.run(timed + test_args, capture_output=True, env=env, timeout=limit)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out", time.monotonic() - started
    output = test.stdout.decode(errors="replace") + test.stderr.decode(errors="replace")
    with open(os.path.join(WORK, row["id"] + ".log"), "w") as handle:
        handle.write(output)
    result = "survived"
    if test.returncode != 0:
        result = "killed by " + ("; ".join(kill_reasons(copy, output)) or "a failing test with no FAIL line")
    shutil.rmtree(copy, ignore_errors=True)
    return row, result, time.monotonic() - started


# A cluster check that fails names its log; its verdict lines say whether a
# mismatch, the cycle watchdog, an assertion or the final memory caught it.
VERDICTS = ("Assertion failed", "%Error", "model mismatches at cycle", "watchdog", "failure code",
            "differences, ", "never reported", "protocol errors")
GENERIC = ("nk_tb_top: FAIL", "Verilog $stop")


def kill_reasons(copy, output):
    reasons = []
    for line in output.splitlines():
        if not line.startswith("FAIL "):
            continue
        found = re.search(r"\(see (\S+)\)", line)
        detail = ""
        if found:
            log = os.path.join(copy, found.group(1))
            if os.path.exists(log):
                with open(log, errors="replace") as handle:
                    hits = [text.strip() for text in handle
                            if any(v in text for v in VERDICTS) and not any(n in text for n in GENERIC)]
                shutil.copy(log, os.path.join(WORK, os.path.basename(copy) + "." + os.path.basename(log)))
                detail = " (" + " | ".join(hits[:3])[:300] + ")" if hits else ""
        reasons.append(" ".join(line.split()[1:3]) + detail)

    # A unit test prints one FAIL line per failing check, often the same one.
    return list(dict.fromkeys(reasons))


def cpu_seconds(row):
    """CPU time of a row's build and test, as /usr/bin/time wrote it."""
    try:
        with open(os.path.join(WORK, row["id"] + ".time")) as handle:
            return sum(float(field) for line in handle for field in line.split())
    except (OSError, ValueError):
        return float("nan")


# ---------------------------------------------------------------- all rows
def main():
    rows = load_rows()
    top_programs = load_top_programs()
    with open(os.path.join(HERE, "ci_units.txt")) as handle:
        units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    args = sys.argv[1:]
    chosen_unit = None
    if "--unit" in args:
        position = args.index("--unit")
        chosen_unit = args[position + 1] if position + 1 < len(args) else ""
        del args[position:position + 2]
    ids = [a for a in args if not a.startswith("--")]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    elif chosen_unit is not None:
        rows = [r for r in rows if r["unit"] == chosen_unit]
    elif "--all" not in args:
        rows = [r for r in rows if r["unit"] in units]
    if not rows:
        print("mutants: no rows selected")
        print("0 passed, 1 failed")
        return 1

    # A test-top row builds a cluster of its own and runs several programs,
    # so those rows start first, a third of the cores' worth at a time, beside
    # the pool of unit rows.
    top_rows = [r for r in rows if r["test"].startswith("test-top")]
    unit_rows = [r for r in rows if not r["test"].startswith("test-top")]
    cores = os.cpu_count() or 2
    jobs = max(1, cores // 2)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, cores // 3)) as top_pool:
        futures = [top_pool.submit(run, row, top_programs) for row in top_rows]
        futures += [pool.submit(run, row, top_programs) for row in unit_rows]
        for future in futures:
            row, result, seconds = future.result()
            waived = row["status"].startswith("waived")
            # a known survivor is listed as an open issue and counts neither way
            known = row["status"].startswith("known") and result == "survived"
            ok = result.startswith("killed") or (result == "survived" and waived)
            print(f"{row['id']} {row['unit']:6} {row['file']}:{row['line']} {result} ({seconds:.0f} s, "
                  f"{cpu_seconds(row):.0f} CPU s)"
                  + (" (waived)" if waived and result == "survived" else "")
                  + (" (known: " + row["status"].partition(":")[2].strip() + ")" if known else ""), flush=True)
            if known:
                continue
            passed += ok
            failed += not ok
    print(f"mutants: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
