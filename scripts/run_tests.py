#!/usr/bin/env python3
"""Run every unit testbench and the top-level regression, and sum up their results."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path


def read_known_failures(path):
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}: {name} has no reason")
        known[name] = reason.strip()
    return known


def start_seed(name):
    """Seed of the random start state of a unit testbench, derived from its name."""
    return zlib.crc32(name.encode()) % 9999 + 1


def make_vars(**values):
    """Make variables of the given values, leaving out those not set."""
    return [f"{name}={value}" for name, value in values.items() if value]


def find_targets(root, args):
    """Name, command, whether it can run, and the folders that hold its results files.

    The top-level targets are the longest, so they come first, as the pool starts
    the targets in this order.
    """
    dv_makefile = root / "dv" / "Makefile"
    dv_rules = dv_makefile.read_text() if dv_makefile.exists() else ""
    build = root / "build"

    # The top-level suite runs on the coverage build, so that make coverage can
    # check the data of this run instead of simulating the suite again
    command = ["make", "-C", "dv", "test", "COVERAGE=1"]
    command += make_vars(JOBS=args.build_jobs, SIM_JOBS=args.top_jobs)
    targets = [("top", command, dv_makefile.exists(), [build / "dv" / "default_cov"])]

    # A subset of the top-level tests at both ends of every parameter range
    ends_dir = build / "dv" / "ends"
    command = ["make", "-C", "dv", "params-ends", f"ENDS_DIR={ends_dir}"]
    command += make_vars(JOBS=args.build_jobs, SIM_JOBS=args.ends_jobs)
    targets.append(("top-ends", command, "params-ends:" in dv_rules, [ends_dir]))

    # A subset of the top-level tests also runs on the simulator of the make include
    simulator_dir = build / "test" / "simulator"
    command = ["make", "-C", "dv", "sim-subset", f"BUILD_DIR={simulator_dir}"]
    targets.append(("top-simulator", command, "sim-subset:" in dv_rules, [simulator_dir]))

    # Every unit testbench from a random start state of its own seed, and on the
    # simulator of the make include where the unit has a sim-test goal
    for makefile in sorted((root / "dv" / "unit").glob("*/Makefile")):
        name = makefile.parent.name
        seed = f"START_SEED={start_seed(name)}"
        targets.append((f"unit/{name}", ["make", "-C", str(makefile.parent), seed], True,
                        [build / "unit" / name, makefile.parent]))
        rules = makefile.read_text()
        if "sim-test:" in rules or "simulator.mk" in rules:
            targets.append((f"unit-simulator/{name}", ["make", "-C", str(makefile.parent), "sim-test", seed],
                            True, [build / "unit" / name]))
    if list((root / "dv" / "model").glob("test_*.py")):
        results = build / "test" / "model.xml"
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={results}",
                   "dv/model"]
        targets.append(("model", command, True, [results]))
    return targets


def run_logged(command, log_path, timeout, cwd=None, env=None):
    """Run a command with its output in a log; returns its exit code or "timeout"."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulators run as grandchildren, so the whole group must go
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nwall-clock limit of {timeout} s reached\n")
            return "timeout"


def run_target(name, command, log_path, timeout, niceness=0):
    """Exit code or "timeout", wall seconds and CPU seconds of one target, its simulators included.

    A file NAME.exit beside the log holds the exit code once the target has ended, so that
    a step that needs one target only can start before the others end.
    """
    started = time.time()
    if niceness:
        command = ["nice", "-n", str(niceness)] + command
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - started > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                log.write(f"\nwall-clock limit of {timeout} s reached\n")
                code = "timeout"
                break
            time.sleep(0.5)
        process.returncode = 0
    log_path.with_suffix(".exit").write_text(f"{code}\n")
    return name, code, time.time() - started, usage.ru_utime + usage.ru_stime


def result_files(places, since):
    """Results files written since `since` in the given folders, or the given files."""
    files = []
    for place in places:
        candidates = [place] if place.suffix == ".xml" else sorted(place.rglob("*.xml")) if place.is_dir() else []
        files += [path for path in candidates if path.exists() and path.stat().st_mtime >= since]
    return files


def silent_modules(places, since):
    """(build folder, module) of each module that a top-level run names but that left no test case."""
    silent = []
    for place in places:
        records = sorted(place.rglob("run.json")) if place.is_dir() else []
        for record in (path for path in records if path.stat().st_mtime >= since):
            for module in json.loads(record.read_text()).get("modules", []):
                results = record.parent / f"results_{module}.xml"
                if not (results.exists() and results.stat().st_mtime >= since and read_cases(results)):
                    silent.append((record.parent, module))
    return silent


