#!/usr/bin/env python3

import argparse
import concurrent.futures
import fnmatch
import glob
import math
import os
import pathlib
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
COVERAGE_OPTIONS = "--coverage-line --coverage-user --output-split-cfuncs 500"
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LIST_LINE = re.compile(r"^(xfail\s+)?([A-Za-z0-9_.-]+)\s*:\s*(\S.*)$")
POINT_KINDS = BRANCH_COMMENTS | {"block", "any"}
EXCLUSION_LINE = re.compile(r"^(\S+)\s+(\d+(?:-\d+)?|/(?:[^/\\]|\\.)+/)\s+(" + "|".join(POINT_KINDS) + r")\s+(\S.*)$")
WAIVER_LINE = re.compile(r"^(\S+)\s+(\S.*)$")

# rtl/core holds four units, the other folders one each
CORE_UNITS = [
    ("fetch", r"fbd_(fetch|loop_stack|loop_buffer)\.sv"),
    ("scalar", r"fbd_(decode|scalar\w*|lsu|write_scoreboard|sequencer)\.sv"),
    ("vector", r"fbd_(vrf|dot_operands|valu|mac_lane|vector)\.sv"),
    ("window", r"fbd_window\w*\.sv"),
]

# The denoiser's top-level and motion benches write no coverage data themselves, so their coverage builds get a
# bound module whose final block writes it. The motion bench also gets the motion cover module, which comes
# ahead of the package on that command line and therefore imports nothing from it.
EXTRA_SOURCES = [
    ("dv/tnr/tests/run_tnr.sh", ["dv/coverage/fbd_coverage_write.sv", "dv/coverage/fbd_coverage_write.cpp"]),
    ("dv/tnr/unit/motion/run.sh", ["dv/sva/fbd_tnr_motion_cover.sv", "dv/coverage/fbd_coverage_write.sv",
                                   "dv/coverage/fbd_coverage_write.cpp"]),
]


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return parts[1].removeprefix("fbd_").removesuffix(".sv")
    if parts[1] == "tnr":
        return "tnr_" + parts[2].split("_")[2].removesuffix(".sv")
    if parts[1] == "core":
        for unit, pattern in CORE_UNITS:
            if re.fullmatch(pattern, parts[2]):
                return unit
    return parts[1]


def read_lines(path, pattern, expected):
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if text and not text.startswith("#"):
                match = pattern.match(text)
                if not match:
                    sys.exit(f"{path}:{number}: expected '{expected}', got '{text}'")
                yield f"{path}:{number}", match


def read_list(path):
    return [{"name": match.group(2), "command": match.group(3), "xfail": bool(match.group(1))}
            for _, match in read_lines(path, LIST_LINE, "name: command")]


def read_exclusions(path):
    exclusions = []
    for where, match in read_lines(path, EXCLUSION_LINE, "file line-or-/pattern/ point reason"):
        selector = match.group(2)
        if selector.startswith("/"):
            rule = re.compile(selector[1:-1], re.MULTILINE)
        else:
            first, _, last = selector.partition("-")
            rule = range(int(first), int(last or first) + 1)
        exclusions.append({"where": where, "files": match.group(1), "rule": rule, "kind": match.group(3),
                           "used": 0})
    return exclusions


