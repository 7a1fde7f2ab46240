# ===========================================================================
# decoder.py : access units, pictures and the decoding loop
# ===========================================================================

import sys
from types import SimpleNamespace

import numpy as np

from .bitstream import BitReader, NalUnit, StreamError, split_nal_units, unescape
from .cabac import Cabad
from .deblock import Deblocker
from .dpb import SHORT, UNUSED, Dpb, PocState
from .dump import DumpWriter
from .motion import Motion
from .params import Pps, Sps
from .recon import Reconstructor
from .slice import SLICE_I, SLICE_P, SliceHeader
from .syntax import Macroblock, SliceDecoder

BANK_PATTERNS = 8
VCL_TYPES = (1, 5)

# Job record error bits of hv_pkg
ERR_TRUNCATED = 0
ERR_SYNTAX = 1
ERR_SKIP_RUN = 2
ERR_REF_IDX = 3
ERR_HEADER = 4
ERR_SLICE_ORDER = 5
ERR_SPS_LIMIT = 6
ERR_DPB_OVERFLOW = 11
ERR_MISSING_MB = 12


def data_error_bit(text):
    """Error bit for an error met in slice data."""
    if 'past the end of the NAL' in text:
        return ERR_TRUNCATED
    if 'mb_skip_run' in text:
        return ERR_SKIP_RUN
    if 'ref_idx' in text or 'reference picture' in text or 'direct' in text:
        return ERR_REF_IDX
    return ERR_SYNTAX


