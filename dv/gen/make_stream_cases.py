#!/usr/bin/env python3
# ===========================================================================
# make_stream_cases.py : streams of the stream-handling top-level tests
# ===========================================================================

import inspect
import os
import random
import sys
import textwrap

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'streams')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel import syntax  # noqa: E402
from hvmodel.bitstream import BitReader, NalUnit  # noqa: E402
from hvmodel.decoder import ERR_HEADER  # noqa: E402
from hvmodel.params import Sps  # noqa: E402
from hvmodel.writer import BitWriter, StreamWriter, nal_unit, sps_with_lists  # noqa: E402
from make_top_streams import SpecDecoder, write_case  # noqa: E402


# ---------------------------------------------------------------------------
# Picture contents
# ---------------------------------------------------------------------------

def samples(seed, addr):
    """I_PCM samples of one macroblock, a gradient that differs per seed."""
    out = []
    for y in range(16):
        for x in range(16):
            out.append(16 + (3 * x + 2 * y + 37 * seed + 53 * addr) % 224)
    for plane in range(2):
        for y in range(8):
            for x in range(8):
                out.append(40 + (5 * x + 7 * y + 29 * seed + 60 * plane + 11 * addr) % 176)
    return out


def pcm_mbs(seed, count):
    return [('pcm', samples(seed, addr)) for addr in range(count)]


def picture(kind, frame_num, poc_lsb, mbs, ref=1, idr=False, **extra):
    pic = {'type': kind, 'idr': idr, 'ref': ref, 'frame_num': frame_num,
           'poc_lsb': poc_lsb, 'qp': 30, 'mbs': mbs}
    pic.update(extra)
    return pic


def moving_p(rng, count, spread=24):
    """P macroblocks: moving 16x16 blocks, skips and the odd I_PCM block."""
    mbs = []
    for addr in range(count):
        pick = rng.randrange(10)
        if pick < 6:
            mbs.append(('p16', 0, (rng.randrange(-spread, spread + 1),
                                   rng.randrange(-spread, spread + 1))))
        elif pick < 9:
            mbs.append(('skip',))
        else:
            mbs.append(('pcm', samples(rng.randrange(200), addr)))
    return mbs


def set_level(data, level_idc):
    """Rewrites level_idc of every SPS (third payload byte, never escaped)."""
    out = bytearray(data)
    index = 0
    while True:
        index = out.find(b'\x00\x00\x00\x01\x67', index)
        if index < 0:
            return bytes(out)
        out[index + 7] = level_idc
        index += 5


# ---------------------------------------------------------------------------
# Co-located motion of a reused slot
# ---------------------------------------------------------------------------

def colocated_slot_stream():
    # One reference frame, a DPB of two frames and three slots: the anchors
    # take two slots in turn, and a non-reference picture between two
    # anchors takes the third. Where the anchor is intra, the middle picture
    # is a temporal-direct B picture (the only legal co-located picture with
    # one reference frame). Where it is a P picture with motion, the middle
    # picture is a B picture without direct macroblocks, which still reads
    # the co-located area, or a P picture. An intra anchor thus often lands
    # in a slot whose co-located motion a B picture read before.
    width, height = 2, 1
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=0, num_ref_frames=1,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(35)
    writer.slice(picture(2, 0, 0, pcm_mbs(1, count), idr=True))
    anchors = 'PPIIPIPPIIPIIPPIIIPPIPIIPPIPIIIP'
    frame_num = 0
    for index, kind in enumerate(anchors):
        frame_num = (frame_num + 1) % 16
        poc = 8 * (index + 1)
        middle_num = (frame_num + 1) % 16
        if kind == 'I':
            writer.slice(picture(2, frame_num, poc % 256, pcm_mbs(10 + index, count)))
            middle = [[('skip',), ('direct',)], [('direct',), ('skip',)],
                      [('skip',), ('skip',)], [('direct',), ('direct',)]][index % 4]
            writer.slice(picture(1, middle_num, (poc - 4) % 256, middle, ref=0, spatial=0))
            continue
        writer.slice(picture(0, frame_num, poc % 256, moving_p(rng, count)))
        if index % 3 != 2:
            middle = [('b16', 1 + (addr + index) % 3, 0, 0,
                       (rng.randrange(-20, 21), rng.randrange(-12, 13))) for addr in range(count)]
            writer.slice(picture(1, middle_num, (poc - 4) % 256, middle, ref=0, spatial=0))
        else:
            middle = [('p16', 0, (rng.randrange(-40, 41), rng.randrange(-20, 21)))
                      for _ in range(count)]
            writer.slice(picture(0, middle_num, (poc - 4) % 256, middle, ref=0))
    return bytes(writer.out)


