#!/usr/bin/env python3

import argparse
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE_COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# top modules, testbench lint waivers and packages, and rtl files of each unit (a * takes every file but packages)
UNITS = {
    "fetch": (
        "fbd_fetch",
        "rtl/lint_waivers.vlt dv/unit/fetch/lint_waivers.vlt",
        "rtl/core/fbd_fetch.sv rtl/core/fbd_loop_stack.sv rtl/core/fbd_loop_buffer.sv",
    ),
    "scalar": (
        "fbd_scalar",
        "rtl/lint_waivers.vlt rtl/core/fbd_scalar_pkg.sv",
        """rtl/core/fbd_scalar.sv rtl/core/fbd_decode.sv rtl/core/fbd_scalar_alu.sv rtl/core/fbd_lsu.sv
        rtl/core/fbd_write_scoreboard.sv rtl/core/fbd_sequencer.sv rtl/core/fbd_scalar_regfile.sv""",
    ),
    "vector": (
        "fbd_vector",
        "dv/unit/vector/lint_waivers.vlt",
        """rtl/core/fbd_vector.sv rtl/core/fbd_vrf.sv rtl/core/fbd_dot_operands.sv rtl/core/fbd_valu.sv
        rtl/core/fbd_mac_lane.sv""",
    ),
    "window": (
        "fbd_window",
        "dv/unit/window/lint_waivers.vlt rtl/lint_waivers.vlt",
        "rtl/core/fbd_window.sv rtl/core/fbd_window_row.sv",
    ),
    "stream": (
        "fbd_stream_in fbd_stream_out",
        "dv/unit/stream/lint_waivers.vlt",
        "rtl/stream/fbd_stream_in.sv rtl/stream/fbd_stream_out.sv rtl/stream/fbd_unpacker.sv",
    ),
    "host": (
        "fbd_host",
        "dv/unit/host/lint_waivers.vlt",
        """rtl/host/fbd_axil_slave.sv rtl/host/fbd_host.sv rtl/host/fbd_host_imem.sv rtl/host/fbd_host_dmem.sv
        rtl/host/fbd_host_regs.sv rtl/host/fbd_host_ctrl_regs.sv rtl/host/fbd_host_dma_regs.sv""",
    ),
    "pixel": (
        "fbd_pixel",
        "rtl/lint_waivers.vlt dv/unit/pixel/lint_waivers.vlt rtl/pixel/fbd_pixel_pkg.sv",
        """rtl/pixel/fbd_pixel.sv rtl/pixel/fbd_gamma.sv rtl/pixel/fbd_gamma_tables.sv rtl/pixel/fbd_chroma_down.sv
        rtl/pixel/fbd_chroma_up.sv""",
    ),
    "dmem": (
        "fbd_dmem",
        "dv/unit/dmem/lint_waivers.vlt rtl/dmem/fbd_dmem_pkg.sv",
        "rtl/dmem/fbd_dmem.sv rtl/dmem/fbd_dmem_arbiter.sv rtl/dmem/fbd_dmem_bank.sv rtl/dmem/fbd_dmem_port.sv",
    ),
    "dma": ("fbd_dma", "dv/unit/dma/lint_waivers.vlt rtl/dma/*_pkg.sv", "rtl/dma/*.sv"),
    # a temporal denoiser unit without a testbench of its own is linted with the cache testbench waivers, which
    # only silence the package constants that one unit alone leaves unread
    "tnr_input": (
        "fbd_tnr_input",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/cache/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv",
        "rtl/tnr/fbd_tnr_input.sv",
    ),
    "tnr_fetch": (
        "fbd_tnr_fetch",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/cache/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv rtl/core/fbd_scalar_pkg.sv",
        "rtl/tnr/fbd_tnr_fetch*.sv",
    ),
    "tnr_cache": (
        "fbd_tnr_cache",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/cache/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv",
        "rtl/tnr/fbd_tnr_cache*.sv",
    ),
    "tnr_motion": (
        "fbd_tnr_motion",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/motion/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv",
        "rtl/tnr/fbd_tnr_motion*.sv",
    ),
    "tnr_blend": (
        "fbd_tnr_blend",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/cache/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv",
        "rtl/tnr/fbd_tnr_blend.sv",
    ),
    "tnr_output": (
        "fbd_tnr_output",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/cache/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv rtl/core/fbd_scalar_pkg.sv",
        "rtl/tnr/fbd_tnr_output*.sv",
    ),
    "tnr_host": (
        "fbd_tnr_host",
        "rtl/tnr/lint_waivers.vlt dv/tnr/unit/cache/lint_waivers.vlt rtl/tnr/fbd_tnr_pkg.sv rtl/host/fbd_axil_slave.sv",
        "rtl/tnr/fbd_tnr_host*.sv",
    ),
}
TOP_LINT = "rtl/lint_waivers.vlt -f rtl/fbd_top.f"
TNR_TOP_LINT = "rtl/tnr/lint_waivers.vlt -f rtl/fbd_tnr_top.f"

