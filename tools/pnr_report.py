#!/usr/bin/env python3

import argparse
import json
import os
import re
import sys

from report_units import split_unit

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SUMMARY_KEYS = ("nets_routed", "nets_unrouted", "cells", "cell_area", "macros", "macro_area", "physical_cells",
                "clock_gates", "core_area", "utilization")

SUMMARY = re.compile(r"^(\w+) (\S+)$")
DRC_HEADER = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = re.compile(r"^(srcs:|congestion information:|bbox = |comment:)")
ROUTER_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
SYNTH_CELL = re.compile(r"^\s*(fakeram\w+|fakeregfile\w+|ICG\w+) \S+\s+\($", re.MULTILINE)
FAILING_ENDPOINT = re.compile(r"^(\S+) (-[0-9.]+)$")
TREE_PINS = re.compile(r"^pins (\d+)$")
TREE_DEPTH = re.compile(r"^depth (\d+) (\d+)$")
TREE_INSERTION = re.compile(r"^insertion (\w+) (\d+) (-?[0-9.]+) (-?[0-9.]+)$")
VERDICT = re.compile(r"\[eqcheck\] Verdict: (.*)$")
LIMIT_KIND = re.compile(r"^(max|min) (slew|capacitance|fanout)$")
LIMIT_HEAD = re.compile(r"^(Pin|-+)(\s|$)")
LIMIT_VIOLATOR = re.compile(r"^(\S+)\s+-?[0-9.]+\s+-?[0-9.]+\s+(-[0-9.]+) \(VIOLATED\)$")
FALLBACK = "Falling back to global route-based estimates"


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def summary(reports):
    values = {}
    unrouted = []
    for line in read(os.path.join(reports, "6_summary.txt")).splitlines():
        match = SUMMARY.match(line.strip())
        if not match:
            raise ReportError(f"cannot parse '{line}' in 6_summary.txt")
        key, value = match.groups()
        if key == "unrouted":
            unrouted.append(value)
        elif key in SUMMARY_KEYS:
            try:
                values[key] = float(value)
            except ValueError as error:
                raise ReportError(f"cannot parse '{line}' in 6_summary.txt") from error
        else:
            raise ReportError(f"unknown key '{key}' in 6_summary.txt")
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in 6_summary.txt")
    return values, unrouted


def worst_paths(reports, corner, check, kind="paths", suffix=""):
    name = f"6_{kind}_{corner}_{check}{suffix}.json"
    try:
        found = [{"start": path["startpoint"], "end": path["endpoint"], "slack": float(path["slack"]) * 1e12}
                 for path in json.loads(read(os.path.join(reports, name)))["checks"]]
    except (ValueError, KeyError, TypeError) as error:
        raise ReportError(f"cannot parse {name}: {error}") from error
    if not found:
        raise ReportError(f"no path in {name}")
    return sorted(found, key=lambda path: path["slack"])


def failing_endpoints(reports, corner, check):
    name = f"6_reset_assertion_{corner}_{check}_failing.txt"
    found = []
    for line in read(os.path.join(reports, name)).splitlines():
        match = FAILING_ENDPOINT.match(line.strip())
        if not match:
            raise ReportError(f"cannot parse '{line}' in {name}")
        found.append((match.group(1), float(match.group(2))))
    return found


def unit_and_block(endpoint):
    found = split_unit(endpoint)
    if found:
        unit, below = found
        return unit, re.split(r"[.$\[]", below[0])[0] if len(below) > 1 else "ports"
    parts = endpoint.split("/")
    return ("top level", re.split(r"[.$\[]", parts[0])[0]) if len(parts) > 1 else ("output ports", endpoint)


def core_reset_tree(reports):
    name = "6_core_reset_tree.txt"
    tree = {"insertion": {}}
    for line in read(os.path.join(reports, name)).splitlines():
        text = line.strip()
        pins, depth, insertion = TREE_PINS.match(text), TREE_DEPTH.match(text), TREE_INSERTION.match(text)
        if pins:
            tree["pins"] = int(pins.group(1))
        elif depth:
            tree["depth"] = (int(depth.group(1)), int(depth.group(2)))
        elif insertion:
            corner, count, low, high = insertion.groups()
            tree["insertion"][corner] = (int(count), float(low), float(high))
        else:
            raise ReportError(f"cannot parse '{line}' in {name}")
    missing = [key for key in ("pins", "depth") if key not in tree] + \
        [corner for corner in CORNERS if corner not in tree["insertion"]]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in {name}")
    return tree


def limit_violations(reports, corner):
    name = f"6_limits_{corner}.txt"
    lines = [line.strip() for line in read(os.path.join(reports, name)).splitlines() if line.strip()]
    if not lines or lines[-1] != "limits done":
        raise ReportError(f"no closing line in {name}")
    found = {}
    kind = None
    for text in lines[:-1]:
        heading, violator = LIMIT_KIND.match(text), LIMIT_VIOLATOR.match(text)
        if heading:
            kind = text
        elif violator and kind:
            found.setdefault(kind, []).append((float(violator.group(2)), violator.group(1)))
        elif not LIMIT_HEAD.match(text):
            raise ReportError(f"cannot parse '{text}' in {name}")
    return found


