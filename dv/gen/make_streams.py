#!/usr/bin/env python3
# ===========================================================================
# make_streams.py : encode the ffmpeg test streams and their decodes
# ===========================================================================

import argparse
import hashlib
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))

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

# Size limits of the specification, a few macroblocks deep on the other axis.
# The scroll moves every macroblock of the flat testsrc2 strips.
# They keep ffmpeg's decode, its frame MD5s and the model's slice and
# macroblock files, and the model must match ffmpeg before they are written.
LIMIT_PARAMS = 'bframes=1:b-adapt=0:ref=2:8x8dct=1:partitions=all:subme=7'
LIMIT_STREAMS = (
    ('wide_cavlc', 'mandelbrot', '4096x48', 3,
     'cabac=0:direct=temporal:' + LIMIT_PARAMS, ''),
    ('wide_cabac', 'testsrc2', '4096x48', 3,
     'cabac=1:direct=spatial:weightb=1:' + LIMIT_PARAMS,
     'scroll=horizontal=0.0007:vertical=0.02'),
    ('tall_cavlc', 'testsrc2', '48x2304', 3,
     'cabac=0:direct=spatial:' + LIMIT_PARAMS, 'scroll=horizontal=0.03:vertical=0.0011'),
    ('tall_cabac', 'mandelbrot', '48x2304', 3,
     'cabac=1:direct=temporal:weightb=1:' + LIMIT_PARAMS, ''),
)

# Largest picture, an I and a P picture, for the throughput run only
MAX_STREAMS = (
    ('max_cabac', 'testsrc2', '4096x2304', 2, 'cabac=1:ref=1:8x8dct=1:partitions=all', ''),
)


def run(cmd):
    subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE)


def decode(stream, form, path):
    run(['ffmpeg', '-nostdin', '-y', '-hide_banner', '-loglevel', 'error',
         '-i', stream, '-f', form, '-pix_fmt', 'yuv420p', '-fps_mode', 'passthrough', path])


def make(name, source, size, frames, params, extra, large=False):
    stream = os.path.join(CASES, name + '.h264')
    filters = f'{source}=size={size}:rate=25'
    if extra:
        filters += ',' + extra
    run(['ffmpeg', '-nostdin', '-y', '-hide_banner', '-loglevel', 'error',
         '-f', 'lavfi', '-i', filters, '-frames:v', str(frames),
         '-c:v', 'libx264', '-profile:v', 'high', '-pix_fmt', 'yuv420p',
         '-x264-params', f'{COMMON}:{params}', '-f', 'h264', stream])
    decode(stream, 'framemd5' if large else 'rawvideo',
           os.path.join(CASES, name + ('.framemd5' if large else '.yuv')))


def make_limit(name, *spec):
    """Stream at a size limit with its decode, frame MD5s and model files."""
    from hvmodel.decoder import Decoder
    from hvmodel.dump import DumpWriter

    make(name, *spec)
    prefix = os.path.join(CASES, name)
    decode(prefix + '.h264', 'framemd5', prefix + '.framemd5')
    with open(prefix + '.h264', 'rb') as handle:
        data = handle.read()
    frames = spec[2]
    writer = DumpWriter(prefix, name + '.h264', frames, 0)
    decoder = Decoder(writer, warn=None)
    pictures = decoder.decode(data)
    writer.close()
    for kind in ('se', 'px'):
        os.remove(f'{prefix}.{kind}.txt')
    for kind in ('slice', 'mb'):
        path = f'{prefix}.{kind}.txt'
        with open(path) as handle:
            lines = handle.readlines()
        lines[0] = f'# generated by dv/gen/make_streams.py from {name}.h264, do not edit\n'
        with open(path, 'w') as handle:
            handle.writelines(lines)

    # Model against ffmpeg, picture by picture in display order
    with open(prefix + '.yuv', 'rb') as handle:
        expected = handle.read()
    size = len(expected) // frames
    for index, picture in enumerate(pictures):
        got = picture.cropped()
        if got != expected[index * size:(index + 1) * size]:
            raise RuntimeError(f'{name}: the model differs from ffmpeg in output picture '
                               f'{index} (md5 {hashlib.md5(got).hexdigest()})')
    if decoder.errors or len(pictures) != frames:
        raise RuntimeError(f'{name}: {len(decoder.errors)} model errors, '
                           f'{len(pictures)} of {frames} pictures')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('names', nargs='*')
    opts = parser.parse_args()
    os.makedirs(CASES, exist_ok=True)
    for streams, large in ((STREAMS, False), (LARGE_STREAMS, True), (MAX_STREAMS, True)):
        for name, *spec in streams:
            if opts.names and name not in opts.names:
                continue
            make(name, *spec, large=large)
            print(f'{name}: done')
    for name, *spec in LIMIT_STREAMS:
        if opts.names and name not in opts.names:
            continue
        make_limit(name, *spec)
        print(f'{name}: done, the model matches ffmpeg')
    return 0


if __name__ == '__main__':
    sys.exit(main())
