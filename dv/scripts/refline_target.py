#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys

RUNS = [
    ("l32r5m4096", "refline_3840", 1),
    ("l32r5m4096", "refline_3840", 2),
    ("l32r5m4096", "refline_3840", 3),
    ("l32r5m4096", "refline_camera_rate", 1),
    ("l32r5m4096", "refline_camera_rate", 2),
    ("l32r5m4096", "refline_dma_traffic", 1),
]
LINE_TARGET = 2400
WAIT_COLUMNS = [
    ("core_read", "core load"),
    ("core_write", "core store"),
    ("host_read", "host read"),
    ("host_write", "host write"),
    ("host_sync_read", "host read, window"),
    ("host_sync_write", "host write, window"),
    ("host_atomic", "host atomic"),
    ("dma_write", "DMA write"),
    ("dma_sync_write", "DMA write, window"),
]
FIGURES = re.compile(r"^refline figures (.*)$")
VERDICT = re.compile(r"^(PASS|FAIL) \S+ (\S+) seed (\d+)")


def run(command, environment, limit):
    # own process group, so a time-out ends the simulator too
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                               env=environment, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output + f"\ntime-out after {limit} s\n"


def parse(output):
    figures = None
    passed = False
    for line in output.splitlines():
        match = FIGURES.match(line.strip())
        if match:
            figures = dict(item.split("=", 1) for item in match.group(1).split())
        verdict = VERDICT.match(line.strip())
        if verdict:
            passed = verdict.group(1) == "PASS"
    return figures, passed


def main():
    parser = argparse.ArgumentParser(description="measure the reference line program")
    parser.add_argument("--build", default=os.environ.get("BUILD_ROOT", "build/make"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--time-limit", type=int, default=240, help="seconds for each run")
    parser.add_argument("--build-limit", type=int, default=1200, help="seconds for building the testbench")
    arguments = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    script = os.path.join(root, "dv", "tests", "top", "run_top.sh")
    environment = dict(os.environ, BUILD_ROOT=os.path.abspath(arguments.build))

    problems = []
    failed_runs = set()
    for config in sorted({config for config, _, _ in RUNS}):
        code, output = run([script, config], environment, arguments.build_limit)
        if code != 0:
            sys.stdout.write(output)
            print(f"refline: the {config} testbench did not build")
            return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = [pool.submit(run, [script, config, test, str(seed)], environment, arguments.time_limit)
                   for config, test, seed in RUNS]
        results = [future.result() for future in futures]

    rows = []
    for (config, test, seed), (code, output) in zip(RUNS, results):
        figures, passed = parse(output)
        name = f"{config} {test} seed {seed}"
        if code != 0 or not passed:
            problems.append(f"{name} failed")
            failed_runs.add(name)
            sys.stdout.write(output[-4000:])
        if figures is None:
            problems.append(f"{name} printed no figures")
            failed_runs.add(name)
            continue
        rows.append((name, figures))

    header = ["run", "wfl threshold", "lines", "cycles per line", "flush pass"] + [label for _, label in WAIT_COLUMNS]
    table = [header]
    for name, figures in rows:
        line_range = f"{figures.get('line_min', '?')} to {figures.get('line_max', '?')}"
        flush_range = f"{figures.get('flush_min', '?')} to {figures.get('flush_max', '?')}"
        table.append([name, figures.get("threshold", "?"), figures.get("lines", "?"), line_range, flush_range] +
                     [figures.get(key, "none") for key, _ in WAIT_COLUMNS])
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    for row in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    # one count for every line of every run, within the target
    counts = set()
    lines = 0
    for name, figures in rows:
        try:
            counts.update({int(figures["line_min"]), int(figures["line_max"])})
            lines += int(figures["lines"])
        except (KeyError, ValueError):
            problems.append(f"{name}: cannot read the line figures")
    if counts:
        print(f"cycles per line over {lines} lines of {len(rows)} runs: minimum {min(counts)}, maximum {max(counts)}, "
              f"target {LINE_TARGET}")
        if len(counts) > 1:
            problems.append("the cycle count differs between lines or runs")
        if max(counts) > LINE_TARGET:
            problems.append(f"a line took {max(counts)} cycles, above the target of {LINE_TARGET}")

    # longest waits over every run against the bounds of the data-memory chapter
    for key, label in WAIT_COLUMNS:
        seen = []
        for name, figures in rows:
            if key not in figures:
                continue
            try:
                longest, bound = (int(value) for value in figures[key].split("/"))
            except ValueError:
                problems.append(f"{name}: cannot read {key}")
                continue
            seen.append((longest, bound))
        if not seen:
            problems.append(f"no {label} was measured")
            continue
        longest = max(value for value, _ in seen)
        bound = min(value for _, value in seen)
        print(f"longest {label}: {longest} cycles, bound {bound}")
        if longest > bound:
            problems.append(f"{label} waited {longest} cycles, above its bound of {bound}")

    for problem in problems:
        print(f"refline: {problem}")
    print(f"refline: {len(RUNS) - len(failed_runs)} passed, {len(failed_runs)} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
