#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutate  # noqa: E402

ROOT = mutate.ROOT
TIME_LIMIT_SECONDS = 1800
CI_TIME_LIMIT_SECONDS = 600
POLL_SECONDS = 2
MAX_WAIVERS = 2

# a check, an assertion or a testbench watchdog stopped the test
KILL_PATTERNS = [
    re.compile(pattern, re.MULTILINE)
    for pattern in (
        r"Assertion failed",
        r"assertion failures reported",
        r"%Fatal",
        r"^FAIL\b",
        r"^- FAIL\b",
        r"^\s*\S+: stopped \(",
        r"^(host|stream_in|stream_out|window) [^:\n]*: error: ",
        r"^fetch: failed ",
        r"^(fetch|scalar): \d+ passed, [1-9]\d* failed",
        r"^[a-z_]+ [A-Z][A-Z_]*=?\d+[^:\n]*: \d+ passed, [1-9]\d* failed",
        r"^- fail cycle \d+: ",
        r"^tnr_motion: FAIL, [1-9]\d* failed checks",
    )
]

# the simulator or the C++ compiler refused the copy
BUILD_PATTERNS = [
    re.compile(pattern, re.MULTILINE)
    for pattern in (
        r"%Error: Exiting due to",
        r"%Error(-\w+)?: \S+\.(sv|svh|v|vlt):\d+:\d+:",
        r"%Warning-\w+: \S+\.(sv|svh|v):\d+:\d+:",
        r"^\S+\.(cpp|h|c):\d+:\d+: error:",
        r"build failed",
    )
]

NOT_RUN = ("not applied", "build error", "time-out", "error")
RESULTS = ("killed", "equivalent", "survived", "not proved", "waived") + NOT_RUN
PROOF_COLUMNS = ["id", "top", "unmatched", "strategy", "depth", "reason"]
OPEN_GATE = "dv/formal/sby/fbd_clock_gate_open.sv"


def read_reasons(path, columns, ids):
    if not os.path.exists(path):
        raise SystemExit(f"error: {path} is missing")
    with open(path, newline="", encoding="utf-8") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != columns:
            raise SystemExit(f"error: {path}: columns must be {','.join(columns)}")
        rows = {row["id"]: row for row in reader}
    for row in rows.values():
        if row["id"] not in ids or not (row["reason"] or "").strip():
            raise SystemExit(f"error: {path}: row {row['id']} has no mutant or no reason")
    return rows


def check_committed(path):
    relative = os.path.relpath(path, ROOT)
    tracked = subprocess.run(["git", "-C", ROOT, "ls-files", "--error-unmatch", relative], capture_output=True)
    if tracked.returncode != 0:
        raise SystemExit(f"error: {relative} is not committed, and the table must be committed before a run")
    if subprocess.run(["git", "-C", ROOT, "diff", "--quiet", "HEAD", "--", relative]).returncode != 0:
        raise SystemExit(f"error: {relative} differs from the last commit")


def copy_tree(directory, revision, folders=("rtl", "dv")):
    shutil.rmtree(directory, ignore_errors=True)
    if revision:
        mutate.export_tree(directory, revision, folders)
        return
    ignore = shutil.ignore_patterns("__pycache__", "obj_dir", "*.vcd", "*.fst")
    for folder in folders:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(directory, folder), ignore=ignore)


def read_logs(directory, name):
    text = []
    for path in sorted(glob.glob(os.path.join(directory, "build", "**", name), recursive=True)):
        with open(path, encoding="utf-8", errors="replace") as handle:
            text.append(handle.read())
    return "\n".join(text)


def killed(directory, output):
    runs = output + "\n" + read_logs(directory, "run.log")
    return any(pattern.search(runs) for pattern in KILL_PATTERNS)


def classify(directory, output):
    if killed(directory, output):
        return "killed"
    builds = output + "\n" + read_logs(directory, "build.log")
    if any(pattern.search(builds) for pattern in BUILD_PATTERNS):
        return "build error"
    return "error"