def colocated_restart_stream(seed):
    # 3x2 pictures of I, then P anchors with B pictures between them that
    # use temporal direct on a co-located P picture
    width, height = 3, 2
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=0, num_ref_frames=2,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(seed)
    writer.slice(picture(2, 0, 0, pcm_mbs(seed, count), idr=True))
    b_kinds = [('skip',), ('direct',), ('b16', 3, 0, 0), ('direct',), ('skip',),
               ('b16', 1, 0, 0)]
    for index in range(6):
        frame_num = index + 1
        poc = 8 * (index + 1)
        mbs = [('p16', 0, (rng.randrange(-30, 31), rng.randrange(-30, 31)))
               for _ in range(count)]
        writer.slice(picture(0, frame_num, poc, mbs))
        b_mbs = [b_kinds[(addr + index) % len(b_kinds)] for addr in range(count)]
        writer.slice(picture(1, frame_num + 1, poc - 4, b_mbs, ref=0, spatial=0,
                             num_ref=2, num_ref1=2))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# Budget runs: every P picture follows an IDR picture
# ---------------------------------------------------------------------------

def budget_stream(width, height, pairs):
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(36 + count)
    p_mbs = moving_p(rng, count, spread=12)
    for index in range(pairs):
        writer.slice(picture(2, 0, 0, pcm_mbs(index, count), idr=True, idr_id=index % 2))
        writer.slice(picture(0, 1, 0, p_mbs))
    return bytes(writer.out)


def moving_refs(rng, count, refs, spread=32):
    """P macroblocks that all read a reference, spread over refs frames."""
    return [('p16', rng.randrange(refs), (rng.randrange(-spread, spread + 1),
                                          rng.randrange(-spread, spread + 1)))
            for _ in range(count)]


def budget_refs_stream(width, height, groups, slice_mbs, seed):
    # Each group is an IDR picture and three P pictures. The third P picture
    # reads two reference frames and is followed by the next IDR picture, so
    # a damaged third picture is never read. Slices of slice_mbs macroblocks
    # start anywhere in a row.
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=2,
                          max_dec_frame_buffering=3)
    writer.sps()
    writer.pps(init_qp=30, num_ref_l0=2)
    rng = random.Random(seed)
    for index in range(groups):
        writer.slice(picture(2, 0, 0, pcm_mbs(seed + index, count), idr=True,
                             idr_id=index % 2))
        for number in range(1, 4):
            refs = min(number, 2)
            pic = picture(0, number, 0, moving_refs(rng, count, refs), num_ref=refs)
            for first in range(0, count, slice_mbs):
                writer.slice(pic, first, min(first + slice_mbs, count))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# Undefined and undecodable parameter sets
# ---------------------------------------------------------------------------

def undefined_pps_stream():
    # Four slices a picture, one row each; in ten pictures slice 1 or 2
    # names PPS 7, which the stream never defines
    width, height = 4, 4
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=0, num_ref_frames=2,
                          max_dec_frame_buffering=2)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(38)
    b_kinds = [('skip',), ('direct',), ('b16', 3, 0, 0), ('b16', 1, 1, 0), ('b16', 2, 0, 1)]
    pics = [picture(2, 0, 0, pcm_mbs(3, count), idr=True)]
    for index in range(6):
        poc = 8 * (index + 1)
        pics.append(picture(0, index + 1, poc, moving_p(rng, count), num_ref=1))
        pics.append(picture(1, index + 2, poc - 4,
                            [rng.choice(b_kinds) for _ in range(count)], ref=0,
                            spatial=index % 2, num_ref=2, num_ref1=2))
    for number, pic in enumerate(pics):
        bad = 1 + number % 2 if 1 <= number <= 10 else -1
        for part in range(4):
            chosen = dict(pic, pps_id=7) if part == bad else pic
            writer.slice(chosen, width * part, width * (part + 1))
    return bytes(writer.out)


def unsupported_sps(writer, kind):
    """SPS 0 of a High profile stream with one field outside 8-bit 4:2:0
    frame coding."""
    bits = BitWriter()
    bits.u(8, 100 if kind != 'high422' else 122)
    bits.u(8, 0)
    bits.u(8, 30)
    bits.ue(0)
    bits.ue(2 if kind == 'high422' else 1)
    bits.ue(2 if kind == 'depth10' else 0)
    bits.ue(2 if kind == 'depth10' else 0)
    bits.u(1, 1 if kind == 'bypass' else 0)
    bits.u(1, 0)
    bits.ue(0)
    bits.ue(2)
    bits.ue(1)
    bits.u(1, 0)
    bits.ue(writer.width - 1)
    bits.ue(writer.height - 1)
    bits.u(1, 1)
    bits.u(1, 1)
    bits.u(1, 0)
    bits.u(1, 0)
    bits.trailing()
    writer.out += nal_unit(3, 7, bits.data())


