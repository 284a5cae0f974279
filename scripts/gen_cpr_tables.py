#!/usr/bin/env python3
# ==============================================================================
# gen_cpr_tables.py : osd_cpr trigonometric constant tables
# ==============================================================================
"""Writes rtl/osd_cpr_trig_pkg.sv.

COS holds round(1024 cos(2 pi (i + 0.5) / 1024)) for the derotator, BPS_COS
and BPS_SIN the test-phase constants round(1024 cos(k pi / 32)) and
round(1024 sin(k pi / 32)), and CORDIC_ATAN round(2^16 atan(2^-i) / (2 pi)).

The BPS_ODD and BPS_TERM tables give each test-phase constant as shifts and
adds of the symbol and of five shared odd multiples (3, 5, 7, 9 and 15). A
constant is partial A (one or two terms) plus or minus partial B (none, one
or two terms), which keeps every partial within two adder levels. The plan
below was chosen by hand and is checked here against BPS_COS. The output is
passed through verible-verilog-format, as every RTL file is.
"""

import math
import pathlib
import shutil
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "rtl" / "osd_cpr_trig_pkg.sv"


# Odd multiples as (shift, negative): (1 << shift) + 1 or (1 << shift) - 1
ODD_PLAN = [(1, False), (2, False), (3, True), (3, False), (4, True)]

# Per test phase: partial A terms, partial B terms, B subtracted. A term is
# (operand, shift, negative), operand 0 the symbol and n the odd multiple n.
# The first term of A is positive, and the first term of B positive within B.
TERM_PLAN = [
    ([(0, 10, False)], [], False),                       # 1024
    ([(0, 10, False), (2, 0, True)], [], False),         # 1019 = 1024 - 5
    ([(0, 10, False), (2, 2, True)], [], False),         # 1004 = 1024 - 20
    ([(5, 6, False), (2, 2, False)], [], False),         # 980  = 960 + 20
    ([(5, 6, False), (3, 1, True)], [], False),          # 946  = 960 - 14
    ([(3, 0, False), (3, 7, False)], [], False),         # 903  = 7 + 896
    ([(0, 10, False), (0, 0, True)],
     [(5, 2, False), (3, 4, False)], True),              # 851  = 1023 - 172
    ([(1, 3, False), (1, 8, False)], [], False),         # 792  = 24 + 768
    ([(0, 10, False), (5, 2, True)], [(5, 4, False)], True),  # 724  = 964 - 240
    ([(2, 1, False), (2, 7, False)], [], False),         # 650  = 10 + 640
    ([(4, 6, False), (3, 0, True)], [], False),          # 569  = 576 - 7
    ([(5, 5, False), (1, 0, False)], [], False),         # 483  = 480 + 3
    ([(0, 3, False), (1, 7, False)], [], False),         # 392  = 8 + 384
    ([(4, 0, False), (4, 5, False)], [], False),         # 297  = 9 + 288
    ([(0, 3, False), (1, 6, False)], [], False),         # 200  = 8 + 192
    ([(0, 2, False), (1, 5, False)], [], False),         # 100  = 4 + 96
]
TERMS = 4


def odd_values():
    return [1] + [(1 << shift) + (-1 if neg else 1) for shift, neg in ODD_PLAN]


def partial_value(terms, odd):
    return sum((-1 if neg else 1) * (odd[opnd] << shift) for opnd, shift, neg in terms)


def check_plan(bps_cos):
    odd = odd_values()
    for k, (part_a, part_b, b_neg) in enumerate(TERM_PLAN):
        if not part_a or part_a[0][2] or (part_b and part_b[0][2]):
            raise SystemExit(f"test phase {k}: first term of a partial is negative")
        if len(part_a) > 2 or len(part_b) > 2:
            raise SystemExit(f"test phase {k}: partial of more than two terms")
        # A constant split in two partials must carry the rounding constant
        # in a whole 1024 term of partial A
        if part_b and part_a[0][1] < 10:
            raise SystemExit(f"test phase {k}: split constant without a 1024 term")
        value = partial_value(part_a, odd) + (-1 if b_neg else 1) * partial_value(part_b, odd)
        if value != bps_cos[k]:
            raise SystemExit(f"test phase {k}: plan gives {value}, not {bps_cos[k]}")


