#!/usr/bin/env python3

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE_COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

UNIT_FILES = {
    "fetch": [
        "rtl/core/fbd_fetch.sv",
        "rtl/core/fbd_loop_stack.sv",
        "rtl/core/fbd_loop_buffer.sv",
    ],
    "scalar": [
        "rtl/core/fbd_scalar.sv",
        "rtl/core/fbd_decode.sv",
        "rtl/core/fbd_scalar_alu.sv",
        "rtl/core/fbd_lsu.sv",
        "rtl/core/fbd_write_scoreboard.sv",
        "rtl/core/fbd_sequencer.sv",
        "rtl/core/fbd_scalar_regfile.sv",
    ],
    "vector": [
        "rtl/core/fbd_vector.sv",
        "rtl/core/fbd_vrf.sv",
        "rtl/core/fbd_dot_operands.sv",
        "rtl/core/fbd_valu.sv",
        "rtl/core/fbd_mac_lane.sv",
    ],
    "window": [
        "rtl/core/fbd_window.sv",
        "rtl/core/fbd_window_row.sv",
    ],
    "stream": [
        "rtl/stream/fbd_stream_in.sv",
        "rtl/stream/fbd_stream_out.sv",
        "rtl/stream/fbd_unpacker.sv",
    ],
    "host": [
        "rtl/host/fbd_axil_slave.sv",
        "rtl/host/fbd_host.sv",
        "rtl/host/fbd_host_imem.sv",
        "rtl/host/fbd_host_dmem.sv",
        "rtl/host/fbd_host_regs.sv",
    ],
}

# each unit is linted alone, as its own testbench builds it, and inside the top level
UNIT_LINTS = {
    "fetch": [
        (
            "fbd_fetch",
            [
                "rtl/lint_waivers.vlt",
                "dv/unit/fetch/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/common/fbd_ram_sp.sv",
                "rtl/common/fbd_ram_1r1w.sv",
                "rtl/core/fbd_loop_stack.sv",
                "rtl/core/fbd_loop_buffer.sv",
                "rtl/core/fbd_fetch.sv",
            ],
        )
    ],
    "scalar": [
        (
            "fbd_scalar",
            [
                "rtl/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/core/fbd_scalar_pkg.sv",
                "rtl/core/fbd_decode.sv",
                "rtl/core/fbd_scalar_alu.sv",
                "rtl/core/fbd_scalar_regfile.sv",
                "rtl/core/fbd_lsu.sv",
                "rtl/core/fbd_write_scoreboard.sv",
                "rtl/core/fbd_sequencer.sv",
                "rtl/core/fbd_scalar.sv",
            ],
        )
    ],
    "vector": [
        (
            "fbd_vector",
            [
                "dv/unit/vector/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/core/fbd_vrf.sv",
                "rtl/core/fbd_dot_operands.sv",
                "rtl/core/fbd_valu.sv",
                "rtl/core/fbd_mac_lane.sv",
                "rtl/core/fbd_vector.sv",
            ],
        )
    ],
    "window": [
        (
            "fbd_window",
            [
                "dv/unit/window/lint_waivers.vlt",
                "rtl/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/common/fbd_ram_sp.sv",
                "rtl/core/fbd_window_row.sv",
                "rtl/core/fbd_window.sv",
            ],
        )
    ],
    "stream": [
        (
            "fbd_stream_in",
            [
                "dv/unit/stream/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/common/fbd_ram_1r1w.sv",
                "rtl/stream/fbd_unpacker.sv",
                "rtl/stream/fbd_stream_in.sv",
            ],
        ),
        (
            "fbd_stream_out",
            [
                "dv/unit/stream/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/stream/fbd_stream_out.sv",
            ],
        ),
    ],
    "host": [
        (
            "fbd_host",
            [
                "dv/unit/host/lint_waivers.vlt",
                "rtl/fbd_pkg.sv",
                "rtl/host/fbd_axil_slave.sv",
                "rtl/host/fbd_host_imem.sv",
                "rtl/host/fbd_host_dmem.sv",
                "rtl/host/fbd_host_regs.sv",
                "rtl/host/fbd_host.sv",
            ],
        )
    ],
}