class Picture:
    def __init__(self, sps, index, job):
        width, height = 16 * sps.width_mbs, 16 * sps.height_mbs
        self.planes = [np.zeros((height, width), dtype=np.uint8),
                       np.zeros((height // 2, width // 2), dtype=np.uint8),
                       np.zeros((height // 2, width // 2), dtype=np.uint8)]
        self.width_mbs = sps.width_mbs
        self.height_mbs = sps.height_mbs
        self.mbs = [None] * (sps.width_mbs * sps.height_mbs)
        self.crop = sps.crop_rect()
        self.index = index
        self.job = job
        self.motion = Motion()
        self.recon = {}
        self.slice_dec = None
        self.slot = -1
        self.poc = 0
        self.top_poc = 0
        self.bottom_poc = 0
        self.frame_num = 0
        self.frame_num_wrap = 0
        self.pic_num = 0
        self.long_pic_num = 0
        self.nal_ref_idc = 0
        self.idr = False
        self.mmco5 = False
        self.mmco5_coded = False
        self.ref = UNUSED
        self.long_idx = 0
        self.output_needed = False
        self.nonexisting = False
        self.headers = []
        self.lists = []
        self.keep_data = False

    def on_macroblock(self, mb):
        data = Reconstructor(self, self.slice_dec).run(mb)
        if self.keep_data:
            self.recon[mb.addr] = data

    def cropped(self):
        x, y, w, h = self.crop
        out = [self.planes[0][y:y + h, x:x + w]]
        out += [p[y // 2:(y + h) // 2, x // 2:(x + w) // 2] for p in self.planes[1:]]
        return b''.join(p.tobytes() for p in out)


def group_access_units(units):
    """Split NAL units into access units (clause 7.4.1.2.3)."""
    groups = []
    current = []
    seen_vcl = False
    for payload in units:
        if not payload:
            continue
        kind = payload[0] & 31
        starts = False
        if seen_vcl and kind in (6, 7, 8, 9) + tuple(range(13, 19)):
            starts = True
        if seen_vcl and kind in VCL_TYPES:
            reader = BitReader(unescape(payload[1:9]))
            try:
                starts = reader.ue() == 0
            except StreamError:
                starts = False
        if starts and current:
            groups.append(current)
            current = []
            seen_vcl = False
        current.append(payload)
        if kind in VCL_TYPES:
            seen_vcl = True
    if current:
        groups.append(current)
    return groups


class Decoder:
    def __init__(self, dump=None, slots=None, warn=sys.stderr):
        self.dump = dump if dump is not None else DumpWriter()
        self.slot_count = slots
        self.warn = warn
        self.sps = {}
        self.pps = {}
        self.dpb = Dpb(self)
        self.poc = PocState()
        self.cabad = Cabad()
        self.pic = None
        self.pic_count = 0
        self.job = 0
        self.held = set()
        self.last_ref_slot = None
        self.output_frames = []
        self.errors = []
        self.job_failed = False
        self.error_bits = 0
        self.decoded = 0
        self.concealed = 0

    # -----------------------------------------------------------------------
    # Output events from the DPB
    # -----------------------------------------------------------------------

    def output(self, job, frame):
        self.dump.output(job, frame)
        self.held.add(frame.slot)
        self.output_frames.append(frame)

    def error(self, text, bit):
        self.errors.append(text)
        self.error_bits |= 1 << bit
        if self.warn:
            self.warn.write(f'model: picture {self.pic_count - 1}: {text}\n')

    # -----------------------------------------------------------------------
    # Stream level
    # -----------------------------------------------------------------------

    def decode(self, data):
        groups = group_access_units(split_nal_units(data))
        for job, units in enumerate(groups):
            self.job = job
            self.held = set()
            self.error_bits = self.decoded = self.concealed = 0
            self.job_failed = False
            self.dump.job(job, job == len(groups) - 1)
            for payload in units:
                self.nal(NalUnit(payload))
            self.finish_picture()
            if job == len(groups) - 1:
                self.dpb.flush(job)
            status = 'JOB_CONCEALED' if self.concealed or self.error_bits else 'JOB_OK'
            if self.job_failed:
                status = 'JOB_FAILED'
            self.dump.job_end(job, status, self.decoded, self.concealed, self.error_bits)
        return self.output_frames

    def nal(self, nal):
        kind = nal.nal_unit_type
        try:
            if kind == 7:
                reader = BitReader(nal.rbsp)
                sps = Sps(reader)
                self.check_before_stop(reader)
                self.sps[sps.id] = sps
                self.dump.sps(sps)
            elif kind == 8:
                reader = BitReader(nal.rbsp)
                pps = Pps(reader, self.sps)
                self.check_before_stop(reader)
                self.pps[pps.id] = pps
                self.dump.pps(pps)
            elif kind in VCL_TYPES:
                self.slice(nal)
        except StreamError as exc:
            self.error(f'NAL type {kind}: {exc}', ERR_HEADER)
            # A slice header cut by the end of its NAL unit also counts as
            # truncated (Interface Specification, section 9.1)
            if kind in VCL_TYPES and 'past the end of the NAL' in str(exc):
                self.error_bits |= 1 << ERR_TRUNCATED

    @staticmethod
    def check_before_stop(reader):
        # A parameter set whose fields ran into the stop bit was cut short,
        # and it is dropped like any other set with an error
        if reader.pos > reader.stop_bit():
            raise StreamError('read past the end of the NAL unit')

    # -----------------------------------------------------------------------
    # Pictures
    # -----------------------------------------------------------------------

    def sps_limit(self, sps):
        """Why the block refuses the job with this SPS, or None."""
        if sps.width_mbs > 256 or sps.height_mbs > 144:
            return 'picture larger than 4096x2304, job fails'
        if sps.max_num_ref_frames > 16:
            return 'more than 16 reference frames, job fails'
        if self.slot_count and sps.dpb_size + 1 > self.slot_count:
            return 'DPB size plus one above the slot count, job fails'
        return None

    def slot_total(self, sps):
        return self.slot_count if self.slot_count else sps.dpb_size + 1

    def allocate_slot(self, pic, sps):
        used = {f.slot for f in self.dpb.frames if f.slot >= 0} | self.held
        free = [s for s in range(self.slot_total(sps)) if s not in used]
        if not free:
            raise StreamError('no free frame slot')
        slot = free[0]
        if self.last_ref_slot is not None:
            avoid = self.last_ref_slot % BANK_PATTERNS
            preferred = [s for s in free if s % BANK_PATTERNS != avoid]
            if preferred:
                slot = preferred[0]
        if pic.nal_ref_idc:
            self.last_ref_slot = slot
        return slot

    def fill_frame_num_gap(self, hdr):
        sps = hdr.sps
        max_frame_num = 1 << sps.log2_max_frame_num
        prev = self.dpb.prev_ref_frame_num
        if hdr.idr or hdr.frame_num in (prev, (prev + 1) % max_frame_num):
            return
        unused = (prev + 1) % max_frame_num
        while unused != hdr.frame_num:
            frame = Picture(sps, -1, self.job)
            frame.planes = [p + 128 for p in frame.planes]
            frame.nonexisting = True
            frame.frame_num = unused
            for other in self.dpb.frames:
                if other.ref == SHORT:
                    other.frame_num_wrap = other.frame_num - max_frame_num \
                        if other.frame_num > unused else other.frame_num
            self.dpb.sliding_window(sps, frame)
            frame.ref = SHORT
            # Clause 8.2.5.2: with POC type 1 or 2 a non-existing frame gets
            # the POC of a reference frame with zero deltas
            if sps.poc_type != 0:
                gap_hdr = SimpleNamespace(sps=sps, idr=False, frame_num=unused, nal_ref_idc=1,
                                          delta_poc=(0, 0))
                frame.top_poc, frame.bottom_poc = self.poc.compute(gap_hdr)
                frame.poc = min(frame.top_poc, frame.bottom_poc)
            self.dpb.store(frame, sps.dpb_size, self.job)
            if sps.poc_type != 0:
                if self.poc.prev_frame_num > unused:
                    self.poc.prev_offset += max_frame_num
                self.poc.prev_frame_num = unused
            self.dpb.prev_ref_frame_num = unused
            unused = (unused + 1) % max_frame_num

    def start_picture(self, hdr):
        sps = hdr.sps
        pic = Picture(sps, self.pic_count, self.job)
        self.pic_count += 1
        pic.nal_ref_idc = hdr.nal_ref_idc
        pic.idr = hdr.idr
        pic.frame_num = hdr.frame_num
        pic.mmco5_coded = any(op == 5 for op, _, _ in hdr.mmco)
        pic.keep_data = pic.index < self.dump.pictures
        self.dump.set_picture(pic.index)
        self.fill_frame_num_gap(hdr)
        pic.top_poc, pic.bottom_poc = self.poc.compute(hdr)
        pic.poc = min(pic.top_poc, pic.bottom_poc)
        pic.slot = self.allocate_slot(pic, sps)
        self.pic = pic
        self.dump.pic(pic)

    def slice(self, nal):
        # The header ends before the stop bit. A header that needs the stop
        # bit or a later one is cut, which reads as a read past the end.
        reader = BitReader(nal.rbsp)
        reader.limit(reader.stop_bit())
        hdr = SliceHeader(reader, nal, self.sps, self.pps)
        reader = BitReader(nal.rbsp, reader.pos)
        if self.job_failed:
            return
        if self.pic is None or hdr.first_mb == 0:
            self.finish_picture()
            limit = self.sps_limit(hdr.sps)
            if limit:
                self.error(limit, ERR_SPS_LIMIT)
                self.job_failed = True
                return
            self.start_picture(hdr)
        pic = self.pic
        decoded = [mb.addr for mb in pic.mbs if mb is not None]
        if hdr.first_mb and decoded and hdr.first_mb <= max(decoded):
            self.error(f'slice at macroblock {hdr.first_mb} overlaps decoded ones, dropped',
                       ERR_SLICE_ORDER)
            return
        index = len(pic.headers)
        pic.headers.append(hdr)
        ref_list = [[], []]
        pic.lists.append(ref_list)
        if hdr.slice_type != SLICE_I:
            try:
                if hdr.slice_type == SLICE_P:
                    ref_list[0] = self.dpb.list0_p(hdr)
                else:
                    ref_list[0], ref_list[1] = self.dpb.lists_b(hdr, pic.poc)
            except StreamError as exc:
                self.error(f'slice {index}: {exc}', ERR_HEADER)
                return
        scaling = hdr.pps.scaling_lists(hdr.sps)
        self.dump.slice(pic, index, hdr, ref_list, scaling)
        self.dump.slice_start(pic, index, hdr.first_mb, hdr.pps.cabac)
        dec = SliceDecoder(pic, hdr, index, reader, self.cabad, self.dump)
        dec.ref_list = ref_list
        dec.scaling = scaling
        pic.slice_dec = dec
        try:
            dec.run()
        except StreamError as exc:
            self.error(f'slice {index}: {exc}', data_error_bit(str(exc)))

    def conceal(self, pic):
        refs = [f for f in self.dpb.frames if f.ref != UNUSED and not f.nonexisting]
        recent = max(refs, key=lambda f: f.index) if refs else None
        previous = None
        for addr, mb in enumerate(pic.mbs):
            if mb is not None and not mb.conceal:
                previous = mb
                continue
            # Copy from list 0 index 0 of the slice the gap follows
            source = recent
            if previous is not None:
                refs0 = pic.lists[previous.slice][0]
                if refs0 and refs0[0] is not None and not refs0[0].nonexisting:
                    source = refs0[0]
            hdr = previous.header if previous is not None else pic.headers[0]
            slice_index = previous.slice if previous is not None else 0
            mb = Macroblock(addr, addr % pic.width_mbs, addr // pic.width_mbs,
                            slice_index, hdr)
            mb.conceal = 1
            mb.mbc = 'MBC_CONCEAL'
            pic.mbs[addr] = mb
            x, y = 16 * mb.mb_x, 16 * mb.mb_y
            for plane, size in ((0, 16), (1, 8), (2, 8)):
                px, py = x * size // 16, y * size // 16
                block = 128 if source is None else \
                    source.planes[plane][py:py + size, px:px + size]
                pic.planes[plane][py:py + size, px:px + size] = block
            if pic.keep_data:
                rec = [int(v) for v in pic.planes[0][y:y + 16, x:x + 16].flatten()]
                for plane in (1, 2):
                    rec += [int(v) for v in
                            pic.planes[plane][y // 2:y // 2 + 8, x // 2:x // 2 + 8].flatten()]
                pic.recon[addr] = ([0] * 384, [0] * 384, [0] * 384, rec)

    def finish_picture(self):
        pic = self.pic
        if pic is None:
            return
        self.pic = None
        hdr = pic.headers[0]
        if any(mb is None for mb in pic.mbs):
            self.error('macroblocks not covered by any slice are concealed', ERR_MISSING_MB)
            self.conceal(pic)
        self.concealed += sum(1 for mb in pic.mbs if mb.conceal)
        self.decoded += sum(1 for mb in pic.mbs if not mb.conceal)
        Deblocker(pic).run()
        if pic.keep_data:
            for mb in pic.mbs:
                x, y = 16 * mb.mb_x, 16 * mb.mb_y
                final = [int(v) for v in pic.planes[0][y:y + 16, x:x + 16].flatten()]
                for plane in (1, 2):
                    final += [int(v) for v in
                              pic.planes[plane][y // 2:y // 2 + 8, x // 2:x // 2 + 8].flatten()]
                self.dump.macroblock(pic, mb, pic.recon[mb.addr], final)
            pic.recon = {}
        for mb in pic.mbs:
            mb.coef = None
        if pic.nal_ref_idc:
            try:
                self.dpb.mark(pic, hdr)
            except StreamError as exc:
                self.error(f'marking: {exc}', ERR_HEADER)
                if pic.ref == UNUSED:
                    pic.ref = SHORT
        if pic.mmco5:
            temp = min(pic.top_poc, pic.bottom_poc)
            pic.top_poc -= temp
            pic.bottom_poc -= temp
            pic.poc = 0
            pic.frame_num = 0
        self.poc.update(pic, hdr)
        pic.output_needed = True
        flush = pic.idr or pic.mmco5
        try:
            self.dpb.store(pic, hdr.sps.dpb_size, self.job, flush_all=flush,
                           no_output=pic.idr and hdr.no_output_of_prior_pics)
        except StreamError as exc:
            self.error(f'storage: {exc}', ERR_DPB_OVERFLOW)
        self.dump.dpb(pic, self.dpb.frames)