# temporal denoiser rows run one named test of the lists, a unit testbench or a top-level test
TNR_TESTS = {
    "tnr_input": "tnr_m4096r4_random_s2",
    "tnr_fetch": "tnr_m4096r4_random_s2",
    "tnr_cache": "tnr_cache_m4096r4",
    "tnr_motion": "tnr_motion_m4096r4",
    "tnr_blend": "tnr_m4096r4_random_s2",
    "tnr_output": "tnr_m4096r4_random_s2",
    "tnr_host": "tnr_m4096r4_random_s2",
}

CONTROL_NAME = re.compile(
    r"valid|ready|enable|_en$|^en_|count|state|pointer|ptr|stall|busy|full|empty|level|credit|"
    r"fault|error|illegal|cause|irq|interrupt|done|start|stop|flush|pending|wait|^we$|_we$|^ce$|"
    r"_ce$|select|mode|taken|hit|match|last|first|advance|issue|push|pop|grant|request|write$|"
    r"read$|load$|clear|halt|running|active|latency|left|remaining|phase|writable|mapped|update|"
    r"^op$|_op$|pc$|^pc_|_pc_|slot|depth|drain|oldest|used|beats|words|cycle|write_back|component$|resp$"
)
CONTROL_TYPE = re.compile(r"_e$|state|decode|mode|cause")

SKIP_WORDS = re.compile(
    r"^(module|endmodule|import|package|endpackage|typedef|localparam|parameter|input|output|"
    r"inout|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|always_ff|"
    r"always_comb|always_latch|always|initial|generate|endgenerate|begin|end|endcase|else|for|"
    r"case|unique|priority|assert|cover|assume|struct|union|enum)\b"
)
DECLARATION = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?\s+(signed\s+|unsigned\s+)?(\[[^\]]*\]\s*)*[A-Za-z_]\w*"
    r"(\s*\[[^\]]*\])*\s*(,|;|=)"
)
DECLARED_NAMES = re.compile(
    r"^\s*(input|output|inout)?\s*(var\s+)?(?P<type>[A-Za-z_]\w*(::\w+)?)\s*(signed\s+)?"
    r"(?P<packed>(\[[^\]]*\]\s*)*)(?P<names>[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*)\s*[;,=)]?\s*$"
)
CASE_LABEL = re.compile(
    r"^(default|[A-Za-z_][\w:]*|\d+'[bdhoBDHO][0-9a-fA-F_]+)"
    r"(\s*,\s*([A-Za-z_][\w:]*|\d+'[bdhoBDHO][0-9a-fA-F_]+))*\s*:(?!:)\s*"
)
IF_START = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
SIZED_LITERAL = re.compile(r"(?<![\w'$])(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)(?![\w'])")
UNSIZED_LITERAL = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")
FIELD = re.compile(r"\.[A-Za-z_]\w*")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def expand(patterns, tree):
    paths = []
    for pattern in patterns.split():
        if "*" not in pattern:
            paths.append(pattern)
            continue
        for path in sorted(glob.glob(os.path.join(tree, pattern))):
            path = os.path.relpath(path, tree)
            if pattern.endswith("_pkg.sv") or not path.endswith("_pkg.sv"):
                paths.append(path)
    return paths


