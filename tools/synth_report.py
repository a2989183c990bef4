#!/usr/bin/env python3

import argparse
import json
import os
import re
import sys

from report_units import CORE_UNITS, split_unit

CORNERS = ("SS", "FF")
UNITS = CORE_UNITS
REST = "clk"
STALL_PATH = True
CORE_RESET = True
STALL_SHARE_LIMIT = 0.25

# the timers and what each takes for clocks and wires
OPENSTA = "OpenSTA, ideal clocks and reset nets, pin loads, no wires, preset and clear arcs, recovery and removal on"
OPENSTA_DATA_PINS = "OpenSTA, ideal clocks, pin loads, no wires, preset and clear arcs off"
GATESYN = "gatesyn report_checks at SS, ideal clocks, a wire load per sink scaled by the netlist area, no wire delay"
ESTIMATE = "gatesyn layout estimate at SS (FLOW-040), placed wires, clock tree and port buffers"

ESTIMATE_LINE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); (.*)$")
SELF_CHECK = re.compile(r"\[PROOF-001\] self-check: (.*)$")
RESULT = re.compile(r"^(worst slack|total negative slack) (-?[0-9.]+)$")
SYNTHESIS_ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from \S+$")
WORST = re.compile(r"^(worst slack|tns) (max|min) (-?[0-9.]+)$")
FAILING = re.compile(r"^(max_delay/setup group (\S+)|\S+ \([^)]*\)(\s+-?[0-9.]+){3} \(VIOLATED\))$")
COUNT = re.compile(r"^(\S+) (\d+)$")
GATE = re.compile(r"^(period ([0-9.]+)|cell (\S+) (\S+))$")
GROUP = re.compile(r"^(\S+)\s+(-?[0-9.]+|Slack)$")
STALL = re.compile(r"^\s*(Startpoint: (\S+)|Endpoint: (\S+)|(-?[0-9.]+)\s+slack \((MET|VIOLATED)\))$", re.MULTILINE)
IDEAL_RESET = re.compile(r"^(\S+) (\S+) (\d+)$")
RESET_PATH = re.compile(r"^Path Type: (max|min)$.*?^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", re.MULTILINE | re.DOTALL)
WRAPPER_CELL = re.compile(r"^\s*(ICG\w+) u_icg \(", re.MULTILINE)


class ReportError(Exception):
    pass


def read(build, name):
    path = os.path.join(build, name)
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def parse(build, name, pattern, skip=()):
    matches = []
    for line in read(build, name).splitlines():
        text = line.strip()
        if text and not text.startswith(skip):
            match = pattern.match(text)
            if not match:
                raise ReportError(f"cannot parse '{text}' in {name}")
            matches.append(match)
    return matches


def paths(build, name):
    try:
        found = [{"group": check["path_group"], "start": check["startpoint"], "end": check["endpoint"],
                  "slack": float(check["slack"]) * 1e12} for check in json.loads(read(build, name))["checks"]]
    except (ValueError, KeyError, TypeError) as error:
        raise ReportError(f"cannot parse {name}: {error}") from error
    if not found:
        raise ReportError(f"no path in {name}")
    return found


def unit_of(name):
    found = split_unit(name, UNITS)
    return found[0] if found else REST


def collect_synthesis(build):
    log = read(build, "gatesyn.log").splitlines()
    estimates = [match for match in map(ESTIMATE_LINE.search, log) if match]
    checks = [match for match in map(SELF_CHECK.search, log) if match]
    if not estimates or not checks:
        raise ReportError("no cell and area line or no self-check line in the synthesis log")
    results = dict(match.groups() for match in map(RESULT.match, read(build, "gatesyn_results.txt").splitlines())
                   if match)
    if len(results) != 2:
        raise ReportError("no worst or total negative slack in gatesyn_results.txt")
    slacks = [float(match.group(2)) for match in parse(build, "gatesyn_checks.txt", SYNTHESIS_ENDPOINT, skip="#")]
    if not slacks:
        raise ReportError("no endpoint in gatesyn_checks.txt")
    if abs(min(slacks) - float(results["worst slack"])) > 0.001:
        raise ReportError("the worst slack of gatesyn_checks.txt differs from that of gatesyn_results.txt")
    failing = {}
    # report_checks prints this one line, and nothing else, when no endpoint is below zero
    lines = [line.strip() for line in read(build, "gatesyn_failing.txt").splitlines() if line.strip()]
    endpoints = [] if lines == ["no path is found"] else parse(build, "gatesyn_failing.txt", SYNTHESIS_ENDPOINT,
                                                                skip="#")
    for match in endpoints:
        count, worst = failing.get(unit_of(match.group(1)), (0, 0.0))
        failing[unit_of(match.group(1))] = (count + 1, min(worst, float(match.group(2))))
    wrapper = WRAPPER_CELL.search(read(build, "clock_gate/fbd_clock_gate.v"))
    times = [read(build, f"{name}_seconds").strip() for name in ("start", "netlist", "timing")]
    if not all(text.isdigit() for text in times):
        raise ReportError("cannot parse the run times")
    cells, registers, area, estimate = estimates[-1].groups()
    return {"source": read(build, "source_version").strip(), "cells": cells, "registers": registers,
            "area_um2": area, "estimate": estimate.strip(), "self_check": checks[-1].group(1).strip(),
            "clock_out_of_reach": "yes" if any("FLOW-042" in line for line in log) else "no",
            "clock_gate_cell": wrapper.group(1) if wrapper else "missing",
            "synthesis_seconds": int(times[1]) - int(times[0]), "total_seconds": int(times[2]) - int(times[0]),
            "worst": min(slacks), "results_worst": float(results["worst slack"]),
            "tns": float(results["total negative slack"]),
            "failing": failing}


