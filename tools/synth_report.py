#!/usr/bin/env python3

import argparse
import json
import os
import re
import sys

CORNERS = ("SS", "FF")
UNITS = (
    "u_core/u_fetch",
    "u_core/u_scalar",
    "u_core/u_vector",
    "u_core/u_window",
    "u_core/u_pixel",
    "u_host",
    "u_stream_in",
    "u_stream_out",
    "u_dmem",
)
OTHER_GROUP = "clk"
PICOSECONDS_PER_SECOND = 1e12

ESTIMATE_PATTERN = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); (.*)$"
)
WORST_PATTERN = re.compile(r"^worst slack (max|min) (-?[0-9.]+)$")
TNS_PATTERN = re.compile(r"^tns (max|min) (-?[0-9.]+)$")
GROUP_PATTERN = re.compile(r"^(\S+)\s+(-?[0-9.]+)$")
SYNTHESIS_ENDPOINT_PATTERN = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
RESULT_PATTERN = re.compile(r"^(worst slack|total negative slack) (-?[0-9.]+)$")
FAILING_PATTERN = re.compile(r"^(\S+) \([^)]*\)\s+-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9.]+) \(VIOLATED\)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def read_json_paths(path):
    text = read_text(path)
    try:
        checks = json.loads(text)["checks"]
    except (ValueError, KeyError) as error:
        raise ReportError(f"cannot parse {path}: {error}") from error
    paths = []
    for check in checks:
        try:
            paths.append(
                {
                    "group": check["path_group"],
                    "start": check["startpoint"],
                    "end": check["endpoint"],
                    "slack": float(check["slack"]) * PICOSECONDS_PER_SECOND,
                }
            )
        except (KeyError, TypeError, ValueError) as error:
            raise ReportError(f"cannot parse a path in {path}: {error}") from error
    return paths


def parse_synthesis(build):
    log = read_text(os.path.join(build, "gatesyn.log"))
    estimate = None
    for line in log.splitlines():
        match = ESTIMATE_PATTERN.search(line)
        if match:
            estimate = {
                "cells": int(match.group(1)),
                "registers": int(match.group(2)),
                "area": float(match.group(3)),
                "timing": match.group(4).strip(),
            }
    if estimate is None:
        raise ReportError("no cell and area line in the synthesis log")
    if "PROOF-001" not in log:
        raise ReportError("no self-check line in the synthesis log")
    estimate["self_check"] = next(
        line.split("self-check:", 1)[1].strip()
        for line in log.splitlines()
        if "PROOF-001" in line
    )
    estimate["clock_out_of_reach"] = "FLOW-042" in log
    return estimate


def unit_of(name):
    parts = name.split("/")
    unit = "/".join(parts[:2]) if parts[0] == "u_core" else parts[0]
    return unit if unit in UNITS else OTHER_GROUP


def parse_synthesis_timing(build):
    results = {}
    for line in read_text(os.path.join(build, "gatesyn_results.txt")).splitlines():
        match = RESULT_PATTERN.match(line.strip())
        if match:
            results[match.group(1)] = float(match.group(2))
    for key in ("worst slack", "total negative slack"):
        if key not in results:
            raise ReportError(f"no {key} in gatesyn_results.txt")
    failing = {}
    path = os.path.join(build, "gatesyn_failing.txt")
    for line in read_text(path).splitlines():
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = SYNTHESIS_ENDPOINT_PATTERN.match(text)
        if not match:
            raise ReportError(f"cannot parse '{text}' in {path}")
        unit = unit_of(match.group(1))
        slack = float(match.group(2))
        count, worst = failing.get(unit, (0, 0.0))
        failing[unit] = (count + 1, min(worst, slack))
    return {
        "worst": results["worst slack"],
        "tns": results["total negative slack"],
        "failing": failing,
    }


def parse_clock_gate(build):
    netlist = read_text(os.path.join(build, "clock_gate", "fbd_clock_gate.v"))
    return "ICGx1_ASAP7_75t_R" in netlist


def parse_worst(path):
    worst = {}
    tns = {}
    for line in read_text(path).splitlines():
        line = line.strip()
        if not line:
            continue
        match = WORST_PATTERN.match(line)
        if match:
            worst[match.group(1)] = float(match.group(2))
            continue
        match = TNS_PATTERN.match(line)
        if match:
            tns[match.group(1)] = float(match.group(2))
            continue
        raise ReportError(f"cannot parse '{line}' in {path}")
    for kind in ("max", "min"):
        if kind not in worst or kind not in tns:
            raise ReportError(f"no {kind} slack in {path}")
    return worst, tns


def parse_groups(path):
    tables = []
    for line in read_text(path).splitlines():
        line = line.strip()
        if not line or line.startswith("---"):
            continue
        if line.split() == ["Group", "Slack"]:
            tables.append({})
            continue
        match = GROUP_PATTERN.match(line)
        if not match or not tables:
            raise ReportError(f"cannot parse '{line}' in {path}")
        tables[-1][match.group(1)] = float(match.group(2))
    if len(tables) != 2:
        raise ReportError(f"expected a setup and a hold table in {path}, found {len(tables)}")
    return {"max": tables[0], "min": tables[1]}


def parse_cells(path):
    counts = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if len(fields) != 2 or not fields[1].isdigit():
            raise ReportError(f"cannot parse '{line}' in {path}")
        counts[fields[0]] = int(fields[1])
    for name in ("total",) + UNITS:
        if name not in counts:
            raise ReportError(f"no cell count for {name} in {path}")
    return counts


def parse_failing(path):
    endpoints = {}
    group = None
    for line in read_text(path).splitlines():
        text = line.strip()
        if not text or text.startswith("---") or text.startswith("Endpoint"):
            continue
        if text.startswith("Required") or text == "No paths found.":
            continue
        if text.startswith("max_delay/setup group "):
            group = text.split()[-1]
            endpoints.setdefault(group, 0)
            continue
        if FAILING_PATTERN.match(text) and group is not None:
            endpoints[group] += 1
            continue
        raise ReportError(f"cannot parse '{text}' in {path}")
    return endpoints


def read_seconds(build, name):
    text = read_text(os.path.join(build, name)).strip()
    if not text.isdigit():
        raise ReportError(f"cannot parse {name}")
    return int(text)


def format_slack(value):
    return f"{value:.1f}"


def collect(build):
    result = {
        "synthesis": parse_synthesis(build),
        "synthesis_timing": parse_synthesis_timing(build),
        "clock_gate_kept": parse_clock_gate(build),
        "corners": {},
    }
    for corner in CORNERS:
        base = os.path.join(build, f"timing_{corner}")
        worst, tns = parse_worst(base + ".worst")
        groups = parse_groups(base + ".groups")
        result["corners"][corner] = {
            "worst": worst,
            "tns": tns,
            "setup_paths": read_json_paths(base + ".setup.json"),
            "hold_paths": read_json_paths(base + ".hold.json"),
            "group_setup_paths": read_json_paths(base + ".groups.setup.json"),
            "group_hold_paths": read_json_paths(base + ".groups.hold.json"),
            "groups": groups,
            "cells": parse_cells(base + ".cells"),
            "failing": parse_failing(base + ".failing"),
        }
        for kind in ("max", "min"):
            for unit in UNITS:
                if unit not in groups[kind]:
                    raise ReportError(f"no {kind} slack for {unit} at {corner}")
        if len(result["corners"][corner]["setup_paths"]) == 0:
            raise ReportError(f"no setup paths at {corner}")
        if len(result["corners"][corner]["hold_paths"]) == 0:
            raise ReportError(f"no hold paths at {corner}")
    start = read_seconds(build, "start_seconds")
    result["synthesis_seconds"] = read_seconds(build, "netlist_seconds") - start
    result["total_seconds"] = read_seconds(build, "timing_seconds") - start
    result["source_version"] = read_text(os.path.join(build, "source_version")).strip()
    return result


def group_label(group):
    return "top and ports" if group == OTHER_GROUP else group


def worst_paths(paths, count):
    return sorted(paths, key=lambda path: path["slack"])[:count]


def write_report(result, top, handle):
    synthesis = result["synthesis"]
    out = handle.write
    out(f"synthesis and timing of {top}, times in ps, clock 2778 ps\n\n")

    out("== synthesis\n")
    out(f"source {result['source_version']}\n")
    out(f"cells {synthesis['cells']}\n")
    out(f"registers {synthesis['registers']}\n")
    out(f"area_um2 {synthesis['area']}\n")
    out(f"estimate {synthesis['timing']}\n")
    out(f"self_check {synthesis['self_check']}\n")
    out(f"clock_out_of_reach {'yes' if synthesis['clock_out_of_reach'] else 'no'}\n")
    out(f"clock_gate_cell_kept {'yes' if result['clock_gate_kept'] else 'no'}\n")
    out(f"synthesis_seconds {result['synthesis_seconds']}\n")
    out(f"total_seconds {result['total_seconds']}\n\n")

    timing = result["synthesis_timing"]
    out("== synthesis timing at SS, ideal clocks, wires by fan-out, before repair\n")
    out(f"worst_setup {format_slack(timing['worst'])}\n")
    out(f"setup_tns {format_slack(timing['tns'])}\n")
    out(f"{'unit':<18}{'failing':>10}{'worst':>10}\n")
    for unit in UNITS + (OTHER_GROUP,):
        count, worst = timing["failing"].get(unit, (0, None))
        out(f"{group_label(unit):<18}{count:>10}{format_slack(worst) if worst is not None else '-':>10}\n")
    out("\n")

    out("== worst slack, netlist timer, ideal clocks, no wire load\n")
    out(f"{'corner':<8}{'setup':>10}{'setup tns':>14}{'hold':>10}{'hold tns':>12}\n")
    for corner in CORNERS:
        data = result["corners"][corner]
        out(
            f"{corner:<8}{format_slack(data['worst']['max']):>10}"
            f"{format_slack(data['tns']['max']):>14}"
            f"{format_slack(data['worst']['min']):>10}"
            f"{format_slack(data['tns']['min']):>12}\n"
        )
    out("\n")

    for corner in CORNERS:
        data = result["corners"][corner]
        for label, key in (("setup", "setup_paths"), ("hold", "hold_paths")):
            out(f"== worst {label} paths at {corner}\n")
            for path in worst_paths(data[key], 10):
                out(f"{format_slack(path['slack']):>10}  {path['start']}  ->  {path['end']}\n")
            out("\n")

    out("== worst slack per unit\n")
    header = f"{'unit':<18}" + "".join(
        f"{corner + ' ' + kind:>12}" for corner in CORNERS for kind in ("setup", "hold")
    )
    out(header + f"{'SS failing':>12}\n")
    for unit in UNITS + (OTHER_GROUP,):
        row = f"{group_label(unit):<18}"
        for corner in CORNERS:
            groups = result["corners"][corner]["groups"]
            for kind in ("max", "min"):
                value = groups[kind].get(unit)
                row += f"{format_slack(value) if value is not None else 'none':>12}"
        row += f"{result['corners']['SS']['failing'].get(unit, 0):>12}"
        out(row + "\n")
    out("\n")

    out("== worst setup path per unit at SS\n")
    for path in result["corners"]["SS"]["group_setup_paths"]:
        out(
            f"{group_label(path['group']):<18}{format_slack(path['slack']):>10}  "
            f"{path['start']}  ->  {path['end']}\n"
        )
    out("\n")

    out("== worst hold path per unit at FF\n")
    for path in result["corners"]["FF"]["group_hold_paths"]:
        out(
            f"{group_label(path['group']):<18}{format_slack(path['slack']):>10}  "
            f"{path['start']}  ->  {path['end']}\n"
        )
    out("\n")

    out("== cells per unit\n")
    cells = result["corners"]["SS"]["cells"]
    for name in UNITS:
        out(f"{name:<18}{cells[name]:>10}\n")
    out(f"{'rest of the top':<18}{cells['total'] - sum(cells[name] for name in UNITS):>10}\n")
    out(f"{'total':<18}{cells['total']:>10}\n")


def summary_lines(result):
    lines = []
    for corner in CORNERS:
        data = result["corners"][corner]
        lines.append(
            f"{corner} netlist timer: worst setup slack {format_slack(data['worst']['max'])} ps, "
            f"worst hold slack {format_slack(data['worst']['min'])} ps"
        )
    synthesis = result["synthesis"]
    lines.append(
        f"cells {synthesis['cells']}, registers {synthesis['registers']}, "
        f"area {synthesis['area']} um2, {result['total_seconds']} s"
    )
    lines.append(f"synthesis estimate: {synthesis['timing']}")
    timing = result["synthesis_timing"]
    failing = sum(count for count, _ in timing["failing"].values())
    lines.append(
        f"synthesis timer at SS with wires by fan-out: worst setup slack "
        f"{format_slack(timing['worst'])} ps, {failing} endpoints below zero"
    )
    lines.append(f"clock gate cell kept: {'yes' if result['clock_gate_kept'] else 'no'}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    arguments = parser.parse_args()

    try:
        result = collect(arguments.build)
    except ReportError as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 2

    with open(os.path.join(arguments.build, "report.txt"), "w", encoding="utf-8") as handle:
        write_report(result, arguments.top, handle)

    lines = summary_lines(result)
    failed = [
        f"{corner} {label}"
        for corner in CORNERS
        for label, kind in (("setup", "max"), ("hold", "min"))
        if result["corners"][corner]["worst"][kind] < 0
    ]
    if not result["clock_gate_kept"]:
        failed.append("clock gate cell")
    lines.append("timing met at both corners" if not failed else "failed: " + ", ".join(failed))
    with open(os.path.join(arguments.build, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"report in {os.path.join(arguments.build, 'report.txt')}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
