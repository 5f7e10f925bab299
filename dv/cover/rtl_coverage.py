#!/usr/bin/env python3
# ============================================================================
# rtl_coverage.py : line and branch coverage of the RTL per unit
# ============================================================================
import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

TARGET = 90.0
ROOT = pathlib.Path(__file__).resolve().parents[2]

# ---------------------------------------------------------------- units
# First matching path prefix names the unit.
UNITS = (
    ("nk_core", "rtl/core/"),
    ("nk_vseq", "rtl/vec/nk_vseq"),
    ("nk_lane", "rtl/vec/nk_lane"),
    ("nk_lane", "rtl/include/nk_lane"),
    ("nk_xlane", "rtl/vec/nk_xlane"),
    ("nk_vlsu", "rtl/vec/nk_vlsu"),
    ("nk_smem", "rtl/smem/"),
    ("nk_ni", "rtl/ni/"),
    ("nk_rtr", "rtl/rtr/"),
    ("nk_axi", "rtl/axi/"),
    ("nk_part", "rtl/part/"),
    ("nk_lhm", "rtl/lhm/"),
    ("top", "rtl/top/"),
    ("common", "rtl/common/"),
)

# Run kinds of the cluster run scripts: those that run the cluster and must
# leave coverage data when they pass, and the model and QEMU checks.
CLUSTER_KINDS = {"cluster", "reset", "axireset", "axistress", "lhm", "lhm-equiv", "lhm-fir"}
MODEL_KINDS = {"iss", "order", "cosim", "qemu"}

# Points of --coverage-line by page and name. A block is a run of
# statements; every other point is one arm of an if, case or conditional
# operator and counts as a branch. Each point with a line list counts for
# the line figure too.
POINT_KINDS = {
    "v_line": {"block", "case", "elsif", "if", "else"},
    "v_branch": {"if", "else", "cond_then", "cond_else"},
}
OTHER_PAGES = {"v_expr", "v_toggle", "v_user", "v_fsm_state", "v_fsm_arc"}


class Report:
    def __init__(self):
        self.errors = 0

    def error(self, text):
        print(f"coverage: {text}")
        self.errors += 1


# ---------------------------------------------------------------- data files
def cluster_data(folder, report):
    """Data files of the passing cluster runs of one run folder, by its
    result files, and the count of failing runs, which leave none."""
    path = pathlib.Path(folder)
    if not path.is_dir():
        report.error(f"{folder} is not a folder")
        return [], 0
    files = []
    failed = 0
    results = sorted(path.glob("*.result"))
    for result in results:
        fields = result.read_text().split()
        if len(fields) < 3:
            report.error(f"{result}: cannot parse '{' '.join(fields)}'")
            continue
        kind, name, status = fields[:3]
        if kind in MODEL_KINDS or status == "skip":
            continue
        if kind not in CLUSTER_KINDS:
            report.error(f"{result}: unknown run kind '{kind}'")
            continue
        if status != "0":
            failed += 1
            continue
        data = path / f"{name}.{kind}.dat"
        if data.is_file():
            files.append(data)
        else:
            report.error(f"{data} is missing for a passing run")
    if not files and failed == 0:
        report.error(f"{folder} holds no cluster run")
    return files, failed


def unit_data(folder, report):
    path = pathlib.Path(folder)
    files = sorted(path.glob("*.dat")) if path.is_dir() else []
    if not files:
        report.error(f"{folder} holds no coverage data")
    return files


# ---------------------------------------------------------------- exclusions
def load_exclusions(name, report):
    entries = []
    for number, line in enumerate(pathlib.Path(name).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            report.error(f"{name}:{number}: expected 'path | source line | reason'")
            continue
        entries.append({"glob": fields[0], "text": fields[1], "reason": fields[2], "where": number,
                        "points": 0})
    return entries


def source_line(path, line, cache):
    if path not in cache:
        file = ROOT / path
        cache[path] = file.read_text(errors="replace").splitlines() if file.is_file() else None
    lines = cache[path]
    if lines is None or not 0 < line <= len(lines):
        return None
    return lines[line - 1].strip()


def excluded_by(point, entries, cache):
    for entry in entries:
        if not fnmatch.fnmatch(point["file"], entry["glob"]):
            continue
        if entry["text"] == "*" or source_line(point["file"], point["line"], cache) == entry["text"]:
            return entry
    return None


# ---------------------------------------------------------------- merged data
def relative(path):
    candidate = pathlib.Path(path)
    if candidate.is_absolute():
        try:
            return str(candidate.resolve().relative_to(ROOT))
        except ValueError:
            return str(candidate)
    return path


def spans(text):
    lines = []
    if not text:
        return lines
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged, report):
    """Coverage points keyed without their instance, counts summed over
    every instance of a module."""
    points = {}
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            report.error(f"{merged}:{number}: cannot parse the line")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        try:
            point = {"file": relative(fields["f"]), "line": int(fields["l"]), "column": fields.get("n", ""),
                     "page": fields["page"].split("/")[0], "kind": fields.get("o", ""),
                     "lines": spans(fields.get("S", ""))}
        except (KeyError, ValueError):
            report.error(f"{merged}:{number}: a point without file, line or page")
            continue
        key = (point["file"], point["line"], point["column"], point["page"], point["kind"])
        if key in points:
            points[key]["count"] += int(match.group(2))
        else:
            point["count"] = int(match.group(2))
            points[key] = point
    return list(points.values())