def read_cases(path, prefix=""):
    try:
        tree = ElementTree.parse(path)
    except ElementTree.ParseError:
        return []
    cases = []
    for case in tree.iter("testcase"):
        name = case.get("name", "?")
        full_name = f"{prefix}{case.get('classname', '')}.{name}".lstrip(".")
        if case.find("failure") is not None or case.find("error") is not None:
            verdict = "failed"
        elif case.find("skipped") is not None:
            verdict = "skipped"
        else:
            verdict = "passed"
        cases.append((name, full_name, verdict))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="targets run at the same time")
    parser.add_argument("--top-jobs", type=int, default=0, help="top-level modules simulated at once")
    parser.add_argument("--ends-jobs", type=int, default=0, help="modules simulated at once at each end")
    parser.add_argument("--build-jobs", type=int, default=0, help="compile jobs of each top-level build")
    parser.add_argument("--niceness", type=int, default=0,
                        help="niceness of every target but the top-level suite")
    parser.add_argument("--only", nargs="*", default=[], help="run only the targets that match, as in unit/*")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per target, s")
    parser.add_argument("--known", default="dv/known_failures.txt")
    args = parser.parse_args()

    root = Path.cwd()
    log_dir = root / "build" / "test"
    log_dir.mkdir(parents=True, exist_ok=True)
    known = read_known_failures(root / args.known)
    targets = find_targets(root, args)
    problems = []
    missing = 0

    # Run every target
    since = time.time() - 1
    outcomes = {}
    places = {}
    times = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = []
        for name, command, present, folders in targets:
            if args.only and not any(fnmatch.fnmatchcase(name, pattern) for pattern in args.only):
                continue
            if not present:
                problems.append(f"{name}: cannot run {' '.join(command)}")
                missing += 1
                continue
            places[name] = folders
            log_path = log_dir / (name.replace("/", "_") + ".log")
            log_path.with_suffix(".exit").unlink(missing_ok=True)
            # The top-level suite is the longest target, so the others yield to it
            niceness = 0 if name == "top" else args.niceness
            jobs.append(pool.submit(run_target, name, command, log_path, args.timeout, niceness))
        for job in concurrent.futures.as_completed(jobs):
            name, code, seconds, cpu = job.result()
            outcomes[name] = code
            times.append((name, seconds, cpu))
            print(f"{name}: exit {code} after {seconds:.0f} s, {cpu:.0f} s of CPU", flush=True)
    lines = "".join(f"{name} {wall:.0f} {cpu:.0f}\n" for name, wall, cpu in times)
    (log_dir / "times.txt").write_text("# target, wall seconds, CPU seconds\n" + lines)

    # Collect results, each target from its own folders; the parameter set of a
    # build folder, or the simulator, goes in front of its test names
    cases = {name: [] for name in outcomes}
    for name in outcomes:
        for path in result_files(places[name], since):
            # A unit's folder also holds the results of its run on the simulator
            if name.startswith("unit") and ("simulator" in path.parts) != name.startswith("unit-simulator/"):
                continue
            prefix = f"{path.parent.name}." if name == "top-ends" else ""
            if "simulator" in name:
                prefix = "simulator."
            cases[name].extend(read_cases(path, prefix))
        # A module that fails to load or stops the simulator writes no test case at all
        for folder, module in silent_modules(places[name], since):
            prefix = f"{folder.name}." if name == "top-ends" else ""
            cases[name].append((module, f"{prefix}{module} (no test case)", "failed"))

    passed = skipped = known_seen = 0
    failed = missing
    for name, code in sorted(outcomes.items()):
        target_cases = cases.get(name, [])
        log_name = f"build/test/{name.replace('/', '_')}.log"
        if not target_cases:
            print(f"{name}: no results file, counted as one test by its exit code")
            target_cases = [(name, name, "passed" if code == 0 else "failed")]
        target_failures = 0
        for short_name, full_name, verdict in target_cases:
            if verdict == "passed":
                passed += 1
                for key in (short_name, full_name):
                    if key in known:
                        print(f"note: known failure {key} now passes")
                continue
            target_failures += 1
            reason = known.get(short_name) or known.get(full_name)
            if reason:
                # Expected failures are listed with their reason and counted apart
                known_seen += 1
                print(f"known {verdict}: {full_name} ({reason})")
                continue
            if verdict == "failed":
                failed += 1
            else:
                skipped += 1
            problems.append(f"{name}: {full_name} {verdict} (see {log_name})")
        if code != 0 and target_failures == 0:
            problems.append(f"{name}: exit {code} with every test passing (see {log_name})")

    for problem in problems:
        print(f"FAIL {problem}")
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {skipped} skipped"
    (log_dir / "summary.txt").write_text(summary + "\n")
    if known_seen:
        print(f"known failures: {known_seen}, listed in {args.known}")
    print(summary)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