def unsupported_sps_stream(kind):
    # Job 0 holds the SPS that the block drops and an IDR picture on it,
    # job 1 a decodable SPS under the same id and its IDR picture
    width, height = 2, 2
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    unsupported_sps(writer, kind)
    writer.pps(init_qp=30)
    writer.slice(picture(2, 0, 0, pcm_mbs(4, count), idr=True))
    writer.sps()
    writer.pps(init_qp=30)
    writer.slice(picture(2, 0, 0, pcm_mbs(5, count), idr=True, idr_id=1))
    writer.slice(picture(0, 1, 0, moving_p(random.Random(6), count)))
    return bytes(writer.out)


class DropBypassDecoder(SpecDecoder):
    """Drops an SPS with qpprime_y_zero_transform_bypass_flag 1 with ERROR
    bit 4, as for the other SPS fields the block does not decode (Interface
    Specification, section 9.1); the model itself ignores the flag."""

    def nal(self, nal):
        if nal.nal_unit_type == 7:
            reader = BitReader(nal.rbsp)
            profile = reader.u(8)
            reader.u(16)
            reader.ue()
            if profile in (100, 110, 122, 244):
                if reader.ue() == 3:
                    reader.u(1)
                reader.ue()
                reader.ue()
                if reader.u(1):
                    self.error('SPS with transform bypass dropped', ERR_HEADER)
                    return
        super().nal(nal)


# ---------------------------------------------------------------------------
# Horizontal mvd beyond 8191 quarter samples
# ---------------------------------------------------------------------------

def median_predictor(vectors, width, addr):
    """mvpL0 of a P_L0_16x16 macroblock with reference index 0 among
    macroblocks of one slice that all use index 0 (clause 8.4.1.3)."""
    x, y = addr % width, addr // width

    def at(mx, my):
        if mx < 0 or my < 0 or mx >= width:
            return None
        return vectors[my * width + mx]

    a, b, c = at(x - 1, y), at(x, y - 1), at(x + 1, y - 1)
    if c is None:
        c = at(x - 1, y - 1)
    if b is None and c is None and a is not None:
        return a
    present = [v for v in (a, b, c) if v is not None]
    if len(present) == 1:
        return present[0]
    a, b, c = (v if v is not None else (0, 0) for v in (a, b, c))
    return tuple(sorted((a[k], b[k], c[k]))[1] for k in range(2))


def wide_mvd_stream(cabac):
    # Vectors alternate between far left and far right of the picture, so
    # horizontal mvd reaches about 16,000 quarter samples while every vector
    # stays within -2048 to 2047.75 samples and the vertical range of the
    # level
    width, height = 4, 3
    count = width * height
    writer = StreamWriter(width, height, cabac=cabac, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=30)
    writer.slice(picture(2, 0, 0, pcm_mbs(7, count), idr=True))
    for number in range(4):
        vectors = []
        for addr in range(count):
            sign = 1 if (addr + number) % 2 else -1
            vectors.append((sign * (8191 - 37 * addr - 13 * number), 4 * (addr % 5) - 8))
        mbs = []
        for addr, vector in enumerate(vectors):
            pred = median_predictor(vectors, width, addr)
            mbs.append(('p16', 0, (vector[0] - pred[0], vector[1] - pred[1])))
        writer.slice(picture(0, number + 1, 0, mbs))
    return set_level(bytes(writer.out), 40)


def wide_mvd_model():
    """The model with its mvd check widened from -8192..8191 to the range
    that two legal horizontal vectors give, -16384..16383."""
    source = textwrap.dedent(inspect.getsource(syntax.SliceDecoder.read_mvd))
    source = source.replace('-8192 <= value <= 8191', '-16384 <= value <= 16383')
    space = dict(vars(syntax))
    exec(compile(source, syntax.__file__, 'exec'), space)
    syntax.SliceDecoder.read_mvd = space['read_mvd']


# ---------------------------------------------------------------------------
# POC type 1 with 255 offsets
# ---------------------------------------------------------------------------

