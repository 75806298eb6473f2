#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "py"))
import flist  # noqa: E402

# RTL files by unit: the unit's own test, and whether the file is control logic
UNIT_FILES = [
    ("rtl/ion_ctrl.sv", "ctrl", "test-ctrl", True),
    ("rtl/ion_ctrl_admit.sv", "ctrl", "test-ctrl", True),
    ("rtl/ion_ctrl_fetch.sv", "ctrl", "test-ctrl", True),
    ("rtl/ion_ctrl_regs.sv", "ctrl", "test-ctrl", True),
    ("rtl/ion_vermgr.sv", "vermgr", "test-vermgr", True),
    ("rtl/ion_stream.sv", "stream", "test-stream", True),
    ("rtl/ion_stream_fetch.sv", "stream", "test-stream", True),
    ("rtl/ion_stream_walk.sv", "stream", "test-stream", True),
    ("rtl/ion_stream_addr.sv", "stream", "test-stream", True),
    ("rtl/ion_rob.sv", "rob", "test-rob", True),
    ("rtl/ion_memport.sv", "memport", "test-memport", True),
    ("rtl/ion_accum.sv", "accum", "test-accum", True),
    ("rtl/ion_accum_lane.sv", "accum", "test-accum", False),
    ("rtl/ion_merge.sv", "merge", "test-accmerge", True),
    ("rtl/ion_merge_out.sv", "merge", "test-accmerge", True),
    ("rtl/ion_merge_tree.sv", "merge", "test-accmerge", False),
    ("rtl/ion_merge_node.sv", "merge", "test-accmerge", False),
    ("rtl/ion_merge_wdata.sv", "merge", "test-accmerge", False),
    ("rtl/lib/ion_fifo.sv", "fifo", "test-fifo", False),
    ("rtl/lib/ion_ram_1r1w.sv", "ram", "test-ram", False),
    ("rtl/lib/ion_fp32_add.sv", "arith", "fp32_add", False),
    ("rtl/lib/ion_bf16_mul.sv", "arith", "fp32_add", False),
    ("rtl/ion_dequant.sv", "dequant", "test-dequant", True),
    ("rtl/lib/ion_fp32_bf16_mul.sv", "arith", "test-fp32-bf16-mul", False),
]

# PQ retrieval engine: RTL files by unit, as above. The control unit and the
# output unit have no testbench of their own, so their rows name the top-level
# test that runs them, and the memory port is tested with the reader.
PQ_UNIT_FILES = [
    ("rtl/ion_pq_ctrl.sv", "pq_ctrl", "pq-random", True),
    ("rtl/ion_pq_ctrl_regs.sv", "pq_ctrl", "pq-random", True),
    ("rtl/ion_pq_reader.sv", "pq_reader", "test-pq-reader", True),
    ("rtl/ion_pq_reader_seg.sv", "pq_reader", "test-pq-reader", True),
    ("rtl/ion_pq_reader_issue.sv", "pq_reader", "test-pq-reader", True),
    ("rtl/ion_pq_reader_release.sv", "pq_reader", "test-pq-reader", True),
    ("rtl/ion_pq_memport.sv", "pq_memport", "test-pq-reader", True),
    ("rtl/ion_pq_lut_build.sv", "pq_lut", "test-pq-lut", True),
    ("rtl/ion_pq_lut_lane.sv", "pq_lut", "test-pq-lut", False),
    ("rtl/ion_pq_lut_tree.sv", "pq_lut", "test-pq-lut", False),
    ("rtl/ion_pq_scan.sv", "pq_scan", "test-pq-lut", True),
    ("rtl/ion_pq_scan_tree.sv", "pq_scan", "test-pq-lut", False),
    ("rtl/ion_pq_topk.sv", "pq_topk", "test-pq-topk", True),
    ("rtl/ion_pq_topk_filter.sv", "pq_topk", "test-pq-topk", False),
    ("rtl/ion_pq_topk_list.sv", "pq_topk", "test-pq-topk", True),
    ("rtl/ion_pq_topk_cell.sv", "pq_topk", "test-pq-topk", False),
    ("rtl/ion_pq_out.sv", "pq_out", "pq-random", True),
    ("rtl/ion_pq_out_write.sv", "pq_out", "pq-random", True),
]
PQ_PACKAGES = ["rtl/ion_pq_pkg.sv", "rtl/ion_pq_reader_pkg.sv"]
PQ_FILE_LIST = "rtl/ion_pq.f"
PQ_TOP = "ion_pq_top"

