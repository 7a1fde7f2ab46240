#!/usr/bin/env python3
# ===========================================================================
# make_stop_streams.py : streams of the budget stop tests
# ===========================================================================

import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'stop')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel.writer import StreamWriter  # noqa: E402
from make_stream_cases import moving_p, moving_refs, p_run_stream, pcm_mbs, picture  # noqa: E402
from make_top_streams import EndOnly, write_case  # noqa: E402

# Access units of a group, the last of them under test
GROUP = 4


# ---------------------------------------------------------------------------
# Non-reference B pictures that read the co-located motion of their anchor
# ---------------------------------------------------------------------------

def b_macroblocks(rng, count):
    mbs = []
    for _ in range(count):
        pick = rng.randrange(10)
        if pick < 4:
            mbs.append(('direct',))
        elif pick < 7:
            mbs.append(('skip',))
        else:
            pred = 1 + rng.randrange(3)
            mvds = [(rng.randrange(-12, 13), rng.randrange(-12, 13)) for _ in range(2)]
            mbs.append(('bmb', pred, (), [0, 0], mvds[:1 if pred < 3 else 2]))
    return mbs


def colocated_stream(width, height, cabac, spatial, groups, seed):
    # Each group is an IDR picture, a P picture and two non-reference B
    # pictures between them in output order. Both B pictures take the P
    # picture as list-1 reference, so every direct or skipped macroblock
    # reads the P picture's co-located motion. The next IDR picture ends
    # the group, so a damaged B picture is never read.
    count = width * height
    writer = StreamWriter(width, height, cabac=cabac, poc_type=0, num_ref_frames=2,
                          max_dec_frame_buffering=3)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(seed)
    for index in range(groups):
        writer.slice(picture(2, 0, 0, pcm_mbs(seed + index, count), idr=True,
                             idr_id=index % 2))
        writer.slice(picture(0, 1, 12, moving_p(rng, count, spread=16)))
        for poc in (4, 8):
            writer.slice(picture(1, 2, poc, b_macroblocks(rng, count), ref=0,
                                 spatial=spatial))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# CABAC P pictures in short slices
# ---------------------------------------------------------------------------

def slices_stream(width, height, cabac, groups, slice_mbs, seed):
    # An IDR picture and three P pictures a group, the third reading two
    # reference frames, each P picture in slices of slice_mbs macroblocks
    # that start anywhere in a row
    count = width * height
    writer = StreamWriter(width, height, cabac=cabac, poc_type=2, num_ref_frames=2,
                          max_dec_frame_buffering=3)
    writer.sps()
    writer.pps(init_qp=30, num_ref_l0=2)
    rng = random.Random(seed)
    for index in range(groups):
        writer.slice(picture(2, 0, 0, pcm_mbs(seed + index, count), idr=True,
                             idr_id=index % 2))
        for number in range(1, GROUP):
            refs = min(number, 2)
            pic = picture(0, number, 0, moving_refs(rng, count, refs), num_ref=refs)
            for first in range(0, count, slice_mbs):
                writer.slice(pic, first, min(first + slice_mbs, count))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# Adaptive marking that frees no reference
# ---------------------------------------------------------------------------

def marking_stream(width, height, refs, groups, seed):
    # The last P picture of each group has adaptive_ref_pic_marking_mode_flag
    # 1 and only the end command, so after its marking the DPB holds one
    # short-term reference more than max_num_ref_frames and the oldest is
    # removed with ERROR bit 11
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=refs,
                          max_dec_frame_buffering=refs + 1)
    writer.sps()
    writer.pps(init_qp=30, num_ref_l0=refs)
    rng = random.Random(seed)
    for index in range(groups):
        writer.slice(picture(2, 0, 0, pcm_mbs(seed + index, count), idr=True,
                             idr_id=index % 2))
        for number in range(1, GROUP):
            active = min(number, refs)
            extra = {'mmco': EndOnly()} if number == GROUP - 1 else {}
            writer.slice(picture(0, number, 0, moving_refs(rng, count, active),
                                 num_ref=active, **extra))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# Parameter sets with scaling lists in every access unit
# ---------------------------------------------------------------------------

def psets_stream(width, height, jobs, seed):
    # An IDR picture, then P pictures of one reference. Every access unit
    # repeats the SPS, with its eight scaling lists, and the PPS, so a job
    # of the parameter sets alone can be cut from the front of any unit.
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    rng = random.Random(seed)
    lists = [tuple(rng.randrange(6, 40) for _ in range(16 if i < 6 else 64)) for i in range(8)]
    for number in range(jobs):
        writer.sps(lists=lists)
        writer.pps(init_qp=30)
        if number == 0:
            writer.slice(picture(2, 0, 0, pcm_mbs(seed, count), idr=True))
        else:
            writer.slice(picture(0, number % 16, 0, moving_p(rng, count, spread=12)))
    return bytes(writer.out)


# Name and builder
STREAMS = (
    ('col_4x2_cavlc_spatial', lambda: colocated_stream(4, 2, False, 1, 4, 501)),
    ('col_4x3_cabac_temporal', lambda: colocated_stream(4, 3, True, 0, 4, 502)),
    ('col_4x2_cabac_spatial', lambda: colocated_stream(4, 2, True, 1, 4, 503)),
    ('col_4x3_cavlc_temporal', lambda: colocated_stream(4, 3, False, 0, 4, 504)),
    ('col_2x2_cavlc_temporal', lambda: colocated_stream(2, 2, False, 0, 4, 505)),
    ('col_2x2_cabac_spatial', lambda: colocated_stream(2, 2, True, 1, 4, 547)),
    ('col_2x3_cavlc_temporal', lambda: colocated_stream(2, 3, False, 0, 4, 513)),
    ('slices_cabac_4x3', lambda: slices_stream(4, 3, True, 4, 2, 506)),
    ('save_3x2', lambda: slices_stream(3, 2, False, 4, 6, 509)),
    ('run_2x1', lambda: p_run_stream(2, 1, 600, 511)),
    ('marking_3x2_refs1', lambda: marking_stream(3, 2, 1, 4, 507)),
    ('marking_4x3_refs2', lambda: marking_stream(4, 3, 2, 4, 508)),
    ('psets_5x3', lambda: psets_stream(5, 3, 12, 514)),
)


def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    for name, build in STREAMS:
        if names and name not in names:
            continue
        prefix = os.path.join(CASES, name)
        data = build()
        decoder, frames, _, _ = write_case(prefix, data, 'make_stop_streams.py')
        print(f'{name}: {len(frames)} pictures, {len(data)} bytes, errors {decoder.errors}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
