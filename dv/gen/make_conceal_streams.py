#!/usr/bin/env python3
# ===========================================================================
# make_conceal_streams.py : ffmpeg streams damaged at chosen syntax elements
# ===========================================================================

import argparse
import filecmp
import os
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SOURCES = os.path.join(ROOT, 'dv', 'tests', 'cases')
CASES = os.path.join(SOURCES, 'conceal')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))

import hvmodel.decoder as decoder_module  # noqa: E402
from hvmodel.bitstream import BitReader, NalUnit, split_nal_units  # noqa: E402
from hvmodel.decoder import (ERR_MISSING_MB, ERR_REF_IDX, ERR_SKIP_RUN,  # noqa: E402
                             ERR_SYNTAX, ERR_TRUNCATED, Decoder)
from hvmodel.syntax import SliceDecoder  # noqa: E402
from hvmodel.writer import nal_unit  # noqa: E402
from make_top_streams import write_case as write_stream_case  # noqa: E402

# Largest legal CAVLC mb_type per slice type (0 P, 1 B, 2 I)
MB_TYPE_MAX = {0: 30, 1: 48, 2: 25}


# ---------------------------------------------------------------------------
# Element positions
# ---------------------------------------------------------------------------

class TracingReader(BitReader):
    """Bit reader that keeps the first bit of its last exp-Golomb element."""

    def __init__(self, rbsp, pos=0):
        super().__init__(rbsp, pos)
        self.depth = 0
        self.start = 0

    def _traced(self, method, *args):
        if self.depth == 0:
            self.start = self.pos
        self.depth += 1
        try:
            return method(self, *args)
        finally:
            self.depth -= 1

    def ue(self):
        return self._traced(BitReader.ue)

    def se(self):
        return self._traced(BitReader.se)

    def te(self, range_max):
        return self._traced(BitReader.te, range_max)


class Element:
    def __init__(self, nal, pic, slice_type, kind, addr, start, end, value, refs, header):
        self.nal = nal
        self.pic = pic
        self.slice_type = slice_type
        self.kind = kind
        self.addr = addr
        self.start = start
        self.end = end
        self.value = value
        self.refs = refs
        self.first_mb = header.first_mb
        self.data_pos = header.data_pos
        self.pic_mbs = header.sps.width_mbs * header.sps.height_mbs


def trace(data):
    """Decodes a stream and lists every slice data element with its bits."""
    elements = []
    state = {'nal': -1}

    class TracingSlice(SliceDecoder):
        def se(self, mb, kind, value, ctx_inc=0, aux=0):
            hdr = self.hdr
            refs = hdr.num_ref_l1 if (aux >> 2) & 1 else hdr.num_ref_l0
            elements.append(Element(state['nal'], self.pic.index, hdr.slice_type, kind,
                                    mb.addr, self.reader.start, self.reader.pos, value, refs,
                                    hdr))
            return super().se(mb, kind, value, ctx_inc, aux)

    class TracingDecoder(Decoder):
        def nal(self, nal):
            state['nal'] += 1
            return super().nal(nal)

    saved = decoder_module.BitReader, decoder_module.SliceDecoder
    decoder_module.BitReader, decoder_module.SliceDecoder = TracingReader, TracingSlice
    try:
        TracingDecoder(warn=None).decode(data)
    finally:
        decoder_module.BitReader, decoder_module.SliceDecoder = saved
    return elements


# ---------------------------------------------------------------------------
# Damage
# ---------------------------------------------------------------------------

def ue_bits(value):
    code = value + 1
    length = code.bit_length()
    return '0' * (length - 1) + format(code, 'b')


def se_bits(value):
    return ue_bits(2 * value - 1 if value > 0 else -2 * value)


def replace_bits(payload, start, end, code):
    """NAL unit with the RBSP bits start to end replaced by code."""
    nal = NalUnit(payload)
    bits = ''.join(format(byte, '08b') for byte in nal.rbsp)
    bits = bits[:start] + code + bits[end:]
    bits += '0' * (-len(bits) % 8)
    rbsp = bytes(int(bits[i:i + 8], 2) for i in range(0, len(bits), 8)).rstrip(b'\x00')
    return nal_unit(nal.nal_ref_idc, nal.nal_unit_type, rbsp)[4:]