TOP_LINT = ("fbd_top", ["rtl/lint_waivers.vlt", "-f", "rtl/fbd_top.f"])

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
CASE_LABEL = re.compile(
    r"^(default|[A-Za-z_][\w:]*|\d+'[bdhoBDHO][0-9a-fA-F_]+)"
    r"(\s*,\s*([A-Za-z_][\w:]*|\d+'[bdhoBDHO][0-9a-fA-F_]+))*\s*:(?!:)\s*"
)
IF_START = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
SIZED_LITERAL = re.compile(r"(?<![\w'$])(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)(?![\w'])")
UNSIZED_LITERAL = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


# text helpers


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
        if character == "]":
            depth -= 1
        depths.append(depth)
        if character == "[":
            depth += 1
    return depths


def scan_lhs(text, position):
    match = re.match(r"[A-Za-z_]\w*", text[position:])
    if not match:
        return -1
    index = position + match.end()
    while index < len(text):
        if text[index] == "[":
            close = match_close(text, index, "[", "]")
            if close < 0:
                return -1
            index = close + 1
        elif text[index] == ".":
            field = re.match(r"\.[A-Za-z_]\w*", text[index:])
            if not field:
                return -1
            index += field.end()
        else:
            break
    return index


def scan_operand(text, position):
    index = position
    while index < len(text) and text[index] in "!~-":
        index += 1
    if index >= len(text):
        return -1
    if text[index] in "({":
        close = match_close(text, index, text[index], ")" if text[index] == "(" else "}")
        if close < 0:
            return -1
        index = close + 1
    else:
        match = re.match(r"\$?[A-Za-z_0-9][\w$]*(::\w+)?('[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+)?", text[index:])
        if not match:
            return -1
        index += match.end()
        if index < len(text) and text[index] == "'" and index + 1 < len(text) and text[index + 1] == "(":
            close = match_close(text, index + 1, "(", ")")
            if close < 0:
                return -1
            index = close + 1
        elif index < len(text) and text[index] == "(":
            close = match_close(text, index, "(", ")")
            if close < 0:
                return -1
            index = close + 1
    while index < len(text):
        if text[index] == "[":
            close = match_close(text, index, "[", "]")
            if close < 0:
                return -1
            index = close + 1
        elif text[index] == "." and re.match(r"\.[A-Za-z_]", text[index:]):
            index += re.match(r"\.[A-Za-z_]\w*", text[index:]).end()
        else:
            break
    return index


# source parsing


def read_declarations(lines):
    found = {}
    pattern = re.compile(
        r"^\s*(input|output|inout)?\s*(var\s+)?(?P<type>[A-Za-z_]\w*(::\w+)?)\s*(signed\s+)?"
        r"(?P<packed>(\[[^\]]*\]\s*)*)(?P<names>[A-Za-z_]\w*(\s*\[[^\]]*\])*"
        r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*)\s*[;,=)]?\s*$"
    )
    for raw in lines:
        text = strip_comment(raw).rstrip()
        match = pattern.match(text)
        if not match:
            continue
        kind = match.group("type")
        if kind in ("assign", "return", "end", "begin", "else", "default"):
            continue
        one_bit = kind in ("logic", "wire", "reg", "bit") and not match.group("packed").strip()
        for name in re.split(r"\s*,\s*", match.group("names")):
            name = re.sub(r"\s*\[.*$", "", name)
            found[name] = (one_bit, kind)
    return found


