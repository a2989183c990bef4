#!/usr/bin/env python3

import argparse
import os
import re
import sys

WINDOWS = ("active", "blanking")
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
TARGET_RATIO = 0.10

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"
GROUP_ROW = re.compile(rf"^(\w+)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+[0-9.]+%$")
UNIT_ROW = re.compile(rf"^{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+(\S+)$")
SHARES = re.compile(r"^([0-9.]+%\s*)+$")
COUNT_ROW = re.compile(r"^(\w+)\s+(\d+)$")
WINDOW_ROW = re.compile(r"^(active|blanking) line (\d+) first (\d+) cycles (\d+) output_beats (\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def table(path, pattern, skip):
    rows = []
    for line in read(path):
        text = line.strip()
        if not text or text.startswith(skip) or set(text) <= set("-") or SHARES.match(text):
            continue
        match = pattern.match(text)
        if not match:
            raise ReportError(f"cannot parse '{text}' in {path}")
        rows.append(match.groups())
    return rows


def collect(build, window):
    base = os.path.join(build, window)
    rows = table(f"{base}.power", GROUP_ROW, ("Group", "Power (Watts)", "Power"))
    groups = {row[0]: [float(value) for value in row[1:]] for row in rows if row[0] in GROUPS}
    if set(groups) != set(GROUPS):
        raise ReportError(f"not every group in {base}.power")
    units = {row[4]: [float(value) for value in row[:4]]
             for row in table(f"{base}.units", UNIT_ROW, ("Internal", "Power"))}
    if not units:
        raise ReportError(f"no unit in {base}.units")
    annotation = {kind: int(count) for kind, count in table(f"{base}.annotation", COUNT_ROW, ("Annotated",))}
    if "saif" not in annotation:
        raise ReportError(f"no annotated count in {base}.annotation")
    return groups, units, annotation


def dynamic(row):
    return row[0] + row[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--windows", required=True)
    arguments = parser.parse_args()

    try:
        windows = {}
        for line in read(arguments.windows):
            match = WINDOW_ROW.match(line)
            if not match:
                raise ReportError(f"cannot parse '{line}' in {arguments.windows}")
            windows[match.group(1)] = [int(value) for value in match.groups()[1:]]
        if set(windows) != set(WINDOWS):
            raise ReportError(f"not both windows in {arguments.windows}")
        if windows["blanking"][3] != 0:
            raise ReportError("output beats fall in the blanking window, so it is not in the wfl wait")
        data = {window: collect(arguments.build, window) for window in WINDOWS}
    except ReportError as error:
        print(f"power report: {error}", file=sys.stderr)
        return 2

    (active, active_units, _), (blanking, blanking_units, _) = data["active"], data["blanking"]
    ratio = dynamic(blanking["Total"]) / dynamic(active["Total"])

    lines = ["dynamic power (internal and switching) in mW, typical corner, activity of the netlist run", ""]
    for window in WINDOWS:
        line, first, cycles, beats = windows[window]
        lines.append(f"{window} window: cycles {first} to {first + cycles - 1} ({cycles} cycles) at output line "
                     f"{line}, {beats} output beats")
    lines += ["", f"{'group':<16}{'active':>12}{'blanking':>12}"]
    for group in GROUPS:
        lines.append(f"{group:<16}{1e3 * dynamic(active[group]):>12.4f}{1e3 * dynamic(blanking[group]):>12.4f}")
    lines.append(f"{'leakage':<16}{1e3 * active['Total'][2]:>12.4f}{1e3 * blanking['Total'][2]:>12.4f}")
    lines += ["", f"{'unit':<18}{'active':>12}{'blanking':>12}"]
    for unit, row in active_units.items():
        other = blanking_units.get(unit)
        lines.append(f"{unit:<18}{1e3 * dynamic(row):>12.4f}"
                     f"{'none' if other is None else f'{1e3 * dynamic(other):.4f}':>12}")
    lines.append("")
    for window in WINDOWS:
        counts = data[window][2]
        lines.append(f"{window}: " + ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items())) +
                     " pins")

    lines += ["", f"active {1e3 * dynamic(active['Total']):.4f} mW, blanking {1e3 * dynamic(blanking['Total']):.4f} mW, "
              f"blanking over active {100 * ratio:.2f}% (target below {100 * TARGET_RATIO:.0f}%)"]
    lines.append("target met" if ratio < TARGET_RATIO else "failed: blanking power at or above the target")

    with open(os.path.join(arguments.build, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if ratio < TARGET_RATIO else 1


if __name__ == "__main__":
    sys.exit(main())