def read_lines(tree, path):
    with open(os.path.join(tree, path), encoding="utf-8") as handle:
        return handle.read().split("\n")


def write_lines(tree, path, lines):
    with open(os.path.join(tree, path), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


# text scanning

def strip_comment(text):
    position = text.find("//")
    return text if position < 0 else text[:position]


def match_close(text, position, opening, closing):
    depth = 0
    for index in range(position, len(text)):
        if text[index] == opening:
            depth += 1
        elif text[index] == closing:
            depth -= 1
            if depth == 0:
                return index
    return -1


def bracket_depths(text):
    depths = []
    depth = 0
    for character in text:
        depth -= character == "]"
        depths.append(depth)
        depth += character == "["
    return depths


def scan_selects(text, index):
    while index < len(text):
        if text[index] == "[":
            close = match_close(text, index, "[", "]")
            if close < 0:
                return -1
            index = close + 1
        elif FIELD.match(text, index):
            index = FIELD.match(text, index).end()
        else:
            break
    return index


def scan_lhs(text, position):
    match = re.compile(r"[A-Za-z_]\w*").match(text, position)
    return scan_selects(text, match.end()) if match else -1


def scan_operand(text, index):
    while index < len(text) and text[index] in "!~-":
        index += 1
    if index >= len(text):
        return -1
    if text[index] in "({":
        index = match_close(text, index, text[index], ")" if text[index] == "(" else "}")
    else:
        match = re.compile(r"\$?[A-Za-z_0-9][\w$]*(::\w+)?('[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+)?").match(text, index)
        if not match:
            return -1
        index = match.end()
        if text[index:index + 2] == "'(":
            index = match_close(text, index + 1, "(", ")")
        elif text[index:index + 1] == "(":
            index = match_close(text, index, "(", ")")
        else:
            index -= 1
    return -1 if index < 0 else scan_selects(text, index + 1)


def scan_to(region, index, stop):
    depth = 0
    for index in range(index, len(region)):
        if region[index] in "([{":
            depth += 1
        elif region[index] in ")]}":
            depth -= 1
            if depth < 0:
                return index, False
        elif depth == 0 and stop(index):
            return index, True
    return len(region), False


# candidate lines

def read_declarations(lines):
    found = {}
    for raw in lines:
        match = DECLARED_NAMES.match(strip_comment(raw).rstrip())
        if not match or match.group("type") in ("assign", "return", "end", "begin", "else", "default"):
            continue
        one_bit = match.group("type") in ("logic", "wire", "reg", "bit") and not match.group("packed").strip()
        for name in re.split(r"\s*,\s*", match.group("names")):
            found[re.sub(r"\s*\[.*$", "", name)] = (one_bit, match.group("type"))
    return found


def split_statement(text):
    body = text.strip()
    offset = len(text) - len(text.lstrip())

    if IF_START.match(body):
        opening = body.index("(")
        close = match_close(body, opening, "(", ")")
        if close < 0:
            return (offset + opening + 1, offset + len(body), "open_condition", None)
        return (offset + opening + 1, offset + close, "condition", None)

    label = CASE_LABEL.match(body)
    if label and not re.match(r"^[A-Za-z_]\w*\s*:\s*begin\b", body) and label.group(1) != "else":
        offset += label.end()
        body = body[label.end():]
        if not body or body == ";" or body.startswith("begin"):
            return None

    end = body.rfind(";")
    end = end if end >= 0 else len(body)
    if body.startswith("return "):
        return (offset + 7, offset + end, "expression", None)

    start = 7 if body.startswith("assign ") else 0
    while body[start:start + 1] == " ":
        start += 1
    lhs_end = scan_lhs(body, start)
    operator = re.compile(r"\s*(<=|=)(?!=)\s*").match(body, lhs_end) if lhs_end >= 0 else None
    if not operator:
        return None
    return (offset + operator.end(), offset + end, "expression", body[start:lhs_end])


def is_control(target, region, declarations):
    if re.search(r" (==|!=|<|>|<=|>=|&&|\|\|) |!(?!=)", region):
        return True
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", target or ""))
    if not names:
        return False
    if CONTROL_NAME.search(re.sub(r"(_\d)?(_[qde]|_m\d|_l|_\d)*$", "", names[-1])):
        return True
    one_bit, kind = declarations.get(names[0], (False, ""))
    return (one_bit and len(names) == 1) or bool(CONTROL_TYPE.search(kind))


def candidate_lines(path, tree):
    lines = read_lines(tree, path)
    declarations = read_declarations(lines)
    candidates = []
    carry = None
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw).rstrip()
        body = text.strip()
        indent = len(text) - len(text.lstrip())

        # continuation of a statement that spans lines
        if carry is not None:
            kind, target = carry
            if body.endswith(";") or (kind == "condition" and re.search(r"\)\s*begin$", body)):
                carry = None
            if kind != "skip" and body:
                end = len(text) - 1 if body.endswith(";") else len(text)
                control = kind == "condition" or is_control(target, body, declarations)
                candidates.append((number, "control" if control else "datapath", indent, end, "expression"))
            continue

        if not body or body.startswith(("`", "/*", ".", "(", ")")) or "rst_n" in body or body.endswith("("):
            continue

        if IF_START.match(body):
            start, end, kind, _ = split_statement(text)
            if kind == "open_condition":
                carry = ("condition", None)
                kind = "expression"
            candidates.append((number, "control", start, end, kind))
            continue

        if SKIP_WORDS.match(body) or (DECLARATION.match(body) and not body.startswith("assign ")):
            if not body.endswith((";", "begin", "end")) and body.startswith(
                ("localparam", "parameter", "typedef", "logic", "wire")
            ):
                carry = ("skip", None)
            continue

        region = split_statement(text)
        if region is None:
            continue
        start, end, kind, target = region

        # lint sinks for unused fields carry no behaviour
        if target and "unused" in target:
            if not body.endswith(";"):
                carry = ("skip", None)
            continue

        if not body.endswith(";"):
            carry = ("expression", target)
        control = is_control(target, text[start:end], declarations) or text[start:end].strip() in ("1'b0", "1'b1")
        candidates.append((number, "control" if control else "datapath", start, end, kind))
    return lines, candidates