# Build Q: files that only build Q compiles, the test that runs each unit in
# build Q, and the top and file list that a Q mutant must build with
QUANT_ONLY_FILES = {"rtl/ion_dequant.sv", "rtl/lib/ion_fp32_bf16_mul.sv"}
QUANT_TESTS = {
    "ctrl": "test-ctrl-q",
    "vermgr": "test-vermgr-q",
    "stream": "test-stream-q",
    "rob": "test-rob-q",
    "accum": "test-accum-q",
    "dequant": "test-dequant",
    "arith": "test-fp32-bf16-mul",
}
QUANT_FILE_LIST = "rtl/ion_q.f"
QUANT_TOP = "ion_top_q"
QUANT_WORD = re.compile(r"\b(q8|Quant|quant|\w*_q8|q8_\w*)\b")

# The macro tiling of the RAM wrapper is run only by its macro test
RAM_MACRO_TEST = "test-ram-macros"

# Sources read with the units to check that a mutant still builds
PACKAGES = [
    "rtl/ion_pkg.sv", "rtl/ion_merge_pkg.sv", "rtl/ion_stream_pkg.sv", "rtl/lib/ion_fp_pkg.sv"
]
TOP_FILE = "rtl/ion_top.sv"

MUTANTS = 30
CONTROL_SHARE = 15
COLUMNS = ["id", "file", "line", "old", "new", "unit", "part", "operator", "test"]

HEADER = """\
# Mutant table
# Each row is a deliberate one-line bug in the RTL, planted only in a copy of
# the tree under the build folder by dv/mutants/run.py to show that the named
# test catches it. No row is ever applied to the sources. Rows are drawn by
# dv/mutants/draw.py and a later draw only adds rows. A row leaves the table
# only where its mutant does not build or its line is gone.
"""

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|localparam|parameter|"
    r"typedef|import|input|output|inout|enum|struct|union|function|endfunction|task|endtask|"
    r"module|endmodule|package|endpackage|generate|endgenerate|always_ff|always_comb|always_latch|"
    r"always|initial|final|default\s+(disable|clocking)|clocking|endclocking|`)\b")
TYPED_DECLARATION = re.compile(
    r"^\s*[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;\s*$")
