#!/usr/bin/env python3
# ============================================================================
# run.py : plant each drawn fault in a copy and run its test
# ============================================================================
# Usage: run.py [--all] [ID...]
# Rows of the units listed in ci_units.txt run by default. A row is killed
# when its test fails; a build failure is reported as such and is no kill.
import concurrent.futures
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
WORK = os.path.join(ROOT, "build", "mutants")
TIMEOUT = 900


def load_rows():
    rows = []
    with open(os.path.join(HERE, "mutants.tsv")) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test", "status"], fields)))
    return rows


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


def run(row):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    problem = plant(copy, row)
    if problem:
        return row, problem
    unit = row["test"].replace("test-", "")
    env = dict(os.environ, MAKEFLAGS="", NK_FIRST_FAIL="1")
    build = subprocess.run(["make", "-C", copy, f"build-{unit}"], capture_output=True, env=env)
    if build.returncode != 0:
        return row, "no build"
    try:
        test = subprocess.run(["make", "-C", copy, row["test"]], capture_output=True,
                              env=env, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out"
    shutil.rmtree(copy, ignore_errors=True)
    return row, "killed" if test.returncode != 0 else "survived"


def main():
    rows = load_rows()
    with open(os.path.join(HERE, "ci_units.txt")) as handle:
        units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    ids = [a for a in sys.argv[1:] if not a.startswith("--")]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    elif "--all" not in sys.argv:
        rows = [r for r in rows if r["unit"] in units]
    if not rows:
        print("mutants: no rows selected")
        print("0 passed, 1 failed")
        return 1
    jobs = max(1, (os.cpu_count() or 2) // 2)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, result in pool.map(run, rows):
            waived = row["status"].startswith("waived")
            ok = result == "killed" or (result == "survived" and waived)
            print(f"{row['id']} {row['unit']:6} {row['file']}:{row['line']} {result}"
                  + (" (waived)" if waived and result == "survived" else ""))
            passed += ok
            failed += not ok
    print(f"mutants: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
