#!/usr/bin/env python3
# ===========================================================================
# make_top_streams.py : hostile streams for the top-level tests
# ===========================================================================

import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'top')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel.decoder import ERR_DPB_OVERFLOW, Decoder  # noqa: E402
from hvmodel.dpb import SHORT, UNUSED  # noqa: E402
from hvmodel.dump import DumpWriter  # noqa: E402
from hvmodel.params import MAX_DPB_MBS  # noqa: E402
from hvmodel.writer import StreamWriter, nal_unit  # noqa: E402
from make_model_streams import WIDTH, HEIGHT, pcm_picture, picture  # noqa: E402

FILLER_BYTES = 4 * 1024 * 1024


# ---------------------------------------------------------------------------
# The model with two rules of the interface specification
# ---------------------------------------------------------------------------

class SpecDecoder(Decoder):
    """Adds the SPS limit on max_num_ref_frames and the removal of the oldest
    short-term references beyond it after marking (Harpswell-VDEC Interface
    Specification, sections 4.6 and 9.1), which the model leaves to the
    stream."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        mark = self.dpb.mark

        def mark_and_trim(pic, hdr):
            mark(pic, hdr)
            self.trim_references(pic, hdr.sps)

        self.dpb.mark = mark_and_trim

    def sps_limit(self, sps):
        limit = super().sps_limit(sps)
        if limit is None and sps.max_num_ref_frames > self.coded_dpb_size(sps):
            return 'max_num_ref_frames above the DPB size, job fails'
        return limit

    @staticmethod
    def coded_dpb_size(sps):
        # The model raises its DPB size to max_num_ref_frames, so the size
        # that the SPS states is taken again here
        if sps.max_dec_frame_buffering is not None:
            return sps.max_dec_frame_buffering
        mbs = sps.width_mbs * sps.height_mbs
        return min(MAX_DPB_MBS.get(sps.level_idc, 184320) // mbs, 16)

    def trim_references(self, pic, sps):
        limit = max(min(sps.max_num_ref_frames, sps.dpb_size), 1)
        while True:
            refs = [f for f in self.dpb.frames if f.ref != UNUSED and f is not pic]
            if pic.ref != UNUSED:
                refs.append(pic)
            shorts = [f for f in refs if f.ref == SHORT and f is not pic]
            if len(refs) <= limit or not shorts:
                return
            oldest = min(shorts, key=lambda f: f.frame_num_wrap)
            oldest.ref = UNUSED
            self.error('references beyond max_num_ref_frames removed', ERR_DPB_OVERFLOW)


class EndOnly(list):
    """An empty MMCO list that still reads as present, so the writer sets
    adaptive_ref_pic_marking_mode_flag and writes only the end command."""

    def __bool__(self):
        return True


# ---------------------------------------------------------------------------
# Streams
# ---------------------------------------------------------------------------

def no_window_stream():
    # Every picture a reference, adaptive marking with only the end command
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=2, num_ref_frames=2,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=44)
    writer.slice(picture(2, 0, 0, pcm_picture(80), idr=True))
    for number in range(1, 6):
        writer.slice(picture(2, number, 0, pcm_picture(80 + number), mmco=EndOnly()))
    return bytes(writer.out)


def filler_stream():
    # A filler NAL of 4 MB between the parameter sets and the first slice
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=44)
    writer.out += nal_unit(0, 12, b'\xff' * FILLER_BYTES + b'\x80')
    writer.slice(picture(2, 0, 0, pcm_picture(90), idr=True))
    writer.slice(picture(2, 1, 0, pcm_picture(91)))
    return bytes(writer.out)


def sps_refs_stream():
    # The middle job activates an SPS whose max_num_ref_frames exceeds its
    # max_dec_frame_buffering, and the job after it decodes on the old SPS
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=44)
    writer.slice(picture(2, 0, 0, pcm_picture(95), idr=True))
    writer.num_ref_frames = 3
    writer.sps(sps_id=1)
    writer.pps(init_qp=44, pps_id=1, sps_id=1)
    writer.slice(picture(2, 1, 0, pcm_picture(96), pps_id=1))
    writer.slice(picture(2, 1, 0, pcm_picture(97)))
    return bytes(writer.out)


def pcm_refs_stream():
    # Plain sliding window with one reference, so software that keeps its
    # output slots leaves the next picture without a slot
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=44)
    writer.slice(picture(2, 0, 0, pcm_picture(100), idr=True))
    for number in range(1, 6):
        writer.slice(picture(2, number, 0, pcm_picture(100 + number)))
    return bytes(writer.out)


# Name, builder, frame slots given to the model (None: DPB size plus one)
STREAMS = (
    ('pcm_refs', pcm_refs_stream, None),
    ('dpb_no_window', no_window_stream, None),
    ('filler_4m', filler_stream, None),
    ('sps_refs', sps_refs_stream, 4),
)


def ffmpeg_frames(stream):
    try:
        return subprocess.run(['ffmpeg', '-nostdin', '-hide_banner', '-loglevel', 'error',
                               '-i', stream, '-f', 'rawvideo', '-pix_fmt', 'yuv420p',
                               '-fps_mode', 'passthrough', '-'],
                              check=True, capture_output=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None


def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    for name, build, slots in STREAMS:
        if names and name not in names:
            continue
        prefix = os.path.join(CASES, name)
        data = build()
        with open(prefix + '.h264', 'wb') as handle:
            handle.write(data)

        # Slice file and pictures from the model with the specification's rules
        writer = DumpWriter(prefix, name + '.h264', 0, 0)
        decoder = SpecDecoder(writer, slots=slots, warn=None)
        frames = decoder.decode(data)
        writer.close()
        pictures = b''.join(frame.cropped() for frame in frames)
        with open(prefix + '.yuv', 'wb') as handle:
            handle.write(pictures)
        for kind in ('se', 'mb', 'px'):
            os.remove(f'{prefix}.{kind}.txt')
        with open(prefix + '.slice.txt') as handle:
            lines = handle.readlines()
        lines[0] = f'# generated by dv/gen/make_top_streams.py from {name}.h264, do not edit\n'
        with open(prefix + '.slice.txt', 'w') as handle:
            handle.writelines(lines)

        # ffmpeg applies neither rule, so it is compared only where they
        # change no picture
        reference = ffmpeg_frames(prefix + '.h264')
        if reference is None:
            verdict = 'ffmpeg not run'
        elif name == 'sps_refs':
            verdict = 'ffmpeg decodes the refused picture, not compared'
        else:
            verdict = 'ffmpeg matches' if reference == pictures else 'FFMPEG DIFFERS'
        print(f'{name}: {len(frames)} pictures, errors {decoder.errors}, {verdict}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
