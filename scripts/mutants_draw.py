#!/usr/bin/env python3
# =============================================================================
# mutants_draw.py : draw the mutant lines and pick their faults
# =============================================================================
"""Draw one-line RTL faults, deliberate test bugs, into the mutant table.

An existing table is never rewritten. A later draw (--append) skips the lines
already drawn and appends rows with the next identifiers.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

# -----------------------------------------------------------------------------
# Fixed inputs
# -----------------------------------------------------------------------------
# The shuf random source is derived from this constant and the draw number,
# so a draw is reproducible without a committed seed file.
SEED_TEXT = "osd mutants draw"

UNITS = ["osd_tr", "osd_mimo", "osd_cpr", "osd_demap", "osd_upd", "osd_acq",
         "osd_ctx", "osd_regs"]
SINGLE_FILE_UNITS = {"osd_regs"}
EXCLUDED = re.compile(r"(_pkg\.sv$|^osd_types|^osd_lane|^osd_top)")

OPERATORS = ["cond_invert", "logic_swap", "cmp_change", "const_plus1",
             "bit_invert", "drop_reset", "arith_swap"]

HEADER = ["id", "unit", "file", "line", "class", "operator", "old", "new",
          "test"]

CONTROL_NAME = re.compile(
    r"(valid|ready|vld|rdy|state|_st$|cnt|count|ptr|pending|pend|busy|done|"
    r"start|stop|_en$|^en$|enable|_ok$|accept|load|swap|clear|clr|irq|err|"
    r"flag|full|empty|lock|sel|active|mode|req|ack|grant|first|last|tick|"
    r"apply|copy|write|read|access|take|wait|expire|issue|cause|epoch)", re.IGNORECASE)

DECL_START = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|"
    r"genvar|import|input|output|inout|struct|enum|function|endfunction|"
    r"task|endtask|module|endmodule|`include|`define|`undef)\b")
TYPE_DECL = re.compile(
    r"^\s*[A-Za-z_]\w*(\s*::\s*\w+)?\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*"
    r"(\s*\[[^\]]*\])*\s*(,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;\s*$")
STRUCTURE = re.compile(
    r"^\s*(end\b|endcase|begin\b|else\s*(begin)?\s*$|end\s+else\s+begin|"
    r"always_ff|always_comb|always_latch|always\b|initial|final|for\s*\(|"
    r"for\s+\(|generate|endgenerate|\w+\s*:\s*$|\)\s*;?\s*$)")
IF_START = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CASE_START = re.compile(r"^\s*(unique\s+|priority\s+)?case[zx]?\s*\(")
CASE_LABEL = re.compile(r"^(\s*[\w'\s,:]+?:\s*)(?!:)(?=[A-Za-z_])")


# -----------------------------------------------------------------------------
# Line scanning
# -----------------------------------------------------------------------------
def unit_of(name):
    stem = name[:-3]
    best = None
    for unit in UNITS:
        if unit in SINGLE_FILE_UNITS:
            if stem == unit:
                best = unit
        elif stem == unit or stem.startswith(unit + "_"):
            if best is None or len(unit) > len(best):
                best = unit
    return best


def strip_comment(text):
    position = text.find("//")
    return text if position < 0 else text[:position]


def one_bit_names(lines):
    """Names declared as a single bit, e.g. `logic a;` without a range."""
    names = set()
    for raw in lines:
        text = strip_comment(raw)
        match = re.match(r"^\s*(input|output)?\s*(logic|wire|reg|bit)\s+"
                         r"([A-Za-z_][\w\s,]*);\s*$", text)
        if match:
            for name in match.group(3).split(","):
                if name.strip():
                    names.add(name.strip())
    return names


def balance(text):
    return text.count("(") - text.count(")")


def scan_file(path):
    """Yield (line_number, text, kind, region, lhs, context) per logic line.

    kind is `if`, `assign`, `cont` or `return`; region is the (start, end)
    character span where operators may act.
    """
    lines = path.read_text().splitlines()
    in_body = False
    in_assertions = False
    ifdef_depth = 0
    block_comment = False
    stmt = None
    stack = []
    cond_open = 0
    for number, raw in enumerate(lines, start=1):
        text = raw
        if block_comment:
            if "*/" in text:
                block_comment = False
            continue
        if "/*" in text and "*/" not in text:
            block_comment = True
            continue
        text = re.sub(r"/\*.*?\*/", "", text)
        code = strip_comment(text)
        stripped = code.strip()

        if not in_body:
            if re.match(r"^\);", raw):
                in_body = True
            continue
        if re.match(r"^\s*//\s*Assertions\s*$", raw):
            in_assertions = True
        if in_assertions:
            continue
        if re.match(r"^\s*`(ifdef|ifndef)\b", stripped):
            ifdef_depth += 1
            continue
        if re.match(r"^\s*`endif\b", stripped):
            ifdef_depth -= 1
            continue
        if ifdef_depth > 0 or not stripped:
            continue

        # block context for reset and clear branches
        header = None
        if IF_START.match(stripped):
            header = stripped
        elif re.match(r"^(end\s+)?else\b", stripped):
            header = "else"
        opens = len(re.findall(r"\bbegin\b", stripped))
        closes = len(re.findall(r"\bend\b", stripped))
        context = [h for h in stack if h]

        # continuation of a multi-line statement
        if stmt is not None:
            kind, lhs = stmt
            if kind == "decl":
                if stripped.endswith(";"):
                    stmt = None
                continue
            if kind == "cond":
                cond_open += balance(code)
                end = len(code)
                if cond_open <= 0:
                    stmt = None
                    end = code.rfind(")")
                yield number, raw, "cont", (0, end), lhs, context
            else:
                if stripped.endswith(";"):
                    stmt = None
                yield number, raw, "cont", (0, len(code)), lhs, context
            for _ in range(closes):
                if stack:
                    stack.pop()
            for _ in range(opens):
                stack.append(header)
            continue

        for _ in range(closes):
            if stack:
                stack.pop()
        if opens:
            for _ in range(opens):
                stack.append(header)

        if DECL_START.match(code) or TYPE_DECL.match(code):
            if re.match(r"^\s*end\w+", code):
                continue
            if not stripped.endswith(";") and not stripped.endswith(")"):
                stmt = ("decl", None)
            elif re.match(r"^\s*function\b", code) and balance(code) > 0:
                stmt = ("decl", None)
            continue
        if re.match(r"^\s*(assert|assume|cover|property|sequence)\b", code):
            stmt = None if stripped.endswith(";") else ("decl", None)
            continue

        if IF_START.match(code):
            start = code.find("(", code.find("if"))
            depth = 0
            end = None
            for position in range(start, len(code)):
                if code[position] == "(":
                    depth += 1
                elif code[position] == ")":
                    depth -= 1
                    if depth == 0:
                        end = position
                        break
            kind = "if"
            if end is None:
                stmt = ("cond", None)
                cond_open = balance(code)
                end = len(code) - 1
                kind = "if_open"
            if "rst_n" in code[start:end]:
                continue
            yield number, raw, kind, (start, end + 1), None, context
            continue
        if CASE_START.match(code) or STRUCTURE.match(code):
            continue
        if re.match(r"^\s*return\b", code):
            start = code.find("return") + len("return")
            if not stripped.endswith(";"):
                stmt = ("assign", None)
            yield number, raw, "return", (start, len(code)), None, context
            continue

        label = CASE_LABEL.match(code)
        offset = label.end() if label and "=" in code[label.end():] else 0
        body = code[offset:]
        match = re.match(r"^\s*(assign\s+)?([A-Za-z_][\w\.\[\]\s:+\-*'()]*?)"
                         r"\s*(<=|=)(?!=)", body)
        if not match:
            continue
        lhs = match.group(2).strip()
        region = (offset + match.end(), len(code))
        if not stripped.endswith(";"):
            stmt = ("assign", lhs)
        yield number, raw, "assign", region, lhs, context


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def in_region(match, region):
    return region[0] <= match.start() and match.end() <= region[1]


def first_in_region(pattern, text, region):
    for match in re.finditer(pattern, text):
        if in_region(match, region):
            return match
    return None


def replace_span(text, match, new):
    return text[:match.start()] + new + text[match.end():]


def op_cond_invert(text, kind, region, lhs, context, bits):
    if kind != "if":
        return None
    start, end = region
    inner = text[start + 1:end - 1]
    return text[:start] + "(!(" + inner + "))" + text[end:]


def op_logic_swap(text, kind, region, lhs, context, bits):
    match = first_in_region(r"&&|\|\||(?<![&|^~=!<>])[&|](?![&|=>\-])",
                            text, region)
    if not match:
        return None
    table = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return replace_span(text, match, table[match.group(0)])


def op_cmp_change(text, kind, region, lhs, context, bits):
    pattern = r"==(?!=)|!=(?!=)|(?<![<=!>])<=|(?<![<=>-])>=|(?<![<])<(?![<=])|(?<![>\-=])>(?![>=])"
    match = first_in_region(pattern, text, region)
    if not match:
        return None
    table = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=",
             ">=": ">"}
    return replace_span(text, match, table[match.group(0)])


def op_const_plus1(text, kind, region, lhs, context, bits):
    based = r"(?<![\w'])(\d+)?'([sS]?)([bdhBDH])([0-9a-fA-F_]+)"
    # the upper bound of a range is skipped, its +1 is truncated away
    plain = r"(?<![\w'.$])(\d+)(?![\w'.]|:(?!:))"
    candidates = []
    for match in re.finditer(based, text):
        if in_region(match, region):
            candidates.append(("based", match))
    for match in re.finditer(plain, text):
        if in_region(match, region):
            candidates.append(("plain", match))
    if not candidates:
        return None
    candidates.sort(key=lambda item: item[1].start())
    style, match = candidates[0]
    if style == "plain":
        return replace_span(text, match, str(int(match.group(1)) + 1))
    width, signed, base, digits = match.groups()
    radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    if width:
        value %= 1 << int(width)
    shown = {2: "b", 10: "d", 16: "h"}[radix]
    formatted = format(value, {2: "b", 10: "d", 16: "X"}[radix])
    return replace_span(text, match,
                        f"{width or ''}'{signed}{shown}{formatted}")


def op_bit_invert(text, kind, region, lhs, context, bits):
    if kind in ("if", "if_open"):
        return None
    match = first_in_region(r"1'b[01]", text, region)
    if match:
        flipped = "1'b1" if match.group(0) == "1'b0" else "1'b0"
        return replace_span(text, match, flipped)
    for match in re.finditer(r"(?<![\w.'`$~!])([A-Za-z_]\w*)(?![\w\[.(']|\s*\()",
                             text):
        if in_region(match, region) and match.group(1) in bits:
            return replace_span(text, match, "~" + match.group(1))
    return None


def op_drop_reset(text, kind, region, lhs, context, bits):
    if kind != "assign" or lhs is None or "<=" not in text:
        return None
    if not context or not re.search(r"rst_n|clear|clr|flush", context[-1]):
        return None
    if context[-1] == "else":
        return None
    if not text.rstrip().endswith(";"):
        return None
    start, end = region
    tail = text[end:]
    return text[:start] + " " + lhs + ";" + tail


def op_arith_swap(text, kind, region, lhs, context, bits):
    pattern = r"(?<=[\w\)\]\s])(?<![+\-:'eE])([+\-])(?![+\-:=>])"
    for match in re.finditer(pattern, text):
        if not in_region(match, region):
            continue
        before = text[:match.start()].rstrip()
        if not before or before[-1] in "(,=?:{&|^~!<>*/%+-":
            continue
        if re.search(r"\[[^\]]*$", text[:match.start()]):
            continue
        return replace_span(text, match,
                            "-" if match.group(1) == "+" else "+")
    return None


APPLY = {
    "cond_invert": op_cond_invert,
    "logic_swap": op_logic_swap,
    "cmp_change": op_cmp_change,
    "const_plus1": op_const_plus1,
    "bit_invert": op_bit_invert,
    "drop_reset": op_drop_reset,
    "arith_swap": op_arith_swap,
}


# -----------------------------------------------------------------------------
# Candidates
# -----------------------------------------------------------------------------
def classify(kind, text, lhs, bits):
    if kind in ("if", "if_open") or "?" in text:
        return "control"
    if lhs is None:
        return "data"
    base = re.split(r"[\[\.\s]", lhs)[0]
    fields = re.findall(r"\.(\w+)", lhs)
    if base in bits:
        return "control"
    for name in [base] + fields:
        if CONTROL_NAME.search(name):
            return "control"
    return "data"


def candidates(rtl):
    rows = []
    for path in sorted(rtl.glob("osd_*.sv")):
        if EXCLUDED.search(path.name):
            continue
        unit = unit_of(path.name)
        if unit is None:
            continue
        lines = path.read_text().splitlines()
        bits = one_bit_names(lines)
        statement_class = None
        for number, raw, kind, region, lhs, context in scan_file(path):
            if kind == "cont":
                cls = statement_class or "data"
            else:
                cls = classify(kind, raw, lhs, bits)
                statement_class = cls
            applicable = []
            for name in OPERATORS:
                new = APPLY[name](raw, kind, region, lhs, context, bits)
                if new is not None and new != raw:
                    applicable.append((name, new))
            if not applicable:
                continue
            rows.append({"unit": unit, "file": f"rtl/{path.name}",
                         "line": number, "class": cls, "raw": raw,
                         "applicable": applicable})
    return rows


def pick_operator(row):
    key = f"{row['file']}:{row['raw'].strip()}".encode()
    index = zlib.crc32(key) % len(row["applicable"])
    return row["applicable"][index]


# -----------------------------------------------------------------------------
# Quotas, largest remainder
# -----------------------------------------------------------------------------
def apportion(total, weights, caps):
    result = {key: 0 for key in weights}
    weight_sum = sum(weights.values())
    if weight_sum == 0 or total == 0:
        return result
    exact = {key: total * weights[key] / weight_sum for key in weights}
    for key in weights:
        result[key] = min(int(exact[key]), caps[key])
    order = sorted(weights, key=lambda key: (-(exact[key] - int(exact[key])),
                                             key))
    while sum(result.values()) < total:
        grown = False
        for key in order:
            if sum(result.values()) >= total:
                break
            if result[key] < caps[key]:
                result[key] += 1
                grown = True
        if not grown:
            break
    return result


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def read_table(path):
    if not path.exists():
        return []
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(line.split("\t"))
    return rows


def random_source(draw, directory):
    path = Path(directory) / "random_source"
    with open(path, "wb") as out:
        subprocess.run(
            ["openssl", "enc", "-aes-256-ctr", "-nosalt", "-pbkdf2",
             "-pass", f"pass:{SEED_TEXT} {draw}"],
            stdin=subprocess.Popen(["head", "-c", "1048576", "/dev/zero"],
                                   stdout=subprocess.PIPE).stdout,
            stdout=out, check=True)
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS),
                        help="comma-separated units to draw from")
    parser.add_argument("--append", action="store_true",
                        help="add rows to an existing table")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate counts and stop")
    parser.add_argument("--dump", action="store_true",
                        help="print every candidate with its picked fault")
    args = parser.parse_args()

    units = [unit for unit in args.units.split(",") if unit]
    pool = [row for row in candidates(Path(args.rtl)) if row["unit"] in units]
    out = Path(args.out)
    existing = read_table(out)
    taken = {(row[2], int(row[3])) for row in existing}
    pool = [row for row in pool if (row["file"], row["line"]) not in taken]

    lines_per_unit = {unit: 0 for unit in units}
    caps = {}
    for row in pool:
        lines_per_unit[row["unit"]] += 1
    for unit in units:
        for cls in ("control", "data"):
            caps[(unit, cls)] = sum(1 for row in pool
                                    if row["unit"] == unit
                                    and row["class"] == cls)
    if args.dump:
        for row in pool:
            operator, new = pick_operator(row)
            print(f"{row['file']}:{row['line']}\t{row['class']}\t{operator}"
                  f"\t{row['raw'].strip()}\t{new.strip()}")
        return 0
    if args.list:
        for unit in units:
            print(f"{unit:10} lines {lines_per_unit[unit]:4}  control "
                  f"{caps[(unit, 'control')]:4}  data {caps[(unit, 'data')]:4}")
        return 0

    if existing and not args.append:
        print(f"mutants_draw: {out} exists, a later draw needs --append",
              file=sys.stderr)
        return 1

    # unit shares by lines of logic, then half control across the units
    unit_caps = {unit: lines_per_unit[unit] for unit in units}
    share = apportion(args.count, lines_per_unit, unit_caps)
    control_total = args.count // 2
    control = apportion(control_total,
                        {unit: share[unit] for unit in units},
                        {unit: min(share[unit], caps[(unit, "control")])
                         for unit in units})
    quota = {}
    for unit in units:
        quota[(unit, "control")] = control[unit]
        quota[(unit, "data")] = share[unit] - control[unit]
    if any(quota[key] > caps[key] for key in quota):
        print("mutants_draw: not enough candidates for the quotas",
              file=sys.stderr)
        return 1

    # one shuf over every candidate of every unit
    keys = [f"{row['file']}:{row['line']}" for row in pool]
    by_key = dict(zip(keys, pool))
    draw = len(existing)
    with tempfile.TemporaryDirectory() as directory:
        source = random_source(draw, directory)
        listing = Path(directory) / "candidates"
        listing.write_text("\n".join(sorted(keys)) + "\n")
        order = subprocess.run(["shuf", f"--random-source={source}",
                                str(listing)], check=True,
                               capture_output=True, text=True).stdout.split()

    chosen = []
    for key in order:
        row = by_key[key]
        slot = (row["unit"], row["class"])
        if quota[slot] > 0:
            quota[slot] -= 1
            chosen.append(row)
    chosen.sort(key=lambda row: (UNITS.index(row["unit"]), row["file"],
                                 row["line"]))

    next_id = 1 + max([int(row[0].lstrip("M")) for row in existing] or [0])
    out.parent.mkdir(parents=True, exist_ok=True)
    new_file = not out.exists()
    with open(out, "a") as table:
        if new_file:
            table.write("# Deliberate test bugs. Each row is applied to a copy "
                        "of rtl/ by scripts/mutants_run.sh, never to the "
                        "product.\n")
            table.write("# Generated by scripts/mutants_draw.py. Later draws "
                        "only append rows.\n")
            table.write("\t".join(HEADER) + "\n")
        for offset, row in enumerate(chosen):
            operator, new = pick_operator(row)
            fields = [f"M{next_id + offset:02d}", row["unit"], row["file"],
                      str(row["line"]), row["class"], operator,
                      escape(row["raw"].strip()), escape(new.strip()),
                      f"unit-{row['unit']}"]
            table.write("\t".join(fields) + "\n")
    print(f"mutants_draw: {len(chosen)} rows appended to {out} (draw {draw})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