def unit_of(path):
    for unit, prefix in UNITS:
        if path.startswith(prefix):
            return unit
    return None


# ---------------------------------------------------------------- figures
def figures(points):
    """Covered and total lines and decisions of one unit's points."""
    lines = {}
    branches = [0, 0]
    for point in points:
        for line in point["lines"]:
            key = (point["file"], line)
            lines[key] = lines.get(key, True) and point["count"] > 0
        if point["kind"] != "block":
            branches[1] += 1
            branches[0] += point["count"] > 0
    return [sum(lines.values()), len(lines)], branches


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else None


def cell(pair):
    value = percent(pair)
    if value is None:
        return f"{'no points':>20s}"
    return f"{pair[0]:>6,d} / {pair[1]:>6,d} {value:5.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", action="append", default=[])
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--target", default="make coverage")
    args = parser.parse_args()
    report = Report()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # data of every passing cluster run and every unit testbench
    files = []
    failed_runs = 0
    for folder in args.runs:
        found, failed = cluster_data(folder, report)
        files += found
        failed_runs += failed
    cluster_files = len(files)
    for folder in args.unit:
        files += unit_data(folder, report)
    if not files:
        report.error("no coverage data found")
        print(f"coverage: 0 passed, {report.errors} failed")
        return 1

    # merge and annotate with the Verilator tool
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    listing = out / "inputs.txt"
    listing.write_text("".join(f"{name}\n" for name in files))
    tool = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(name) for name in files],
                          capture_output=True, text=True)
    if tool.returncode != 0 or not merged.is_file():
        print(tool.stdout + tool.stderr)
        report.error("verilator_coverage could not merge the data")
        print(f"coverage: 0 passed, {report.errors} failed")
        return 1
    annotated = out / "annotated"
    tool = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-points", str(merged)],
                          capture_output=True, text=True, cwd=ROOT)
    if tool.returncode != 0:
        report.error("verilator_coverage could not annotate the sources")

    # exclusions and units
    entries = load_exclusions(args.exclusions, report)
    cache = {}
    by_unit = {unit: [] for unit, _ in UNITS}
    other_pages = {}
    for point in read_points(merged, report):
        if point["page"] in OTHER_PAGES:
            other_pages[point["page"]] = other_pages.get(point["page"], 0) + 1
            continue
        if point["kind"] not in POINT_KINDS.get(point["page"], ()):
            report.error(f"{point['file']}:{point['line']}: unknown point '{point['kind']}' of {point['page']}")
            continue
        entry = excluded_by(point, entries, cache)
        if entry:
            entry["points"] += 1
            continue
        unit = unit_of(point["file"])
        if unit is None:
            report.error(f"{point['file']}:{point['line']}: no unit and no exclusion")
            continue
        by_unit[unit].append(point)
    for page, count in sorted(other_pages.items()):
        report.error(f"{count} points of {page}, which the report does not count")

    # table
    print(f"coverage: {len(files)} data files merged, {cluster_files} from passing cluster runs, "
          f"{len(files) - cluster_files} from unit testbenches")
    if failed_runs:
        runs = "run leaves" if failed_runs == 1 else "runs leave"
        print(f"coverage: {failed_runs} failing cluster {runs} no data and is not counted"
              if failed_runs == 1 else
              f"coverage: {failed_runs} failing cluster {runs} no data and are not counted")
    print(f"coverage: figures of {args.target}, target {TARGET:.0f}% of lines and of branches")
    print(f"  {'unit':10s} {'lines':>20s}  {'branches':>20s}  verdict")
    passed = 0
    missed = []
    everything = []
    uncovered = []
    for unit in dict.fromkeys(unit for unit, _ in UNITS):
        points = by_unit[unit]
        everything += points
        lines, branches = figures(points)
        values = [value for value in (percent(lines), percent(branches)) if value is not None]
        if not values:
            verdict = "no points"
        elif min(values) >= TARGET:
            verdict = "PASS"
            passed += 1
        else:
            verdict = "MISS"
            missed.append(unit)
        print(f"  {unit:10s} {cell(lines)}  {cell(branches)}  {verdict}")
        uncovered += [f"{unit:9s} {point['file']}:{point['line']} {point['page']} {point['kind']}\n"
                      for point in sorted(points, key=lambda p: (p["file"], p["line"]))
                      if point["count"] == 0]
    lines, branches = figures(everything)
    print(f"  {'all RTL':10s} {cell(lines)}  {cell(branches)}")
    (out / "uncovered.txt").write_text("".join(uncovered))

    # exclusions
    print(f"coverage: {sum(entry['points'] for entry in entries)} points excluded by {args.exclusions}")
    for entry in entries:
        if entry["points"] == 0 and entry["text"] != "*":
            report.error(f"{args.exclusions}:{entry['where']}: exclusion '{entry['glob']} | {entry['text']}' "
                         f"matches no point")

    # result
    if missed:
        print(f"coverage: MISS, {len(missed)} units below the {TARGET:.0f}% target (known issue): "
              f"{' '.join(missed)}")
    print(f"coverage: uncovered points in {out / 'uncovered.txt'}, annotated sources in {annotated}")
    print(f"coverage: {passed} passed, {report.errors} failed")
    return 0 if report.errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