def run_one(run, environment, data_root, log_root, time_limit):
    data = os.path.join(data_root, run["name"])
    os.makedirs(data)
    environment = dict(environment, FBD_COVERAGE_DIR=data)
    for script, sources in EXTRA_SOURCES:
        if script in run["command"]:
            environment["VERILATOR"] += "".join(" " + os.path.abspath(source) for source in sources)
    log_path = os.path.join(log_root, run["name"] + ".log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        # own process group, so a time-out ends the whole command tree
        process = subprocess.Popen(run["command"], shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=time_limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    files = glob.glob(os.path.join(data, "*.dat"))
    status = ("TIMEOUT" if code is None else "CRASH" if code < 0 or code >= 128 else "NODATA" if not files
              else ("X" if run["xfail"] else "") + ("FAIL" if code else "PASS"))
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
    covers = defaultdict(int)
    with open(merged, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            path = fields.get("f", "")
            # cover properties and covergroup bins of the bound modules, summed over instances and builds
            if "dv/sva/" in path and fields.get("t") in ("user", "covergroup"):
                stem = os.path.basename(path).removesuffix(".sv")
                name = fields["o"] if fields["t"] == "user" else fields["h"]
                covers[f"{stem}.{name}"] += int(count)
                continue
            if "rtl/" not in path or fields.get("t") not in ("line", "branch"):
                continue
            path = "rtl/" + path.rpartition("rtl/")[2]
            lines = {int(fields["l"])}
            for span in filter(None, fields.get("S", "").split(",")):
                first, _, last = span.partition("-")
                lines |= set(range(int(first), int(last or first) + 1))
            branch = fields["t"] == "branch" or fields.get("o") in BRANCH_COMMENTS
            points[(path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), branch,
                    tuple(sorted(lines)))] += int(count)
    return points, covers


def report_covers(covers, waivers, partial):
    print(f"\n{'hits':>9s}  cover point")
    missed = 0
    for name in sorted(covers):
        waived = name in waivers
        note = "" if covers[name] else f"  waived: {waivers[name]}" if waived else "  not hit"
        missed += covers[name] == 0 and not waived
        print(f"{covers[name]:9d}  {name}{note}")
    # a partial run builds only some of the modules, so a waiver it does not reach may still be live
    stale = [] if partial else sorted(set(waivers) - set(covers))
    for name in stale:
        print(f"error: waived cover point {name} does not exist")
    print(f"{len(covers)} cover points, {sum(count > 0 for count in covers.values())} hit, "
          f"{sum(covers[name] == 0 for name in waivers if name in covers)} waived, {missed} missed")
    return missed + len(stale) + (not covers)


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


def report(points, exclusions, build_root, partial):
    sources = {path: pathlib.Path(path).read_text(encoding="utf-8", errors="replace").splitlines()
               for path in {key[0] for key in points}}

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

    # runs of uncovered lines, largest first, and branches never taken
    areas = []
    for path in sorted({key[0] for key in line_counts}):
        numbers = sorted(number for (file, number), count in line_counts.items() if file == path and count == 0)
        for number in numbers:
            if areas and areas[-1][1] == path and areas[-1][3] == number - 1:
                areas[-1] = (areas[-1][0] + 1, path, areas[-1][2], number)
            else:
                areas.append((1, path, number, number))
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))
    listing = os.path.join(build_root, "uncovered.txt")
    with open(listing, "w", encoding="utf-8") as handle:
        handle.writelines(f"{path}:{first}-{last} ({size} lines)\n" for size, path, first, last in areas)
        handle.writelines(f"{path}:{line} branch {comment} never taken\n"
                          for path, line, comment in sorted(missed_branches))
    print(f"\n{len(areas)} uncovered areas and {len(missed_branches)} branches never taken, listed in {listing}")
    for size, path, first, last in areas[:10]:
        print(f"  {path}:{first}-{last} ({size} lines)")

    stale = [] if partial else [exclusion for exclusion in exclusions if exclusion["used"] == 0]
    for exclusion in stale:
        print(f"error: exclusion at {exclusion['where']} matches no coverage point")
    return below, len(stale)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--list", default="dv/coverage/tests.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--waivers", default="dv/coverage/cover_waivers.txt")
    parser.add_argument("--time-limit", type=int, default=TIME_LIMIT_SECONDS)
    parser.add_argument("--report-only", action="store_true", help="report the data of the last run again")
    parser.add_argument("--only", metavar="GLOB",
                        help="run only the tests whose names match, e.g. 'tnr_*', without the check for stale "
                             "exclusions and waivers")
    arguments = parser.parse_args()

    build_root = os.path.abspath(arguments.build)
    runs = [run for run in read_list(arguments.list) if fnmatch.fnmatch(run["name"], arguments.only or "*")]
    if not runs:
        print(f"error: no test in {arguments.list} matches '{arguments.only}'")
        return 1
    exclusions = read_exclusions(arguments.exclusions)
    waivers = {match.group(1): match.group(2)
               for _, match in read_lines(arguments.waivers, WAIVER_LINE, "point reason")}
    files, failures = ((glob.glob(os.path.join(build_root, "data", "*", "*.dat")), 0) if arguments.report_only
                       else run_all(runs, build_root, max(1, arguments.jobs), arguments.time_limit))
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

    points, covers = read_points(merged)
    below, stale = report(points, exclusions, build_root, bool(arguments.only))
    print(f"annotated sources in {annotated}")
    missed = report_covers(covers, waivers, bool(arguments.only))
    errors = failures + below + stale + missed
    if failures:
        print(f"error: {failures} runs failed, crashed, timed out or wrote no data")
    print(f"coverage: {'passed' if errors == 0 else 'failed'}")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
