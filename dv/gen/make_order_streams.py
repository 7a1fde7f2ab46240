#!/usr/bin/env python3
# ===========================================================================
# make_order_streams.py : small P streams for the ordering tests
# ===========================================================================

import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'order')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel.writer import StreamWriter  # noqa: E402
from make_top_streams import ffmpeg_frames, write_case  # noqa: E402


# ---------------------------------------------------------------------------
# Macroblocks
# ---------------------------------------------------------------------------

def samples(width, seed, addr):
    """I_PCM samples: a gradient that differs per seed and position."""
    mb_x, mb_y = addr % width, addr // width
    out = []
    for y in range(16):
        for x in range(16):
            out.append(16 + (3 * (16 * mb_x + x) + 5 * (16 * mb_y + y) + 41 * seed) % 224)
    for plane in range(2):
        for y in range(8):
            for x in range(8):
                out.append(40 + (5 * x + 7 * y + 23 * seed + 60 * plane + 13 * addr) % 176)
    return out


def picture(kind, frame_num, mbs, idr=False, **extra):
    pic = {'type': kind, 'idr': idr, 'ref': 1, 'frame_num': frame_num, 'poc_lsb': 0,
           'qp': 36, 'mbs': mbs}
    pic.update(extra)
    return pic


def p_macroblocks(rng, width, height, seed, pcm_share=0.25):
    """Random P macroblocks: skips, I_PCM and 16x16 vectors up to 40 pixels."""
    mbs = []
    for addr in range(width * height):
        draw = rng.random()
        if draw < pcm_share:
            mbs.append(('pcm', samples(width, seed, addr)))
        elif draw < pcm_share + 0.15:
            mbs.append(('skip',))
        else:
            mbs.append(('p16', 0, (rng.randint(-160, 160), rng.randint(-160, 160))))
    return mbs


# ---------------------------------------------------------------------------
# Streams
# ---------------------------------------------------------------------------

def clean_stream(width, height, count, seed, pcm_share=0.25):
    # An IDR picture of I_PCM, then count P pictures of one slice each
    rng = random.Random(seed)
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=36)
    idr = [('pcm', samples(width, seed, addr)) for addr in range(width * height)]
    writer.slice(picture(2, 0, idr, idr=True))
    for number in range(1, count + 1):
        writer.slice(picture(0, number, p_macroblocks(rng, width, height, seed + number,
                                                      pcm_share)))
    return bytes(writer.out)


def error_stream(width, height, count, seed):
    # Three slices a picture, one row each; every P picture has one slice
    # with a reference index out of range and one cut short, so the rest of
    # those slices is concealed
    rng = random.Random(seed)
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=36)
    idr = [('pcm', samples(width, seed, addr)) for addr in range(width * height)]
    writer.slice(picture(2, 0, idr, idr=True))
    for number in range(1, count + 1):
        mbs = p_macroblocks(rng, width, height, seed + number, pcm_share=0.1)
        bad_row = rng.randrange(height)
        cut_row = (bad_row + 1 + rng.randrange(height - 1)) % height
        mbs[bad_row * width + rng.randrange(1, width)] = ('bad_ref', 3)
        pic = picture(0, number, mbs)
        for row in range(height):
            truncate = 2 if row == cut_row else 0
            writer.slice(pic, row * width, (row + 1) * width, truncate=truncate)
    return bytes(writer.out)


# Name, builder
STREAMS = (
    ('p2x1', lambda: clean_stream(2, 1, 4, 21)),
    ('p3x2', lambda: clean_stream(3, 2, 4, 32)),
    ('p1x1', lambda: clean_stream(1, 1, 3, 11)),
    ('p2x2', lambda: clean_stream(2, 2, 3, 22, pcm_share=0.0)),
    ('p4x3', lambda: clean_stream(4, 3, 1, 43)),
    ('p4x3_errors', lambda: error_stream(4, 3, 3, 430)),
)


def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    for name, build in STREAMS:
        if names and name not in names:
            continue
        # Slice file and pictures from the model with the specification's rules
        prefix = os.path.join(CASES, name)
        decoder, frames, pictures, lines = write_case(prefix, build(), 'make_order_streams.py')

        # ffmpeg conceals differently, so only the clean streams are compared
        reference = ffmpeg_frames(prefix + '.h264')
        if reference is None:
            verdict = 'ffmpeg not run'
        elif 'errors' in name:
            verdict = 'ffmpeg conceals differently, not compared'
        else:
            verdict = 'ffmpeg matches' if reference == pictures else 'FFMPEG DIFFERS'
        jobs = [line.split()[2] for line in lines if line.startswith('JOBEND')]
        print(f'{name}: {len(frames)} pictures, jobs {" ".join(jobs)}, {verdict}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
