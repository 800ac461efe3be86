#!/usr/bin/env python3
"""Check the line, branch and cover-point coverage of a top-level coverage run"""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml
from cocotb_coverage.coverage import merge_coverage

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
NOT_DESIGN = (RTL / "sim", RTL / "bind")

INFO_LINE = re.compile(
    r"(?P<key>TN|SF):(?P<text>.*)"
    r"|DA:(?P<line>\d+),(?P<line_hits>\d+)"
    r"|BRDA:(?P<branch_line>\d+),\d+,[^,\s]+,(?P<branch_hits>\d+|-)"
    r"|(?P<total>BRF|BRH|LF|LH):(?P<count>\d+)"
    r"|(?P<end>end_of_record)")
PLAN_POINT = re.compile(r"``((?:plan|top)\.[\w.]+)``")
PLAN_BIN = re.compile(r"``([^`]+)``")
GOAL_HEADING = "Cover point goals"
DATA_HEADER = "# SystemC::Coverage-"


class CheckFailed(Exception):
    pass


class SourceFile:
    def __init__(self, path):
        self.path = path
        self.lines = {}
        self.branches = []
        self.totals = {}

    def check_totals(self, info, number):
        counted = {
            "LF": len(self.lines),
            "LH": sum(1 for hits in self.lines.values() if hits),
            "BRF": len(self.branches),
            "BRH": sum(1 for _, hits in self.branches if hits),
        }
        for key, value in self.totals.items():
            if value != counted[key]:
                raise CheckFailed(f"{info}:{number}: {key} is {value}, the record holds {counted[key]}")


def read_info(info):
    """Every record of an lcov file; any line that is not understood fails the check."""
    records = []
    source = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        match = INFO_LINE.fullmatch(text)
        if not match:
            raise CheckFailed(f"{info}:{number}: cannot parse {text!r}")
        if match["key"] == "SF":
            if source is not None:
                raise CheckFailed(f"{info}:{number}: SF inside a record")
            source = SourceFile(Path(match["text"]).resolve())
            continue
        if match["key"] == "TN":
            continue
        if source is None:
            raise CheckFailed(f"{info}:{number}: {text!r} outside a record")
        if match["line"]:
            line = int(match["line"])
            source.lines[line] = max(source.lines.get(line, 0), int(match["line_hits"]))
        elif match["branch_line"]:
            hits = match["branch_hits"]
            source.branches.append((int(match["branch_line"]), 0 if hits == "-" else int(hits)))
        elif match["total"]:
            if match["total"] in source.totals:
                raise CheckFailed(f"{info}:{number}: second {match['total']} in a record")
            source.totals[match["total"]] = int(match["count"])
        else:
            source.check_totals(info, number)
            records.append(source)
            source = None
    if source is not None:
        raise CheckFailed(f"{info}: last record has no end_of_record")
    return records


def is_design(path):
    return path.is_relative_to(RTL) and not any(path.is_relative_to(folder) for folder in NOT_DESIGN)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def check_lines(build_dir, modules, minimum):
    data = [build_dir / f"coverage_{module}.dat" for module in modules]
    missing = [path.name for path in data if not path.is_file()]
    if missing:
        raise CheckFailed(f"no line coverage from {', '.join(missing)}")
    for path in data:
        with path.open(errors="replace") as file:
            if not file.readline().startswith(DATA_HEADER):
                raise CheckFailed(f"{path} is not coverage data")
    info = build_dir / "coverage.info"
    info.unlink(missing_ok=True)
    # A point counts as hit from one hit on, as in BRH, instead of the tool's default of ten
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--write-info", str(info)]
                   + [str(path) for path in data], check=True)
    records = [record for record in read_info(info) if is_design(record.path)]
    if not records:
        raise CheckFailed(f"{info} holds no file of {RTL}")

    # Figures by unit folder
    units = defaultdict(lambda: [0, 0, 0, 0])
    unhit = []
    for record in records:
        unit = units[record.path.parent.relative_to(ROOT)]
        unit[0] += sum(1 for hits in record.lines.values() if hits)
        unit[1] += len(record.lines)
        unit[2] += sum(1 for _, hits in record.branches if hits)
        unit[3] += len(record.branches)
        name = record.path.relative_to(ROOT)
        unhit += [f"{name}:{line} line" for line, hits in sorted(record.lines.items()) if not hits]
        unhit += [f"{name}:{line} branch" for line, hits in record.branches if not hits]
    (build_dir / "coverage_unhit.txt").write_text("".join(f"{item}\n" for item in unhit))

    print(f"{'folder':<16} {'lines':>17} {'branches':>17}")
    for unit, (line_hit, lines, branch_hit, branches) in sorted(units.items()):
        print(f"{str(unit):<16} {line_hit:>6}/{lines:<6} {percent(line_hit, lines):5.1f}%"
              f" {branch_hit:>6}/{branches:<6} {percent(branch_hit, branches):5.1f}%")
    line_hit, lines, branch_hit, branches = (sum(unit[index] for unit in units.values()) for index in range(4))
    figures = {"lines": percent(line_hit, lines), "branches": percent(branch_hit, branches)}
    print(f"coverage: lines {figures['lines']:.1f}% ({line_hit} of {lines}),"
          f" branches {figures['branches']:.1f}% ({branch_hit} of {branches}) in {len(records)} files,"
          f" unhit ones in {build_dir / 'coverage_unhit.txt'}")
    return [f"{name} at {value:.1f}%, under {minimum}%" for name, value in figures.items() if value < minimum]


