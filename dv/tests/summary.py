#!/usr/bin/env python3
"""Table of every top-level test result in one or more build folders."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def results(folder):
    """(module, test, verdict, seed, start seed, wall seconds, message) per test case of a build folder."""
    rows = []
    for path in sorted(Path(folder).glob("results_*.xml")):
        module = path.stem[len("results_"):]
        start_file = Path(folder) / f"start_seed_{module}.txt"
        start = start_file.read_text().strip() if start_file.exists() else "-"
        try:
            cases = list(ElementTree.parse(path).iter("testcase"))
        except ElementTree.ParseError as exc:
            rows.append((module, "(results file)", "ERROR", "-", start, 0.0, f"unreadable: {exc}"))
            continue
        if not cases:
            rows.append((module, "(no tests)", "ERROR", "-", start, 0.0, "the module ran no test"))
        for case in cases:
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            verdict = "FAIL" if problem is not None else "SKIP" if case.find("skipped") is not None else "PASS"
            message = ""
            if problem is not None:
                message = (problem.get("message") or problem.text or "").strip().splitlines()
                message = message[0] if message else ""
            properties = {item.get("name"): item.get("value") for item in case.iter("property")}
            seconds = float(case.get("time", 0) or 0)
            rows.append((module, case.get("name", "?"), verdict, properties.get("random_seed", "-"), start,
                         seconds, message))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="build folders holding results_<module>.xml")
    parser.add_argument("--width", type=int, default=110, help="characters of a failure message to show")
    args = parser.parse_args()
    failed = 0
    for folder in args.folders:
        rows = results(folder)
        print(f"\n{folder}")
        if not rows:
            print("  no results: the suite did not run")
            failed += 1
            continue
        name_width = max(len(row[1]) for row in rows)
        for module, test, verdict, seed, start, seconds, message in rows:
            line = f"  {verdict:5} {test:{name_width}}  seed {seed:>4} start {start:>4} {seconds:7.1f} s  {module}"
            print(line)
            if message:
                print(f"        {message[:args.width]}")
        counts = {verdict: sum(1 for row in rows if row[2] == verdict) for verdict in ("PASS", "FAIL", "SKIP", "ERROR")}
        bad = counts["FAIL"] + counts["ERROR"] + counts["SKIP"]
        failed += bad
        print(f"  {len(rows)} tests: {counts['PASS']} passed, {counts['FAIL']} failed, "
              f"{counts['ERROR']} broken, {counts['SKIP']} skipped")
    print("\nRESULT: " + ("PASS" if not failed else f"FAIL ({failed} not passed)"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