# fault operators, tried in this order from a start drawn per row

def invert_condition(text, start, end, kind):
    if kind != "condition":
        return None
    condition = text[start:end]
    inverted = f"!{condition}" if re.fullmatch(r"[\w.]+(\[[^\]]*\])*", condition) else f"!({condition})"
    return text[:start] + inverted + text[end:]


def swap(pattern, replacements):
    def operator(text, start, end, kind):
        match = re.search(pattern, text[start:end])
        if not match:
            return None
        return text[:start + match.start(1)] + replacements[match.group(1)] + text[start + match.end(1):]

    return operator


def constant_plus_one(text, start, end, kind):
    region = text[start:end]
    depths = bracket_depths(region)
    fill = re.search(r"(?<![\w'])'0(?![\w'])", region)
    choices = [fill] if fill and depths[fill.start()] == 0 else []
    for literal in (SIZED_LITERAL, UNSIZED_LITERAL):
        choices += [match for match in literal.finditer(region) if depths[match.start()] == 0][:1]
    if not choices:
        return None
    match = min(choices, key=lambda choice: choice.start())
    if match is fill:
        replacement = "'1"
    elif match.re is UNSIZED_LITERAL:
        replacement = str(int(match.group(1)) + 1)
    else:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
        value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
        formatted = str(value) if radix == 10 else format(value, {2: "b", 16: "x", 8: "o"}[radix])
        replacement = f"{width}'{signed}{base}{formatted}"
    return text[:start + match.start()] + replacement + text[start + match.end():]


