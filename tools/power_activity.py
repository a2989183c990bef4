#!/usr/bin/env python3

import argparse
import re
import sys
from collections import Counter, defaultdict

import numpy as np

INSTANCE = re.compile(r"^  ([A-Za-z_][\w$]*) (\\\S+|[A-Za-z_][\w$]*)\s+\($")
PORT = re.compile(r"^  input (?:\[(\d+):(\d+)\] )?(\S+);$")
REGISTER_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
TRAILING_INDICES = re.compile(r"^(.*?)((?:\[\d+\])*)$")
INDEX = re.compile(r"\[(\d+)\]")

REGISTER_CELLS = ("DFF", "DHL", "DLL")
CLOCK_GATE_CELLS = ("ICG",)
MACRO_CELLS = ("fakeram", "fakeregfile")
MACRO_PATH = re.compile(r"^(.*)\.g_macros\.g_row\[(\d+)\]\.g_column\[(\d+)\]\.\w+\.u_macro$")
MACRO_SHAPE = re.compile(r"_(\d+)x(\d+)$")


class ActivityError(Exception):
    pass


# netlist

def read_netlist(path, top):
    modules = {}
    inputs = {}
    current = None
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("module "):
                name = line.split()[1].split("(")[0]
                current = modules[name] = []
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                match = INSTANCE.match(line)
                if match:
                    current.append((match.group(1), match.group(2).lstrip("\\")))
                elif name == top:
                    port = PORT.match(line)
                    if port:
                        inputs[port.group(3)] = port.group(1, 2)
    if top not in modules:
        raise ActivityError(f"no module {top} in {path}")
    return modules, inputs


def leaf_cells(modules, module, path, found):
    for cell, instance in modules[module]:
        if cell in modules:
            leaf_cells(modules, cell, path + (instance,), found)
        else:
            found.append((path, cell, instance))
    return found


# VCD header

def read_header(handle):
    scopes = []
    variables = {}
    for line in handle:
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scopes.append(words[2])
        elif words[0] == "$upscope":
            scopes.pop()
        elif words[0] == "$var":
            width, code, name = int(words[2]), words[3], words[4]
            msb, lsb = width - 1, 0
            if len(words) > 6 and words[5].startswith("["):
                bounds = words[5].strip("[]").split(":")
                msb = int(bounds[0])
                lsb = int(bounds[-1])
            variables[".".join(scopes[1:] + [name])] = (code, width, msb, lsb)
        elif words[0] == "$enddefinitions":
            return variables
    raise ActivityError("no end of definitions in the VCD header")


def read_windows(path):
    windows = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 4:
                raise ActivityError(f"cannot parse '{line.strip()}' in {path}")
            windows.append((words[0], int(words[1]), int(words[2]), int(words[3])))
    if [window[0] for window in windows] != ["active", "blanking"]:
        raise ActivityError(f"{path} does not hold an active and a blanking window")
    return windows


# mapping from netlist cells to traced bits

class Mapper:
    def __init__(self, variables, top):
        self.variables = variables
        self.top = top

    def lookup(self, name):
        return self.variables.get(f"{self.top}.{name}")

    def register(self, path, instance):
        local = REGISTER_SUFFIX.sub("", instance)
        match = TRAILING_INDICES.match(local)
        base, indices = match.group(1), [int(value) for value in INDEX.findall(match.group(2))]
        full = ".".join(path + (base,))
        for split in range(len(indices), -1, -1):
            name = full + "".join(f"[{value}]" for value in indices[:split])
            variable = self.lookup(name)
            if variable is None:
                continue
            code, width, msb, lsb = variable
            rest = indices[split:]
            if not rest:
                if width != 1:
                    continue
                bit = lsb
            elif len(rest) == 1:
                bit = rest[0]
            else:
                continue
            if not min(msb, lsb) <= bit <= max(msb, lsb):
                return None
            return code, abs(bit - lsb), name

        # Synthesis may number an inner unpacked dimension together with the bits of each element.
        for split in range(len(indices) - 1, -1, -1):
            prefix = full + "".join(f"[{value}]" for value in indices[:split])
            first = self.lookup(prefix + "[0]")
            if first is None or len(indices) - split != 1:
                continue
            width = first[1]
            variable = self.lookup(f"{prefix}[{indices[split] // width}]")
            if variable is not None and variable[1] == width:
                return variable[0], indices[split] % width, f"{prefix}[{indices[split] // width}]"
        return None


# value changes