def setup_findings(reports):
    name = "6_check_setup.txt"
    lines = [line.strip() for line in read(os.path.join(reports, name)).splitlines() if line.strip()]
    if not lines or lines[-1] != "check_setup done":
        raise ReportError(f"no closing line in {name}")
    return lines[:-1]


def extracted(results, logs):
    read(os.path.join(results, "6_final.spef"))
    if FALLBACK in read(os.path.join(logs, "6_report.log")):
        raise ReportError("the final report timed global route estimates, not extracted wires")


def router_violations(reports, logs):
    types = {}
    for line in read(os.path.join(reports, "5_route_drc.rpt")).splitlines():
        text = line.strip()
        if not text:
            continue
        header = DRC_HEADER.match(text)
        if header:
            types[header.group(1)] = types.get(header.group(1), 0) + 1
        elif not DRC_DETAIL.match(text):
            raise ReportError(f"cannot parse '{text}' in 5_route_drc.rpt")
    counts = ROUTER_VIOLATIONS.findall(read(os.path.join(logs, "5_2_route.log")))
    if not counts:
        raise ReportError("no violation count in 5_2_route.log")
    if int(counts[-1]) != sum(types.values()):
        raise ReportError(f"5_2_route.log ends with {counts[-1]} violations, 5_route_drc.rpt lists "
                          f"{sum(types.values())}")
    return types


def synthesized_cells(netlist):
    counts = {"macros": 0, "clock_gates": 0}
    for name in SYNTH_CELL.findall(read(netlist)):
        counts["clock_gates" if name.startswith("ICG") else "macros"] += 1
    return counts