INSTANCE = re.compile(r"^\s*(\.|\)|[A-Za-z_]\w*\s*#\s*\(|[A-Za-z_]\w*\s+u_\w+\s*\()")
STRUCTURE = re.compile(r"^\s*(end|begin|else|endcase|join)\b[\w\s:]*(begin)?\s*$")
ASSERTION_START = re.compile(
    r"^\s*(//\s*Assertions\b|default\s+disable\s+iff|default\s+clocking|([A-Za-z_]\w*\s*:\s*)?"
    r"(assert|assume|cover)\b|`ifndef\s+SYNTHESIS|property\b|sequence\b)")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def check_conditions(lines):
    """Line numbers of conditions whose block only reports an error at elaboration."""
    excluded = set()
    index = 0
    while index < len(lines):
        if re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(", strip_comment(lines[index])):
            depth = 0
            end = index
            for end in range(index, len(lines)):
                code = strip_comment(lines[end])
                depth += code.count("(") - code.count(")")
                if depth <= 0 and re.search(r"\bbegin\b", code):
                    break
            body = end + 1
            while body < len(lines) and not strip_comment(lines[body]).strip():
                body += 1
            if body < len(lines) and re.search(r"\$(error|fatal|warning|info)\b", lines[body]):
                excluded.update(range(index + 1, end + 2))
        index += 1
    return excluded


def logic_lines(path):
    """Yield (line number, text) of the logic lines of one RTL file."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    checks = check_conditions(lines)
    in_header = False
    in_assertions = False
    in_block_comment = False
    for number, text in enumerate(lines, 1):
        code = strip_comment(text)
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if code.lstrip().startswith("/*"):
            in_block_comment = "*/" not in code
            continue
        if re.match(r"^\s*module\b", code):
            in_header = True
            in_assertions = False
        if in_header:
            if re.match(r"^\s*\)\s*;\s*$", code):
                in_header = False
            continue
        if ASSERTION_START.match(text):
            in_assertions = True
        if re.match(r"^\s*endmodule\b", code):
            in_assertions = False
            continue
        if in_assertions or number in checks or not code.strip() or "\t" in text:
            continue
        if DECLARATION.match(code) or TYPED_DECLARATION.match(code):
            continue
        if INSTANCE.match(code) or STRUCTURE.match(code):
            continue
        if re.search(r"\$(error|fatal|warning|info|display|write|finish|stop)\b", code):
            continue
        yield number, text


def quant_lines(path):
    """Line numbers of a file's build Q logic.

    A line is build Q logic when it lies in a block that only a build with
    Q8 tables generates, or when it names the Q8 format or the quant switch.
    """
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    if path in QUANT_ONLY_FILES:
        return set(range(1, len(lines) + 1))
    inside = set()
    depth = 0
    guards = []
    for number, text in enumerate(lines, 1):
        code = strip_comment(text)
        if guards or QUANT_WORD.search(code):
            inside.add(number)
        pending = bool(re.search(r"\bif\s*\(.*\b[Qq]uant\b", code))
        for token in re.findall(r"\bbegin\b|\bend\b", code):
            if token == "begin":
                depth += 1
                if pending:
                    guards.append(depth)
                    pending = False
            else:
                if guards and guards[-1] == depth:
                    guards.pop()
                depth -= 1
    return inside


def reset_branch_lines(path):
    """Line numbers of assignments inside the reset branch of a register block."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    inside = set()
    depth_indent = None
    for number, text in enumerate(lines, 1):
        if depth_indent is None:
            match = re.match(r"^(\s*)if\s*\(\s*!\s*rst_n\s*\)\s*begin", text)
            if match:
                depth_indent = len(match.group(1))
            continue
        indent = len(text) - len(text.lstrip())
        if text.strip().startswith("end") and indent == depth_indent:
            depth_indent = None
            continue
        if "<=" in text:
            inside.add(number)
    return inside


def ram_macro_lines(path):
    """Line numbers of the RAM wrapper's macro branch."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    start = end = None
    for number, text in enumerate(lines, 1):
        if start is None and re.search(r"begin\s*:\s*gen_macros\b", text):
            start = number
        if start is not None and re.search(r"begin\s*:\s*gen_flops\b", text):
            end = number
            break
    return set(range(start, end)) if start and end else set()


# Control or datapath by line
# Where a file mixes the two, a line is control logic when it is a condition or
# a loop, or when it assigns a single bit or a state; a line that assigns a
# wider word is datapath.

BIT_TYPES = ("logic", "bit", "wire", "reg")
TYPEDEF = re.compile(r"^\s*typedef\s+(logic|bit)\s*((\[[^\]]*\]\s*)*)([A-Za-z_]\w*)\s*;")
ENUM_TYPEDEF = re.compile(r"^\s*}\s*([A-Za-z_]\w*_e)\s*;")
FIELD = re.compile(r"^\s*(logic|bit)\s+([A-Za-z_]\w*)\s*;")
SIGNAL = re.compile(
    r"^\s*(input|output|inout)?\s*([A-Za-z_]\w*)\s*((\[[^\]]*\]\s*)*)"
    r"([A-Za-z_]\w*)\s*((\[[^\]]*\]\s*)*)\s*[,;)]?\s*(//.*)?$")


def type_names(paths):
    """Packed dimensions of the vector typedefs, enum names, and one-bit fields."""
    vectors = {}
    enums = set()
    bit_fields = set()
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                code = strip_comment(text)
                match = TYPEDEF.match(code)
                if match:
                    vectors[match.group(4)] = len(re.findall(r"\[", match.group(2)))
                match = ENUM_TYPEDEF.match(code)
                if match:
                    enums.add(match.group(1))
                match = FIELD.match(code)
                if match:
                    bit_fields.add(match.group(2))
    return vectors, enums, bit_fields


def signal_shapes(path, vectors, enums):
    """Map each signal of a file to (kind, packed dimensions, unpacked dimensions)."""
    shapes = {}
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            code = strip_comment(text)
            if re.match(r"^\s*(typedef|localparam|parameter|assign|return)\b", code):
                continue
            match = SIGNAL.match(code)
            if not match:
                continue
            kind, packed, name, unpacked = match.group(2), match.group(3), match.group(5), match.group(6)
            packed_dims = len(re.findall(r"\[", packed))
            unpacked_dims = len(re.findall(r"\[", unpacked))
            if kind in BIT_TYPES:
                shapes[name] = ("vector", packed_dims, unpacked_dims)
            elif kind in vectors:
                shapes[name] = ("vector", packed_dims + vectors[kind], unpacked_dims)
            elif kind in enums or kind.endswith("_e"):
                shapes[name] = ("state", 0, unpacked_dims)
            elif kind.endswith("_t"):
                shapes[name] = ("struct", 0, unpacked_dims)
    return shapes


def statement_start(lines, number):
    """Line number where the statement holding a line begins."""
    start = number
    while start > 1:
        previous = strip_comment(lines[start - 2]).strip()
        if not previous or re.search(r"(;|\bbegin|\bend|\belse|\bendcase)$", previous):
            break
        if re.match(r"^([A-Za-z_]\w*|default)\s*:$", previous):
            break
        start -= 1
    return start


def line_is_control(text, shapes, bit_fields):
    """Whether one logic line is control logic by the rule above."""
    code = strip_comment(text)
    if re.match(r"^\s*((end\s+)?(else\s+)?if|for|case|unique\s+case|typedef\s+enum)\b", code):
        return True
    match = re.match(r"^\s*(assign\s+)?([A-Za-z_]\w*\s*:\s*)?([A-Za-z_]\w*)((\s*\[[^\]]*\])*)"
                     r"((\.[A-Za-z_]\w*)*)\s*(<=|=)(?!=)", code)
    if not match:
        return False
    name, selects, fields = match.group(3), match.group(4), match.group(6)
    if fields:
        return fields.split(".")[-1] in bit_fields
    if name not in shapes:
        return False
    kind, packed_dims, unpacked_dims = shapes[name]
    if kind == "state":
        return True
    if kind != "vector":
        return False
    indices = re.findall(r"\[([^\]]*)\]", selects)
    if any(":" in index for index in indices):
        return False
    return len(indices) >= packed_dims + unpacked_dims


# Operators

def top_level_spans(code):
    """Mask of the characters of code that lie outside brackets and braces."""
    mask = []
    depth = 0
    for char in code:
        if char in "[{":
            depth += 1
        mask.append(depth == 0)
        if char in "]}":
            depth = max(0, depth - 1)
    return mask


def assignment_split(code):
    """Index where the right side of an assignment starts, or 0."""
    match = re.match(r"^\s*(assign\s+)?([\w\.\[\]\:\+\-' ]+?|\{[^}]*\})\s*(<=|=)(?![=])", code)
    if match and not re.match(r"^\s*(if|else|for|case|return)\b", code):
        return match.end()
    return 0


def replace_at(text, start, end, new):
    return text[:start] + new + text[end:]


def find_operator(text, pattern, skip_assignment=True):
    code = strip_comment(text)
    begin = assignment_split(code) if skip_assignment else 0
    mask = top_level_spans(code)
    for match in re.finditer(pattern, code):
        if match.start() >= begin and mask[match.start()]:
            return match
    return None


def op_swap_equality(text):
    match = find_operator(text, r"==|!=")
    if not match or text[match.start() - 1:match.start()] in "=!<>":
        return None
    return replace_at(text, match.start(), match.end(), "!=" if match.group() == "==" else "==")


def op_swap_less(text):
    match = find_operator(text, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])")
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_at(text, match.start(), match.end(), swap[match.group()])


def op_swap_logical(text):
    match = find_operator(text, r"&&|\|\|")
    if not match:
        return None
    return replace_at(text, match.start(), match.end(), "||" if match.group() == "&&" else "&&")


def op_invert_condition(text):
    code = strip_comment(text)
    match = re.match(r"^(\s*(end\s+)?(else\s+)?if\s*)\(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            condition = code[start + 1:index]
            return replace_at(text, start, index + 1, f"(!({condition}))")
    return None


def op_off_by_one(text):
    match = find_operator(text, r"(?<![\w'.])(\d+'[sS]?[dD])?(\d+)(?![\w'.])")
    if not match:
        return None
    value = int(match.group(2))
    width_match = re.match(r"(\d+)'", match.group(1) or "")
    limit = (1 << int(width_match.group(1))) - 1 if width_match else None
    new_value = value + 1 if limit is None or value < limit else value - 1
    return replace_at(text, match.start(2), match.end(2), str(new_value))


def op_stuck_at_zero(text):
    code = strip_comment(text)
    begin = assignment_split(code)
    if not begin or not code.rstrip().endswith(";"):
        return None
    right = code[begin:code.rstrip().rindex(";")].strip()
    if right in ("'0", "1'b0", "0") or not right:
        return None
    end = code.rstrip().rindex(";")
    return text[:begin] + " '0" + text[end:]


def op_drop_reset(text, in_reset):
    if not in_reset:
        return None
    indent = text[:len(text) - len(text.lstrip())]
    return indent + ";"


def op_swap_mux(text):
    code = strip_comment(text)
    begin = assignment_split(code)
    mask = top_level_spans(code)
    question = None
    depth = 0
    for index in range(begin, len(code)):
        char = code[index]
        if not mask[index]:
            continue
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif char == "?" and question is None:
            question = (index, depth)
        elif char == ":" and question is not None and depth == question[1]:
            colon = index
            end = None
            inner = depth
            for tail in range(colon + 1, len(code)):
                if not mask[tail]:
                    continue
                if code[tail] == "(":
                    inner += 1
                elif code[tail] == ")":
                    if inner == question[1]:
                        end = tail
                        break
                    inner -= 1
                elif code[tail] in ";," and inner == question[1]:
                    end = tail
                    break
                elif code[tail] == "?" and inner == question[1]:
                    return None
            if end is None:
                return None
            first = code[question[0] + 1:colon].strip()
            second = code[colon + 1:end].strip()
            if not first or not second or first == second:
                return None
            return text[:question[0] + 1] + f" {second} : {first}" + text[end:]
    return None


def op_flip_bit(text):
    match = find_operator(text, r"1'b[01]")
    if not match:
        return None
    return replace_at(text, match.start(), match.end(), "1'b1" if match.group() == "1'b0" else "1'b0")


def op_drop_negation(text):
    match = find_operator(text, r"!(?!=)|~(?![&|^])")
    if not match:
        return None
    return replace_at(text, match.start(), match.end(), "")


def op_swap_add(text):
    match = find_operator(text, r"(?<![+\-\w'(])\s[+\-]\s(?![+\-:=])")
    if not match:
        return None
    sign = match.group().strip()
    return replace_at(text, match.start(), match.end(), f" {'-' if sign == '+' else '+'} ")


def op_swap_bitwise(text):
    match = find_operator(text, r"(?<![&|])[&|](?![&|=])")
    if not match:
        return None
    return replace_at(text, match.start(), match.end(), "|" if match.group() == "&" else "&")


OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-equality", op_swap_equality),
    ("swap-less", op_swap_less),
    ("swap-logical", op_swap_logical),
    ("off-by-one", op_off_by_one),
    ("stuck-at-zero", op_stuck_at_zero),
    ("drop-reset", None),
    ("swap-mux", op_swap_mux),
    ("flip-bit", op_flip_bit),
    ("drop-negation", op_drop_negation),
    ("swap-add", op_swap_add),
    ("swap-bitwise", op_swap_bitwise),
]


# Draw

def random_source(seed, path, size=1 << 20):
    """Write a byte stream that depends only on the seed, for shuf."""
    with open(path, "wb") as handle:
        for block in range(size // 32):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(candidates, seed, work):
    """Order the candidate lines with shuf and a fixed random source."""
    source = os.path.join(work, f"source-{hashlib.sha256(seed.encode()).hexdigest()[:8]}")
    random_source(seed, source)
    listing = os.path.join(work, "candidates")
    with open(listing, "w", encoding="ascii") as handle:
        handle.writelines(f"{path}:{number}\n" for path, number in candidates)
    result = subprocess.run(["shuf", f"--random-source={source}", listing],
                            check=True, capture_output=True, text=True)
    order = []
    for entry in result.stdout.split():
        path, number = entry.rsplit(":", 1)
        order.append((path, int(number)))
    return order


def builds(root, path, number, new_text, work, quant=False, block="gather"):
    """Check with the lint front end that the design builds with one mutant."""
    if block == "pq":
        sources = flist.read(PQ_FILE_LIST, root)
        top = PQ_TOP
    elif quant:
        sources = flist.read(QUANT_FILE_LIST, root)
        top = QUANT_TOP
    else:
        sources = PACKAGES + [f for f, _, _, _ in UNIT_FILES if f not in QUANT_ONLY_FILES]
        sources += [TOP_FILE]
        top = "ion_top"
    mutated = os.path.join(work, "mutated_" + os.path.basename(path))
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    lines[number - 1] = new_text
    with open(mutated, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    files = [mutated if source == path else os.path.join(root, source) for source in sources]
    slang = os.environ.get("SLANG", "slang")
    result = subprocess.run([slang, "--quiet", "--top", top] + files,
                            capture_output=True, text=True)
    return result.returncode == 0


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="ionia-mutants-1",
                        help="seed of the random source; each later draw takes a new one")
    parser.add_argument("--count", type=int, default=MUTANTS)
    parser.add_argument("--control", type=int, default=CONTROL_SHARE,
                        help="how many of the new mutants lie in control logic; "
                        "the rest lie in the datapath of the accumulator, the merge and the leaves")
    parser.add_argument("--files", nargs="+", metavar="PATH",
                        help="draw from these RTL files of the unit list only")
    parser.add_argument("--part-by", choices=["file", "line"], default="file",
                        help="tell control from datapath by the file's unit, "
                        "or line by line as line_is_control does")
    parser.add_argument("--prefix", default="m", help="letter that starts each new id")
    parser.add_argument("--title", default="Mutant table", help="first line of a new table")
    parser.add_argument("--block", choices=["gather", "pq"], default="gather",
                        help="draw from the gather engine's units or from the PQ retrieval "
                        "engine's, which builds alone from its own file list")
    parser.add_argument("--quant", action="store_true",
                        help="draw from the build Q logic of the files only, run by each unit's "
                        "build Q test")
    args = parser.parse_args()
    root = os.getcwd()

    rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    print(f"draw: {len(rows)} rows in {args.table}, drawing {args.count} with seed {args.seed}")

    # Pick the files
    if args.block == "pq" and args.quant:
        print("draw: FAILED: the PQ retrieval engine has no build Q logic")
        return 1
    block_files = PQ_UNIT_FILES if args.block == "pq" else UNIT_FILES
    unit_files = block_files
    if args.files:
        known = {entry[0] for entry in block_files}
        unknown = [path for path in args.files if path not in known]
        if unknown:
            print(f"draw: FAILED: {' '.join(unknown)} not in the unit list")
            return 1
        unit_files = [entry for entry in block_files if entry[0] in args.files]
    vectors, enums, bit_fields = type_names(PQ_PACKAGES if args.block == "pq" else PACKAGES)

    # Collect the logic lines
    files = {}
    for path, unit, test, control in unit_files:
        if not os.path.exists(path):
            print(f"draw: FAILED: {path} is missing")
            return 1
        texts = dict(logic_lines(path))
        if args.quant:
            quant = quant_lines(path)
            texts = {number: text for number, text in texts.items() if number in quant}
            test = QUANT_TESTS.get(unit, test)
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        if args.part_by == "line":
            file_vectors, file_enums, _ = type_names([path])
            shapes = signal_shapes(path, {**vectors, **file_vectors}, enums | file_enums)
            parts = {number: line_is_control(lines[statement_start(lines, number) - 1], shapes,
                                             bit_fields)
                     for number in texts}
        else:
            parts = {number: control for number in texts}
        files[path] = {
            "unit": unit, "test": test, "control": parts, "texts": texts,
            "reset": reset_branch_lines(path),
            "macro": ram_macro_lines(path) if path.endswith("ion_ram_1r1w.sv") else set(),
        }
    pool = [(path, number) for path, info in files.items() for number in sorted(info["texts"])
            if (path, number) not in taken]
    control_pool = [entry for entry in pool if files[entry[0]]["control"][entry[1]]]
    datapath_pool = [entry for entry in pool if not files[entry[0]]["control"][entry[1]]]
    print(f"draw: {len(pool)} logic lines, {len(control_pool)} of them in control logic")

    new_rows = []
    with tempfile.TemporaryDirectory() as work:
        for part, candidates, wanted in [("control", control_pool, args.control),
                                         ("datapath", datapath_pool, args.count - args.control)]:
            drawn = 0
            for path, number in shuffled(candidates, f"{args.seed}:{part}", work):
                if drawn == wanted:
                    break
                if (path, number) in taken:
                    continue
                info = files[path]
                text = info["texts"][number]
                order = list(OPERATORS)
                random.Random(f"{args.seed}:{path}:{number}").shuffle(order)
                for name, operator in order:
                    if operator is None:
                        new_text = op_drop_reset(text, number in info["reset"])
                    else:
                        new_text = operator(text)
                    if new_text is None or new_text == text:
                        continue
                    if not builds(root, path, number, new_text, work, args.quant, args.block):
                        print(f"draw: {path}:{number} {name} does not build, next operator")
                        continue
                    test = RAM_MACRO_TEST if number in info["macro"] else info["test"]
                    row = {
                        "id": f"{args.prefix}{next_id:03d}", "file": path, "line": str(number),
                        "old": text, "new": new_text, "unit": info["unit"],
                        "part": "control" if info["control"][number] else "datapath",
                        "operator": name, "test": test,
                    }
                    new_rows.append(row)
                    taken.add((path, number))
                    next_id += 1
                    drawn += 1
                    print(f"draw: {row['id']} {path}:{number} {name} ({row['part']}, {test})")
                    break
            if drawn < wanted:
                print(f"draw: FAILED: only {drawn} of {wanted} mutants drawn from {part} lines")
                return 1

    # Add the rows, keeping those already drawn
    exists = os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if not exists:
            handle.write(f"# {args.title}\n" + HEADER.split("\n", 1)[1])
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    control = sum(1 for row in new_rows if row["part"] == "control")
    print(f"draw: {len(new_rows)} rows added to {args.table}, {control} in control logic")
    return 0


if __name__ == "__main__":
    sys.exit(main())