def split_statement(text):
    body = text.strip()
    offset = len(text) - len(text.lstrip())

    if IF_START.match(body):
        open_paren = body.index("(")
        close = match_close(body, open_paren, "(", ")")
        if close < 0:
            return (offset + open_paren + 1, offset + len(body), "open_condition", None)
        return (offset + open_paren + 1, offset + close, "condition", None)

    label = CASE_LABEL.match(body)
    if label and not re.match(r"^[A-Za-z_]\w*\s*:\s*begin\b", body) and label.group(1) != "else":
        offset += label.end()
        body = body[label.end():]
        if not body or body == ";" or body.startswith("begin"):
            return None

    if body.startswith("return "):
        end = body.rfind(";")
        return (offset + 7, offset + (end if end >= 0 else len(body)), "expression", None)

    assign = body.startswith("assign ")
    start = 7 if assign else 0
    while start < len(body) and body[start] == " ":
        start += 1
    lhs_end = scan_lhs(body, start)
    if lhs_end < 0:
        return None
    rest = body[lhs_end:]
    operator = re.match(r"\s*(<=|=)(?!=)\s*", rest)
    if not operator:
        return None
    target = body[start:lhs_end]
    region_start = lhs_end + operator.end()
    end = body.rfind(";")
    region_end = end if end >= 0 else len(body)
    return (offset + region_start, offset + region_end, "expression", target)


def target_is_control(target, declarations):
    if target is None:
        return False
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", target))
    if not names:
        return False
    if CONTROL_NAME.search(re.sub(r"(_\d)?(_[qde]|_m\d|_l|_\d)*$", "", names[-1])):
        return True
    one_bit, kind = declarations.get(names[0], (False, ""))
    if one_bit and len(names) == 1:
        return True
    return bool(CONTROL_TYPE.search(kind))


def has_compare(region):
    return bool(re.search(r" (==|!=|<|>|<=|>=|&&|\|\|) |!(?!=)", region))


def is_flag(region):
    return region.strip() in ("1'b0", "1'b1")


def candidate_lines(path, root):
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    declarations = read_declarations(lines)
    candidates = []
    carry = None
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw).rstrip()
        body = text.strip()

        if carry is not None:
            kind, target = carry
            if body.endswith(";") or (kind == "condition" and re.search(r"\)\s*begin$", body)):
                carry = None
            if kind == "skip" or not body:
                continue
            end = len(text) - 1 if body.endswith(";") else len(text)
            start = len(text) - len(text.lstrip())
            control = kind == "condition" or target_is_control(target, declarations) or has_compare(body)
            candidates.append((number, "control" if control else "datapath", start, end, "expression"))
            continue

        if not body or body.startswith("//") or body.startswith("`") or body.startswith("/*"):
            continue
        if "rst_n" in body or body.startswith(".") or body.startswith(")") or body.startswith("("):
            continue
        if body.endswith("(") or body.endswith("#("):
            continue

        if IF_START.match(body):
            region = split_statement(text)
            if region[2] == "open_condition":
                carry = ("condition", None)
                candidates.append((number, "control", region[0], region[1], "expression"))
            else:
                candidates.append((number, "control", region[0], region[1], "condition"))
            continue

        if SKIP_WORDS.match(body) or (DECLARATION.match(body) and not body.startswith("assign ")):
            if not body.endswith(";") and not body.endswith("begin") and not body.endswith("end"):
                if body.startswith(("localparam", "parameter", "typedef", "logic", "wire")):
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
        control = (
            target_is_control(target, declarations) or has_compare(text[start:end]) or is_flag(text[start:end])
        )
        candidates.append((number, "control" if control else "datapath", start, end, kind))
    return lines, candidates


# fault operators, tried in this order from a start drawn per row


def invert_condition(text, start, end, kind):
    if kind != "condition":
        return None
    condition = text[start:end]
    inner = f"!{condition}" if re.fullmatch(r"[\w.]+(\[[^\]]*\])*", condition) else f"!({condition})"
    return text[:start] + inner + text[end:]


def swap_logic(text, start, end, kind):
    match = re.search(r"(?:(?<=\s)|^)(&&|\|\|)(?=\s)", text[start:end])
    if not match:
        return None
    position = start + match.start(1)
    other = "||" if match.group(1) == "&&" else "&&"
    return text[:position] + other + text[position + 2:]


def swap_equality(text, start, end, kind):
    match = re.search(r" (==|!=) ", text[start:end])
    if not match:
        return None
    position = start + match.start(1)
    other = "!=" if match.group(1) == "==" else "=="
    return text[:position] + other + text[position + 2:]