def drop_term(text, start, end, kind):
    region = text[start:end]
    for match in re.finditer(r" ([+-]) (?!:)", region):
        operand_end = scan_operand(region, match.end())
        if operand_end >= 0 and not region[operand_end:].lstrip().startswith(("*", "/", "%", "<<", ">>")):
            return text[:start + match.start()] + region[operand_end:] + text[end:]
    return None


def enable_one(text, start, end, kind):
    if kind != "condition" or text[start:end].strip() == "1'b1":
        return None
    return text[:start] + "1'b1" + text[end:]


def swap_mux(text, start, end, kind):
    region = text[start:end]
    if region.count("?") != 1:
        return None
    question = region.index("?")
    colon, found = scan_to(
        region, question + 1, lambda i: region[i] == ":" and region[i - 1] != ":" and region[i + 1:i + 2] != ":"
    )
    if not found:
        return None
    arm_end, _ = scan_to(region, colon + 1, lambda i: region[i] == ",")
    first = region[question + 1:colon].strip()
    second = region[colon + 1:arm_end].strip()
    if not first or not second or first == second:
        return None
    space = " " if arm_end < len(region) and region[arm_end - 1] == " " else ""
    return text[:start] + region[:question + 1] + f" {second} : {first}{space}" + region[arm_end:] + text[end:]


def stuck_zero(text, start, end, kind):
    region = text[start:end]
    for match in re.finditer(r"(?<![\w.'$])[A-Za-z_]\w*(\.[A-Za-z_]\w*)*\[([^\[\]:]+)\]", region):
        if region[match.end():match.end() + 1] not in ("[", "."):
            return text[:start + match.start()] + "1'b0" + text[start + match.end():]
    fill = re.search(r"(?<![\w'])'1(?![\w'])", region)
    if fill:
        return text[:start + fill.start()] + "'0" + text[start + fill.end():]
    value = region.strip()
    if kind != "expression" or not re.fullmatch(r"[a-z_]\w*(\.[A-Za-z_]\w*)*(\[[^\]]*\])*", value):
        return None
    lead = start + len(region) - len(region.lstrip())
    return text[:lead] + "'0" + text[lead + len(value):]


