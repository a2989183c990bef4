#!/usr/bin/env python3

import argparse
import os
import re
import sys
from collections import Counter

WINDOWS = ("active", "blanking")
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
TARGET_RATIO = 0.10
SOURCE_DEFAULT_LIMIT = 0.01

# OpenSTA writes its debug lines into the redirected report
DEBUG = ("stats:", "power_activity:")

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"
GROUP_ROW = re.compile(rf"^(\w+)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+[0-9.]+%$")
UNIT_ROW = re.compile(rf"^{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+(\S+)$")
SHARES = re.compile(r"^([0-9.]+%\s*)+$")
COUNT_ROW = re.compile(r"^(\w+)\s+(\d+)$")
SOURCE_ROW = re.compile(r"^(\w+) (\w+)$")


class ReportError(Exception):
    pass


def read(build, name):
    path = os.path.join(build, name)
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def table(lines, pattern, name, skip=()):
    rows = []
    for line in lines:
        text = line.strip()
        if not text or text.startswith(skip + DEBUG) or set(text) <= set("-") or SHARES.match(text):
            continue
        match = pattern.match(text)
        if not match:
            raise ReportError(f"cannot parse '{text}' in {name}")
        rows.append(match.groups())
    return rows


def collect(build, window):
    powers = {}
    for variant in ("power", "power_quiet"):
        name = f"{window}.{variant}"
        rows = table(read(build, name), GROUP_ROW, name, skip=("Group", "Power (Watts)", "Power", "Annotated"))
        groups = {row[0]: tuple(float(value) for value in row[1:]) for row in rows if row[0] in GROUPS}
        if set(groups) != set(GROUPS):
            raise ReportError(f"not every group in {name}")
        powers[variant] = groups
    name = f"{window}.units"
    units = {row[4]: tuple(float(value) for value in row[:4])
             for row in table(read(build, name), UNIT_ROW, name, skip=("Internal", "Power", "Annotated"))}
    if not units:
        raise ReportError(f"no unit in {name}")
    name = f"{window}.annotation"
    annotation = {kind: int(count) for kind, count in table(read(build, name), COUNT_ROW, name,
                                                            skip=("Annotated",))}
    if "unannotated" not in annotation or "saif" not in annotation:
        raise ReportError(f"no annotated or unannotated count in {name}")
    name = f"{window}.sources"
    sources = Counter(tuple(row) for row in table(read(build, name), SOURCE_ROW, name))
    if not sources:
        raise ReportError(f"no activity source in {name}")
    return {"powers": powers, "units": units, "annotation": annotation, "sources": sources}


def dynamic(row):
    return row[0] + row[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    arguments = parser.parse_args()

    try:
        activity = read(arguments.build, "activity.txt")
        if not all(any(line.startswith(f"window {window} ") for line in activity) for window in WINDOWS):
            raise ReportError("no window line in activity.txt")
        data = {window: collect(arguments.build, window) for window in WINDOWS}
    except ReportError as error:
        print(f"power report: {error}", file=sys.stderr)
        return 2

    active, blanking = data["active"], data["blanking"]
    ratio = dynamic(blanking["powers"]["power"]["Total"]) / dynamic(active["powers"]["power"]["Total"])
    quiet_ratio = (dynamic(blanking["powers"]["power_quiet"]["Total"])
                   / dynamic(active["powers"]["power_quiet"]["Total"]))

    lines = ["dynamic power (internal and switching) in mW, typical corner, activity from the reference line program",
             "", f"{'group':<16}{'active':>12}{'blanking':>12}"]
    for group in GROUPS:
        lines.append(f"{group:<16}{1e3 * dynamic(active['powers']['power'][group]):>12.4f}"
                     f"{1e3 * dynamic(blanking['powers']['power'][group]):>12.4f}")
    lines.append(f"{'leakage':<16}{1e3 * active['powers']['power']['Total'][2]:>12.4f}"
                 f"{1e3 * blanking['powers']['power']['Total'][2]:>12.4f}")
    lines += ["", f"{'unit':<18}{'active':>12}{'blanking':>12}"]
    for unit, row in active["units"].items():
        other = blanking["units"].get(unit)
        lines.append(f"{unit:<18}{1e3 * dynamic(row):>12.4f}"
                     f"{'none' if other is None else f'{1e3 * dynamic(other):.4f}':>12}")

    lines += ["", "annotation"]
    lines += [f"  {line}" for line in activity]
    failed = []
    for window in WINDOWS:
        counts = data[window]["annotation"]
        total = sum(counts.values())
        lines.append(f"  {window}: OpenSTA annotated {counts['saif']} of {total} pins")
        sources = data[window]["sources"]
        for kind in sorted({kind for kind, _ in sources}):
            origins = {origin: count for (source, origin), count in sources.items() if source == kind}
            lines.append(f"  {window} {kind}: " + ", ".join(f"{origin} {count}" for origin, count in
                                                              sorted(origins.items())))
            if kind in ("register", "clock_gate"):
                defaulted = origins.get("input", 0) + origins.get("unknown", 0)
                if defaulted > SOURCE_DEFAULT_LIMIT * sum(origins.values()):
                    failed.append(f"{window} {kind} outputs at the default activity: {defaulted}")

    lines += ["", f"blanking over active, dynamic: {100 * ratio:.2f}% (target below {100 * TARGET_RATIO:.0f}%)",
              f"the same with unannotated sources at zero activity: {100 * quiet_ratio:.2f}%"]
    if failed:
        lines.append("annotation too sparse, the ratio is not a measurement: " + "; ".join(failed))
    elif max(ratio, quiet_ratio) >= TARGET_RATIO:
        failed.append("blanking power at or above the target")
        lines.append("failed: blanking power at or above the target")
    else:
        lines.append("target met")

    with open(os.path.join(arguments.build, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
