#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import time

TIME_LIMIT_SECONDS = 900
TAIL_LINES = 40
LINE_PATTERN = re.compile(r"^(xfail\s+)?([A-Za-z0-9_.-]+)\s*:\s*(\S.*)$")


def read_lists(list_dir):
    tests = []
    errors = []
    names = set()
    for path in sorted(glob.glob(os.path.join(list_dir, "*.txt"))):
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, start=1):
                text = line.strip()
                if not text or text.startswith("#"):
                    continue
                match = LINE_PATTERN.match(text)
                if not match:
                    errors.append(f"{path}:{number}: cannot parse '{text}'")
                    continue
                name = match.group(2)
                if name in names:
                    errors.append(f"{path}:{number}: test '{name}' is listed twice")
                    continue
                names.add(name)
                tests.append(
                    {
                        "name": name,
                        "command": match.group(3),
                        "expect_fail": match.group(1) is not None,
                    }
                )
    return tests, errors


def run_one(test, build_root, log_dir, time_limit):
    log_path = os.path.join(log_dir, test["name"] + ".log")
    environment = dict(os.environ, BUILD_ROOT=build_root)
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"$ {test['command']}\n")
        log.flush()
        # own process group, so a time-out ends the whole command tree
        process = subprocess.Popen(
            test["command"],
            shell=True,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            env=environment,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=time_limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
        if timed_out:
            log.write(f"\ntime-out after {time_limit} s\n")
    return {
        "test": test,
        "passed": code == 0,
        "timed_out": timed_out,
        "code": code,
        "seconds": time.monotonic() - start,
        "log": log_path,
    }


def tail(path, lines):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.readlines()[-lines:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", default=os.environ.get("BUILD_ROOT", "build/make"))
    parser.add_argument("--lists", default="dv/tests/lists")
    parser.add_argument("--time-limit", type=int, default=TIME_LIMIT_SECONDS)
    parser.add_argument("names", nargs="*", help="run only these tests")
    arguments = parser.parse_args()

    build_root = os.path.abspath(arguments.build)
    log_dir = os.path.join(build_root, "logs")
    os.makedirs(log_dir, exist_ok=True)

    tests, errors = read_lists(arguments.lists)
    for error in errors:
        print(f"error: {error}")
    if arguments.names:
        unknown = set(arguments.names) - {test["name"] for test in tests}
        for name in sorted(unknown):
            errors.append(f"no test named '{name}'")
            print(f"error: no test named '{name}'")
        tests = [test for test in tests if test["name"] in arguments.names]

    passed = failed = xfail = xpass = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = [
            pool.submit(run_one, test, build_root, log_dir, arguments.time_limit)
            for test in tests
        ]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            test = result["test"]
            if test["expect_fail"]:
                status = "XPASS" if result["passed"] else "XFAIL"
                if result["passed"]:
                    xpass += 1
                else:
                    xfail += 1
            elif result["passed"]:
                status = "PASS"
                passed += 1
            else:
                status = "TIMEOUT" if result["timed_out"] else "FAIL"
                failed += 1
            print(f"{status:8s} {test['name']} ({result['seconds']:.1f} s)", flush=True)
            if status in ("FAIL", "TIMEOUT"):
                print(f"--- {result['log']} (last {TAIL_LINES} lines)")
                sys.stdout.writelines(tail(result["log"], TAIL_LINES))
                print("---", flush=True)

    # list errors count as failures, and so does an empty run
    failed += len(errors)
    if passed + failed + xfail + xpass == 0:
        print("error: no test ran")
        failed = 1
    if xfail or xpass:
        print(f"known failures: {xfail} xfail, {xpass} xpass")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
