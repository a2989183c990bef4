#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys

CONFIG = "m4096r4"
RATE_RUNS = [
    ("throughput_4k60", 1),
    ("throughput_4k60", 2),
    ("throughput_4k60", 3),
    ("back_to_back_4k60", 1),
    ("back_to_back_4k60", 2),
    ("throughput_4k60_first_fill", 1),
    ("throughput_4k60_first_fill", 2),
    ("throughput_4k60_first_fill", 3),
    ("back_to_back_4k60_first_fill", 1),
    ("back_to_back_4k60_first_fill", 2),
]
# the architecture's estimate, and the specification's value with the first fill at a 300-cycle read latency
OUTPUT_DELAY_4K60 = 14600
OUTPUT_DELAY_4K60_FIRST_FILL = 20000
RATE_TESTS = [
    ("throughput_4k60", "4K60 rate, 2 lines of blanking, delay 14,600", OUTPUT_DELAY_4K60),
    ("back_to_back_4k60", "4K60 rate, no blanking, delay 14,600", OUTPUT_DELAY_4K60),
    ("throughput_4k60_first_fill", "4K60 rate, 2 lines of blanking, delay 20,000", OUTPUT_DELAY_4K60_FIRST_FILL),
    ("back_to_back_4k60_first_fill", "4K60 rate, no blanking, delay 20,000", OUTPUT_DELAY_4K60_FIRST_FILL),
]
LINE_PERIOD_4K60 = 2666
PSNR_GAIN_STATIC = 6.0
PSNR_GAIN_PAN = 4.0
TRUE_VECTOR_SHARE = 90.0
TRAFFIC_KEYS = [
    ("line_reads", "reads of each reference line per frame"),
    ("line_writes", "writes of each reference line per frame"),
    ("row_reads", "reads of each motion field row per frame"),
    ("row_writes", "writes of each motion field row per frame"),
]
FIGURES = re.compile(r"^tnr figures (.*)$")
VERDICT = re.compile(r"^(PASS|FAIL) tnr_\S+ (\S+) seed (\d+)$")
GAIN = re.compile(r"^tnr target: luma PSNR gain (-?[0-9.]+) dB")
SHARE = re.compile(r"^tnr target: textured blocks on the true vector ([0-9.]+)%")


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


def rate_run(script, test, seed, environment, limit):
    code, output = run([script, CONFIG, test, str(seed)], environment, limit)
    figures = None
    passed = False
    for line in output.splitlines():
        match = FIGURES.match(line.strip())
        if match:
            figures = dict(item.split("=", 1) for item in match.group(1).split())
        verdict = VERDICT.match(line.strip())
        if verdict:
            passed = verdict.group(1) == "PASS" and code == 0
    return figures, passed, output


def noise_run(root, script, kind, seed, build_root, environment, limit):
    folder = os.path.join(build_root, "tnr_targets", kind)
    os.makedirs(folder, exist_ok=True)
    paths = {name: os.path.join(folder, name) for name in ("noisy.seq", "clean.seq", "registers.json", "design")}
    py = os.path.join(root, "dv", "tnr", "py")
    step = ["--step", "3,1"] if kind == "pan" else []
    output = ""
    code, text = run([sys.executable, os.path.join(py, "tnr_sequences.py"), "--kind", kind, "--seed", str(seed),
                      "--width", "256", "--height", "64", "--frames", "8", "--sigma", "8", "--output",
                      paths["noisy.seq"], "--clean", paths["clean.seq"], "--registers", paths["registers.json"]] + step,
                     environment, limit)
    output += text
    if code != 0:
        return None, None, False, output
    code, text = run([script, CONFIG, "sequence", str(seed), "--sequence", paths["noisy.seq"], "--registers",
                      paths["registers.json"], "--dump", paths["design"]], environment, limit)
    output += text
    if code != 0:
        return None, None, False, output
    check = [sys.executable, os.path.join(py, "tnr_check.py"), "--input", paths["noisy.seq"], "--output",
             paths["design"] + ".seq", "--vectors", paths["design"] + ".vec", "--registers", paths["registers.json"],
             "--clean", paths["clean.seq"]]
    if kind == "pan":
        check += ["--true-vector", "3,1", "--min-gain", str(PSNR_GAIN_PAN), "--min-true-share", str(TRUE_VECTOR_SHARE)]
    else:
        check += ["--min-gain", str(PSNR_GAIN_STATIC)]
    code, text = run(check, environment, limit)
    output += text
    gain = share = None
    for line in text.splitlines():
        match = GAIN.match(line.strip())
        if match:
            gain = float(match.group(1))
        match = SHARE.match(line.strip())
        if match:
            share = float(match.group(1))
    # a missed threshold exits 1 as well, so only the mismatch count decides whether the run itself passed
    passed = code is not None and "tnr check:" in text and ", 0 mismatches" in text
    return gain, share, passed, output


def span(values):
    return f"{min(values)} to {max(values)}" if values else "none"