def shift_relation(text, start, end, kind):
    match = re.search(r" (<=|>=|<|>) ", text[start:end])
    if not match:
        return None
    position = start + match.start(1)
    operator = match.group(1)
    other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[operator]
    return text[:position] + other + text[position + len(operator):]


def constant_plus_one(text, start, end, kind):
    region = text[start:end]
    depths = bracket_depths(region)
    fill = re.search(r"(?<![\w'])'0(?![\w'])", region)
    candidates = []
    for match in SIZED_LITERAL.finditer(region):
        if depths[match.start()] == 0:
            candidates.append(("sized", match))
            break
    for match in UNSIZED_LITERAL.finditer(region):
        following = region[match.end():match.end() + 1]
        if depths[match.start()] == 0 and following != "'":
            candidates.append(("unsized", match))
            break
    if fill and depths[fill.start()] == 0:
        candidates.append(("fill", fill))
    if not candidates:
        return None
    form, match = min(candidates, key=lambda item: item[1].start())
    if form == "fill":
        replacement = "'1"
    elif form == "unsized":
        replacement = str(int(match.group(1)) + 1)
    else:
        width = int(match.group(1))
        base = match.group(3).lower()
        digits = match.group(4).replace("_", "")
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base]
        if re.search(r"[xXzZ]", digits):
            return None
        value = (int(digits, radix) + 1) % (1 << width)
        formatted = {"b": format(value, "b"), "d": str(value), "h": format(value, "x"), "o": format(value, "o")}[base]
        replacement = f"{width}'{match.group(2)}{match.group(3)}{formatted}"
    position = start + match.start()
    return text[:position] + replacement + text[start + match.end():]


def drop_term(text, start, end, kind):
    region = text[start:end]
    for match in re.finditer(r" ([+-]) (?!:)", region):
        operand_start = match.end()
        operand_end = scan_operand(region, operand_start)
        if operand_end < 0:
            continue
        following = region[operand_end:].lstrip()
        if following.startswith(("*", "/", "%", "<<", ">>")):
            continue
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
    depth = 0
    colon = -1
    for index in range(question + 1, len(region)):
        character = region[index]
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
            if depth < 0:
                break
        elif character == ":" and depth == 0 and region[index - 1] != ":" and region[index + 1:index + 2] != ":":
            colon = index
            break
    if colon < 0:
        return None
    arm_end = len(region)
    depth = 0
    for index in range(colon + 1, len(region)):
        character = region[index]
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
            if depth < 0:
                arm_end = index
                break
        elif character == "," and depth == 0:
            arm_end = index
            break
    first = region[question + 1:colon].strip()
    second = region[colon + 1:arm_end].strip()
    if not first or not second or first == second:
        return None
    swapped = region[:question + 1] + f" {second} : {first}" + region[arm_end:]
    if arm_end < len(region) and region[arm_end - 1] == " ":
        swapped = region[:question + 1] + f" {second} : {first} " + region[arm_end:]
    return text[:start] + swapped + text[end:]


def stuck_zero(text, start, end, kind):
    region = text[start:end]
    for match in re.finditer(r"(?<![\w.'$])[A-Za-z_]\w*(\.[A-Za-z_]\w*)*\[([^\[\]:]+)\]", region):
        if region[match.end():match.end() + 1] in ("[", "."):
            continue
        return text[:start + match.start()] + "1'b0" + text[start + match.end():]
    fill = re.search(r"(?<![\w'])'1(?![\w'])", region)
    if fill:
        return text[:start + fill.start()] + "'0" + text[start + fill.end():]
    stripped = region.strip()
    if kind == "expression" and re.fullmatch(r"[A-Za-z_]\w*(\.[A-Za-z_]\w*)*(\[[^\]]*\])*", stripped):
        if stripped[0].isupper():
            return None
        lead = len(region) - len(region.lstrip())
        return text[:start + lead] + "'0" + text[start + lead + len(stripped):]
    return None


