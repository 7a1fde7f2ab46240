#!/usr/bin/env python3
# ===========================================================================
# make_top_streams.py : hostile streams for the top-level tests
# ===========================================================================

import os
import random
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
from make_model_streams import WIDTH, HEIGHT, mixed, pcm_picture, picture  # noqa: E402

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


def undefined_pps_stream():
    # Four slices a picture, P and B pictures, and in each of them one slice
    # names PPS 5, which the stream never defines
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=0, num_ref_frames=2,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=44)
    b_mbs = [('b16', 1, 0, 0), ('b16', 2, 0, 0), ('b16', 3, 0, 0), ('b16', 1, 0, 0)] * 4
    pics = [picture(2, 0, 0, pcm_picture(130), idr=True)]
    for step in range(1, 6):
        pics.append(picture(0, step, 16 * step, mixed(130 + step, '0P00P0000P00000P')))
        pics.append(picture(1, step + 1, 16 * step - 8, b_mbs, ref=0))
    writer.slice(pics[0])
    for index, pic in enumerate(pics[1:]):
        for first in range(0, 16, 4):
            named = dict(pic, pps_id=5) if first // 4 == index % 4 else pic
            writer.slice(named, first, first + 4)
    return bytes(writer.out)


def undefined_sps_stream():
    # SPS 0 outside 8-bit 4:2:0 in the first job, so its slice names an
    # undefined SPS. Later SPS 0 of 10-bit luma, of transform bypass and of
    # field coding are dropped and their slices decode on the SPS 0 stored
    # before.
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps(chroma_format_idc=2)
    writer.pps(init_qp=44)
    writer.slice(picture(2, 0, 0, pcm_picture(140), idr=True))
    writer.sps()
    writer.pps(init_qp=44)
    writer.slice(picture(2, 0, 0, pcm_picture(141), idr=True, idr_id=1))
    writer.sps(bit_depth_luma=10)
    writer.slice(picture(0, 1, 0, mixed(142, '0P00P0000P00000P')))
    writer.sps(transform_bypass=1)
    writer.slice(picture(0, 2, 0, mixed(143, '00P0000P0P00000P')))

    # A picture whose second slice is cut inside its header
    cut = picture(0, 3, 0, mixed(144, '0P00P0000P00000P'))
    writer.slice(cut, 0, 8)
    start = len(writer.out)
    writer.slice(cut, 8, 16)
    writer.out[start + 7:] = b''

    # SPS 0 that allows field coding, dropped
    writer.sps(frame_mbs_only=0)
    writer.slice(picture(0, 4, 0, mixed(145, 'P0000P00P00P0000')))
    return bytes(writer.out)


def long_cycle_stream(lists):
    # POC type 1 with 255 cycle entries of alternating sign, so POC order
    # differs from decoding order. Gaps in frame_num move the position in the
    # cycle to entries 199 and 253, and a frame_num wrap into the second cycle.
    offsets = [9 if i % 2 == 0 else -4 for i in range(255)]
    writer = StreamWriter(WIDTH, HEIGHT, cabac=False, poc_type=1, num_ref_frames=2,
                          gaps_allowed=1, max_dec_frame_buffering=2,
                          offsets_for_ref_frame=offsets, log2_max_frame_num=8)
    writer.sps(lists=lists)
    writer.pps(init_qp=44)
    pics = [
        picture(2, 0, 0, pcm_picture(150), idr=True),
        picture(0, 1, 0, mixed(151, '0P00P0000P00000P')),
        picture(0, 2, 0, mixed(152, '00P0000P0P00000P')),
        picture(0, 3, 0, mixed(153, '0P000P000P0000P0'), ref=0),
        picture(0, 3, 0, mixed(154, 'P0000P00P00P0000')),
        picture(2, 200, 0, pcm_picture(155)),
        picture(0, 201, 0, mixed(156, '0P00P0000P00000P')),
        picture(0, 202, 0, mixed(157, '0P000P000P0000P0'), ref=0),
        picture(0, 202, 0, mixed(158, '00P0000P0P00000P')),
        picture(2, 254, 0, pcm_picture(159)),
        picture(0, 255, 0, mixed(160, 'P0000P00P00P0000')),
        picture(0, 0, 0, mixed(161, '0P00P0000P00000P')),
        picture(0, 1, 0, mixed(162, '00P0000P0P00000P')),
    ]
    for pic in pics:
        writer.slice(pic)
    return bytes(writer.out)


def scaling_lists(seed):
    rng = random.Random(seed)
    return [tuple(rng.randrange(6, 40) for _ in range(16 if i < 6 else 64)) for i in range(8)]


# Name, builder, frame slots given to the model (None: DPB size plus one)
STREAMS = (
    ('pcm_refs', pcm_refs_stream, None),
    ('dpb_no_window', no_window_stream, None),
    ('filler_4m', filler_stream, None),
    ('sps_refs', sps_refs_stream, 4),
    ('undef_pps', undefined_pps_stream, None),
    ('undef_sps', undefined_sps_stream, None),
    ('poc1_cycle255', lambda: long_cycle_stream(None), None),
    ('poc1_cycle255_lists', lambda: long_cycle_stream(scaling_lists(170)), None),
)


def ffmpeg_frames(stream):
    try:
        return subprocess.run(['ffmpeg', '-nostdin', '-hide_banner', '-loglevel', 'error',
                               '-i', stream, '-f', 'rawvideo', '-pix_fmt', 'yuv420p',
                               '-fps_mode', 'passthrough', '-'],
                              check=True, capture_output=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None


def write_case(prefix, data, generator, model=None, slots=None):
    """Writes a stream with its pictures and slice file from the model, the
    slice file stamped with the generator that made it. Returns the decoder,
    the pictures and the lines of the slice file."""
    name = os.path.basename(prefix)
    with open(prefix + '.h264', 'wb') as handle:
        handle.write(data)
    writer = DumpWriter(prefix, name + '.h264', 0, 0)
    decoder = (model or SpecDecoder)(writer, slots=slots, warn=None)
    frames = decoder.decode(data)
    writer.close()
    pictures = b''.join(frame.cropped() for frame in frames)
    with open(prefix + '.yuv', 'wb') as handle:
        handle.write(pictures)
    for kind in ('se', 'mb', 'px'):
        os.remove(f'{prefix}.{kind}.txt')
    with open(prefix + '.slice.txt') as handle:
        lines = handle.readlines()
    lines[0] = f'# generated by dv/gen/{generator} from {name}.h264, do not edit\n'
    with open(prefix + '.slice.txt', 'w') as handle:
        handle.writelines(lines)
    return decoder, frames, pictures, lines


def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    for name, build, slots in STREAMS:
        if names and name not in names:
            continue
        # Slice file and pictures from the model with the specification's rules
        prefix = os.path.join(CASES, name)
        decoder, frames, pictures, lines = write_case(prefix, build(), 'make_top_streams.py',
                                                      slots=slots)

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
