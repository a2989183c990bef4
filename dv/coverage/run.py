#!/usr/bin/env python3

import argparse
import concurrent.futures
import fnmatch
import glob
import math
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from collections import defaultdict

# sign-off figure for lines and for branches, in percent
TARGET = 90.0
TIME_LIMIT_SECONDS = 1800
# Split the coverage set-up into small functions, because the compiler spends over ten minutes on the one
# function that registers every point of the top level.
COVERAGE_OPTIONS = "--coverage-line --output-split-cfuncs 500"
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LIST_LINE = re.compile(r"^(xfail\s+)?([A-Za-z0-9_.-]+)\s*:\s*(\S.*)$")
POINT_KINDS = BRANCH_COMMENTS | {"block", "any"}
EXCLUSION_LINE = re.compile(r"^(\S+)\s+(\d+(?:-\d+)?|/(?:[^/\\]|\\.)+/)\s+(\w+)\s+(\S.*)$")

# rtl/core holds four units, the other folders one each
CORE_UNITS = [
    ("fetch", r"fbd_(fetch|loop_stack|loop_buffer)\.sv"),
    ("scalar", r"fbd_(decode|scalar\w*|lsu|write_scoreboard|sequencer)\.sv"),
    ("vector", r"fbd_(vrf|dot_operands|valu|mac_lane|vector)\.sv"),
    ("window", r"fbd_window\w*\.sv"),
]


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return parts[1].removeprefix("fbd_").removesuffix(".sv")
    if parts[1] == "core":
        for unit, pattern in CORE_UNITS:
            if re.fullmatch(pattern, parts[2]):
                return unit
    return parts[1]


def read_list(path):
    runs = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = LIST_LINE.match(text)
            if not match:
                sys.exit(f"{path}:{number}: cannot parse '{text}'")
            runs.append({"name": match.group(2), "command": match.group(3), "xfail": bool(match.group(1))})
    return runs


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION_LINE.match(text)
            if not match or match.group(3) not in POINT_KINDS:
                sys.exit(f"{path}:{number}: expected 'file line-or-/pattern/ point reason', got '{text}'")
            selector = match.group(2)
            if selector.startswith("/"):
                rule = re.compile(selector[1:-1], re.MULTILINE)
            else:
                first, _, last = selector.partition("-")
                rule = range(int(first), int(last or first) + 1)
            exclusions.append({"where": f"{path}:{number}", "files": match.group(1), "rule": rule,
                               "kind": match.group(3), "used": 0})
    return exclusions