def read_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def run_command(command, directory, log_name, arguments, watch):
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["BUILD_ROOT"] = "build"
    log_path = os.path.join(directory, log_name)
    deadline = time.monotonic() + arguments.time_limit
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"$ {command}\n")
        log.flush()

        # own process group, so a time-out or an early kill ends the whole test
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=directory,
            env=environment,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        stop = None
        while stop is None:
            try:
                code = process.wait(timeout=POLL_SECONDS)
                break
            except subprocess.TimeoutExpired:
                pass
            if time.monotonic() > deadline:
                stop = "time-out"
            elif watch and killed(directory, read_text(log_path)):
                stop = "killed"
        if stop:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.wait()
            return stop, None
    return None, code


def prove(row, proof, directory, arguments):
    top = proof["top"]
    if not re.search(rf"^module\s+{top}\b", read_text(os.path.join(directory, row["file"])), re.MULTILINE):
        return "not proved", f"{row['file']} does not hold module {top}"
    if re.match(r"\.(enable|test_enable)\s*\(", row["old"]):
        return "not proved", "a clock gate port, which the open gate of the proofs ignores"
    gold = os.path.join(directory, "gold")
    copy_tree(gold, arguments.revision, ("rtl",))
    config = []

    # both sides read the open clock gate of the formal proofs, because the proofs run on one clock and every gated
    # flop keeps its own enable
    for side, tree in (("gold", gold), ("gate", directory)):
        sources = [
            os.path.join(directory, OPEN_GATE) if path == "rtl/common/fbd_clock_gate.sv" else os.path.join(tree, path)
            for path in mutate.unit_sources(row["unit"], tree)
            if path.endswith(".sv")
        ]

        # small arrays become flops, because the write data of a memory is compared even in cycles without a write
        config += [f"[{side}]", f"read_slang {' '.join(sources)} --top {top}", f"prep -top {top}", "memory_map", ""]
    unmatched = [f"{side}-nomatch {name}" for name in proof["unmatched"].split() for side in ("gold", "gate")]
    config += [f"[match {top}]"] + unmatched
    config += ["", f"[strategy {proof['strategy']}]", f"use {proof['strategy']}", f"depth {proof['depth']}"]
    with open(os.path.join(directory, "proof.eqy"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(config) + "\n")

    # both the exit code and the summary line must report the proof
    stop, code = run_command("eqy -f -d proof proof.eqy", directory, "proof.log", arguments, False)
    method = f"eqy {proof['strategy']} depth {proof['depth']}"
    if stop:
        return "time-out", f"{method} stopped after {arguments.time_limit} s"
    if code == 0 and "Successfully proved designs equivalent" in read_text(os.path.join(directory, "proof.log")):
        return "equivalent", method
    return "not proved", f"{method} exit {code}, see proof.log"


def run_row(row, arguments):
    directory = os.path.join(arguments.work, row["id"])
    start = time.monotonic()
    result = {"row": row, "status": None, "detail": "", "seconds": 0.0}

    copy_tree(directory, arguments.revision)
    if row["old"] is not None:
        error = mutate.apply_row(directory, row)
        if error:
            result.update(status="not applied", detail=error)
            return result
        ok, log = mutate.lint_tree(directory, row["unit"], row["file"])
        if not ok:
            with open(os.path.join(directory, "lint.log"), "w", encoding="utf-8") as handle:
                handle.write(log)
            result.update(status="build error", detail="lint, see lint.log", seconds=time.monotonic() - start)
            return result

    stop, code = run_command(row["test"], directory, "test.log", arguments, arguments.first_kill)
    result["seconds"] = time.monotonic() - start
    if stop == "time-out":
        result.update(status="time-out", detail=f"stopped after {arguments.time_limit} s")
    elif stop == "killed":
        result.update(status="killed", detail="stopped at the first failed check")
    elif code == 0 and row["id"] in arguments.proofs:
        result["status"], result["detail"] = prove(row, arguments.proofs[row["id"]], directory, arguments)
        result["seconds"] = time.monotonic() - start
    elif code == 0:
        result["status"] = "survived"
    else:
        result.update(status=classify(directory, read_text(os.path.join(directory, "test.log"))), detail=f"exit {code}")

    # testbench builds of killed rows are large and of no further use
    if arguments.ci and result["status"] == "killed":
        shutil.rmtree(os.path.join(directory, "build"), ignore_errors=True)
    return result


def run_all(rows, arguments):
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = [pool.submit(run_row, row, arguments) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            yield future.result()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "table.csv"))
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv", "mutants", "waivers.csv"))
    parser.add_argument("--proofs", default=os.path.join(ROOT, "dv", "mutants", "proofs.csv"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--time-limit", type=int)
    parser.add_argument("--revision", help="copy rtl/ and dv/ from this commit instead of the working tree")
    parser.add_argument("--ids", help="comma-separated row ids to run")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"), help="folder of the row copies")
    parser.add_argument("--baseline", action="store_true", help="run every test once without a mutant first")
    parser.add_argument("--first-kill", action="store_true", help="stop a test at its first failed check")
    parser.add_argument("--ci", action="store_true", help="--first-kill, a shorter time limit, no builds kept")
    arguments = parser.parse_args()
    arguments.first_kill |= arguments.ci
    arguments.work = os.path.abspath(arguments.work)
    if arguments.time_limit is None:
        arguments.time_limit = CI_TIME_LIMIT_SECONDS if arguments.ci else TIME_LIMIT_SECONDS

    check_committed(os.path.abspath(arguments.table))
    rows = mutate.read_table(arguments.table)
    if not rows:
        raise SystemExit(f"error: {arguments.table} has no rows")
    ids = {row["id"] for row in rows}
    waivers = read_reasons(arguments.waivers, ["id", "reason"], ids)
    proofs = read_reasons(arguments.proofs, PROOF_COLUMNS, ids)
    if len(waivers) > MAX_WAIVERS or set(waivers) & set(proofs):
        raise SystemExit(f"error: at most {MAX_WAIVERS} waivers are allowed, and a proved row is not waived")
    if any(proof["strategy"] not in ("sat", "sby") or not proof["depth"].isdigit() for proof in proofs.values()):
        raise SystemExit(f"error: {arguments.proofs}: the strategy must be sat or sby, with a numeric depth")
    arguments.proofs = proofs
    if arguments.ids:
        wanted = set(arguments.ids.split(","))
        unknown = wanted - ids
        if unknown:
            raise SystemExit(f"error: no mutant {', '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in wanted]

    # every test must pass on the unchanged copy, or its kills mean nothing
    if arguments.baseline:
        # units that share a test, as the top-level temporal denoiser tests are, run it once
        units = {}
        for row in rows:
            units.setdefault(row["test"], set()).add(row["unit"])
        bases = []
        for names, test in sorted((sorted(names), test) for test, names in units.items()):
            directory = f"base_{names[0]}"
            if any(base["id"] == directory for base in bases):
                directory += f"_{len(bases)}"
            bases.append({"id": directory, "unit": ", ".join(names), "old": None, "test": test})
        for outcome in run_all(bases, arguments):
            passed = outcome["status"] == "survived"
            print(f"baseline {outcome['row']['unit']}: {'pass' if passed else 'FAIL'} ({outcome['seconds']:.0f} s)")
            if not passed:
                raise SystemExit(f"error: {outcome['row']['test']} fails without a mutant")

    started = time.monotonic()
    results = []
    for result in run_all(rows, arguments):
        row = result["row"]
        if result["status"] == "survived" and row["id"] in waivers:
            result["status"] = "waived"
        results.append(result)
        print(f"mutant {row['id']}: {result['status']} ({result['seconds']:.0f} s)", flush=True)

    results.sort(key=lambda result: int(result["row"]["id"]))
    print()
    print(f"{'id':>3}  {'unit':7s} {'class':9s} {'result':12s} {'time':>6s}  location")
    for result in results:
        row = result["row"]
        print(
            f"{row['id']:>3}  {row['unit']:7s} {row['class']:9s} {result['status']:12s} "
            f"{result['seconds']:5.0f}s  {row['file']}:{row['line']}  {result['detail']}".rstrip()
        )
        if result["status"] == "waived":
            print(f"     waived: {waivers[row['id']]['reason'].strip()}")
    print(f"wall time {time.monotonic() - started:.0f} s with {arguments.jobs} in parallel")

    counts = {status: sum(result["status"] == status for result in results) for status in RESULTS}
    not_run = sum(counts[status] for status in NOT_RUN)
    survived = counts["survived"] + counts["not proved"] + counts["waived"]
    proved = counts["equivalent"]
    print(f"mutants: {counts['killed']} killed, {proved} equivalent, {survived} survived, {not_run} not run")
    return 0 if survived == counts["waived"] and not_run == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