def poc_cycle_stream(with_lists):
    # POC goes up and down within each pair of pictures, so the output order
    # checks the offsets, and 70 reference pictures reach entries past 56
    width, height = 2, 1
    count = width * height
    offsets = tuple(10 + index % 7 if index % 2 == 0 else -4 - index % 3
                    for index in range(255))
    writer = StreamWriter(width, height, cabac=False, poc_type=1, num_ref_frames=1,
                          max_dec_frame_buffering=2, offsets_for_ref_frame=offsets)
    writer.sps()
    if with_lists:
        start = writer.out.rfind(b'\x00\x00\x00\x01')
        rbsp = NalUnit(bytes(writer.out[start + 4:])).rbsp
        sps = Sps(BitReader(rbsp))
        lists = [tuple(6 + (k * 5 + i) % 30 for k in range(16)) for i in range(6)]
        lists += [tuple(9 + (k * 3 + i) % 33 for k in range(64)) for i in range(2)]
        writer.out = writer.out[:start] + sps_with_lists(rbsp, sps.scaling_flag_pos, lists)
    writer.pps(init_qp=30)
    rng = random.Random(40)
    writer.slice(picture(2, 0, 0, pcm_mbs(8, count), idr=True))
    for number in range(1, 70):
        mbs = pcm_mbs(number, count) if number % 9 == 0 else moving_p(rng, count, spread=8)
        writer.slice(picture(0, number % 16, 0, mbs))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# Picture whose last slice is not sent
# ---------------------------------------------------------------------------

def missing_tail_stream():
    width, height = 4, 4
    count = width * height
    writer = StreamWriter(width, height, cabac=False, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(41)
    writer.slice(picture(2, 0, 0, pcm_mbs(9, count), idr=True))
    cut = picture(0, 1, 0, moving_p(rng, count))
    for part in range(3):
        writer.slice(cut, width * part, width * (part + 1))
    whole = picture(0, 2, 0, moving_p(rng, count))
    for part in range(4):
        writer.slice(whole, width * part, width * (part + 1))
    return bytes(writer.out)


# ---------------------------------------------------------------------------
# Backlogged P-picture jobs for the arbitration tests
# ---------------------------------------------------------------------------

# An IDR picture of I_PCM macroblocks, then P pictures with one reference
def p_run_stream(width, height, jobs, seed, cabac=False):
    count = width * height
    writer = StreamWriter(width, height, cabac=cabac, poc_type=2, num_ref_frames=1,
                          max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(seed)
    writer.slice(picture(2, 0, 0, pcm_mbs(seed, count), idr=True))
    for number in range(1, jobs):
        writer.slice(picture(0, number % 16, 0, moving_p(rng, count, spread=12)))
    return bytes(writer.out)


# Name, builder, model class, frame slots given to the model
STREAMS = (
    ('colocated_slot', colocated_slot_stream, SpecDecoder, 3),
    ('colocated_restart_a', lambda: colocated_restart_stream(351), SpecDecoder, None),
    ('colocated_restart_b', lambda: colocated_restart_stream(352), SpecDecoder, None),
    ('budget_2x1', lambda: budget_stream(2, 1, 16), SpecDecoder, None),
    ('budget_3x2', lambda: budget_stream(3, 2, 16), SpecDecoder, None),
    ('budget_4x3', lambda: budget_stream(4, 3, 16), SpecDecoder, None),
    ('budget_refs_4x3', lambda: budget_refs_stream(4, 3, 4, 12, 44), SpecDecoder, None),
    ('budget_slices_4x3', lambda: budget_refs_stream(4, 3, 4, 2, 45), SpecDecoder, None),
    ('undefined_pps', undefined_pps_stream, SpecDecoder, None),
    ('sps_high422', lambda: unsupported_sps_stream('high422'), SpecDecoder, None),
    ('sps_depth10', lambda: unsupported_sps_stream('depth10'), SpecDecoder, None),
    ('sps_bypass', lambda: unsupported_sps_stream('bypass'), DropBypassDecoder, None),
    ('wide_mvd_cavlc', lambda: wide_mvd_stream(False), SpecDecoder, None),
    ('wide_mvd_cabac', lambda: wide_mvd_stream(True), SpecDecoder, None),
    ('poc_cycle_255', lambda: poc_cycle_stream(False), SpecDecoder, None),
    ('poc_cycle_255_lists', lambda: poc_cycle_stream(True), SpecDecoder, None),
    ('missing_tail', missing_tail_stream, SpecDecoder, None),
    ('arb_3x2', lambda: p_run_stream(3, 2, 320, 390), SpecDecoder, None),
    ('arb_2x2', lambda: p_run_stream(2, 2, 40, 391), SpecDecoder, None),
)


def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    wide_mvd_model()
    for name, build, model, slots in STREAMS:
        if names and name not in names:
            continue
        prefix = os.path.join(CASES, name)
        data = build()
        decoder, frames, _, _ = write_case(prefix, data, 'make_stream_cases.py', model, slots)
        print(f'{name}: {len(frames)} pictures, {len(data)} bytes, errors {decoder.errors}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
