#!/usr/bin/env python3
"""Write rtl/tce_dft_rom_pkg.sv, the constant plan and twiddle tables of tce_dft.

Each supported size N = 12 x 2^a x 3^b x 5^c up to 3,072 gets one plan row.
Twiddle angles are written as residues on the circles of 1,024, 729 and 125
points, whose product holds every angle that any supported size needs. Before
writing, the script runs the plan in floating point against numpy.fft and
stops if any size differs.
"""

import argparse
import math
import pathlib
import subprocess
import sys

import numpy as np

MAX_POINTS = 3072
STAGES = 6
CIRCLES = (1024, 729, 125)
FULL_CIRCLE = CIRCLES[0] * CIRCLES[1] * CIRCLES[2]
COEF_ONE = 1 << 16
OUTPUT = pathlib.Path("rtl/tce_dft_rom_pkg.sv")
TABLE_CHUNK = 128


def supported_sizes():
    sizes = []
    for m in range(1, MAX_POINTS // 12 + 1):
        rest = m
        for p in (2, 3, 5):
            while rest % p == 0:
                rest //= p
        if rest == 1:
            sizes.append(12 * m)
    return sizes


def radices(words):
    """Split the word count into stage radices, radix 1 for unused stages."""
    rest = words
    out = []
    while rest % 4 == 0:
        out.append(4)
        rest //= 4
    if rest % 2 == 0:
        out.append(2)
        rest //= 2
    for p in (3, 5):
        while rest % p == 0:
            out.append(p)
            rest //= p
    assert rest == 1 and len(out) <= STAGES, words
    return out + [1] * (STAGES - len(out))


def residues(x):
    """Return the residues (a, b, c) of x / FULL_CIRCLE on the three circles."""
    out = []
    for circle in CIRCLES:
        cofactor = FULL_CIRCLE // circle
        out.append((x % FULL_CIRCLE) * pow(cofactor, -1, circle) % circle)
    return tuple(out)


def pack_step(step):
    a, b, c = step
    return (c << 20) | (b << 10) | a


def plan(points):
    words = points // 4
    rad = radices(words)
    groups = [math.prod(rad[:s]) for s in range(STAGES)]
    stride = [words // rad[s] for s in range(STAGES)]
    step = [residues(FULL_CIRCLE // (words // groups[s])) for s in range(STAGES)]
    final_unit = FULL_CIRCLE // points
    jump = []
    for c in range(STAGES):
        value = groups[c] - sum((rad[s] - 1) * groups[s] for s in range(c + 1, STAGES))
        jump.append(value)
    jump_step = [residues(j * final_unit) for j in jump]
    return {
        "points": points, "words": words, "radix": rad, "groups": groups,
        "stride": stride, "step": step, "jump": jump, "jump_step": jump_step,
    }


def angle(step):
    return sum(r / c for r, c in zip(step, CIRCLES))


def step_mul(step, count):
    return tuple((r * count) % c for r, c in zip(step, CIRCLES))


def model(x, p, inverse):
    """Run the plan in floating point, with the addressing of the RTL."""
    sign = 1.0 if inverse else -1.0
    words = p["words"]
    data = x.reshape(words, 4).astype(complex)
    for s in range(STAGES):
        r, stride, groups = p["radix"][s], p["stride"][s], p["groups"][s]
        out = []
        for c in range(stride):
            nprime = c // groups
            base_step = step_mul(p["step"][s], nprime)
            group = [data[c + j * stride] for j in range(r)]
            for k in range(r):
                value = sum(group[j] * np.exp(sign * 2j * np.pi * j * k / r) for j in range(r))
                tw = np.exp(sign * 2j * np.pi * angle(step_mul(base_step, k)))
                out.append(value * tw)
        data = np.array(out)
    result = np.zeros(4 * words, dtype=complex)
    digits = [0] * STAGES
    q = 0
    turn = (0, 0, 0)
    for g in range(words):
        if g > 0:
            c = STAGES - 1
            while digits[c] == p["radix"][c] - 1:
                digits[c] = 0
                c -= 1
            digits[c] += 1
            q += p["jump"][c]
            turn = tuple((a + b) % m for a, b, m in zip(turn, p["jump_step"][c], CIRCLES))
        lane = [data[g][l] * np.exp(sign * 2j * np.pi * angle(step_mul(turn, l))) for l in range(4)]
        for k2 in range(4):
            result[q + words * k2] = sum(lane[l] * np.exp(sign * 2j * np.pi * l * k2 / 4)
                                         for l in range(4))
    return result


def self_check(plans):
    rng = np.random.default_rng(1)
    for p in plans:
        n = p["points"]
        x = rng.standard_normal(n) + 1j * rng.standard_normal(n)
        for inverse in (False, True):
            got = model(x, p, inverse)
            want = np.fft.ifft(x) * n if inverse else np.fft.fft(x)
            err = np.max(np.abs(got - want)) / np.max(np.abs(want))
            if err > 1e-9:
                sys.exit(f"plan check failed at N={n} inverse={inverse}: error {err:.3g}")
        print(f"  plan N={n:4d} radices {p['radix']} checked against numpy.fft")


def coef(value):
    return int(round(value * COEF_ONE))


def sv_array(name, values, width, per_line=8):
    lines = [f"  localparam logic signed [{width - 1}:0] {name}[{len(values)}] = '{{"]
    for i in range(0, len(values), per_line):
        chunk = ", ".join(f"{width}'sd{v}" if v >= 0 else f"-{width}'sd{-v}"
                          for v in values[i:i + per_line])
        tail = "," if i + per_line < len(values) else ""
        lines.append(f"      {chunk}{tail}")
    lines.append("  };")
    return lines


def sv_table(kind, name, values, width, signed=False):
    form = (lambda v: f"{width}'sd{v}" if v >= 0 else f"-{width}'sd{-v}") if signed else \
        (lambda v: f"{width}'d{v}")
    lines = [f"  localparam {kind} {name}[NUM_PLANS+1] = '{{"]
    for i in range(0, len(values), 8):
        tail = "," if i + 8 < len(values) else ""
        lines.append("      " + ", ".join(form(v) for v in values[i:i + 8]) + tail)
    lines.append("  };")
    return lines


def sv_stage_table(kind, name, rows, width, signed=False):
    form = (lambda v: f"{width}'({v})") if signed else (lambda v: f"{width}'d{v}")
    lines = [f"  localparam {kind} {name}[DFT_STAGES][NUM_PLANS+1] = '{{"]
    for stage in range(STAGES):
        values = [row[stage] for row in rows]
        lines.append("      '{")
        for i in range(0, len(values), 8):
            tail = "," if i + 8 < len(values) else ""
            lines.append("          " + ", ".join(form(v) for v in values[i:i + 8]) + tail)
        lines.append("      }" + ("," if stage + 1 < STAGES else ""))
    lines.append("  };")
    return lines


def sv_chunked(name, values, width):
    chunks = (len(values) + TABLE_CHUNK - 1) // TABLE_CHUNK
    padded = values + [0] * (chunks * TABLE_CHUNK - len(values))
    lines = [f"  localparam logic signed [{width - 1}:0] {name}[{chunks}][{TABLE_CHUNK}] = '{{"]
    for c in range(chunks):
        lines.append("      '{")
        part = padded[c * TABLE_CHUNK:(c + 1) * TABLE_CHUNK]
        for i in range(0, len(part), 8):
            tail = "," if i + 8 < len(part) else ""
            lines.append("          " + ", ".join(
                f"{width}'sd{v}" if v >= 0 else f"-{width}'sd{-v}" for v in part[i:i + 8]) + tail)
        lines.append("      }" + ("," if c + 1 < chunks else ""))
    lines.append("  };")
    return lines


def butterfly_constants():
    """Return the constants of the exact radix-3 and radix-5 forms, checked against the rounded
    coefficients that the specification gives for every output."""
    c1, c2 = coef(math.cos(2 * math.pi / 5)), coef(math.cos(4 * math.pi / 5))
    s1, s2 = coef(math.sin(2 * math.pi / 5)), coef(math.sin(4 * math.pi / 5))
    c3, s3 = coef(math.cos(2 * math.pi / 3)), coef(math.sin(2 * math.pi / 3))
    if c1 + c2 != -COEF_ONE // 2 or (c1 - c2) % 2 or c3 != -COEF_ONE // 2:
        sys.exit("dft_tables: the rounded cosines do not fit the exact forms")
    consts = {"CA": (c1 - c2) // 2, "CU": s2, "CV": s1 - s2, "CW": s1 + s2, "C3": s3}
    rng = np.random.default_rng(2)
    for r in (3, 5):
        for k in range(r):
            cos_k = [coef(math.cos(2 * math.pi * p * k / r)) for p in (1, 2)]
            sin_k = [coef(math.sin(2 * math.pi * p * k / r)) for p in (1, 2)]
            if r == 3:
                cos_k[1] = sin_k[1] = 0
            for s_1, s_2, d_1, d_2 in rng.integers(-(1 << 19), 1 << 19, size=(64, 4)).tolist():
                if r == 3:
                    s_2 = d_2 = 0
                want_a = cos_k[0] * s_1 + cos_k[1] * s_2
                want_b = sin_k[0] * d_1 + sin_k[1] * d_2
                q, e, f = s_1 + s_2, s_1 - s_2, d_1 + d_2
                if k == 0:
                    got_a, got_b = q * COEF_ONE, 0
                elif r == 3:
                    got_a, got_b = -q * COEF_ONE // 2, consts["C3"] * d_1 * (1 if k == 1 else -1)
                else:
                    sign_a = 1 if k in (1, 4) else -1
                    got_a = -q * COEF_ONE // 4 + sign_a * consts["CA"] * e
                    if k in (1, 4):
                        got_b = consts["CU"] * f + consts["CV"] * d_1
                    else:
                        got_b = consts["CU"] * f - consts["CW"] * d_2
                    if k in (3, 4):
                        got_b = -got_b
                if (got_a, got_b) != (want_a, want_b):
                    sys.exit(f"dft_tables: exact form of radix {r}, output {k} differs")
    print(f"  butterfly constants {consts} checked against the rounded coefficients")
    return consts


def write(plans, path):
    lines = [
        "// DFT plan and twiddle tables",
        "// Generated by scripts/dft_tables.py. Do not edit, rerun the script.",
        "package tce_dft_rom_pkg;",
        "",
        "  import tce_dft_pkg::*;",
        "",
        f"  localparam int unsigned NUM_PLANS = {len(plans)};",
        "",
    ]
    unsupported = {"points": 0, "words": 1, "radix": [1] * STAGES, "groups": [1] * STAGES,
                   "stride": [1] * STAGES, "step": [(0, 0, 0)] * STAGES,
                   "jump": [0] * STAGES, "jump_step": [(0, 0, 0)] * STAGES}
    rows = plans + [unsupported]

    # Yosys turns each table read into a ROM, and the flow refuses a ROM over
    # 4,096 bits, so the plan is written one field and one stage a table.
    lines.append("  // Plan fields, one entry a supported size, then that of an unsupported size.")
    lines.append("  // Each field and stage is a table of its own, to keep every ROM under 4,096 bits.")
    lines += sv_table("logic [11:0]", "PLAN_POINTS", [p["points"] for p in rows], 12)
    lines += sv_table("words_t", "PLAN_WORDS", [p["words"] for p in rows], 10)
    lines += sv_stage_table("radix_t", "PLAN_RADIX", [p["radix"] for p in rows], 3)
    lines += sv_stage_table("words_t", "PLAN_STRIDE", [p["stride"] for p in rows], 10)
    lines += sv_stage_table("words_t", "PLAN_GROUPS", [p["groups"] for p in rows], 10)
    lines += sv_stage_table("turn_t", "PLAN_STEP",
                            [[pack_step(s) for s in p["step"]] for p in rows], 27)
    lines += sv_stage_table("logic [JUMP_W-1:0]", "PLAN_JUMP", [p["jump"] for p in rows], 11,
                            signed=True)
    lines += sv_stage_table("turn_t", "PLAN_JUMP_STEP",
                            [[pack_step(s) for s in p["jump_step"]] for p in rows], 27)
    lines.append("")

    # Constants of the butterfly's exact forms
    lines.append("  // Butterfly constants, Q2.16. Each output of radix 3 and 5 is formed from")
    lines.append("  // these, which gives exactly the products by the rounded coefficients.")
    for name, value in butterfly_constants().items():
        lines.append(f"  localparam int BFLY_{name} = {value};")
    lines.append("")

    # Which stages build radix 5 and the rotation, from the plans
    radix5 = [any(p["radix"][s] == 5 for p in plans) for s in range(STAGES)]
    rotates = [any(any(r > 1 for r in p["radix"][s + 1:]) for p in plans) for s in range(STAGES)]
    lines.append("  // Stages that some plan runs at radix 5, and stages that some plan follows")
    lines.append("  // with a radix above 1 and so has twiddles other than 1")
    bits = "".join("1" if b else "0" for b in reversed(radix5))
    lines.append(f"  localparam logic [DFT_STAGES-1:0] STAGE_RADIX5 = {STAGES}'b{bits};")
    bits = "".join("1" if b else "0" for b in reversed(rotates))
    lines.append(f"  localparam logic [DFT_STAGES-1:0] STAGE_ROTATES = {STAGES}'b{bits};")
    lines.append("")

    quarter = [coef(math.sin(2 * math.pi * i / 1024)) for i in range(257)]
    lines.append(f"  // Quarter-wave sine of the 1,024-point circle, Q2.16, in rows of {TABLE_CHUNK}")
    lines += sv_chunked("TW_SIN_1024", quarter, 18)
    for circle in CIRCLES[1:]:
        half = circle // 2 + 1
        cosine = [coef(math.cos(2 * math.pi * i / circle)) for i in range(half)]
        sine = [coef(math.sin(2 * math.pi * i / circle)) for i in range(half)]
        if half > TABLE_CHUNK:
            lines.append(f"  // Half circle of the {circle}-point circle, Q2.16, in rows of {TABLE_CHUNK}")
            lines += sv_chunked(f"TW_COS_{circle}", cosine, 18)
            lines += sv_chunked(f"TW_SIN_{circle}", sine, 18)
        else:
            lines.append(f"  // Half circle of the {circle}-point circle, Q2.16")
            lines += sv_array(f"TW_COS_{circle}", cosine, 18)
            lines += sv_array(f"TW_SIN_{circle}", sine, 18)
    lines.append("")
    lines.append("endpackage")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", type=pathlib.Path, default=OUTPUT)
    parser.add_argument("--skip-check", action="store_true")
    args = parser.parse_args()
    sizes = supported_sizes()
    print(f"dft_tables: {len(sizes)} sizes from {sizes[0]} to {sizes[-1]}")
    plans = [plan(n) for n in sizes]
    if not args.skip_check:
        self_check(plans)
    write(plans, args.output)
    subprocess.run(["verible-verilog-format", "--inplace", str(args.output)], check=True)
    print(f"dft_tables: wrote and formatted {args.output}")


if __name__ == "__main__":
    main()
