#!/usr/bin/env python3
# ===========================================================================
# make_streams.py : encode the ffmpeg test streams and their decodes
# ===========================================================================

import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases')

COMMON = 'threads=1:bframes=0:scenecut=0'

# Name, source, size, frames, x264 parameters, extra filter
STREAMS = (
    ('cavlc_i', 'testsrc2', '64x64', 2, 'cabac=0:keyint=1:8x8dct=0', ''),
    ('cabac_i', 'testsrc2', '64x64', 2, 'cabac=1:keyint=1:8x8dct=0', ''),
    ('cavlc_i8x8', 'mandelbrot', '64x64', 2,
     'cabac=0:keyint=1:8x8dct=1:partitions=i8x8', ''),
    ('cabac_i8x8', 'mandelbrot', '64x64', 2,
     'cabac=1:keyint=1:8x8dct=1:partitions=i8x8', ''),
    ('cavlc_p', 'mandelbrot', '64x64', 6,
     'cabac=0:ref=3:8x8dct=0:partitions=all:subme=7', ''),
    ('cabac_p', 'mandelbrot', '64x64', 6,
     'cabac=1:ref=3:8x8dct=1:partitions=all:subme=7', ''),
    ('cabac_p_qcif', 'testsrc2', '176x144', 4,
     'cabac=1:ref=4:8x8dct=1:partitions=all:subme=7:aq-mode=1', ''),
    ('cavlc_p_qcif', 'testsrc2', '176x144', 4,
     'cabac=0:ref=4:8x8dct=1:partitions=all:subme=7:aq-mode=1', ''),
    ('cqm_jvt', 'testsrc2', '64x64', 3, 'cabac=1:cqm=jvt:8x8dct=1', ''),
    ('cqm_custom', 'mandelbrot', '64x64', 3,
     'cabac=0:8x8dct=1:cqm4i=' + ','.join(str(6 + 2 * (k % 7)) for k in range(16))
     + ':cqm4p=' + ','.join(str(10 + k) for k in range(16))
     + ':cqm8i=' + ','.join(str(8 + (k % 9)) for k in range(64))
     + ':cqm8p=' + ','.join(str(12 + (k % 5)) for k in range(64)), ''),
    ('qp0', 'testsrc2', '64x64', 3, 'cabac=1:bitrate=20000:qpmin=0:qpmax=0:8x8dct=1', ''),
    ('qp51', 'testsrc2', '64x64', 3, 'cabac=1:qp=51:qpmin=51:8x8dct=1', ''),
    ('weighted', 'testsrc2', '64x64', 6, 'cabac=1:weightp=2:ref=2',
     'fade=in:0:6'),
    ('slices', 'testsrc2', '64x64', 3, 'cabac=0:slices=4:ref=2', ''),
    ('slices_cabac', 'testsrc2', '64x64', 3, 'cabac=1:slices=3:ref=2:8x8dct=1', ''),
    ('constrained', 'mandelbrot', '64x64', 5,
     'cabac=1:constrained-intra=1:intra-refresh=1:keyint=4', ''),
    ('cropped', 'testsrc2', '70x46', 3, 'cabac=1:ref=2:8x8dct=1', ''),
    ('b_spatial', 'testsrc2', '64x64', 8,
     'cabac=1:bframes=2:b-pyramid=none:direct=spatial:ref=2:weightb=0:8x8dct=1', ''),
    ('b_temporal', 'mandelbrot', '64x64', 9,
     'cabac=0:bframes=2:b-pyramid=none:direct=temporal:ref=2:weightb=0'
     ':keyint=3:open-gop=1', ''),
    ('b_pyramid', 'testsrc2', '64x64', 9,
     'cabac=1:bframes=3:b-pyramid=normal:direct=auto:ref=3:weightb=1:8x8dct=1'
     ':partitions=all', ''),
    ('b_pyramid_qcif', 'testsrc2', '176x144', 7,
     'cabac=0:bframes=3:b-pyramid=normal:direct=temporal:ref=3:weightb=1:8x8dct=1'
     ':partitions=all:subme=7', ''),
)

# Product sizes, kept as ffmpeg's per-frame MD5 because their decodes are large
LARGE_STREAMS = (
    ('hd_cavlc_i', 'testsrc2', '1920x1080', 2, 'cabac=0:keyint=1:8x8dct=1', ''),
    ('hd_cabac', 'testsrc2', '1920x1080', 3,
     'cabac=1:bframes=1:b-adapt=0:ref=2:8x8dct=1:partitions=all', ''),
    ('uhd_cavlc', 'mandelbrot', '4096x2160', 3,
     'cabac=0:bframes=1:b-adapt=0:ref=2:8x8dct=1:partitions=all', ''),
)


def run(cmd):
    subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE)


def make(name, source, size, frames, params, extra, large=False):
    stream = os.path.join(CASES, name + '.h264')
    picture = os.path.join(CASES, name + ('.framemd5' if large else '.yuv'))
    filters = f'{source}=size={size}:rate=25'
    if extra:
        filters += ',' + extra
    run(['ffmpeg', '-nostdin', '-y', '-hide_banner', '-loglevel', 'error',
         '-f', 'lavfi', '-i', filters, '-frames:v', str(frames),
         '-c:v', 'libx264', '-profile:v', 'high', '-pix_fmt', 'yuv420p',
         '-x264-params', f'{COMMON}:{params}', '-f', 'h264', stream])
    run(['ffmpeg', '-nostdin', '-y', '-hide_banner', '-loglevel', 'error',
         '-i', stream, '-f', 'framemd5' if large else 'rawvideo', '-pix_fmt', 'yuv420p',
         '-fps_mode', 'passthrough', picture])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('names', nargs='*')
    opts = parser.parse_args()
    os.makedirs(CASES, exist_ok=True)
    for streams, large in ((STREAMS, False), (LARGE_STREAMS, True)):
        for name, *spec in streams:
            if opts.names and name not in opts.names:
                continue
            make(name, *spec, large=large)
            print(f'{name}: done')
    return 0


if __name__ == '__main__':
    sys.exit(main())