def collect_corner(build, corner):
    base = f"timing_{corner}"
    worst = {f"{kind} {delay}": float(value) for kind, delay, value in
             (match.groups() for match in parse(build, base + ".worst", WORST))}
    if len(worst) != 4:
        raise ReportError(f"no setup or hold slack in {base}.worst")
    data_pins = {f"{kind} {delay}": float(value) for kind, delay, value in
                 (match.groups() for match in parse(build, base + ".worst_data_pins", WORST))}
    if len(data_pins) != 2:
        raise ReportError(f"no setup or hold slack in {base}.worst_data_pins")
    setup_findings = [line.strip() for line in read(build, base + ".check_setup").splitlines() if line.strip()]
    if not setup_findings or setup_findings[-1] != "check_setup done":
        raise ReportError(f"no closing line in {base}.check_setup")
    ideal = [match.groups() for match in parse(build, base + ".ideal_resets", IDEAL_RESET)]
    if not ideal:
        raise ReportError(f"no reset net taken as ideal in {base}.ideal_resets")
    reset = None
    if CORE_RESET:
        reset = {"text": read(build, base + ".reset.txt")}
        for kind in ("setup", "hold"):
            reset[kind] = paths(build, f"{base}.reset.{kind}.json")
        # the json slacks carry four digits, so the worst of each kind is taken from the path report
        reset_worst = {delay: float(slack) for delay, slack, _ in RESET_PATH.findall(reset["text"])}
        if set(reset_worst) != {"max", "min"}:
            raise ReportError(f"no setup or hold path in {base}.reset.txt")
        reset["worst"] = {"setup": reset_worst["max"], "hold": reset_worst["min"]}
    groups = []
    for match in parse(build, base + ".groups", GROUP, skip="---"):
        if match.group(2) == "Slack":
            groups.append({})
        elif not groups:
            raise ReportError(f"slack before the table head in {base}.groups")
        else:
            groups[-1][match.group(1)] = float(match.group(2))
    if len(groups) != 2 or any(unit not in table for table in groups for unit in UNITS):
        raise ReportError(f"no setup and hold slack for every unit in {base}.groups")
    failing = {}
    group = None
    for match in parse(build, base + ".failing", FAILING, skip=("---", "Endpoint", "Required", "No paths")):
        if match.group(2):
            group = match.group(2)
            failing.setdefault(group, 0)
        elif group is None:
            raise ReportError(f"endpoint before any group in {base}.failing")
        else:
            failing[group] += 1
    cells = {name: int(count) for name, count in (match.groups() for match in parse(build, base + ".cells", COUNT))}
    if any(name not in cells for name in ("total",) + UNITS):
        raise ReportError(f"no cell count for every unit in {base}.cells")
    cells[REST] = cells["total"] - sum(cells[name] for name in UNITS)
    period = None
    gates = {}
    strays = []
    for match in parse(build, base + ".gates", GATE):
        name, cell = match.group(3), match.group(4)
        if match.group(2):
            period = float(match.group(2))
        elif cell.startswith("ICG") and name.endswith("u_icg"):
            gates[unit_of(name)] = gates.get(unit_of(name), 0) + 1
        else:
            strays.append(f"{name} ({cell})")
    if period is None:
        raise ReportError(f"no clock period in {base}.gates")
    stall = None
    stall_text = ""
    if STALL_PATH:
        stall_text = read(build, base + ".stall.txt")
        stall = {}
        for match in STALL.finditer(stall_text):
            for key, value in zip(("start", "end", "slack"), match.group(2, 3, 4)):
                if value is not None:
                    stall.setdefault(key, value)
        if len(stall) != 3:
            raise ReportError(f"no start, end or slack in {base}.stall.txt")
        stall["slack"] = float(stall["slack"])
    return {"setup_findings": setup_findings[:-1], "worst": worst, "data_pins": data_pins, "ideal": ideal, "reset": reset, "groups": {"setup": groups[0], "hold": groups[1]}, "failing": failing, "cells": cells,
            "period": period, "gates": gates, "strays": strays, "stall": stall,
            "stall_share": stall["slack"] / period if stall else None, "stall_text": stall_text,
            "group_paths": {kind: paths(build, f"{base}.groups.{kind}.json") for kind in ("setup", "hold")},
            "setup": paths(build, base + ".setup.json"), "hold": paths(build, base + ".hold.json")}


