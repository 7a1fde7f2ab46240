#!/usr/bin/env python3
# ===========================================================================
# make_error_streams.py : missing slices and cut slice headers
# ===========================================================================

import argparse
import os
import random
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'errors')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel.bitstream import NalUnit  # noqa: E402
from hvmodel.decoder import ERR_HEADER, ERR_MISSING_MB, ERR_TRUNCATED  # noqa: E402
from hvmodel.writer import StreamWriter, nal_unit  # noqa: E402
from make_conceal_streams import SOURCES, check_concealed, write_model_case  # noqa: E402
from make_stream_cases import moving_p, pcm_mbs, picture  # noqa: E402

GAP_ERRORS = 1 << ERR_MISSING_MB
HEADER_CUT_ERRORS = (1 << ERR_TRUNCATED) | (1 << ERR_HEADER) | (1 << ERR_MISSING_MB)
UNDEFINED_PPS_ERRORS = (1 << ERR_HEADER) | (1 << ERR_MISSING_MB)

# Header values chosen so that most fields take several bits
PPS_ID = 174
CUT_PPS_ID = 3
INIT_QP = 35
SLICE_QP = 30
DBF = (2, -2, 3)
RPLM = [(0, 1)]


# ---------------------------------------------------------------------------
# Slice header fields
# ---------------------------------------------------------------------------

