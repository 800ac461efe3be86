#!/usr/bin/env python3
"""Figures of one synthesis run, read from its log, for summary.txt"""

import argparse
import re
import sys

RESULT = re.compile(
    r"^(cells|registers|worst slack|cpu|peak memory) (-?[0-9.]+)( s| MB)?$"
)
ESTIMATE = re.compile(
    r"\[FLOW-040\] .*the clock of ([0-9.]+) ps is "
    r"(met with (?P<spare>[0-9.]+) ps to spare|missed by (?P<miss>[0-9.]+) ps)"
)
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at -?[0-9.]+, arrives at -?[0-9.]+, "
    r"is needed at -?[0-9.]+, slack (-?[0-9.]+)$"
)
UNIT = re.compile(r"^Unit (\S+): [0-9]+ registers and macros$")
UNIT_PATHS = re.compile(r"^Paths from unit (\S+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
# gatesyn prints a progress note (BASE-010) every few minutes from a thread of
# its own, so one can land between a request and its report
PROGRESS = re.compile(r"^Note: \[BASE-010\] ")


class LogError(Exception):
    pass


def cell_of(pin):
    """Cell of a register or macro pin, or None for a port"""
    if "/" not in pin:
        return None
    return pin.rsplit("/", 1)[0]


def unit_of(cell, units):
    owner = "top"
    for unit in units:
        if cell.startswith(unit + ".") and (owner == "top" or len(unit) > len(owner)):
            owner = unit
    return owner


def describe(pin, units):
    cell = cell_of(pin)
    if cell is None:
        return f"{pin} (port)"
    return f"{pin} ({unit_of(cell, units)})"


def read_log(lines, unit_paths):
    results = {}
    estimate = None
    latest = None
    estimate_paths = []
    units = []
    crossings = []
    in_estimate = False
    units_done = False
    index = 0
    while index < len(lines):
        line = lines[index].rstrip("\n")
        index += 1
        match = RESULT.match(line)
        if match and match.group(1) not in results:
            results[match.group(1)] = float(match.group(2))
            continue
        match = ESTIMATE.search(line)
        if match:
            if match.group("spare") is not None:
                estimate = float(match.group("spare"))
            else:
                estimate = -float(match.group("miss"))
            continue
        match = LATEST.search(line)
        if match:
            latest = (match.group(1), match.group(2))
            continue
        if line == "Paths of the layout estimate":
            in_estimate = True
            continue
        if in_estimate:
            match = ESTIMATE_PATH.match(line)
            if match:
                estimate_paths.append((float(match.group(3)), match.group(1), match.group(2)))
                continue
            if line.startswith("Operators that were built whole"):
                in_estimate = False
            continue
        match = UNIT.match(line)
        if match:
            units.append(match.group(1))
            continue
        match = UNIT_PATHS.match(line)
        if match:
            while index < len(lines) and (
                not lines[index].strip() or PROGRESS.match(lines[index])
            ):
                index += 1
            if index == len(lines):
                raise LogError(f"no report after: {line}")
            answer = lines[index].rstrip("\n")
            index += 1
            found = ENDPOINT.match(answer)
            if found:
                crossings.append((float(found.group(2)), found.group(3), found.group(1)))
            elif answer != "no path is found":
                raise LogError(f"unread report of {match.group(1)}: {answer}")
            continue
        if line == "Paths between units done":
            units_done = True

    missing = [name for name in ("cells", "registers", "worst slack", "cpu") if name not in results]
    if missing:
        raise LogError("results without " + ", ".join(missing))
    if estimate is None:
        raise LogError("no slack of the layout estimate")
    if latest is None:
        raise LogError("no latest path of the layout estimate")
    if not estimate_paths:
        raise LogError("no paths of the layout estimate")
    if unit_paths and (not units or not units_done):
        raise LogError("paths between units incomplete")
    return results, estimate, latest, estimate_paths, units, crossings


def summary(log, unit_paths):
    results, estimate, latest, estimate_paths, units, crossings = read_log(log, unit_paths)
    out = [
        f"cells: {int(results['cells'])}",
        f"registers: {int(results['registers'])}",
        f"cpu time (s): {results['cpu']:.0f}",
        f"worst setup slack, ideal clocks (ps): {results['worst slack']:.1f}",
        f"worst setup slack, layout estimate (ps): {estimate:.0f}",
        f"latest path, layout estimate: {describe(latest[0], units)} to {describe(latest[1], units)}",
    ]
    if not unit_paths:
        return out

    if crossings:
        slack, start, end = min(crossings)
        out.append(
            f"worst path between units, ideal clocks: {slack:.1f} ps, "
            f"from {describe(start, units)} to {describe(end, units)}"
        )
    else:
        out.append("worst path between units, ideal clocks: none")

    # The estimate lists only its latest paths, so a path between units that
    # is not among them is known only to have more slack than the last one
    between = []
    inside = []
    for slack, start, end in estimate_paths:
        start_cell, end_cell = cell_of(start), cell_of(end)
        if start_cell is None or end_cell is None:
            continue
        if unit_of(start_cell, units) != unit_of(end_cell, units):
            between.append((slack, start, end))
        else:
            inside.append(slack)
    if between:
        slack, start, end = min(between)
        out.append(
            f"worst path between units, layout estimate: {slack:.1f} ps, "
            f"from {describe(start, units)} to {describe(end, units)}"
        )
    elif inside:
        out.append(
            f"worst path between units, layout estimate: none among the "
            f"{len(inside)} latest paths between registers, so at least "
            f"{max(inside):.1f} ps"
        )
    else:
        out.append("worst path between units, layout estimate: no path between registers listed")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    parser.add_argument("--unit-paths", action="store_true",
                        help="the log must hold the paths between units")
    args = parser.parse_args()
    with open(args.log, encoding="utf-8", errors="replace") as log_file:
        lines = log_file.readlines()
    try:
        out = summary(lines, args.unit_paths)
    except LogError as error:
        print(f"{args.log}: {error}", file=sys.stderr)
        return 1
    print("\n".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