def label(unit):
    return "top and ports" if unit == REST else unit


def stall_line(corner, data):
    return (f"core stall at {corner} ({OPENSTA}): slack {data['stall']['slack']:.1f} ps, {100 * data['stall_share']:.1f}% "
            f"of the period left, {data['stall']['start']} -> {data['stall']['end']}")


def reset_line(corner, data):
    parts = []
    for kind in ("setup", "hold"):
        path = min(data["reset"][kind], key=lambda found: found["slack"])
        parts.append(f"{kind} {data['reset']['worst'][kind]:.1f} ps ({path['start']} -> {path['end']})")
    return f"core reset assertion at {corner} ({OPENSTA}): " + ", ".join(parts)


def path_line(path, group=False):
    return (f"{label(path['group']):<18}" if group else "") + \
        f"{path['slack']:>10.1f}  {path['start']}  ->  {path['end']}\n"


def write_report(top, synthesis, corners, out):
    slow = corners["SS"]
    out(f"synthesis and timing of {top}, times in ps, clock {slow['period']:.0f} ps\n\n== synthesis\n")
    for key in ("source", "cells", "registers", "area_um2", "estimate", "self_check", "clock_out_of_reach",
                "clock_gate_cell", "synthesis_seconds", "total_seconds"):
        out(f"{key} {synthesis[key]}\n")
    out(f"clock_gates {sum(slow['gates'].values())}\n")
    out("".join(f"stray_cell {name}\n" for name in slow["strays"]))
    if STALL_PATH:
        out("".join(stall_line(corner, corners[corner]) + "\n" for corner in CORNERS))
    if CORE_RESET:
        out("".join(reset_line(corner, corners[corner]) + "\n" for corner in CORNERS))

    out(f"\n== synthesis timing, {GATESYN}, before repair\n")
    out(f"worst_setup {synthesis['worst']:.1f}\nsetup_tns {synthesis['tns']:.1f}\n"
        f"endpoints_below_zero {sum(count for count, _ in synthesis['failing'].values())}\n")
    out(f"\n== layout estimate, {ESTIMATE}\n{synthesis['estimate']}\n")

    out(f"\n== worst slack, {OPENSTA}\n")
    out(f"{'corner':<8}{'setup':>10}{'setup tns':>12}{'hold':>10}{'hold tns':>12}\n")
    for corner in CORNERS:
        worst = corners[corner]["worst"]
        out(f"{corner:<8}{worst['worst slack max']:>10.1f}{worst['tns max']:>12.1f}"
            f"{worst['worst slack min']:>10.1f}{worst['tns min']:>12.1f}\n")

    out(f"\n== worst slack, {OPENSTA_DATA_PINS}, and the change with the arcs on\n")
    out(f"{'corner':<8}{'setup':>10}{'change':>10}{'hold':>10}{'change':>10}\n")
    for corner in CORNERS:
        worst, before = corners[corner]["worst"], corners[corner]["data_pins"]
        out(f"{corner:<8}{before['worst slack max']:>10.1f}"
            f"{worst['worst slack max'] - before['worst slack max']:>+10.1f}"
            f"{before['worst slack min']:>10.1f}{worst['worst slack min'] - before['worst slack min']:>+10.1f}\n")

    out("\n== constraint check (check_setup: unclocked registers, ports without delays, unconstrained endpoints)\n")
    for corner in CORNERS:
        findings = corners[corner]["setup_findings"]
        out("".join(f"{corner} {line}\n" for line in findings) if findings else f"{corner} none\n")

    out("\n== reset nets taken as ideal (driver, cell, loads)\n")
    out("".join(f"{pin} {cell} {loads}\n" for pin, cell, loads in slow["ideal"]))

    out("\n== units (endpoints below zero at SS by OpenSTA and by gatesyn report_checks)\n")
    out(f"slacks and failing: {OPENSTA}; synth and worst: {GATESYN}\n")
    out(f"{'unit':<18}{'cells':>9}{'gates':>7}{'SS setup':>10}{'SS hold':>10}{'FF setup':>10}{'FF hold':>10}"
        f"{'failing':>9}{'synth':>7}{'worst':>10}\n")
    for unit in UNITS + (REST,):
        count, worst = synthesis["failing"].get(unit, (0, None))
        slacks = "".join(f"{corners[corner]['groups'][kind][unit]:>10.1f}"
                         if unit in corners[corner]["groups"][kind] else f"{'none':>10}"
                         for corner in CORNERS for kind in ("setup", "hold"))
        out(f"{label(unit):<18}{slow['cells'][unit]:>9}{slow['gates'].get(unit, 0):>7}{slacks}"
            f"{slow['failing'].get(unit, 0):>9}{count:>7}{'-' if worst is None else f'{worst:.1f}':>10}\n")

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            out(f"\n== worst {kind} paths at {corner}, {OPENSTA}\n")
            out("".join(map(path_line, sorted(corners[corner][kind], key=lambda path: path["slack"])[:10])))
    for corner, kind in (("SS", "setup"), ("FF", "hold")):
        out(f"\n== worst {kind} path per unit at {corner}, {OPENSTA}\n")
        out("".join(path_line(path, group=True) for path in corners[corner]["group_paths"][kind]))

    for corner in CORNERS if CORE_RESET else ():
        out(f"\n== core reset assertion paths at {corner}, {OPENSTA}\n")
        out(corners[corner]["reset"]["text"])

    for corner in CORNERS if STALL_PATH else ():
        if corners[corner]["stall_share"] < STALL_SHARE_LIMIT:
            out(f"\n== core stall path at {corner}, under {100 * STALL_SHARE_LIMIT:.0f}% of the period left, "
                f"{OPENSTA}\n")
            out(corners[corner]["stall_text"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", help="comma-separated instance paths of the kept units")
    parser.add_argument("--no-stall-path", action="store_true",
                        help="the top has no core, so neither a core stall path nor a core soft reset")
    arguments = parser.parse_args()

    global UNITS, STALL_PATH, CORE_RESET
    if arguments.units:
        UNITS = tuple(arguments.units.split(","))
    STALL_PATH = not arguments.no_stall_path
    CORE_RESET = STALL_PATH

    try:
        synthesis = collect_synthesis(arguments.build)
        corners = {corner: collect_corner(arguments.build, corner) for corner in CORNERS}
    except ReportError as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 2

    report_path = os.path.join(arguments.build, "report.txt")
    with open(report_path, "w", encoding="utf-8") as handle:
        write_report(arguments.top, synthesis, corners, handle.write)

    failed = [f"{corner} {kind}" for corner in CORNERS for kind, delay in (("setup", "max"), ("hold", "min"))
              if corners[corner]["worst"][f"worst slack {delay}"] < 0]
    failed += [f"{corner} check_setup" for corner in CORNERS if corners[corner]["setup_findings"]]
    if synthesis["worst"] < 0:
        failed.append("gatesyn report_checks setup")
    for corner in CORNERS if CORE_RESET else ():
        for kind in ("setup", "hold"):
            if min([path["slack"] for path in corners[corner]["reset"][kind]] + [corners[corner]["reset"]["worst"][kind]]) < 0:
                failed.append(f"{corner} core reset assertion {kind}")
    if synthesis["clock_gate_cell"] == "missing":
        failed.append("clock gate cell")
    if corners["SS"]["strays"]:
        failed.append("clock gate or latch cells outside the wrapper")
    lines = [f"{corner} ({OPENSTA}): worst setup slack {corners[corner]['worst']['worst slack max']:.1f} ps, "
             f"worst hold slack {corners[corner]['worst']['worst slack min']:.1f} ps" for corner in CORNERS]
    lines += [f"{corner} ({OPENSTA_DATA_PINS}): worst setup slack "
              f"{corners[corner]['data_pins']['worst slack max']:.1f} ps, worst hold slack "
              f"{corners[corner]['data_pins']['worst slack min']:.1f} ps" for corner in CORNERS]
    lines += [reset_line(corner, corners[corner]) for corner in CORNERS] if CORE_RESET else []
    lines += [
        f"{GATESYN}: worst setup slack {synthesis['worst']:.1f} ps, "
        f"{sum(count for count, _ in synthesis['failing'].values())} endpoints below zero",
        f"{ESTIMATE}: {synthesis['estimate']}",
        f"cells {synthesis['cells']}, registers {synthesis['registers']}, area {synthesis['area_um2']} um2, "
        f"{synthesis['total_seconds']} s",
    ]
    lines += [stall_line("SS", corners["SS"])] if STALL_PATH else []
    lines += [
        f"clock gates {sum(corners['SS']['gates'].values())}, wrapper cell {synthesis['clock_gate_cell']}",
        "timing met at both corners and by gatesyn report_checks" if not failed else "failed: " + ", ".join(failed),
    ]
    with open(os.path.join(arguments.build, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines) + f"\nreport in {report_path}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