class FieldReader:
    def __init__(self, bits):
        self.bits = bits
        self.pos = 0
        self.fields = []

    def _bits(self, count):
        value = int(self.bits[self.pos:self.pos + count] or '0', 2)
        self.pos += count
        return value

    def _read(self, name, kind, count=1):
        start = self.pos
        if kind in ('ue', 'se'):
            zeros = 0
            while self.bits[self.pos] == '0':
                zeros += 1
                self.pos += 1
            code = self._bits(zeros + 1) - 1
            value = code if kind == 'ue' else ((code + 1) // 2 if code & 1 else -(code // 2))
        else:
            value = self._bits(count)
        self.fields.append((name, kind, start, self.pos, value))
        return value

    def ue(self, name):
        return self._read(name, 'ue')

    def se(self, name):
        return self._read(name, 'se')

    def u(self, name, count):
        return self._read(name, 'flag' if count == 1 else f'u({count})', count)


def p_header_fields(rbsp, cabac):
    """Fields of a non-IDR reference P slice header as the writer of this
    file makes them: POC type 0, four frame_num bits, deblocking control."""
    bits = ''.join(format(byte, '08b') for byte in rbsp)
    reader = FieldReader(bits)
    reader.ue('first_mb_in_slice')
    reader.ue('slice_type')
    reader.ue('pic_parameter_set_id')
    reader.u('frame_num', 4)
    reader.u('pic_order_cnt_lsb', 8)
    if reader.u('num_ref_idx_active_override_flag', 1):
        reader.ue('num_ref_idx_l0_active_minus1')
    if reader.u('ref_pic_list_modification_flag_l0', 1):
        while reader.ue('modification_of_pic_nums_idc') != 3:
            reader.ue('abs_diff_pic_num_minus1')
    reader.u('adaptive_ref_pic_marking_mode_flag', 1)
    if cabac:
        reader.ue('cabac_init_idc')
    reader.se('slice_qp_delta')
    if reader.ue('disable_deblocking_filter_idc') != 1:
        reader.se('slice_alpha_c0_offset_div2')
        reader.se('slice_beta_offset_div2')
    return reader.fields


def cut_rbsp(rbsp, position):
    """The first position bits of an RBSP, then the stop bit."""
    bits = ''.join(format(byte, '08b') for byte in rbsp)[:position] + '1'
    bits += '0' * (-len(bits) % 8)
    return bytes(int(bits[i:i + 8], 2) for i in range(0, len(bits), 8))


def cut_bytes(rbsp, count):
    """The first count bytes, whose last bit set stands as the stop bit."""
    kept = rbsp[:count]
    bits = ''.join(format(byte, '08b') for byte in kept).rstrip('0')
    return kept, len(bits) - 1


def field_at(fields, position):
    for name, kind, start, end, _ in fields:
        if start <= position < end:
            return name, kind, start, end
    return None


# ---------------------------------------------------------------------------
# Stream builders
# ---------------------------------------------------------------------------

class CaseWriter(StreamWriter):
    """Keeps the span of every slice NAL unit, so that one can be replaced."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.slices = []

    def slice(self, pic, first_mb=0, last_mb=None, zero_words=0, truncate=0):
        start = len(self.out)
        super().slice(pic, first_mb, last_mb, zero_words, truncate)
        self.slices.append((start, len(self.out)))

    def replace(self, index, payload):
        start, end = self.slices[index]
        self.out[start:end] = payload
        shift = len(payload) - (end - start)
        self.slices = [(s + shift if s > start else s, e + shift if s > start else e)
                       for s, e in self.slices]
        self.slices[index] = (start, start + len(payload))


def slice_rbsp(writer, index):
    start, end = writer.slices[index]
    return NalUnit(bytes(writer.out[start + 4:end])).rbsp


def gap_stream(width, height, plan, cabac, seed):
    """P pictures, each given as the first macroblocks of its slices and the
    slices left out. Returns the stream and the concealed addresses per
    job."""
    count = width * height
    writer = CaseWriter(width, height, cabac=cabac, poc_type=0, num_ref_frames=1,
                        max_dec_frame_buffering=1)
    writer.sps()
    writer.pps(init_qp=30)
    rng = random.Random(seed)
    writer.slice(picture(2, 0, 0, pcm_mbs(seed, count), idr=True))
    gaps = {}
    for number, (bounds, left_out) in enumerate(plan, start=1):
        pic = picture(0, number % 16, 2 * number, moving_p(rng, count))
        addrs = []
        for index, (first, last) in enumerate(zip(bounds, bounds[1:] + [count])):
            if index in left_out:
                addrs.extend(range(first, last))
            else:
                writer.slice(pic, first, last)
        if addrs:
            listed = ' and '.join(map(str, left_out))
            gaps[number] = (addrs, f'slice{"s" if len(left_out) > 1 else ""} {listed} of '
                                   f'{bounds} not sent')
    return bytes(writer.out), gaps


def header_writer(width, height, cabac, seed):
    writer = CaseWriter(width, height, cabac=cabac, poc_type=0, num_ref_frames=3,
                        max_dec_frame_buffering=3)
    writer.sps()
    writer.pps(init_qp=INIT_QP, pps_id=PPS_ID)
    count = width * height
    writer.slice(picture(2, 0, 0, pcm_mbs(seed, count), idr=True, pps_id=PPS_ID,
                         qp=SLICE_QP, dbf=DBF))
    return writer


def header_picture(rng, number, count):
    return picture(0, number, 2 * number, moving_p(rng, count), pps_id=PPS_ID, qp=SLICE_QP,
                   dbf=DBF, num_ref=3, rplm=RPLM if number > 2 else [])


def header_cut_stream(cuts, cabac, seed, width=4, height=4):
    """Two clean P pictures, then one picture for each cut. A cut is
    (field, place) with place 'inside' or 'last', or ('bytes', n) for a NAL
    unit of its first n bytes. The cut slice is the second, third or fourth
    of its picture in turn. Returns the stream and, per job, the cut slice's
    addresses and a description."""
    count = width * height
    rows = [width * row for row in range(height)]
    writer = header_writer(width, height, cabac, seed)
    rng = random.Random(seed)
    for number in (1, 2):
        pic = header_picture(rng, number, count)
        for first in rows:
            writer.slice(pic, first, first + width)
    damaged = {}
    for job, (field, place) in enumerate(cuts, start=3):
        pic = header_picture(rng, job, count)
        target = 1 + (job - 3) % (height - 1)
        for first in rows:
            writer.slice(pic, first, first + width)
        index = len(writer.slices) - height + target
        rbsp = slice_rbsp(writer, index)
        fields = p_header_fields(rbsp, cabac)
        header_end = fields[-1][3]
        if field == 'bytes':
            kept, stop = cut_bytes(rbsp, place)
            where = field_at(fields, stop)
            if stop >= header_end or where is None:
                raise ValueError(f'{place} bytes keep the whole header')
            text = f'{place} bytes, stop bit {stop} in {where[0]} {where[1]} [{where[2]}, {where[3]})'
        else:
            match = [f for f in fields if f[0] == field]
            if not match:
                raise ValueError(f'no {field} in the header')
            name, kind, start, end, value = match[0]
            if place == 'inside':
                if end - start < 2:
                    raise ValueError(f'{field} has one bit')
                position = start + (end - start) // 2
            else:
                position = end - 1
            kept = cut_rbsp(rbsp, position)
            text = f'{field} {kind} {value} [{start}, {end}) cut at {position} ({place})'
        start, end = writer.slices[index]
        nal = NalUnit(bytes(writer.out[start + 4:end]))
        writer.replace(index, nal_unit(nal.nal_ref_idc, nal.nal_unit_type, kept))
        damaged[job] = (list(range(rows[target], rows[target] + width)),
                        f'slice {target}, header {header_end} bits, {text}')
    return bytes(writer.out), damaged


def pps_cut_stream(cabac, seed, width=4, height=4):
    """A second PPS, cut inside its fields, ahead of pictures of which one
    slice names it, then sent whole. Returns the stream and, per job, the
    addresses of the slices naming the undefined set and a description."""
    count = width * height
    rows = [width * row for row in range(height)]
    writer = header_writer(width, height, cabac, seed)
    rng = random.Random(seed)
    # Set cut before the picture, slice naming it, whether that slice is lost
    plan = (
        (None, None, False),
        ('pic_init_qp_minus26', 1, True),
        (None, 2, True),
        ('num_ref_idx_l0_default_active_minus1', 3, True),
        ('whole', 1, False),
        (None, 2, False),
    )
    damaged = {}
    for job, (cut, named, lost) in enumerate(plan, start=1):
        if cut is not None:
            before = len(writer.out)
            writer.pps(init_qp=INIT_QP, num_ref_l0=3, pps_id=CUT_PPS_ID)
            if cut != 'whole':
                nal = NalUnit(bytes(writer.out[before + 4:]))
                position = pps_field_cut(nal.rbsp, cut)
                writer.out[before:] = nal_unit(nal.nal_ref_idc, nal.nal_unit_type,
                                               cut_rbsp(nal.rbsp, position))
        pic = header_picture(rng, job, count)
        for index, first in enumerate(rows):
            writer.slice(dict(pic, pps_id=CUT_PPS_ID) if index == named else pic,
                         first, first + width)
        if lost:
            text = f'set cut inside {cut}' if cut else 'set still undefined'
            damaged[job] = (list(range(rows[named], rows[named] + width)),
                            f'slice {named} names PPS {CUT_PPS_ID}, {text}')
    return bytes(writer.out), damaged


def pps_field_cut(rbsp, field):
    """A position inside a PPS field of the sets this file writes."""
    bits = ''.join(format(byte, '08b') for byte in rbsp)
    reader = FieldReader(bits)
    reader.ue('pic_parameter_set_id')
    reader.ue('seq_parameter_set_id')
    reader.u('entropy_coding_mode_flag', 1)
    reader.u('bottom_field_pic_order_in_frame_present_flag', 1)
    reader.ue('num_slice_groups_minus1')
    reader.ue('num_ref_idx_l0_default_active_minus1')
    reader.ue('num_ref_idx_l1_default_active_minus1')
    reader.u('weighted_pred_flag', 1)
    reader.u('weighted_bipred_idc', 2)
    reader.se('pic_init_qp_minus26')
    name, kind, start, end, value = [f for f in reader.fields if f[0] == field][0]
    if end - start < 2:
        raise ValueError(f'{field} has one bit')
    return start + (end - start) // 2


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

EARLY = [('first_mb_in_slice', 'inside'), ('first_mb_in_slice', 'last'),
         ('slice_type', 'inside'), ('slice_type', 'last'),
         ('pic_parameter_set_id', 'inside'), ('pic_parameter_set_id', 'last'),
         ('frame_num', 'inside'), ('frame_num', 'last'),
         ('pic_order_cnt_lsb', 'inside'), ('pic_order_cnt_lsb', 'last')]
REFS = [('num_ref_idx_active_override_flag', 'last'),
        ('num_ref_idx_l0_active_minus1', 'inside'), ('num_ref_idx_l0_active_minus1', 'last'),
        ('ref_pic_list_modification_flag_l0', 'last'),
        ('modification_of_pic_nums_idc', 'last'),
        ('abs_diff_pic_num_minus1', 'inside'), ('abs_diff_pic_num_minus1', 'last'),
        ('adaptive_ref_pic_marking_mode_flag', 'last')]
TAIL = [('slice_qp_delta', 'inside'), ('slice_qp_delta', 'last'),
        ('disable_deblocking_filter_idc', 'inside'), ('disable_deblocking_filter_idc', 'last'),
        ('slice_alpha_c0_offset_div2', 'inside'), ('slice_alpha_c0_offset_div2', 'last'),
        ('slice_beta_offset_div2', 'inside'), ('slice_beta_offset_div2', 'last')]
BYTES = [('bytes', count) for count in range(2, 10)]

# Slice starts and the slices left out of each P picture of the gap
# streams. The slice after a gap has two or more macroblocks in most
# pictures, so that a switch point can fall inside it.
GAP_PLAN = [([0, 1, 3, 5], (1,)), ([0, 1, 3, 5], (1,)), ([0, 1, 3, 5], ()),
            ([0, 2, 3, 5], (1,)), ([0, 1, 3, 5], (2,)), ([0, 1, 3, 5], (1, 2)),
            ([0, 2, 3, 5], ()), ([0, 2, 3, 5], (1,)), ([0, 1, 3, 5], (1,)),
            ([0, 2, 3, 5], (1,))]
GAP_WIDE_PLAN = [([0, 3, 5, 9], (1,)), ([0, 3, 4, 8], (1,)), ([0, 3, 5, 9], ()),
                 ([0, 3, 5, 9], (2,)), ([0, 3, 4, 8], (1, 2)), ([0, 3, 4, 8], (1,))]

# Name, builder, errors of each damaged job
CASES_TABLE = [
    ('gap_cavlc', lambda: gap_stream(2, 3, GAP_PLAN, False, 61), GAP_ERRORS),
    ('gap_cabac', lambda: gap_stream(2, 3, GAP_PLAN, True, 62), GAP_ERRORS),
    ('gap_wide_cavlc', lambda: gap_stream(4, 3, GAP_WIDE_PLAN, False, 63), GAP_ERRORS),
    ('gap_wide_cabac', lambda: gap_stream(4, 3, GAP_WIDE_PLAN, True, 64), GAP_ERRORS),
    ('hdr_cut_early_cavlc', lambda: header_cut_stream(EARLY, False, 71), HEADER_CUT_ERRORS),
    ('hdr_cut_early_cabac', lambda: header_cut_stream(EARLY, True, 72), HEADER_CUT_ERRORS),
    ('hdr_cut_refs_cavlc', lambda: header_cut_stream(REFS, False, 73), HEADER_CUT_ERRORS),
    ('hdr_cut_refs_cabac',
     lambda: header_cut_stream(REFS + [('cabac_init_idc', 'last')], True, 74), HEADER_CUT_ERRORS),
    ('hdr_cut_tail_cavlc', lambda: header_cut_stream(TAIL, False, 75), HEADER_CUT_ERRORS),
    ('hdr_cut_tail_cabac', lambda: header_cut_stream(TAIL, True, 76), HEADER_CUT_ERRORS),
    ('hdr_cut_bytes_cavlc', lambda: header_cut_stream(BYTES, False, 77), HEADER_CUT_ERRORS),
    ('hdr_cut_bytes_cabac', lambda: header_cut_stream(BYTES, True, 78), HEADER_CUT_ERRORS),
    ('pps_cut_cavlc', lambda: pps_cut_stream(False, 81), UNDEFINED_PPS_ERRORS),
    ('pps_cut_cabac', lambda: pps_cut_stream(True, 82), UNDEFINED_PPS_ERRORS),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('names', nargs='*')
    parser.add_argument('--check', action='store_true',
                        help='make the streams in a scratch folder and compare them with '
                             'the committed ones instead of writing them')
    opts = parser.parse_args()
    scratch = tempfile.TemporaryDirectory() if opts.check else None
    folder = scratch.name if scratch else CASES
    passed = failed = 0
    for name, build, errors in CASES_TABLE:
        if opts.names and name not in opts.names:
            continue
        data, damaged = build()
        _, jobs = write_model_case(folder, name, data, 'make_error_streams.py')
        verdict = 'ok'
        for job in jobs:
            index, status, decoded, concealed, bits = int(job[1]), job[2], int(job[3]), \
                int(job[4]), int(job[5], 16)
            want = errors if index in damaged else 0
            want_concealed = len(damaged[index][0]) if index in damaged else 0
            if bits != want or concealed != want_concealed:
                verdict = (f'job {index}: {status}, {concealed} concealed, errors {bits:04x}, '
                           f'expected {want_concealed} and {want:04x}')
                break
        # Each concealed macroblock is a copy of the co-located one of
        # RefPicList0[0], checked against the model's own earlier pictures
        if verdict == 'ok':
            source = os.path.relpath(os.path.join(folder, name), SOURCES)
            for job, (addrs, _) in sorted(damaged.items()):
                differ = check_concealed(folder, name, source, job, 0, addrs)
                if differ != 0:
                    verdict = f'job {job}: {differ} concealed macroblocks differ from their source'
                    break
        if verdict == 'ok' and opts.check:
            for suffix in ('.h264', '.yuv', '.slice.txt'):
                made = os.path.join(folder, name + suffix)
                with open(made, 'rb') as one, open(os.path.join(CASES, name + suffix), 'rb') as two:
                    if one.read() != two.read():
                        verdict = f'{name}{suffix} differs from the committed file'
        if verdict == 'ok':
            passed += 1
        else:
            failed += 1
        print(f'{name}: {len(jobs)} jobs, {verdict}')
        for job, (addrs, text) in sorted(damaged.items()):
            print(f'  job {job}: macroblocks {addrs[0]} to {addrs[-1]}, {text}')
    if scratch:
        scratch.cleanup()
    print(f'RESULT: {passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