def cut_payload(payload, bit):
    """NAL unit cut a few bytes past an RBSP bit, ending on a nonzero byte."""
    rbsp_offsets = []
    zeros = 0
    for offset, byte in enumerate(payload[1:], start=1):
        if zeros >= 2 and byte == 3:
            zeros = 0
            continue
        rbsp_offsets.append(offset)
        zeros = zeros + 1 if byte == 0 else 0
    stop = rbsp_offsets[min(bit // 8 + 2, len(rbsp_offsets) - 1)]
    while payload[stop - 1] == 0:
        stop -= 1
    return payload[:stop]


def assemble(payloads):
    return b''.join(b'\x00\x00\x00\x01' + payload for payload in payloads
                    if payload is not None)


# Each case: source stream, picture in decoding order, slice type, element
# kind, first macroblock to consider, damage, error bit the model must report.
# The mvd case codes 32768, one past the largest mvd of the Recommendation.
# The engine case sets the first nine bits of CABAC slice data, which gives
# codIOffset 511. The residual cuts land inside the blocks that follow an
# mb_qp_delta. In the CABAC one the block that meets the cut is answered
# while the request of the next block waits for the CABAD. The drops remove
# the second and the last slice of a picture.
CASES_TABLE = (
    ('p_truncated',        'cavlc_p',     3,  0,  'SE_MB_TYPE',   6,  'cut',       ERR_TRUNCATED),
    ('p_mb_type',          'cavlc_p',     2,  0,  'SE_MB_TYPE',   5,  'mb_type',   ERR_SYNTAX),
    ('p_ref_idx',          'cavlc_p',     4,  0,  'SE_REF_IDX',   4,  'ref_idx',   ERR_REF_IDX),
    ('p_skip_run',         'cavlc_p',     5,  0,  'SE_MB_SKIP',   3,  'skip_run',  ERR_SKIP_RUN),
    ('b_cbp',              'b_temporal',  2,  1,  'SE_CBP',       4,  'cbp',       ERR_SYNTAX),
    ('b_qp_delta',         'b_temporal',  8,  1,  'SE_QP_DELTA',  4,  'qp_delta',  ERR_SYNTAX),
    ('b_mb_type',          'b_temporal',  3,  1,  'SE_MB_TYPE',   5,  'mb_type',   ERR_SYNTAX),
    ('b_truncated_cabac',  'b_spatial',   2,  1,  'SE_MB_TYPE',   6,  'cut',       ERR_TRUNCATED),
    ('i_after_refs',       'b_temporal',  6,  2,  'SE_MB_TYPE',   6,  'mb_type',   ERR_SYNTAX),
    ('p_mvd',              'cavlc_p',     2,  0,  'SE_MVD_X',     5,  'mvd',       ERR_SYNTAX),
    ('p_engine_cabac',     'cabac_p',     2,  0,  'SE_MB_SKIP',   0,  'engine',    ERR_SYNTAX),
    ('p_truncated_res',    'cavlc_p',     3,  0,  'SE_QP_DELTA',  6,  'cut',       ERR_TRUNCATED),
    ('p_trunc_res_cabac',  'cabac_p',     4,  0,  'SE_QP_DELTA',  2,  'cut',       ERR_TRUNCATED),
    ('p_slice_dropped',    'slices',      1,  0,  'SE_MB_SKIP',   4,  'drop',      ERR_MISSING_MB),
    ('p_tail_dropped',     'slices',      1,  0,  'SE_MB_SKIP',   12, 'drop',      ERR_MISSING_MB),
)


def damaged_payload(payload, element, damage):
    # CABAC elements carry no start bit, so a cut is placed after the element
    if damage == 'cut':
        return cut_payload(payload, element.end)
    if damage == 'drop':
        return None
    if damage == 'engine':
        start = -(-element.data_pos // 8) * 8
        return replace_bits(payload, start, start + 9, '1' * 9)
    if damage == 'mb_type':
        code = ue_bits(MB_TYPE_MAX[element.slice_type] + 1 + element.addr % 3)
    elif damage == 'cbp':
        code = ue_bits(48 + element.addr % 5)
    elif damage == 'qp_delta':
        code = se_bits(26 + element.addr % 4)
    elif damage == 'ref_idx':
        code = ue_bits(element.refs)
    elif damage == 'skip_run':
        code = ue_bits(1000)
    elif damage == 'mvd':
        code = se_bits(32768)
    else:
        raise ValueError(damage)
    return replace_bits(payload, element.start, element.end, code)


def pick(elements, picture, slice_type, kind, first_mb, damage):
    for element in elements:
        if element.pic != picture or element.kind != kind or element.addr < first_mb:
            continue
        if element.slice_type != slice_type:
            continue
        if damage == 'ref_idx' and element.refs < 3:
            continue
        if damage == 'skip_run' and element.value == 0:
            continue
        return element
    return None


def write_model_case(folder, name, data, generator):
    """Writes the stream and the model's pictures and slice file, returns the
    pictures and the job-end lines."""
    os.makedirs(folder, exist_ok=True)
    _, frames, _, lines = write_stream_case(os.path.join(folder, name), data, generator,
                                            model=Decoder)
    return frames, [line.split() for line in lines if line.startswith('JOBEND')]


def write_case(folder, name, data):
    return write_model_case(folder, name, data, 'make_conceal_streams.py')[1]


# ---------------------------------------------------------------------------
# Check of the concealed pixels against ffmpeg's decode of the clean stream
# ---------------------------------------------------------------------------

def records(path, keyword):
    with open(path) as handle:
        return [[int(f) if f.lstrip('-').isdigit() else f for f in line.split()[1:]]
                for line in handle if line.startswith(keyword + ' ')]


def frame_planes(data, index, width, height):
    size = width * height * 3 // 2
    frame = data[index * size:(index + 1) * size]
    chroma = (width // 2) * (height // 2)
    return (frame[:width * height], frame[width * height:width * height + chroma],
            frame[width * height + chroma:])


def macroblock_samples(planes, addr, width):
    mb_x, mb_y = addr % (width // 16), addr // (width // 16)
    out = []
    for plane, size in ((0, 16), (1, 8), (2, 8)):
        stride = width if plane == 0 else width // 2
        for row in range(size):
            start = (mb_y * size + row) * stride + mb_x * size
            out.append(planes[plane][start:start + size])
    return b''.join(out)


def check_concealed(folder, name, source, picture, slice_type, addrs=None):
    """Concealed macroblocks equal the co-located ones of the reference that
    the concealment rule names, as ffmpeg decodes the clean stream. The
    concealed macroblocks are the picture's tail unless addrs names them.
    Returns the number of macroblocks that differ, or -1 when none was
    concealed."""
    prefix = os.path.join(folder, name)
    pics = {pic[0]: pic for pic in records(prefix + '.slice.txt', 'PIC')}
    sps = records(prefix + '.slice.txt', 'SPS')[0]
    width, height = 16 * sps[3], 16 * sps[4]
    if slice_type == 2:
        refs = [index for index in pics if index < picture and pics[index][5] != 0]
        source_pic = max(refs)
    else:
        entry = [ref for ref in records(prefix + '.slice.txt', 'REF')
                 if ref[0] == picture and ref[1] == 0 and ref[2] == 0 and ref[3] == 0][0]
        source_pic = max(index for index in pics
                         if index < picture and pics[index][3] == entry[5])
    outputs = [out[1] for out in records(prefix + '.slice.txt', 'OUT')]
    job = pics[picture][1]
    decoded, concealed = [end[2:4] for end in records(prefix + '.slice.txt', 'JOBEND')
                          if end[0] == job][0]
    if concealed == 0:
        return -1
    with open(os.path.join(SOURCES, source + '.yuv'), 'rb') as handle:
        clean = frame_planes(handle.read(), outputs.index(source_pic), width, height)
    with open(prefix + '.yuv', 'rb') as handle:
        damaged = frame_planes(handle.read(), outputs.index(picture), width, height)
    if addrs is None:
        addrs = range(decoded, decoded + concealed)
    return sum(1 for addr in addrs
               if macroblock_samples(clean, addr, width) !=
               macroblock_samples(damaged, addr, width))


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
    for name, source, picture, slice_type, kind, first_mb, damage, bit in CASES_TABLE:
        if opts.names and name not in opts.names:
            continue
        with open(os.path.join(SOURCES, source + '.h264'), 'rb') as handle:
            original = handle.read()
        payloads = split_nal_units(original)
        elements = trace(original)
        element = pick(elements, picture, slice_type, kind, first_mb, damage)
        if element is None:
            print(f'{name}: no {kind} in picture {picture} of {source}')
            failed += 1
            continue
        payloads[element.nal] = damaged_payload(payloads[element.nal], element, damage)
        jobs = write_case(folder, name, assemble(payloads))

        # The damaged job must report the intended error, and its concealed
        # macroblocks must be copies from ffmpeg's decode of the clean stream
        hit = [job for job in jobs if int(job[5], 16) >> bit & 1]
        addrs = None
        if damage == 'drop':
            later = [e.first_mb for e in elements
                     if e.pic == picture and e.first_mb > element.first_mb]
            addrs = range(element.first_mb, min(later, default=element.pic_mbs))
        differ = check_concealed(folder, name, source, picture, slice_type, addrs)
        verdict = 'ok'
        if not hit:
            verdict = 'INTENDED ERROR NOT REPORTED'
        elif differ != 0:
            verdict = f'CONCEALMENT CHECK FAILED ({differ})'
        elif opts.check:
            for suffix in ('.h264', '.yuv', '.slice.txt'):
                made = os.path.join(folder, name + suffix)
                if not filecmp.cmp(made, os.path.join(CASES, name + suffix), shallow=False):
                    verdict = f'{name}{suffix} DIFFERS FROM THE COMMITTED FILE'
        if verdict == 'ok':
            passed += 1
        else:
            failed += 1
        errors = ' '.join(f'{j[1]}:{j[2]}:{j[3]}:{j[4]}:{j[5]}' for j in jobs if j[2] != 'JOB_OK')
        print(f'{name}: {source} picture {picture} {kind} at macroblock {element.addr} '
              f'(value {element.value}), jobs {errors}, {verdict}')
    if scratch:
        scratch.cleanup()
    print(f'RESULT: {passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