def main():
    parser = argparse.ArgumentParser(description="measure the temporal denoiser's targets")
    parser.add_argument("--build", default=os.environ.get("BUILD_ROOT", "build/make"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--time-limit", type=int, default=300, help="seconds for each run")
    parser.add_argument("--build-limit", type=int, default=1200, help="seconds for building the testbench")
    arguments = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    script = os.path.join(root, "dv", "tnr", "tests", "run_tnr.sh")
    build_root = os.path.abspath(arguments.build)
    environment = dict(os.environ, BUILD_ROOT=build_root)

    code, output = run([script, CONFIG], environment, arguments.build_limit)
    if code != 0:
        sys.stdout.write(output)
        print(f"tnr targets: the {CONFIG} testbench did not build")
        return 2

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        rate_futures = [pool.submit(rate_run, script, test, seed, environment, arguments.time_limit)
                        for test, seed in RATE_RUNS]
        noise_futures = [pool.submit(noise_run, root, script, kind, seed, build_root, environment, arguments.time_limit)
                         for kind, seed in (("static", 1), ("pan", 2))]
        rate_results = [future.result() for future in rate_futures]
        noise_results = [future.result() for future in noise_futures]

    unmeasured = []
    failed_runs = []
    measured = {test: [] for test, _ in RATE_RUNS}
    for (test, seed), (figures, passed, output) in zip(RATE_RUNS, rate_results):
        name = f"{test} seed {seed}"
        if not passed:
            failed_runs.append(name)
            lines = [line for line in output.splitlines() if line.startswith("FAIL")]
            print(f"{name}: " + (lines[0] if lines else output.strip()[-400:]))
        if figures is None:
            unmeasured.append(f"{name} printed no figures")
            continue
        measured[test].append((name, figures))

    rows = []
    missed = []

    def add(figure, value, target, met):
        rows.append((figure, value, target, "met" if met else "MISSED"))
        if not met:
            missed.append(figure)

    for test, label, output_delay in RATE_TESTS:
        runs = measured[test]
        if not runs:
            unmeasured.append(f"no {test} run measured")
            continue
        try:
            stalls = sum(int(figures["stall_cycles"]) for _, figures in runs)
            delays = sorted({int(figures[key]) for _, figures in runs for key in ("delay_min", "delay_max")})
            lines = sum(int(figures["lines"]) for _, figures in runs)
            late = sum(int(figures["late_line"]) for _, figures in runs)
        except (KeyError, ValueError):
            unmeasured.append(f"{test}: cannot read the figures")
            continue
        add(f"{label}: s_axis_tready low inside a frame", f"{stalls} cycles", "0 cycles", stalls == 0)
        add(f"{label}: input line to output line over {lines} lines of {len(runs)} runs", f"{span(delays)} cycles",
            f"{output_delay} cycles on every line (P = {LINE_PERIOD_4K60})", delays == [output_delay])
        add(f"{label}: runs with STATUS.LATE_LINE", f"{late} of {len(runs)}", "0", late == 0)
        for key, text in TRAFFIC_KEYS:
            if any(key not in figures for _, figures in runs):
                unmeasured.append(f"{test}: no {key} figure")
                continue
            values = sorted({value for _, figures in runs for value in figures[key].split("..")})
            add(f"{label}: {text}", " to ".join(values), "exactly 1", values == ["1.00"])

    for (kind, _), (gain, share, passed, output) in zip((("static", 1), ("pan", 2)), noise_results):
        if not passed:
            failed_runs.append(f"{kind} sequence")
            print(f"{kind} sequence:\n" + output.strip()[-2000:])
        if gain is None:
            unmeasured.append(f"no PSNR gain measured on the {kind} sequence")
        else:
            target = PSNR_GAIN_STATIC if kind == "static" else PSNR_GAIN_PAN
            add(f"luma PSNR gain after 8 frames, {kind} scene, sigma 8", f"{gain:.2f} dB", f"at least {target} dB",
                gain >= target)
        if kind == "pan":
            if share is None:
                unmeasured.append("no true vector share measured on the pan")
            else:
                add("textured blocks on the true vector (3, 1) from the fourth frame", f"{share:.1f}%",
                    f"at least {TRUE_VECTOR_SHARE}%", share >= TRUE_VECTOR_SHARE)

    table = [("figure", "measured", "target", "result")] + rows
    widths = [max(len(row[column]) for row in table) for column in range(4)]
    for row in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for problem in unmeasured:
        print(f"tnr targets: cannot measure: {problem}")
    for figure in missed:
        print(f"tnr targets: target missed: {figure}")
    for name in failed_runs:
        print(f"tnr targets: run failed: {name}")
    print(f"tnr targets: {len(rows) - len(missed)} of {len(rows)} targets met, {len(unmeasured)} not measured")
    if unmeasured:
        return 2
    return 1 if missed or failed_runs else 0


if __name__ == "__main__":
    sys.exit(main())
