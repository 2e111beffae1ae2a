#!/usr/bin/env python3
"""Write the DFT smoothing sub-band table rtl/tce_fsmooth_table_pkg.sv."""

import argparse
import math
import pathlib
import subprocess

MAX_PRB = 273
MAX_POINTS = 3072
BAND_POINTS = 1152
MAX_BANDS = 4
MIN_PILOTS = 12
EDGE_SC = 24
COMBS = (2, 4, 8)


def smooth(value):
    """Return True when value has no prime factor above 5."""
    for prime in (2, 3, 5):
        while value % prime == 0:
            value //= prime
    return value == 1


def idft_sizes(comb):
    """IDFT sizes 24 x 2^a 3^b 5^c whose forward size fits the engine."""
    return [p for p in range(24, BAND_POINTS // comb + 1, 24) if smooth(p // 24)]


def reciprocal(points):
    """Return (r, g) with g = ceil(log2(points)) and r = round(2^(15 + g) / points)."""
    shift = math.ceil(math.log2(points))
    return (2 ** (15 + shift) + points // 2) // points, shift


def entry(comb, prbs):
    """Return the table entry of one comb factor and PRB count."""
    subcarriers = 12 * prbs
    low_pilots = subcarriers // comb
    pilots = -(-subcarriers // comb)
    edge = EDGE_SC // comb
    empty = dict(count=0, points=0, start=[0] * MAX_BANDS, split=[0] * (MAX_BANDS - 1),
                 recip=0, shift=0)
    if low_pilots < MIN_PILOTS:
        return empty
    span = pilots + 2 * edge
    sizes = idft_sizes(comb)
    for count in range(1, MAX_BANDS + 1):
        for points in sizes:
            if count == 1 and points >= span:
                start = [-edge - (points - span) // 2]
                result = dict(empty, count=1, points=points,
                              start=start + [0] * (MAX_BANDS - 1))
                check_cover(comb, prbs, result, edge)
                result["recip"], result["shift"] = reciprocal(points)
                return result
            if count > 1 and count * points >= span + 2 * edge * (count - 1):
                stride = -(-(pilots + 2 * edge - points) // (count - 1))
                if stride > points - 2 * edge:
                    continue
                excess = (count - 1) * stride + points - span
                first = -edge - excess // 2
                start = [first + band * stride for band in range(count)]
                split = []
                for band in range(count - 1):
                    low = start[band + 1] + edge
                    high = start[band] + points - edge
                    split.append(((low + high) * comb // 2 // 12) * 12)
                result = dict(empty, count=count, points=points,
                              start=start + [0] * (MAX_BANDS - count),
                              split=split + [0] * (MAX_BANDS - 1 - len(split)))
                if not splits_fit(comb, prbs, result, edge):
                    continue
                check_cover(comb, prbs, result, edge)
                result["recip"], result["shift"] = reciprocal(points)
                return result
    raise AssertionError((comb, prbs))


def splits_fit(comb, prbs, item, edge):
    """Return True when every split keeps edge pilots on both sides for every offset."""
    for band in range(item["count"] - 1):
        split = item["split"][band]
        if not 0 < split < 12 * prbs:
            return False
        if band > 0 and split <= item["split"][band - 1]:
            return False
        for first in range(comb):
            if split - first < (item["start"][band + 1] + edge) * comb:
                return False
            if split - 1 - first >= (item["start"][band] + item["points"] - edge) * comb:
                return False
    return True


def check_cover(comb, prbs, item, edge):
    """Check that every offset keeps an extension of edge pilots at both ends."""
    subcarriers = 12 * prbs
    top_start = item["start"][item["count"] - 1]
    for first in range(comb):
        assert item["start"][0] <= -edge, (comb, prbs, item)
        assert (top_start + item["points"]) * comb + first >= subcarriers + edge * comb - comb, \
            (comb, prbs, item)
        assert item["points"] * comb <= BAND_POINTS


WORD_W = 28
ROW_LEN = 128
ROWS = -(-MAX_PRB // ROW_LEN)
PER_LINE = 6

# Fields of each table word, lowest first. Every table word is WORD_W bits
# and every table row ROW_LEN words, so that no ROM built from one row
# exceeds the flow's 4,096 bits.
WORDS = ((("count", 3), ("points", 11), ("shift", 4)),
         (("start", 0, 12), ("start", 1, 12)),
         (("start", 2, 12), ("start", 3, 12)),
         (("split", 0, 12), ("split", 1, 12)),
         (("split", 2, 12), ("recip", 16)))


def word_value(item, word):
    """Pack the fields of one table word of an entry, first field lowest."""
    value = 0
    position = 0
    for field in word:
        width = field[-1]
        part = item[field[0]][field[1]] if len(field) == 3 else item[field[0]]
        value |= (part & ((1 << width) - 1)) << position
        position += width
    assert position <= WORD_W
    return value


def table_lines(name, values):
    """Return the lines of one table of ROWS rows of ROW_LEN words."""
    values = values + [0] * (ROWS * ROW_LEN - len(values))
    lines = [f"  localparam band_word_t {name}[BAND_ROWS][BAND_ROW_LEN] = '{{"]
    rows = []
    for row in range(ROWS):
        chunk = [f"{WORD_W}'h{value:07x}" for value in values[row * ROW_LEN:(row + 1) * ROW_LEN]]
        text = [", ".join(chunk[i:i + PER_LINE]) for i in range(0, ROW_LEN, PER_LINE)]
        rows.append("      '{\n          " + ",\n          ".join(text) + "\n      }")
    lines.append(",\n".join(rows))
    lines.append("  };")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/tce_fsmooth_table_pkg.sv")
    args = parser.parse_args()
    lines = [
        "// DFT smoothing sub-band table",
        "// Generated by scripts/gen_fsmooth_table.py. Do not edit by hand.",
        "package tce_fsmooth_table_pkg;",
        "",
        "  typedef struct packed {",
        "    logic [2:0]       count;",
        "    logic [10:0]      points;",
        "    logic [3:0][11:0] start;",
        "    logic [2:0][11:0] split;",
        "    logic [15:0]      recip;",
        "    logic [3:0]       shift;",
        "  } band_t;",
        "",
        f"  localparam int unsigned BAND_WORD_W = {WORD_W};",
        f"  localparam int unsigned BAND_ROWS = {ROWS};",
        f"  localparam int unsigned BAND_ROW_LEN = {ROW_LEN};",
        "",
        "  typedef logic [BAND_WORD_W-1:0] band_word_t;",
        "",
        "  // Table words of entry n - 1 for n PRBs, in rows of BAND_ROW_LEN entries:",
        "  // word 0 count, points and shift, words 1 and 2 start[0] to start[3],",
        "  // words 3 and 4 split[0] to split[2] and recip, first field lowest",
        "",
    ]
    total = {count: 0 for count in range(MAX_BANDS + 1)}
    for comb in COMBS:
        items = [entry(comb, prbs) for prbs in range(1, MAX_PRB + 1)]
        for item in items:
            total[item["count"]] += 1
        lines.append(f"  // Comb factor {comb}")
        for index, word in enumerate(WORDS):
            values = [word_value(item, word) for item in items]
            lines.extend(table_lines(f"BAND_COMB{comb}_WORD{index}", values))
        lines.append("")
    lines.append("endpackage")
    path = pathlib.Path(args.out)
    path.write_text("\n".join(lines) + "\n")
    subprocess.run(["verible-verilog-format", "--inplace", str(path)], check=True)
    counts = ", ".join(f"{total[count]} with {count}" for count in range(1, MAX_BANDS + 1))
    print(f"wrote {path}: {total[0]} fallback entries, sub-bands {counts}")


if __name__ == "__main__":
    main()