def term_tables():
    opnd = []
    shift = []
    neg = []
    for part_a, part_b, _ in TERM_PLAN:
        slots = [None] * TERMS
        for index, term in enumerate(part_a):
            slots[index] = term
        for index, term in enumerate(part_b):
            slots[2 + index] = term
        opnd.append([-1 if t is None else t[0] for t in slots])
        shift.append([0 if t is None else t[1] for t in slots])
        neg.append([0 if t is None or not t[2] else 1 for t in slots])
    return opnd, shift, neg


def int_table(name, kind, rows):
    width = len(rows[0])
    lines = [f"  localparam {kind} {name} [{len(rows) * width}] = '{{"]
    lines.append(",\n".join("      " + ", ".join(str(v) for v in row) for row in rows))
    lines.append("  };")
    return "\n".join(lines)


def rnd(value):
    return int(math.floor(value + 0.5))


def table(name, width, values, per_line=8):
    lines = [f"  localparam logic signed [{width - 1}:0] {name} [{len(values)}] = '{{"]
    body = []
    for start in range(0, len(values), per_line):
        chunk = values[start:start + per_line]
        body.append("      " + ", ".join(
            f"-{width}'sd{-v}" if v < 0 else f"{width}'sd{v}" for v in chunk))
    lines.append(",\n".join(body))
    lines.append("  };")
    return "\n".join(lines)


def main():
    cos_table = [rnd(1024 * math.cos(2 * math.pi * (i + 0.5) / 1024)) for i in range(1024)]
    bps_cos = [rnd(1024 * math.cos(k * math.pi / 32)) for k in range(16)]
    bps_sin = [rnd(1024 * math.sin(k * math.pi / 32)) for k in range(16)]
    atan = [rnd(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(10)]
    check_plan(bps_cos)
    term_opnd, term_shift, term_neg = term_tables()
    rule = "// " + "=" * 78
    text = "\n".join([
        rule,
        "// osd_cpr_trig_pkg.sv : osd_cpr trigonometric constant tables",
        rule,
        "// Generated by scripts/gen_cpr_tables.py. Do not edit.",
        "",
        "package osd_cpr_trig_pkg;",
        "",
        "  localparam int unsigned TRIG_SIZE  = 1024;",
        "  localparam int unsigned BPS_PHASES = 16;",
        "  localparam int unsigned CORDIC_ITER = 10;",
        "  localparam int unsigned TRK_TAPS = 3;",
        "",
        "  // cos(2 pi (i + 0.5) / 1024), 10 fraction bits",
        table("COS", 12, cos_table),
        "",
        "  // Test phases k pi / 32, 10 fraction bits",
        table("BPS_COS", 12, bps_cos),
        table("BPS_SIN", 12, bps_sin),
        "",
        "  // Test-phase constants as shifts and adds",
        f"  localparam int unsigned BPS_ODDS = {len(ODD_PLAN)};",
        f"  localparam int unsigned BPS_TERMS = {TERMS};",
        "  localparam int unsigned BPS_ODD_SHIFT[" + str(len(ODD_PLAN)) + "] = '{"
        + ", ".join(str(shift) for shift, _ in ODD_PLAN) + "};",
        "  localparam bit BPS_ODD_NEG[" + str(len(ODD_PLAN)) + "] = '{"
        + ", ".join(str(int(neg)) for _, neg in ODD_PLAN) + "};",
        "  localparam bit BPS_B_NEG[16] = '{"
        + ", ".join(str(int(b_neg)) for _, _, b_neg in TERM_PLAN) + "};",
        "",
        "  // Per phase k and term t at k * BPS_TERMS + t: operand (-1 none, 0 symbol,",
        "  // n odd multiple n), shift, negative",
        int_table("BPS_TERM_OPND", "int", term_opnd),
        int_table("BPS_TERM_SHIFT", "int unsigned", term_shift),
        int_table("BPS_TERM_NEG", "bit", term_neg),
        "",
        "  // atan(2^-i), 16-bit fraction of a turn",
        table("CORDIC_ATAN", 16, atan),
        "",
        "endpackage",
        "",
    ])
    OUT.write_text(text)
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        raise SystemExit("verible-verilog-format not found")
    subprocess.run([formatter, "--inplace", str(OUT)], check=True)


if __name__ == "__main__":
    main()