def run_one(run, environment, data_root, log_root, time_limit):
    data = os.path.join(data_root, run["name"])
    os.makedirs(data)
    log_path = os.path.join(log_root, run["name"] + ".log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        # own process group, so a time-out ends the whole command tree
        process = subprocess.Popen(run["command"], shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=dict(environment, FBD_COVERAGE_DIR=data),
                                   start_new_session=True)
        try:
            code = process.wait(timeout=time_limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    files = glob.glob(os.path.join(data, "*.dat"))
    if code is None:
        status = "TIMEOUT"
    elif code < 0 or code >= 128:
        status = "CRASH"
    elif not files:
        status = "NODATA"
    elif code != 0:
        status = "XFAIL" if run["xfail"] else "FAIL"
    else:
        status = "XPASS" if run["xfail"] else "PASS"
    return run, status, time.monotonic() - start, files, log_path


def run_all(runs, build_root, jobs, time_limit):
    data_root = os.path.join(build_root, "data")
    log_root = os.path.join(build_root, "logs")
    for folder in (data_root, log_root):
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
    environment = dict(os.environ, BUILD_ROOT=os.path.join(build_root, "work"),
                       VERILATOR=f"{os.environ.get('VERILATOR', 'verilator')} {COVERAGE_OPTIONS}")

    files = []
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, run, environment, data_root, log_root, time_limit) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            run, status, seconds, run_files, log_path = future.result()
            print(f"{status:8s} {run['name']} ({seconds:.0f} s, {len(run_files)} data files)", flush=True)
            files += run_files
            if status not in ("PASS", "XFAIL", "XPASS"):
                failures += 1
                print(f"         see {log_path}")
    return files, failures


def read_points(merged):
    points = defaultdict(int)
    with open(merged, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            path = fields.get("f", "")
            if "rtl/" not in path or fields.get("t") not in ("line", "branch"):
                continue
            path = "rtl/" + path.rpartition("rtl/")[2]
            lines = {int(fields["l"])}
            for span in filter(None, fields.get("S", "").split(",")):
                first, _, last = span.partition("-")
                lines |= set(range(int(first), int(last or first) + 1))
            branch = fields["t"] == "branch" or fields.get("o") in BRANCH_COMMENTS
            # instances and builds of one source point add up
            points[(path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), branch,
                    tuple(sorted(lines)))] += int(count)
    return points


def excluded(exclusions, path, line, comment, sources):
    for exclusion in exclusions:
        if not fnmatch.fnmatch(path, exclusion["files"]) or exclusion["kind"] not in ("any", comment):
            continue
        rule = exclusion["rule"]
        if isinstance(rule, range):
            hit = line in rule
        else:
            # a pattern may start up to three lines above the point and must end on its line
            text = sources[path][max(line - 4, 0):line]
            context = "\n".join(text)
            start = len(context) - len(text[-1]) if text else 0
            hit = any(match.end() > start for match in rule.finditer(context))
        if hit:
            exclusion["used"] += 1
            return True
    return False


# rounded down, so that a figure just under the target never prints as the target
def percent(hit, total):
    return math.floor(1000.0 * hit / total) / 10.0 if total else 100.0


def report(merged, exclusions, build_root):
    points = read_points(merged)
    sources = {}
    for path in {key[0] for key in points}:
        with open(path, encoding="utf-8", errors="replace") as handle:
            sources[path] = handle.read().splitlines()

    line_counts = defaultdict(int)
    branches = defaultdict(lambda: [0, 0])
    missed_branches = []
    excluded_points = 0
    for (path, line, _, comment, branch, lines), count in points.items():
        if excluded(exclusions, path, line, comment, sources):
            excluded_points += 1
            continue
        for number in lines:
            line_counts[(path, number)] = max(line_counts[(path, number)], count)
        if branch:
            branches[unit_of(path)][0] += count > 0
            branches[unit_of(path)][1] += 1
            if count == 0:
                missed_branches.append((path, line, comment))

    units = defaultdict(lambda: [0, 0])
    for (path, _), count in line_counts.items():
        units[unit_of(path)][0] += count > 0
        units[unit_of(path)][1] += 1

    below = 0
    print(f"\n{'unit':10s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    names = sorted(units) + ["total"]
    units["total"] = [sum(units[name][0] for name in units), sum(units[name][1] for name in units)]
    branches["total"] = [sum(branches[name][0] for name in units if name != "total"),
                         sum(branches[name][1] for name in units if name != "total")]
    for name in names:
        lines_hit, lines_total = units[name]
        branches_hit, branches_total = branches[name]
        short = lines_hit < TARGET / 100 * lines_total or branches_hit < TARGET / 100 * branches_total
        below += short
        print(f"{name:10s} {lines_hit:7d}/{lines_total:<7d} {percent(lines_hit, lines_total):6.1f} "
              f"{branches_hit:7d}/{branches_total:<7d} {percent(branches_hit, branches_total):6.1f}"
              f"{'  below target' if short else ''}")
    print(f"{excluded_points} coverage points excluded, target {TARGET:.0f}% of lines and of branches")

    # runs of uncovered lines, largest first
    areas = []
    for path in sorted({key[0] for key in line_counts}):
        numbers = sorted(number for (file, number), count in line_counts.items()
                         if file == path and count == 0)
        start = previous = None
        for number in numbers + [None]:
            if number is not None and previous is not None and number == previous + 1:
                previous = number
                continue
            if start is not None:
                areas.append((previous - start + 1, path, start, previous))
            start = previous = number
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))
    listing = os.path.join(build_root, "uncovered.txt")
    with open(listing, "w", encoding="utf-8") as handle:
        for size, path, first, last in areas:
            handle.write(f"{path}:{first}-{last} ({size} lines)\n")
        for path, line, comment in sorted(missed_branches):
            handle.write(f"{path}:{line} branch {comment} never taken\n")
    print(f"\nlargest uncovered areas ({len(areas)} in all, listed in {listing}):")
    for size, path, first, last in areas[:15]:
        print(f"  {path}:{first}-{last} ({size} lines)")
    per_file = defaultdict(int)
    for path, _, _ in missed_branches:
        per_file[path] += 1
    print(f"branches never taken ({len(missed_branches)} in all, listed there too):")
    for path in sorted(per_file, key=lambda path: (-per_file[path], path))[:10]:
        print(f"  {path}: {per_file[path]}")

    stale = [exclusion for exclusion in exclusions if exclusion["used"] == 0]
    for exclusion in stale:
        print(f"error: exclusion at {exclusion['where']} matches no coverage point")
    return below, len(stale)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--list", default="dv/coverage/tests.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--time-limit", type=int, default=TIME_LIMIT_SECONDS)
    parser.add_argument("--report-only", action="store_true", help="report the data of the last run again")
    arguments = parser.parse_args()

    build_root = os.path.abspath(arguments.build)
    runs = read_list(arguments.list)
    exclusions = read_exclusions(arguments.exclusions)
    if arguments.report_only:
        files = glob.glob(os.path.join(build_root, "data", "*", "*.dat"))
        failures = 0
    else:
        files, failures = run_all(runs, build_root, max(1, arguments.jobs), arguments.time_limit)
    if not files:
        print("error: no coverage data")
        return 1

    merged = os.path.join(build_root, "merged.dat")
    annotated = os.path.join(build_root, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    for command in (["verilator_coverage", "--write", merged] + sorted(files),
                    ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            print(f"error: {command[0]} {command[1]} failed")
            return 1

    below, stale = report(merged, exclusions, build_root)
    print(f"annotated sources in {annotated}")
    errors = failures + below + stale
    if failures:
        print(f"error: {failures} runs failed, crashed, timed out or wrote no data")
    print(f"coverage: {'passed' if errors == 0 else 'failed'}")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