def read_changes(handle, codes, windows):
    current = {}
    changes = {code: [[] for _ in windows] for code in codes}
    initial = {code: [None for _ in windows] for code in codes}
    window = -1
    initial_pending = False
    time = 0

    def enter(index):
        for code in codes:
            initial[code][index] = current.get(code)

    for line in handle:
        if not line or line[0] in "$\n":
            continue
        kind = line[0]
        if kind == "#":
            if window >= 0 and initial_pending:
                enter(window)
                initial_pending = False
            time = int(line[1:])
            for index, (_, first, last, _) in enumerate(windows):
                if time == first:
                    window = index
                    initial_pending = True
                    break
            else:
                if window >= 0 and time > windows[window][2]:
                    window = -1
            continue
        if kind == "b":
            text, code = line[1:].split()
            value = int(text.replace("x", "0").replace("z", "0"), 2)
        elif kind in "01xz":
            code = line[1:].strip()
            value = 1 if kind == "1" else 0
        else:
            continue
        if code not in changes:
            continue
        if window >= 0 and not initial_pending:
            changes[code][window].append((time, value))
        current[code] = value
    if window >= 0 and initial_pending:
        enter(window)
    return initial, changes


def bit_counts(width, initial, changes, first, last, step):
    values = [initial] + [value for _, value in changes]
    times = np.array([first] + [time for time, _ in changes] + [last + step], dtype=np.int64)
    durations = np.diff(times)
    byte_count = (width + 7) // 8
    raw = b"".join(value.to_bytes(byte_count, "little") for value in values)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8).reshape(len(values), byte_count), axis=1,
                         bitorder="little")[:, :width].astype(np.int64)
    toggles = np.count_nonzero(bits[1:] != bits[:-1], axis=0) if len(values) > 1 else np.zeros(width, np.int64)
    high = (bits * durations[:, None]).sum(axis=0)
    return toggles, high


# SAIF

def write_saif(path, top, design, period_ps, samples, nets):
    tree = {}
    for instance_path, pin, high_samples, toggles in nets:
        node = tree
        for name in instance_path:
            node = node.setdefault(name, {})
        node.setdefault("", []).append((pin, high_samples, toggles))
    duration = int(round(samples * period_ps))

    def write(node, name, depth, out):
        indent = "  " * depth
        out.write(f"{indent}(INSTANCE {name}\n")
        pins = node.get("", [])
        if pins:
            out.write(f"{indent}  (NET\n")
            for pin, high_samples, toggles in pins:
                t1 = min(duration, int(round(high_samples * period_ps)))
                out.write(f"{indent}    ({pin} (T0 {duration - t1}) (T1 {t1}) (TC {toggles}))\n")
            out.write(f"{indent}  )\n")
        for child, subtree in node.items():
            if child:
                write(subtree, child, depth + 1, out)
        out.write(f"{indent})\n")

    with open(path, "w", encoding="utf-8") as out:
        out.write(f'(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DESIGN "{design}")\n'
                  f"(TIMESCALE 1 ps)\n(DURATION {duration})\n")
        write(tree, top, 0, out)
        out.write(")\n")


def macro_rows(cells):
    rows = defaultdict(set)
    for path, cell, instance in cells:
        match = MACRO_PATH.match(instance)
        if cell.startswith(MACRO_CELLS) and match:
            rows[(path, match.group(1))].add(match.group(2))
    return {key: len(found) for key, found in rows.items()}


