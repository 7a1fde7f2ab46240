#!/usr/bin/env python3
# ============================================================================
# mc_traffic.py : reference cache fill traffic from the model dumps
# ============================================================================
"""Replays the inter macroblocks of a stream's model dumps through a plain
model of the MC cache (partition windows, two lookup beats, one burst per
line column, macroblock row and plane, least recently used of two ways) and
prints the fill bytes against an uncached fetch of every partition window
for each number of sets given. The uncached fetch is counted in samples and
in 16-byte beats of the tiled slot, as MEASURE mc traffic of the top-level
testbench counts it. Lookahead and locks are not modelled."""

import argparse
import sys
from pathlib import Path

from gen_mc_vectors import BLK_X, BLK_Y, blk_at, partitions

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"

INTER = ("MBC_P", "MBC_P_SKIP", "MBC_B", "MBC_B_SKIP")
SLOT_BITS = 5
ROW_BITS = 11
BEAT_ROWS = 8


# ============================================================================
# Stream dumps
# ============================================================================

def load(name, cases=CASES):
    width = height = 0
    pic_slot = {}
    for line in (cases / f"{name}.slice.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "SPS":
            width, height = int(fields[-2]) // 16, int(fields[-1]) // 16
        elif fields[0] == "PIC":
            pic_slot[int(fields[1])] = int(fields[3])

    records = {}
    order = []
    for line in (cases / f"{name}.mb.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        key = (int(fields[1]), int(fields[2]))
        if fields[0] == "MB":
            records[key] = {"x": int(fields[3]), "y": int(fields[4]), "mbc": fields[6],
                            "part": fields[7], "subs": fields[8:12], "mot": {},
                            "impl": [0] * 4}
            order.append(key)
        elif fields[0] == "MOT":
            records[key]["mot"][int(fields[3])] = [int(v) for v in fields[4:]]
        elif fields[0] == "IMPL":
            records[key]["impl"] = [int(v) for v in fields[3:7]]
    return width, height, pic_slot, records, order


# ============================================================================
# Windows
# ============================================================================

def uncached_bytes(record):
    total = 0
    for lst in range(2):
        motion = record["mot"][lst]
        for (x, y, w, h) in partitions(record["part"], record["subs"]):
            if not motion[(y // 8) * 2 + x // 8]:
                continue
            b = blk_at(x, y)
            fx = 1 if motion[12 + 2 * b] & 3 else 0
            fy = 1 if motion[13 + 2 * b] & 3 else 0
            total += (w + 5 * fx) * (h + 5 * fy) + 2 * (w // 2 + fx) * (h // 2 + fy)
    return total


def span(low, high, limit, unit):
    return clamp(high, limit - 1) // unit - clamp(low, limit - 1) // unit + 1


def uncached_beats(record, width, height):
    """Bytes of an uncached fetch in 8x2 luma and 4x2 CbCr beats of 16 bytes."""
    total = 0
    for lst in range(2):
        motion = record["mot"][lst]
        for (x, y, w, h) in partitions(record["part"], record["subs"]):
            if not motion[(y // 8) * 2 + x // 8]:
                continue
            b = blk_at(x, y)
            mvx, mvy = motion[12 + 2 * b], motion[13 + 2 * b]
            px, py = 16 * record["x"] + x, 16 * record["y"] + y
            left, top = px + (mvx >> 2), py + (mvy >> 2)
            fx, fy = int(mvx & 3 != 0), int(mvy & 3 != 0)
            luma = (span(left - 2 * fx, left + w - 1 + 3 * fx, 16 * width, 8) *
                    span(top - 2 * fy, top + h - 1 + 3 * fy, 16 * height, 2))
            left, top = px // 2 + (mvx >> 3), py // 2 + (mvy >> 3)
            fx, fy = int(mvx & 7 != 0), int(mvy & 7 != 0)
            chroma = (span(left, left + w // 2 - 1 + fx, 8 * width, 4) *
                      span(top, top + h // 2 - 1 + fy, 8 * height, 2))
            total += 16 * (luma + chroma)
    return total


def same_motion(record, first, second):
    pa, pb = first // 4, second // 4
    for lst in range(2):
        motion = record["mot"][lst]
        if motion[pa] != motion[pb]:
            return False
        if motion[pa] and (motion[12 + 2 * first: 14 + 2 * first] !=
                           motion[12 + 2 * second: 14 + 2 * second] or
                           motion[8 + pa] != motion[8 + pb] or motion[4 + pa] != motion[4 + pb]):
            return False
    return record["impl"][pa] == record["impl"][pb]


def regions(record):
    """Regions of equal motion as (first block, log2 width, log2 height)."""
    def same(a, b):
        return same_motion(record, a, b)
    quad = [same(4 * q, 4 * q + 1) and same(4 * q, 4 * q + 2) and same(4 * q, 4 * q + 3)
            for q in range(4)]
    rows = [same(4 * q, 4 * q + 1) and same(4 * q + 2, 4 * q + 3) for q in range(4)]
    cols = [same(4 * q, 4 * q + 2) and same(4 * q + 1, 4 * q + 3) for q in range(4)]
    top = quad[0] and quad[1] and same(0, 4)
    bottom = quad[2] and quad[3] and same(8, 12)
    left = quad[0] and quad[2] and same(0, 8)
    right = quad[1] and quad[3] and same(4, 12)
    if top and bottom and same(0, 8):
        return [(0, 2, 2)]
    if top and bottom:
        return [(0, 2, 1), (8, 2, 1)]
    if left and right:
        return [(0, 1, 2), (4, 1, 2)]
    result = []
    for q in range(4):
        if quad[q]:
            result.append((4 * q, 1, 1))
        elif rows[q]:
            result += [(4 * q, 1, 0), (4 * q + 2, 1, 0)]
        elif cols[q]:
            result += [(4 * q, 0, 1), (4 * q + 1, 0, 1)]
        else:
            result += [(4 * q + k, 0, 0) for k in range(4)]
    return result


def clamp(value, high):
    return min(max(value, 0), high)


def window_lines(record, block, wlog, hlog, motion, width, height):
    """Line columns and line rows of one window, clamped at the picture edge."""
    mvx, mvy = motion[12 + 2 * block], motion[13 + 2 * block]
    xq = (record["x"] * 16 + BLK_X[block]) * 4 + mvx
    yq = (record["y"] * 16 + BLK_Y[block]) * 4 + mvy
    fx, fy = (xq & 3) != 0, (yq & 3) != 0
    cfx, cfy = int((xq & 7) != 0), int((yq & 7) != 0)
    x, y, xc, yc = xq >> 2, yq >> 2, xq >> 3, yq >> 3
    w, h = 4 << wlog, 4 << hlog
    col_lo = min(x - (2 if fx else 0), 2 * xc) >> 3
    col_hi = max(x + w - 1 + (3 if fx else 0), 2 * (xc + w // 2 - 1 + cfx) + 1) >> 3
    row_lo = min((y - (2 if fy else 0)) >> 1, yc)
    row_hi = max((y + h - 1 + (3 if fy else 0)) >> 1, yc + h // 2 - 1 + cfy)
    cols = sorted({clamp(c, 2 * width - 1) for c in range(col_lo, col_hi + 1)})
    rows = [clamp(r, 8 * height - 1) for r in range(row_lo, row_hi + 1)]
    return cols, rows


# ============================================================================
# Cache
# ============================================================================

class Cache:
    def __init__(self, sets, bound=False):
        self.set_bits = sets.bit_length() - 1
        self.ways = {}
        self.keep = None if bound else 2

    def set_of(self, slot, col, row):
        """Set index of hv_mc_pkg: the top bit is line row bit 3, and each
        lower bit i XORs line column bit 3 + i, line row bit 3 + bits - 1 - i
        and slot bit 4 - i."""
        bits = self.set_bits
        index = ((row >> 3) & 1) << (bits - 1)
        for i in range(bits - 1):
            bit = (col >> (3 + i)) & 1
            if 3 + bits - 1 - i < ROW_BITS:
                bit ^= (row >> (3 + bits - 1 - i)) & 1
            if SLOT_BITS - 1 - i >= 0:
                bit ^= (slot >> (SLOT_BITS - 1 - i)) & 1
            index |= bit << i
        return index

    def lookup(self, slot, col, row):
        bank = (row & 7) * 8 + (col & 7)
        tag = (slot, col, row >> 4)
        ways = self.ways.setdefault((bank, self.set_of(slot, col, row)), [])
        if tag in ways:
            ways.remove(tag)
            ways.insert(0, tag)
            return True
        ways.insert(0, tag)
        if self.keep is not None:
            del ways[self.keep:]
        return False

    def invalidate(self, slot):
        for key, ways in self.ways.items():
            self.ways[key] = [tag for tag in ways if tag[0] != slot]


def replay(name, sets, pictures=None, bound=False, cases=CASES):
    width, height, pic_slot, records, order = load(name, cases)
    cache = Cache(sets, bound)
    fill = uncached = beats = 0
    picture = -1
    for key in order:
        record = records[key]
        if pictures is not None and key[0] >= pictures:
            break
        if key[0] != picture:
            picture = key[0]
            cache.invalidate(pic_slot[picture])
        if record["mbc"] not in INTER:
            continue
        uncached += uncached_bytes(record)
        beats += uncached_beats(record, width, height)
        for (block, wlog, hlog) in regions(record):
            for lst in range(2):
                motion = record["mot"][lst]
                if not motion[block // 4]:
                    continue
                slot = max(motion[8 + block // 4], 0)
                cols, rows = window_lines(record, block, wlog, hlog, motion, width, height)
                for beat in (rows[:BEAT_ROWS], rows[BEAT_ROWS:]):
                    beat_rows = list(dict.fromkeys(beat))
                    for col in cols:
                        missed = [r for r in beat_rows if not cache.lookup(slot, col, r)]
                        segments = {}
                        for row in missed:
                            segments.setdefault(row >> 3, []).append(row)
                        for seg in segments.values():
                            first, last = min(seg), max(seg)
                            fill += 16 * (last - first + 1) + 16 * ((last >> 1) - (first >> 1) + 1)
    return fill, uncached, beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="+")
    parser.add_argument("--sets", type=int, nargs="+", default=[128])
    parser.add_argument("--pictures", type=int, help="replay only the first pictures")
    parser.add_argument("--bound", action="store_true",
                        help="never evict, which reads every line once")
    parser.add_argument("--cases", type=Path, default=CASES, help="folder of the model dumps")
    opts = parser.parse_args()
    for name in opts.names:
        for sets in opts.sets:
            fill, uncached, beats = replay(name, sets, opts.pictures, opts.bound, opts.cases)
            label = "bound" if opts.bound else f"sets {sets}"
            print(f"{name} {label}: fill bytes {fill}, uncached window bytes {uncached} "
                  f"in samples and {beats} in beats, ratio {fill / max(uncached, 1):.3f} "
                  f"and {fill / max(beats, 1):.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