OPERATORS = [
    invert_condition,
    swap(r"(?:(?<=\s)|^)(&&|\|\|)(?=\s)", {"&&": "||", "||": "&&"}),
    swap(r" (==|!=) ", {"==": "!=", "!=": "=="}),
    swap(r" (<=|>=|<|>) ", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    constant_plus_one,
    drop_term,
    enable_one,
    swap_mux,
    stuck_zero,
    swap(r" ([&|^]) ", {"&": "|", "|": "&", "^": "|"}),
    swap(r" ([+-]) (?!:)", {"+": "-", "-": "+"}),
    swap(r"(!(?!=)|~(?![&|^]))", {"!": "", "~": ""}),
]


# lint and rows

def unit_sources(unit, tree):
    _, prefix, files = UNITS[unit]
    return expand(f"rtl/fbd_pkg.sv {prefix} rtl/common/*.sv {files}", tree)


def lint_tree(tree, unit, file):
    sources = unit_sources(unit, tree)
    lints = [(top, sources) for top in UNITS[unit][0].split()] if not file or file in sources else []

    # verilator drops the modules that a top does not use, so every unit file and wrapper can be listed
    block = ("fbd_tnr_top", TNR_TOP_LINT.split()) if unit in TNR_TESTS else ("fbd_top", TOP_LINT.split())
    for top, files in lints + [block]:
        command = ["verilator", "--lint-only", "-Wall", "--top-module", top] + files
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
        if result.returncode != 0:
            return False, " ".join(command) + "\n" + result.stdout + result.stderr
    return True, ""


def apply_row(tree, row):
    try:
        lines = read_lines(tree, row["file"])
    except OSError as error:
        return f"cannot read {row['file']}: {error}"
    number = int(row["line"])
    if not 1 <= number <= len(lines) or lines[number - 1].strip() != row["old"]:
        return f"old text not found at {row['file']}:{number}"
    old = lines[number - 1]
    lines[number - 1] = old[:len(old) - len(old.lstrip())] + row["new"]
    write_lines(tree, row["file"], lines)
    return None


def named_test(name, tree):
    for path in sorted(glob.glob(os.path.join(tree, "dv", "tests", "lists", "*.txt"))):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(rf"^{name}\s*:\s*(\S.*)$", line.strip())
                if match:
                    return match.group(1)
    fail(f"no test {name} in dv/tests/lists")


def unit_test(unit, tree):
    if unit in TNR_TESTS:
        return named_test(TNR_TESTS[unit], tree)
    path = os.path.join(tree, "dv", "tests", "lists", f"{unit}.txt")
    if not os.path.exists(path):
        fail(f"{unit} has no test list")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^(unit_\w+)\s*:\s*(\S.*)$", line.strip())
            if match:
                return match.group(2)
    fail(f"no unit test in {path}")


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="", encoding="utf-8") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != TABLE_COLUMNS:
            fail(f"{path}: columns are {reader.fieldnames}, expected {TABLE_COLUMNS}")
        return list(reader)


def write_table(path, rows):
    with open(path, "w", newline="", encoding="utf-8") as handle:
        writer = csv.DictWriter(handle, fieldnames=TABLE_COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


# taken from a commit, so edits in progress never reach a draw or a run
def export_tree(tree, revision, paths=("rtl", "dv")):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    archive = subprocess.run(
        ["git", "-C", ROOT, "archive", "--format=tar", revision, *paths], capture_output=True, check=True
    ).stdout
    subprocess.run(["tar", "-x", "-C", tree], input=archive, check=True)


# commands

def command_tree(arguments):
    export_tree(os.path.abspath(arguments.tree), arguments.revision)


def command_pool(arguments):
    tree = os.path.abspath(arguments.tree)
    for unit in arguments.units or UNITS:
        for path in expand(UNITS[unit][2], tree):
            lines, candidates = candidate_lines(path, tree)
            for number, group, start, end, kind in candidates:
                if any(operator(lines[number - 1], start, end, kind) for operator in OPERATORS):
                    print(f"{group}\t{unit}\t{path}\t{number}")


def follow(path, number, base):
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", base, "HEAD", "--", path], capture_output=True, text=True)
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff.stdout, re.MULTILINE):
        start, removed, added = int(match.group(1)), int(match.group(2) or 1), int(match.group(3) or 1)
        if removed and start <= number < start + removed:
            return None
        if (start + removed - 1 if removed else start) < number:
            shift += added - removed
    return number + shift


def command_relocate(arguments):
    tree = os.path.abspath(arguments.tree)
    relative = os.path.relpath(os.path.abspath(arguments.table), ROOT)
    base = subprocess.run(["git", "-C", ROOT, "log", "-1", "--format=%H", "--", relative], capture_output=True, text=True)
    kept = []
    for row in read_table(arguments.table):
        lines = read_lines(tree, row["file"])
        number = int(row["line"])
        found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        where = f"row {row['id']}: {row['file']} line {number}"

        # follow the line through the changes since the table was committed, else look for its text
        followed = follow(row["file"], number, base.stdout.strip()) if base.stdout.strip() else None
        if number in found:
            pass
        elif followed in found or len(found) == 1:
            row["line"] = str(followed if followed in found else found[0])
            print(f"{where} moved to {row['line']}", file=sys.stderr)
        elif not found:
            print(f"{where} is gone, row removed", file=sys.stderr)
            continue
        else:
            print(f"{where} moved, {len(found)} matches, left as is", file=sys.stderr)
        kept.append(row)
    write_table(arguments.table, kept)