def collect_targets(cells, inputs, variables, mapper):
    # Each target is a pin with the traced bit that drives it, whether the pin is inverted, and the share of
    # the bit's toggles that reaches it. A target without a bit is held constant.
    targets = []
    unmapped = defaultdict(list)
    claimed = Counter()
    rows = macro_rows(cells)
    for path, cell, instance in cells:
        where = "/".join(path + (instance,))
        if cell.startswith(REGISTER_CELLS):
            found = mapper.register(path, instance)
            pin = "QN" if "QN" in cell else "Q"
            if found:
                targets.append((path + (instance,), pin, found[0], found[1], pin == "QN", 1.0))
                claimed[(found[2], found[1])] += 1
            else:
                unmapped["register"].append(where)
        elif cell.startswith(CLOCK_GATE_CELLS):
            wrapper = instance.rsplit(".", 1)[0]
            for pin, signal in (("ENA", "enable"), ("SE", "test_enable")):
                variable = mapper.lookup(".".join(path + (wrapper, signal)))
                if variable:
                    targets.append((path + (instance,), pin, variable[0], 0, False, 1.0))
                else:
                    unmapped["clock gate"].append(f"{where}/{pin}")
        elif cell.startswith(MACRO_CELLS):
            match = MACRO_PATH.match(instance)
            shape = MACRO_SHAPE.search(cell)
            variable = None
            if match and shape:
                wrapper = ".".join(path + (match.group(1),))
                variable = mapper.lookup(f"{wrapper}.rdata") or mapper.lookup(f"{wrapper}.read_data")
            if variable is None:
                unmapped["macro"].append(where)
                continue
            # A macro row drives the read data only when it is read, so a row gets its share of the
            # toggles of the wrapper output.
            share = 1.0 / rows[(path, match.group(1))]
            width = int(shape.group(2))
            pin = "rdata_out" if cell.startswith("fakeregfile") else "rd_out"
            for bit in range(width):
                traced = int(match.group(3)) * width + bit
                if traced < variable[1]:
                    targets.append((path + (instance,), f"{pin}[{bit}]", variable[0], traced, False, share))
                else:
                    targets.append((path + (instance,), f"{pin}[{bit}]", None, 0, False, 0.0))
    for port, bounds in inputs.items():
        if port == "clk":
            continue
        variable = variables.get(port)
        if variable is None:
            unmapped["input port"].append(port)
            continue
        if bounds[0] is None:
            targets.append(((), port, variable[0], 0, False, 1.0))
            continue
        for bit in range(min(map(int, bounds)), max(map(int, bounds)) + 1):
            targets.append(((), f"{port}[{bit}]", variable[0], bit - variable[3], False, 1.0))
    # Equal signals share one code in the trace, so the check goes by name.
    shared = [key for key, count in claimed.items() if count > 1]
    if shared:
        raise ActivityError(f"{len(shared)} traced bits drive more than one register")
    return targets, unmapped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--windows", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--period-ps", type=float, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    try:
        windows = read_windows(arguments.windows)
        modules, inputs = read_netlist(arguments.netlist, arguments.top)
        cells = leaf_cells(modules, arguments.top, (), [])
        with open(arguments.vcd, encoding="utf-8") as handle:
            variables = read_header(handle)
            mapper = Mapper(variables, arguments.top)
            targets, unmapped = collect_targets(cells, inputs, variables, mapper)
            codes = {target[2] for target in targets if target[2] is not None}
            initial, changes = read_changes(handle, codes, windows)
    except (OSError, ActivityError) as error:
        print(f"power activity: {error}", file=sys.stderr)
        return 2
    widths = {code: width for code, width, _, _ in variables.values()}

    lines = [f"{kind} {sum(1 for cell in cells if cell[1].startswith(prefixes))}"
             for kind, prefixes in (("registers", REGISTER_CELLS), ("clock_gates", CLOCK_GATE_CELLS),
                                    ("macros", MACRO_CELLS))]
    lines.append(f"annotated_pins {len(targets)}")
    for kind, names in sorted(unmapped.items()):
        groups = defaultdict(int)
        for name in names:
            groups[INDEX.sub("", REGISTER_SUFFIX.sub("", name))] += 1
        lines.append(f"unmapped {kind.replace(' ', '_')} {len(names)}")
        lines += [f"  {count} {name}" for name, count in sorted(groups.items(), key=lambda item: -item[1])]

    for index, (name, first, last, samples) in enumerate(windows):
        if samples < 2:
            print(f"power activity: the {name} window holds {samples} samples", file=sys.stderr)
            return 2
        step = (last - first) // (samples - 1)
        counts = {}
        for code in codes:
            if initial[code][index] is None:
                print(f"power activity: no value of {code} at the start of the {name} window", file=sys.stderr)
                return 2
            counts[code] = bit_counts(widths[code], initial[code][index], changes[code][index], first, last, step)
        nets = []
        toggles_total = 0
        for instance_path, pin, code, bit, inverted, share in targets:
            if code is None:
                nets.append((instance_path, pin, 0.0, 0))
                continue
            toggles, high = counts[code]
            high_samples = high[bit] / step
            if inverted:
                high_samples = samples - high_samples
            count = int(round(toggles[bit] * share))
            nets.append((instance_path, pin, high_samples, count))
            toggles_total += count
        write_saif(f"{arguments.out}/{name}.saif", arguments.top, arguments.top, arguments.period_ps, samples, nets)
        lines.append(f"window {name} cycles {samples} toggles {toggles_total}")

    with open(f"{arguments.out}/activity.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
