#!/usr/bin/env python3
# ============================================================================
# gen_mc_vectors.py : motion compensation vectors from the model dumps
# ============================================================================
"""Writes dv/mc/vectors/NAME.txt from the model dumps of NAME. Without
--pictures the committed dumps in dv/tests/cases are read; with it the model
decodes the stream again and dumps that many pictures into a scratch folder.

Lines, all integers after the keyword:
  G width_mbs height_mbs
  S pic slot wp_mode luma_den chroma_den count, then count lines
  W list idx luma_w luma_o cb_w cb_o cr_w cr_o
  M pic mb_x mb_y mbc first pf[8] ri[8] rs[8] mv[64] impl[4] uncached_bytes
  E 384 prediction samples, after every inter M line
  F pic mb 384 finished samples, after the last M line of the picture
"""

import argparse
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

MBC = ["MBC_I4X4", "MBC_I8X8", "MBC_I16X16", "MBC_IPCM", "MBC_P", "MBC_P_SKIP",
       "MBC_B", "MBC_B_SKIP", "MBC_CONCEAL"]
WP = {"WP_DEFAULT": 0, "WP_EXPLICIT": 1, "WP_IMPLICIT": 2}
BLK_X = [0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12]
BLK_Y = [0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12]


def blk_at(x, y):
    for b in range(16):
        if BLK_X[b] == x and BLK_Y[b] == y:
            return b
    raise ValueError


def partitions(part, subs):
    """Prediction blocks of a macroblock as (x, y, w, h)."""
    if part == "PART_16X16":
        return [(0, 0, 16, 16)]
    if part == "PART_16X8":
        return [(0, 0, 16, 8), (0, 8, 16, 8)]
    if part == "PART_8X16":
        return [(0, 0, 8, 16), (8, 0, 8, 16)]
    blocks = []
    for k in range(4):
        ox, oy = 8 * (k & 1), 8 * (k >> 1)
        sub = subs[k]
        if sub == "SUB_8X8":
            blocks.append((ox, oy, 8, 8))
        elif sub == "SUB_8X4":
            blocks += [(ox, oy, 8, 4), (ox, oy + 4, 8, 4)]
        elif sub == "SUB_4X8":
            blocks += [(ox, oy, 4, 8), (ox + 4, oy, 4, 8)]
        else:
            blocks += [(ox + 4 * (i & 1), oy + 4 * (i >> 1), 4, 4) for i in range(4)]
    return blocks


def uncached_bytes(width, height, mb_x, mb_y, part, subs, pf, mv):
    """Bytes that an uncached fetch of every window reads. The luma window
    is w+5 wide only at a fractional horizontal position and h+5 high only
    at a fractional vertical one, and each chroma window is one sample wider
    or higher in the same cases."""
    total = 0
    for lst in range(2):
        for (x, y, w, h) in partitions(part, subs):
            k = (y // 8) * 2 + (x // 8)
            if not pf[4 * lst + k]:
                continue
            b = blk_at(x, y)
            fx = 1 if mv[32 * lst + 2 * b] & 3 else 0
            fy = 1 if mv[32 * lst + 2 * b + 1] & 3 else 0
            total += (w + 5 * fx) * (h + 5 * fy) + 2 * (w // 2 + fx) * (h // 2 + fy)
    return total


def redump(name, pictures, folder):
    """Decode NAME again with pixel dumps of the first pictures."""
    from hvmodel.decoder import Decoder
    from hvmodel.dump import DumpWriter
    data = (ROOT / "dv" / "tests" / "cases" / f"{name}.h264").read_bytes()
    writer = DumpWriter(str(Path(folder) / name), name + ".h264", pictures, pictures)
    Decoder(writer, warn=None).decode(data)
    writer.close()


def convert(name, cases):
    slices = (cases / f"{name}.slice.txt").read_text().splitlines()
    mbs = (cases / f"{name}.mb.txt").read_text().splitlines()
    pixels = (cases / f"{name}.px.txt").read_text().splitlines()

    # Picture slots, geometry and weights
    width = height = 0
    pic_slot, pic_wp, pic_weights = {}, {}, {}
    for line in slices:
        f = line.split()
        if not f or f[0].startswith("#"):
            continue
        if f[0] == "PIC":
            pic_slot[int(f[1])] = int(f[3])
        elif f[0] == "SLICE":
            width, height = int(f[8]), int(f[9])
            pic_wp[int(f[1])] = [WP[f[19]], 0, 0]
            pic_weights.setdefault(int(f[1]), {})
        elif f[0] == "WPDEN":
            pic_wp[int(f[1])][1:] = [int(f[3]), int(f[4])]
        elif f[0] == "WP":
            pic_weights[int(f[1])][(int(f[3]), int(f[4]))] = [int(v) for v in f[5:11]]

    pred, fin = {}, {}
    for line in pixels:
        f = line.split()
        if f and f[0] in ("PRED", "FIN"):
            (pred if f[0] == "PRED" else fin)[(int(f[1]), int(f[2]))] = f[3:]

    records = {}
    for line in mbs:
        f = line.split()
        if not f or f[0].startswith("#"):
            continue
        key = (int(f[1]), int(f[2]))
        if f[0] == "MB":
            records[key] = {"x": int(f[3]), "y": int(f[4]), "mbc": MBC.index(f[6]),
                            "part": f[7], "subs": f[8:12], "mot": {}, "impl": [0] * 4}
        elif f[0] == "MOT":
            records[key]["mot"][int(f[3])] = [int(v) for v in f[4:]]
        elif f[0] == "IMPL":
            records[key]["impl"] = [int(v) for v in f[3:7]]

    out = [f"# generated by dv/mc/gen_mc_vectors.py from the model dumps of {name}, do not edit",
           f"G {width} {height}"]
    pics = sorted({p for (p, _) in fin})
    total_mbs = width * height
    for pic in pics:
        wp = pic_wp.get(pic, [0, 0, 0])
        weights = pic_weights.get(pic, {})
        out.append(f"S {pic} {pic_slot[pic]} {wp[0]} {wp[1]} {wp[2]} {len(weights)}")
        for key in sorted(weights):
            out.append("W " + " ".join(str(v) for v in list(key) + weights[key]))
        for mb in range(total_mbs):
            r = records[(pic, mb)]
            pf, ri, rs, mv = [], [], [], []
            for lst in range(2):
                m = r["mot"][lst]
                pf += m[0:4]
                ri += m[4:8]
                rs += [max(v, 0) for v in m[8:12]]
            for lst in range(2):
                mv += r["mot"][lst][12:44]
            inter = 4 <= r["mbc"] <= 7
            unc = uncached_bytes(width, height, r["x"], r["y"], r["part"], r["subs"], pf, mv) \
                if inter else 0
            fields = [pic, r["x"], r["y"], r["mbc"], 1 if mb == 0 else 0] + pf + ri + rs + \
                mv + r["impl"] + [unc]
            out.append("M " + " ".join(str(v) for v in fields))
            if inter:
                out.append("E " + " ".join(pred[(pic, mb)]))
        for mb in range(total_mbs):
            out.append(f"F {pic} {mb} " + " ".join(fin[(pic, mb)]))

    (ROOT / "dv" / "mc" / "vectors" / f"{name}.txt").write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="+")
    parser.add_argument("--pictures", type=int, default=0)
    opts = parser.parse_args()
    for name in opts.names:
        if opts.pictures:
            with tempfile.TemporaryDirectory() as folder:
                redump(name, opts.pictures, folder)
                convert(name, Path(folder))
        else:
            convert(name, ROOT / "dv" / "tests" / "cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