def swap_bitwise(text, start, end, kind):
    match = re.search(r" ([&|^]) ", text[start:end])
    if not match:
        return None
    position = start + match.start(1)
    other = {"&": "|", "|": "&", "^": "|"}[match.group(1)]
    return text[:position] + other + text[position + 1:]


def swap_arithmetic(text, start, end, kind):
    match = re.search(r" ([+-]) (?!:)", text[start:end])
    if not match:
        return None
    position = start + match.start(1)
    other = "-" if match.group(1) == "+" else "+"
    return text[:position] + other + text[position + 1:]


def drop_negation(text, start, end, kind):
    match = re.search(r"!(?!=)|~(?![&|^])", text[start:end])
    if not match:
        return None
    position = start + match.start()
    return text[:position] + text[position + 1:]


OPERATORS = [
    invert_condition,
    swap_logic,
    swap_equality,
    shift_relation,
    constant_plus_one,
    drop_term,
    enable_one,
    swap_mux,
    stuck_zero,
    swap_bitwise,
    swap_arithmetic,
    drop_negation,
]


# lint of a mutated tree


def lint_commands(unit):
    commands = []
    for top, sources in UNIT_LINTS[unit] + [TOP_LINT]:
        commands.append(["verilator", "--lint-only", "-Wall", "--top-module", top] + sources)
    return commands


def lint_tree(tree, unit, file):
    for command in lint_commands(unit):
        if command[4] != "fbd_top" and file not in command:
            continue
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
        if result.returncode != 0:
            return False, " ".join(command) + "\n" + result.stdout + result.stderr
    return True, ""


def apply_row(tree, row):
    path = os.path.join(tree, row["file"])
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
    except OSError as error:
        return f"cannot read {row['file']}: {error}"
    number = int(row["line"])
    if number < 1 or number > len(lines) or lines[number - 1].strip() != row["old"]:
        return f"old text not found at {row['file']}:{number}"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


# table


def unit_of(path):
    for unit, files in UNIT_FILES.items():
        if path in files:
            return unit
    fail(f"{path} belongs to no unit")
    return None


def unit_test(unit, root):
    path = os.path.join(root, "dv", "tests", "lists", f"{unit}.txt")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^(unit_\w+)\s*:\s*(\S.*)$", line.strip())
            if match:
                return match.group(2)
    fail(f"no unit test in {path}")
    return None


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
def export_tree(tree, revision):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    archive = subprocess.run(
        ["git", "-C", ROOT, "archive", "--format=tar", revision, "rtl", "dv"], capture_output=True, check=True
    ).stdout
    subprocess.run(["tar", "-x", "-C", tree], input=archive, check=True)


def command_tree(arguments):
    export_tree(os.path.abspath(arguments.tree), arguments.revision)
    return 0


def command_pool(arguments):
    tree = os.path.abspath(arguments.tree)
    for unit, files in UNIT_FILES.items():
        for path in files:
            lines, candidates = candidate_lines(path, tree)
            for number, group, start, end, kind in candidates:
                text = lines[number - 1]
                if any(operator(text, start, end, kind) for operator in OPERATORS):
                    print(f"{group}\t{unit}\t{path}\t{number}")
    return 0


