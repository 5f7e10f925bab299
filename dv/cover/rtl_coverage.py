#!/usr/bin/env python3
# ============================================================================
# rtl_coverage.py : line, branch and cover point figures of the RTL
# ============================================================================
import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tb"))
from cover_report import CORNER_CASES  # noqa: E402

TARGET = 90.0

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
TOTAL = "all"

# Run kinds of the cluster run scripts that leave a data file when they pass.
CLUSTER_KINDS = {"cluster", "reset", "axireset", "axistress", "lhm", "lhm-equiv", "lhm-fir"}

# Points of --coverage-line by page and name. A block is a run of
# statements; every other point is one arm of an if, case or conditional
# operator and counts as a branch. Each point with a line list counts for
# the line figure too. The test plan's cover points are the v_user points
# of nk_cover_points.
POINT_KINDS = {
    "v_line": {"block", "case", "elsif", "if", "else"},
    "v_branch": {"if", "else", "cond_then", "cond_else"},
}
COVER_MODULE = "nk_cover_points"


class Report:
    def __init__(self, label, known):
        self.label = label
        self.known = known
        self.passed = 0
        self.failed = 0
        self.known_failing = 0

    def error(self, text):
        print(f"coverage: {text}")
        self.failed += 1

    def verdict(self, name, met):
        """PASS, KNOWN (listed as label:name) or FAIL for one check."""
        listed = f"{self.label}:{name}" in self.known
        if met:
            self.passed += 1
            return "PASS (listed as known)" if listed else "PASS"
        if listed:
            self.known_failing += 1
            return "KNOWN"
        self.failed += 1
        return "FAIL"


def load_known(name):
    known = set()
    for line in pathlib.Path(name).read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            known.add(fields[0])
    return known


# ---------------------------------------------------------------- data files
def run_data(folder, report):
    """Data files of the passing runs of one run folder, by its result files.
    A failing run leaves none and is a failure unless its check is listed."""
    path = pathlib.Path(folder)
    if not path.is_dir():
        report.error(f"{folder} is not a folder")
        return []
    files = []
    results = sorted(path.glob("*.result"))
    for result in results:
        fields = result.read_text().split()
        if len(fields) < 3:
            report.error(f"{result}: cannot parse '{' '.join(fields)}'")
            continue
        kind, name, status = fields[:3]
        if kind not in CLUSTER_KINDS:
            report.error(f"{result}: unknown run kind '{kind}'")
            continue
        if status == "skip":
            continue
        if status != "0":
            listed = f"{kind}:{name}" in report.known
            print(f"{'KNOWN' if listed else 'FAIL'} {kind} {name} (see {path / f'{name}.{kind}.out'}), no data")
            if listed:
                report.known_failing += 1
            else:
                report.failed += 1
            continue
        data = path / f"{name}.{kind}.dat"
        if data.is_file():
            files.append(data)
        else:
            report.error(f"{data} is missing for a passing run")
    if not results:
        report.error(f"{folder} holds no run")
    return files