def equivalence(build):
    folder = os.path.join(build, "eqcheck")
    status_text = read(os.path.join(folder, "status")).strip()
    if not status_text.isdigit():
        raise ReportError(f"cannot parse the eqcheck status '{status_text}'")
    verdicts = [match.group(1) for match in map(VERDICT.search, read(os.path.join(folder, "run.log")).splitlines())
                if match]
    if not verdicts:
        raise ReportError("no verdict in eqcheck/run.log")
    return int(status_text), verdicts[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--no-equivalence", action="store_true",
                        help="report the layout without the equivalence check, which then counts as not run")
    parser.add_argument("--no-core-reset", action="store_true",
                        help="the top has no soft reset through clear pins, so no assertion paths or reset tree")
    arguments = parser.parse_args()

    flow = os.path.join(arguments.build, "flow")
    reports = os.path.join(flow, "reports", "asap7", arguments.top, "base")
    logs = os.path.join(flow, "logs", "asap7", arguments.top, "base")
    lines = []
    failures = []
    failing_paths = []
    try:
        values, unrouted = summary(reports)
        paths = {(corner, check): worst_paths(reports, corner, check) for corner in CORNERS for check in CHECKS}
        data_pins = {(corner, check): worst_paths(reports, corner, check, suffix="_no_clear_arcs")
                     for corner in CORNERS for check in CHECKS}
        core_reset = not arguments.no_core_reset
        resets = {(corner, check): worst_paths(reports, corner, check, kind="reset_assertion")
                  for corner in CORNERS for check in CHECKS} if core_reset else {}
        reset_texts = {(corner, check): read(os.path.join(reports, f"6_reset_assertion_{corner}_{check}.txt"))
                       for corner in CORNERS for check in CHECKS} if core_reset else {}
        failing = {(corner, check): failing_endpoints(reports, corner, check)
                   for corner in CORNERS for check in CHECKS} if core_reset else {}
        tree = core_reset_tree(reports) if core_reset else None
        extracted(os.path.join(flow, "results", "asap7", arguments.top, "base"), logs)
        limits = {corner: limit_violations(reports, corner) for corner in CORNERS}
        constraint_findings = setup_findings(reports)
        violations = router_violations(reports, logs)
        synthesized = synthesized_cells(os.path.join(arguments.build, "synth", f"{arguments.top}.v"))
        status, verdict = (None, "not run") if arguments.no_equivalence else equivalence(arguments.build)
        source = read(os.path.join(arguments.build, "synth", "source_version")).strip()
        start = int(read(os.path.join(flow, "start_seconds")))
        end = int(read(os.path.join(flow, "end_seconds")))
        for key, found in failing.items():
            if bool(found) != (resets[key][0]["slack"] < 0):
                raise ReportError(f"the worst core reset assertion slack at {key[0]} {key[1]} is "
                                  f"{resets[key][0]['slack']:.1f} ps, and {len(found)} endpoints are listed as failing")
    except (ReportError, ValueError) as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 2

    lines.append(f"{arguments.top}, source {source}, layout {end - start} s")
    lines.append("")
    lines.append(f"{'corner':6} {'check':5} {'slack ps':>9}  start -> end")
    for (corner, check), found in paths.items():
        worst = found[0]
        lines.append(f"{corner:6} {check:5} {worst['slack']:9.1f}  {worst['start']} -> {worst['end']}")
        if worst["slack"] < 0:
            failures.append(f"{check} slack {worst['slack']:.1f} ps at {corner}")
    lines.append("")
    lines.append("worst slack with the preset and clear arcs off, and the change when they are on")
    for (corner, check), found in data_pins.items():
        before = found[0]["slack"]
        lines.append(f"{corner:6} {check:5} {before:9.1f}  {paths[(corner, check)][0]['slack'] - before:+.1f}")
    lines.append("")
    lines.append("core reset assertion, from the request register through the clear arcs" if core_reset
                 else "no core soft reset through clear pins")
    for (corner, check), found in resets.items():
        worst = found[0]
        lines.append(f"{corner:6} {check:5} {worst['slack']:9.1f}  {worst['start']} -> {worst['end']}")
        if worst["slack"] < 0:
            failures.append(f"core reset assertion {check} slack {worst['slack']:.1f} ps at {corner}")
            failing_paths.append(reset_texts[(corner, check)])
    if tree:
        lines.append("")
        lines.append(f"core reset tree: {tree['pins']} asynchronous pins, {tree['depth'][0]} to {tree['depth'][1]} "
                     f"buffer and inverter levels below the synchronizer")
        for corner in CORNERS:
            count, low, high = tree["insertion"][corner]
            lines.append(f"  {corner} assertion delay from the synchronizer output {low:.1f} to {high:.1f} ps "
                         f"over {count} pins on an assertion path")
    failing_lines = []
    for (corner, check), found in failing.items():
        if not found:
            continue
        groups = {}
        for endpoint, slack in found:
            groups.setdefault(unit_and_block(endpoint), []).append((slack, endpoint))
        lines.append(f"core reset assertion endpoints failing {check} at {corner}: {len(found)}")
        for (unit, block), members in sorted(groups.items(), key=lambda item: min(item[1])):
            lines.append(f"  {unit:16} {block:24} {len(members):6} worst {min(members)[0]:.1f}")
        failing_lines.append(f"core reset assertion endpoints failing {check} at {corner}, by unit")
        for unit in sorted({unit for unit, _ in groups}):
            failing_lines.append(f"  {unit}")
            members = sorted(member for (owner, _), found_members in groups.items() if owner == unit
                             for member in found_members)
            failing_lines.extend(f"    {slack:9.1f}  {endpoint}" for slack, endpoint in members)
        failing_lines.append("")
    lines.append("")
    for corner in CORNERS:
        counts = ", ".join(f"{kind} {len(found)} (worst {min(found)[0]:.1f} at {min(found)[1]})"
                           for kind, found in sorted(limits[corner].items()))
        lines.append(f"limit violations at {corner}: {counts if counts else 'none'}")
        for kind, found in limits[corner].items():
            failures.append(f"{len(found)} {kind} violations at {corner}")
    lines.append(f"constraint check: {len(constraint_findings)} findings" if constraint_findings
                 else "constraint check: no finding")
    lines.extend(f"  {text}" for text in constraint_findings[:20])
    if constraint_findings:
        failures.append("constraint check findings")
    lines.append(f"router violations {sum(violations.values())}"
                 + "".join(f", {name} {count}" for name, count in sorted(violations.items())))
    lines.append(f"nets routed {values['nets_routed']:.0f}, unrouted {values['nets_unrouted']:.0f}")
    lines.extend(f"  unrouted {name}" for name in unrouted)
    lines.append(f"cells {values['cells']:.0f}, area {values['cell_area']:.1f} um2")
    lines.append(f"macros {values['macros']:.0f}, area {values['macro_area']:.1f} um2")
    lines.append(f"clock gates {values['clock_gates']:.0f}")
    lines.append(f"fill, decap and tap cells {values['physical_cells']:.0f}")
    lines.append(f"core {values['core_area']:.1f} um2, utilization {100 * values['utilization']:.1f}%")
    lines.append("equivalence not run (--no-equivalence)" if status is None else f"equivalence exit {status}: {verdict}")

    if sum(violations.values()):
        failures.append(f"{sum(violations.values())} router violations")
    if values["nets_unrouted"]:
        failures.append(f"{values['nets_unrouted']:.0f} unrouted nets")
    for key, name in (("macros", "macros"), ("clock_gates", "clock gates")):
        if values[key] != synthesized[key]:
            failures.append(f"{values[key]:.0f} {name} in the layout against {synthesized[key]} in the netlist")
    if status is None:
        failures.append("equivalence not checked")
    elif status != 0:
        failures.append(f"equivalence exit {status}")

    report = "\n".join(lines + [""] + failing_paths + failing_lines
                       + [f"FAIL {failure}" for failure in failures]) + "\n"
    with open(os.path.join(arguments.build, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(report)
    print(report, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