def command_draw(arguments):
    tree = os.path.abspath(arguments.tree)
    table = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in table}
    with open(arguments.starts, encoding="utf-8") as handle:
        starts = [int(line) for line in handle if line.strip()]

    # ids of rows that left are never given again
    relative = os.path.relpath(os.path.abspath(arguments.table), ROOT)
    committed = subprocess.run(["git", "-C", ROOT, "show", f"HEAD:{relative}"], capture_output=True, text=True)
    ids = [int(row["id"]) for row in table + list(csv.DictReader(committed.stdout.splitlines()))]
    next_id = max(ids, default=0) + 1

    added = []
    linted = set()
    for group, shuffled, count in (
        ("control", arguments.control, arguments.control_count),
        ("datapath", arguments.datapath, arguments.datapath_count),
    ):
        with open(shuffled, encoding="utf-8") as handle:
            pool = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
        picked = 0
        for _, unit, path, number in pool:
            if picked == count:
                break
            if (path, number) in taken:
                continue
            if unit not in linted:
                ok, log = lint_tree(tree, unit, None)
                if not ok:
                    fail(f"the unchanged {unit} sources do not lint clean:\n{log}")
                linted.add(unit)
            lines, candidates = candidate_lines(path, tree)
            span = next((candidate for candidate in candidates if candidate[0] == int(number)), None)
            if span is None:
                continue
            _, _, start, end, kind = span
            text = lines[int(number) - 1]
            first = starts[next_id - 1] % len(OPERATORS)
            for step in range(len(OPERATORS)):
                mutated = OPERATORS[(first + step) % len(OPERATORS)](text, start, end, kind)
                if not mutated or mutated.strip() == text.strip():
                    continue
                row = dict(zip(TABLE_COLUMNS, [str(next_id), unit, path, number, group, text.strip(), mutated.strip()]))
                row["test"] = unit_test(unit, tree)
                apply_row(tree, row)
                ok, _ = lint_tree(tree, unit, path)
                write_lines(tree, path, lines)
                if ok:
                    break
                print(f"skip {path}:{number} operator {(first + step) % len(OPERATORS) + 1}: lint", file=sys.stderr)
            else:
                continue
            print(f"row {next_id}: {path}:{number} {row['new']}", file=sys.stderr)
            added.append(row)
            taken.add((path, number))
            next_id += 1
            picked += 1
        if picked < count:
            fail(f"only {picked} of {count} {group} lines could be drawn")

    write_table(arguments.table, table + added)
    print(f"{arguments.table}: {len(added)} rows added, {len(table) + len(added)} in all", file=sys.stderr)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    tree = commands.add_parser("tree")
    tree.add_argument("--revision", default="HEAD")
    pool = commands.add_parser("pool")
    pool.add_argument("--units", nargs="*", choices=list(UNITS))
    relocate = commands.add_parser("relocate")
    draw = commands.add_parser("draw")
    for option in ("control", "datapath", "starts"):
        draw.add_argument(f"--{option}", required=True)
    for option in ("control-count", "datapath-count"):
        draw.add_argument(f"--{option}", type=int, required=True)
    for command in (relocate, draw):
        command.add_argument("--table", required=True)
    for command in (tree, pool, relocate, draw):
        command.add_argument("--tree", required=True)
    arguments = parser.parse_args()
    handlers = {"tree": command_tree, "pool": command_pool, "relocate": command_relocate, "draw": command_draw}
    handlers[arguments.command](arguments)
    return 0


if __name__ == "__main__":
    sys.exit(main())