def unit_data(folder, report):
    path = pathlib.Path(folder)
    files = sorted(path.glob("*.dat")) if path.is_dir() else []
    if not files:
        report.error(f"{folder} holds no coverage data (make test-{path.name} writes it)")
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
            page, _, module = fields["page"].partition("/")
            point = {"file": relative(fields["f"]), "line": int(fields["l"]), "column": fields.get("n", ""),
                     "page": page, "module": module, "kind": fields.get("o", ""),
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
    """Covered and total lines and branches of one unit's points."""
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
        return f"{'no points':>22s}"
    return f"{pair[0]:>6,d} / {pair[1]:>6,d} {value:5.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--runs", action="append", default=[])
    parser.add_argument("--unit", action="append", default=[])
    args = parser.parse_args()
    report = Report(args.label, load_known(args.known))
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # data of every passing cluster run and every unit testbench
    files = []
    for folder in args.runs:
        files += run_data(folder, report)
    cluster_files = len(files)
    for folder in args.unit:
        files += unit_data(folder, report)
    if not files:
        report.error("no coverage data found")
        print(f"{args.label}: {report.passed} passed, {report.failed} failed")
        return 1

    # merge and annotate with the Verilator tool
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    (out / "inputs.txt").write_text("".join(f"{name}\n" for name in files))
    tool = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(name) for name in files],
                          capture_output=True, text=True)
    if tool.returncode != 0 or not merged.is_file():
        print(tool.stdout + tool.stderr)
        report.error("verilator_coverage could not merge the data")
        print(f"{args.label}: {report.passed} passed, {report.failed} failed")
        return 1
    annotated = out / "annotated"
    tool = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-points", str(merged)],
                          capture_output=True, text=True, cwd=ROOT)
    if tool.returncode != 0:
        report.error("verilator_coverage could not annotate the sources")

    # exclusions, units and cover points
    entries = load_exclusions(args.exclusions, report)
    cache = {}
    by_unit = {unit: [] for unit, _ in UNITS}
    cover_points = {}
    for point in read_points(merged, report):
        if point["page"] == "v_user" and point["module"] == COVER_MODULE:
            cover_points[point["kind"]] = cover_points.get(point["kind"], 0) + point["count"]
            continue
        entry = excluded_by(point, entries, cache)
        if entry:
            entry["points"] += 1
            continue
        if point["kind"] not in POINT_KINDS.get(point["page"], ()):
            report.error(f"{point['file']}:{point['line']}: unknown point '{point['kind']}' of {point['page']}")
            continue
        unit = unit_of(point["file"])
        if unit is None:
            report.error(f"{point['file']}:{point['line']}: no unit and no exclusion")
            continue
        by_unit[unit].append(point)

    # line and branch figures
    print(f"coverage: {len(files)} data files merged, {cluster_files} from cluster runs, "
          f"{len(files) - cluster_files} from unit testbenches")
    print(f"coverage: figures of make {args.label}, target {TARGET:.0f}% of lines and of branches")
    print(f"  {'unit':10s} {'lines':>22s}  {'branches':>22s}  verdict")
    everything = []
    uncovered = []
    for unit in dict.fromkeys(unit for unit, _ in UNITS):
        points = by_unit[unit]
        everything += points
        lines, branches = figures(points)
        values = [value for value in (percent(lines), percent(branches)) if value is not None]
        if not values:
            report.error(f"{unit} has no coverage points")
            verdict = "FAIL"
        else:
            verdict = report.verdict(unit, min(values) >= TARGET)
        print(f"  {unit:10s} {cell(lines)}  {cell(branches)}  {verdict}")
        uncovered += [f"{unit:9s} {point['file']}:{point['line']} {point['page']} {point['kind']}\n"
                      for point in sorted(points, key=lambda p: (p["file"], p["line"]))
                      if point["count"] == 0]
    lines, branches = figures(everything)
    verdict = report.verdict(TOTAL, min(percent(lines) or 0, percent(branches) or 0) >= TARGET)
    print(f"  {'all RTL':10s} {cell(lines)}  {cell(branches)}  {verdict}")
    print(f"coverage: all RTL, lines {percent(lines) or 0:.1f}%, branches {percent(branches) or 0:.1f}% "
          f"(make {args.label})")
    (out / "uncovered.txt").write_text("".join(uncovered))

    # the test plan's cover points, read from the data file
    print("coverage: cover points of the test plan, cycles in which each was reached")
    for name in CORNER_CASES:
        if name not in cover_points:
            report.error(f"cover point {name} is not in the data")
            continue
        verdict = report.verdict(name, cover_points[name] > 0)
        print(f"  {name:34s} {cover_points[name]:8d}  {verdict}")
    for name in sorted(set(cover_points) - set(CORNER_CASES)):
        report.error(f"cover point {name} is not one of the test plan")

    # exclusions
    print(f"coverage: {sum(entry['points'] for entry in entries)} points excluded by {args.exclusions}")
    for entry in entries:
        if entry["points"] == 0 and entry["text"] != "*":
            report.error(f"{args.exclusions}:{entry['where']}: exclusion '{entry['glob']} | {entry['text']}' "
                         f"matches no point")

    # result
    print(f"coverage: uncovered points in {out / 'uncovered.txt'}, annotated sources in {annotated}")
    print(f"known issues failing: {report.known_failing}")
    print(f"{args.label}: {report.passed} passed, {report.failed} failed")
    return 0 if report.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