def plan_goals(plan):
    """Cover points named in the test plan, and the bins that its goal section leaves without a goal."""
    text = plan.read_text()
    points = sorted(set(PLAN_POINT.findall(text)))
    if not points:
        raise CheckFailed(f"{plan} names no cover point")

    # Rows of the list-table under the goal heading, one cell per item
    lines = text.splitlines()
    heading = lines.index(GOAL_HEADING) if GOAL_HEADING in lines else len(lines)
    rows = []
    for line in lines[heading + 2:]:
        if re.fullmatch(r"=+", line):
            break
        cell = re.match(r"\s*(\* )?- (.*)", line)
        if cell and cell[1]:
            rows.append([cell[2]])
        elif cell and rows:
            rows[-1].append(cell[2])
        elif rows and line.strip():
            rows[-1][-1] += " " + line.strip()
    without_goal = defaultdict(set)
    for row in rows:
        name = PLAN_POINT.fullmatch(row[0].strip())
        if name and len(row) > 1:
            without_goal[name[1]].update(PLAN_BIN.findall(row[1]))
    return points, without_goal


def known_points(path):
    """Cover points listed as known failures (cover/NAME reason), each with its reason."""
    known = {}
    for line in path.read_text().splitlines() if path.is_file() else []:
        name, _, reason = line.strip().partition(" ")
        if name.startswith("cover/"):
            if not reason.strip():
                raise CheckFailed(f"{path}: {name} has no reason")
            known[name[len("cover/"):]] = reason.strip()
    return known


def check_points(build_dir, modules, plan, known_path):
    files = [build_dir / f"coverage_{module}.yml" for module in modules]
    missing = [path.name for path in files if not path.is_file()]
    if missing:
        raise CheckFailed(f"no cover points from {', '.join(missing)}")
    merged = build_dir / "coverage.yml"
    merge_coverage(lambda text: None, str(merged), *[str(path) for path in files])
    database = yaml.safe_load(merged.read_text())

    points, without_goal = plan_goals(plan)
    known = known_points(known_path)
    problems = [f"{known_path} lists cover/{name}, which the plan does not name" for name in known
                if name not in points]
    for name in points:
        hits = {str(key): count for key, count in database.get(name, {}).get("bins:_hits", {}).items()}
        if not hits:
            problems.append(f"{name} is not a cover point of the run")
            continue
        excluded = without_goal.get(name, set())
        problems += [f"{name} has no bin {key}" for key in sorted(excluded - hits.keys())]
        unhit = [key for key, count in hits.items() if not count and key not in excluded]
        goals = len(hits) - len(excluded & hits.keys())
        print(f"cover {name}: {goals - len(unhit)} of {goals} bins hit")
        # A known failure must quote each unhit bin in its reason, so a newly
        # unhit bin of the same point still fails
        reason = known.get(name, "")
        for key in unhit:
            if key in reason:
                print(f"cover {name}: bin {key} unhit, a known failure")
            else:
                problems.append(f"{name} bin {key} unhit")
        if reason and not unhit:
            print(f"note: cover/{name} is listed as a known failure but meets its goal")
    return problems


def check_record(build_dir, modules):
    """The data must come from one run of every module, whole, on this build folder."""
    path = build_dir / "run.json"
    if not path.is_file():
        raise CheckFailed(f"no record of a test run in {build_dir}")
    record = json.loads(path.read_text())
    if not record.get("coverage"):
        raise CheckFailed(f"{path}: the run was not built for coverage")
    if not record.get("ended"):
        raise CheckFailed(f"{path}: the run has not ended")
    if record.get("testcase"):
        raise CheckFailed(f"{path}: the run was narrowed to {record['testcase']}")
    left_out = [module for module in modules if module not in record.get("modules", [])]
    if left_out:
        raise CheckFailed(f"{path}: the run left out {', '.join(left_out)}")
    # A data file from before the run would pass for a module that wrote none
    for module in modules:
        for name in (f"coverage_{module}.dat", f"coverage_{module}.yml"):
            data = build_dir / name
            if data.is_file() and data.stat().st_mtime < record["started"]:
                raise CheckFailed(f"{data} is older than the run")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("modules", nargs="+", help="test modules of the run")
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "testplan.rst")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_failures.txt")
    parser.add_argument("--minimum", type=float, default=90.0, help="line and branch goal, percent")
    args = parser.parse_args()
    try:
        check_record(args.build_dir, args.modules)
        problems = check_lines(args.build_dir, args.modules, args.minimum)
        problems += check_points(args.build_dir, args.modules, args.plan, args.known)
    except (CheckFailed, subprocess.CalledProcessError, OSError, ValueError, KeyError,
            yaml.YAMLError) as error:
        problems = [f"cannot check: {error}"]
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    print("coverage: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
