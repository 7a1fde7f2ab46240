#!/usr/bin/env python3
# =============================================================================
# model_vectors.py : tb_cabad vectors from the Python model's dumps
# =============================================================================
"""Turns a stream of dv/tests/cases and its syntax element dump into the
vector files of cabac_ref.py. The slice headers are parsed with the model's
own parser to find where each CABAC slice's data starts in its RBSP. A 'Q'
record stands for the pcm_alignment_zero_bits and 384 samples of an I_PCM
macroblock. Totals carry 0 bins, because the dump does not count them.

Usage: python3 dv/cabad/model_vectors.py --case NAME --out PREFIX
"""

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hvmodel.bitstream import BitReader, NalUnit, StreamError, split_nal_units  # noqa: E402
from hvmodel.params import Pps, Sps  # noqa: E402
from hvmodel.slice import SliceHeader  # noqa: E402

SE_KINDS = ["SE_MB_SKIP", "SE_MB_TYPE", "SE_SUB_MB_TYPE", "SE_REF_IDX", "SE_MVD_X",
            "SE_MVD_Y", "SE_CBP", "SE_QP_DELTA", "SE_PREV_INTRA", "SE_REM_INTRA",
            "SE_CHROMA_PRED", "SE_T8X8", "SE_RESIDUAL", "SE_END_OF_SLICE",
            "SE_ENGINE_INIT", "SE_SLICE_INIT"]
CATS = ["CAT_LUMA_DC", "CAT_LUMA_AC", "CAT_LUMA_4X4", "CAT_CHROMA_DC", "CAT_CHROMA_AC",
        "CAT_LUMA_8X8"]
VCL_TYPES = (1, 5)


def slice_starts(data):
    """(first_mb, rbsp, bit where slice data starts) of every slice NAL."""
    sps, pps, out = {}, {}, []
    for payload in split_nal_units(data):
        nal = NalUnit(payload)
        try:
            if nal.nal_unit_type == 7:
                s = Sps(BitReader(nal.rbsp))
                sps[s.id] = s
            elif nal.nal_unit_type == 8:
                p = Pps(BitReader(nal.rbsp), sps)
                pps[p.id] = p
            elif nal.nal_unit_type in VCL_TYPES:
                reader = BitReader(nal.rbsp)
                hdr = SliceHeader(reader, nal, sps, pps)
                start = (reader.pos + 7) // 8 * 8
                out.append((hdr.first_mb, bytes(nal.rbsp), start))
        except StreamError:
            continue
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    base = os.path.join(ROOT, "dv", "tests", "cases", opts.case)
    with open(base + ".h264", "rb") as handle:
        slices = slice_starts(handle.read())
    stream = bytearray()
    records = []
    next_slice = 0
    cabac = False
    last_mb = None
    with open(base + ".se.txt") as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "SLICE":
                cabac = fields[4] == "1"
                if not cabac:
                    continue
                first_mb = int(fields[3])
                while slices[next_slice][0] != first_mb:
                    next_slice += 1
                _, rbsp, start = slices[next_slice]
                next_slice += 1
                records.append(f"J {8 * len(stream) + start}")
                stream.extend(rbsp)
                stream.extend(bytes(8))
                last_mb = None
                continue
            if not cabac:
                continue
            if fields[0] == "PCM":
                records.append("Q")
                continue
            if fields[0] != "SE":
                continue
            mb = int(fields[1])
            if last_mb is not None and mb != last_mb:
                records.append("M")
            last_mb = mb
            kind = SE_KINDS.index(fields[2])
            ctx_inc, aux, value = int(fields[3]), int(fields[4], 16), int(fields[5])
            cat = coef_base = max_coeff = num = 0
            pairs = []
            if fields[2] == "SE_RESIDUAL":
                cat = CATS.index(fields[6])
                coef_base, max_coeff, num = int(fields[7]), int(fields[8]), int(fields[9])
                pairs = fields[10:10 + 2 * num]
            out = [kind, ctx_inc, aux, cat, coef_base, max_coeff, value, num, 0, num] + pairs
            records.append("R " + " ".join(str(f) for f in out))
    stream.extend(bytes(8))
    records.append(f"B 0 {len(stream)}")

    with open(opts.out + ".hex", "w") as handle:
        handle.write("\n".join(f"{b:02x}" for b in stream) + "\n")
    with open(opts.out + ".txt", "w") as handle:
        handle.write("\n".join(records) + "\n")


if __name__ == "__main__":
    main()
