#!/usr/bin/env python3
# ===========================================================================
# make_waw_streams.py : narrow P streams for the write order tests
# ===========================================================================

import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'waw')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel.writer import StreamWriter  # noqa: E402
from make_order_streams import picture, samples  # noqa: E402
from make_top_streams import ffmpeg_frames, write_case  # noqa: E402


# ---------------------------------------------------------------------------
# Streams
# ---------------------------------------------------------------------------

def p_macroblocks(rng, width, height, seed, num_ref):
    # Skips, I_PCM and 16x16 vectors with both reference indices, so the
    # above-row state of every column changes from row to row
    mbs = []
    for addr in range(width * height):
        draw = rng.random()
        if draw < 0.2:
            mbs.append(('pcm', samples(width, seed, addr)))
        elif draw < 0.45:
            mbs.append(('skip',))
        else:
            mvd = (rng.randint(-96, 96), rng.randint(-96, 96))
            mbs.append(('p16', rng.randrange(num_ref), mvd))
    return mbs


def narrow_stream(width, height, count, seed, cabac):
    # An IDR picture of I_PCM, then count P pictures of one slice each, with
    # two reference frames from the second P picture on
    rng = random.Random(seed)
    writer = StreamWriter(width, height, cabac=cabac, poc_type=2, num_ref_frames=2,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=36, num_ref_l0=2)
    idr = [('pcm', samples(width, seed, addr)) for addr in range(width * height)]
    writer.slice(picture(2, 0, idr, idr=True))
    for number in range(1, count + 1):
        num_ref = min(number, 2)
        mbs = p_macroblocks(rng, width, height, seed + number, num_ref)
        writer.slice(picture(0, number, mbs, num_ref=num_ref))
    return bytes(writer.out)


# Name, width, height, P pictures, seed, CABAC
STREAMS = (
    ('p1x4_cavlc', 1, 4, 6, 14, False),
    ('p2x3_cavlc', 2, 3, 5, 23, False),
    ('p3x5_cavlc', 3, 5, 4, 35, False),
    ('p1x5_cabac', 1, 5, 6, 15, True),
    ('p2x4_cabac', 2, 4, 5, 24, True),
    ('p3x3_cabac', 3, 3, 4, 33, True),
)


def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    for name, width, height, count, seed, cabac in STREAMS:
        if names and name not in names:
            continue
        # Slice file and pictures from the model with the specification's rules
        prefix = os.path.join(CASES, name)
        data = narrow_stream(width, height, count, seed, cabac)
        decoder, frames, pictures, lines = write_case(prefix, data, 'make_waw_streams.py')

        reference = ffmpeg_frames(prefix + '.h264')
        if reference is None:
            verdict = 'ffmpeg not run'
        else:
            verdict = 'ffmpeg matches' if reference == pictures else 'FFMPEG DIFFERS'
        jobs = [line.split()[2] for line in lines if line.startswith('JOBEND')]
        print(f'{name}: {len(frames)} pictures, jobs {" ".join(jobs)}, {verdict}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