def command_draw(arguments):
    table = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in table}
    # ids of rows that left are never given again
    committed = subprocess.run(
        ["git", "-C", ROOT, "show", f"HEAD:{os.path.relpath(os.path.abspath(arguments.table), ROOT)}"],
        capture_output=True,
        text=True,
    ).stdout
    committed_ids = [int(row["id"]) for row in csv.DictReader(committed.splitlines())] if committed else []
    next_id = max([int(row["id"]) for row in table] + committed_ids, default=0) + 1
    with open(arguments.starts, encoding="utf-8") as handle:
        starts = [int(line) for line in handle if line.strip()]

    tree = os.path.abspath(arguments.tree)
    pristine = os.path.join(tree, "pristine")
    shutil.rmtree(pristine, ignore_errors=True)
    shutil.copytree(os.path.join(tree, "rtl"), pristine)
    for unit in UNIT_FILES:
        ok, log = lint_tree(tree, unit, None)
        if not ok:
            fail(f"the unchanged {unit} sources do not lint clean:\n{log}")

    parsed = {}
    added = []
    for group, shuffled, count in (
        ("control", arguments.control, arguments.control_count),
        ("datapath", arguments.datapath, arguments.datapath_count),
    ):
        with open(shuffled, encoding="utf-8") as handle:
            pool = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
        picked = 0
        for entry_group, unit, path, number in pool:
            if picked == count:
                break
            if entry_group != group or (path, number) in taken:
                continue
            if path not in parsed:
                parsed[path] = candidate_lines(path, tree)
            lines, candidates = parsed[path]
            spans = {candidate[0]: candidate for candidate in candidates}
            if int(number) not in spans:
                continue
            _, _, start, end, kind = spans[int(number)]
            text = lines[int(number) - 1]
            start_index = starts[next_id - 1] % len(OPERATORS)
            chosen = None
            for step in range(len(OPERATORS)):
                operator = OPERATORS[(start_index + step) % len(OPERATORS)]
                mutated = operator(text, start, end, kind)
                if not mutated or mutated.strip() == text.strip():
                    continue
                row = {
                    "id": str(next_id),
                    "unit": unit,
                    "file": path,
                    "line": number,
                    "class": group,
                    "old": text.strip(),
                    "new": mutated.strip(),
                    "test": unit_test(unit, tree),
                }
                error = apply_row(tree, row)
                if error:
                    fail(error)
                ok, _ = lint_tree(tree, unit, path)
                shutil.copyfile(os.path.join(pristine, os.path.relpath(path, "rtl")), os.path.join(tree, path))
                if ok:
                    chosen = row
                    break
                print(f"skip {path}:{number} {operator.__name__}: does not lint clean", file=sys.stderr)
            if chosen is None:
                continue
            print(f"row {next_id}: {path}:{number} {chosen['new']}", file=sys.stderr)
            added.append(chosen)
            taken.add((path, number))
            next_id += 1
            picked += 1
        if picked < count:
            fail(f"only {picked} of {count} {group} lines could be drawn")

    write_table(arguments.table, table + added)
    print(f"{arguments.table}: {len(added)} rows added, {len(table) + len(added)} in all", file=sys.stderr)
    return 0


def command_relocate(arguments):
    tree = os.path.abspath(arguments.tree)
    kept = []
    for row in read_table(arguments.table):
        with open(os.path.join(tree, row["file"]), encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            kept.append(row)
            continue
        found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if not found:
            print(f"row {row['id']}: line gone from {row['file']}, row removed", file=sys.stderr)
            continue
        if len(found) == 1:
            print(f"row {row['id']}: {row['file']} line {number} moved to {found[0]}", file=sys.stderr)
            row["line"] = str(found[0])
        else:
            print(f"row {row['id']}: {row['file']} line {number} moved, {len(found)} matches, left as is", file=sys.stderr)
        kept.append(row)
    write_table(arguments.table, kept)
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    tree = commands.add_parser("tree")
    tree.add_argument("--revision", default="HEAD")
    tree.add_argument("--tree", required=True)
    pool = commands.add_parser("pool")
    pool.add_argument("--tree", required=True)
    relocate = commands.add_parser("relocate")
    relocate.add_argument("--tree", required=True)
    relocate.add_argument("--table", required=True)
    draw = commands.add_parser("draw")
    draw.add_argument("--control", required=True)
    draw.add_argument("--datapath", required=True)
    draw.add_argument("--control-count", type=int, required=True)
    draw.add_argument("--datapath-count", type=int, required=True)
    draw.add_argument("--starts", required=True)
    draw.add_argument("--table", required=True)
    draw.add_argument("--tree", required=True)
    arguments = parser.parse_args()
    if arguments.command == "tree":
        return command_tree(arguments)
    if arguments.command == "pool":
        return command_pool(arguments)
    if arguments.command == "relocate":
        return command_relocate(arguments)
    return command_draw(arguments)


if __name__ == "__main__":
    sys.exit(main())
