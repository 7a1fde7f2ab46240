#!/usr/bin/env python3
# =============================================================================
# cabac_ref.py : CABAC encoder, decoder and test vectors for tb_cabad
# =============================================================================
"""Makes random CABAC slices for the CABAD testbench. Every syntax element is
binarized and coded with the arithmetic encoder of the H.264 Recommendation,
clause 9.3.4, then decoded again with the decoder of clause 9.3.3.2 as a
cross-check of this model. Context selection follows clause 9.3.3.1 with the
request fields of the macroblock syntax decoder.

Output: PREFIX.hex (the RBSP, one byte a line) and PREFIX.txt, one record a
line:
  R kind ctx_inc aux cat coef_base max_coeff value num_coeff err n idx level...
  P bitpos_at_pcm bitpos_after_pcm     reader position checks around I_PCM
  E bitpos                             reader position after end_of_slice
  J bitpos                             next slice starts here (after an error)
  M                                    macroblock boundary (save point)
  B bins bytes                         totals, last line
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))
import gen_cabac_init  # noqa: E402

# Table 9-44, rows by pStateIdx, columns by qCodIRangeIdx
RANGE_TAB_LPS = [
    (128, 176, 208, 240), (128, 167, 197, 227), (128, 158, 187, 216), (123, 150, 178, 205),
    (116, 142, 169, 195), (111, 135, 160, 185), (105, 128, 152, 175), (100, 122, 144, 166),
    (95, 116, 137, 158), (90, 110, 130, 150), (85, 104, 123, 142), (81, 99, 117, 135),
    (77, 94, 111, 128), (73, 89, 105, 122), (69, 85, 100, 116), (66, 80, 95, 110),
    (62, 76, 90, 104), (59, 72, 86, 99), (56, 69, 81, 94), (53, 65, 77, 89),
    (51, 62, 73, 85), (48, 59, 69, 80), (46, 56, 66, 76), (43, 53, 63, 72),
    (41, 50, 59, 69), (39, 48, 56, 65), (37, 45, 54, 62), (35, 43, 51, 59),
    (33, 41, 48, 56), (32, 39, 46, 53), (30, 37, 43, 50), (29, 35, 41, 48),
    (27, 33, 39, 45), (26, 31, 37, 43), (24, 30, 35, 41), (23, 28, 33, 39),
    (22, 27, 32, 37), (21, 26, 30, 35), (20, 24, 29, 33), (19, 23, 27, 31),
    (18, 22, 26, 30), (17, 21, 25, 28), (16, 20, 23, 27), (15, 19, 22, 25),
    (14, 18, 21, 24), (14, 17, 20, 23), (13, 16, 19, 22), (12, 15, 18, 21),
    (12, 14, 17, 20), (11, 14, 16, 19), (11, 13, 15, 18), (10, 12, 15, 17),
    (10, 12, 14, 16), (9, 11, 13, 15), (9, 11, 12, 14), (8, 10, 12, 14),
    (8, 9, 11, 13), (7, 9, 11, 12), (7, 9, 10, 12), (7, 8, 10, 11),
    (6, 8, 9, 11), (6, 7, 9, 10), (6, 7, 8, 9), (2, 2, 2, 2),
]

# Table 9-45
TRANS_IDX_LPS = [
    0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12,
    13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24,
    24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33,
    33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63,
]

# Table 9-43, frame coded 8x8 blocks
SIG8 = [
    0, 1, 2, 3, 4, 5, 5, 4, 4, 3, 3, 4, 4, 4, 5, 5,
    4, 4, 4, 4, 3, 3, 6, 7, 7, 7, 8, 9, 10, 9, 8, 7,
    7, 6, 11, 12, 13, 11, 6, 7, 8, 9, 14, 10, 9, 8, 6, 11,
    12, 13, 11, 6, 9, 14, 10, 9, 11, 12, 13, 11, 14, 10, 12,
]
LAST8 = [0] + [1] * 15 + [2] * 16 + [3] * 8 + [4] * 8 + [5] * 4 + [6] * 4 + [7] * 4 + [8] * 3

# Clause 8.5.6, frame scans
ZIGZAG4 = [0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15]
ZIGZAG8 = [
    0, 1, 8, 16, 9, 2, 3, 10, 17, 24, 32, 25, 18, 11, 4, 5,
    12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6, 7, 14, 21, 28,
    35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
    58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63,
]

# hv_pkg enums
SE = dict(MB_SKIP=0, MB_TYPE=1, SUB_MB_TYPE=2, REF_IDX=3, MVD_X=4, MVD_Y=5, CBP=6,
          QP_DELTA=7, PREV_INTRA=8, REM_INTRA=9, CHROMA_PRED=10, T8X8=11, RESIDUAL=12,
          END_OF_SLICE=13, ENGINE_INIT=14, SLICE_INIT=15, SAVE=16)
SLICE_P, SLICE_B, SLICE_I = 0, 1, 2
CAT_LUMA_DC, CAT_LUMA_AC, CAT_LUMA_4X4, CAT_CHROMA_DC, CAT_CHROMA_AC, CAT_LUMA_8X8 = range(6)
COEF_CB_BASE, COEF_CR_BASE = 256, 320

CBF_OFS = [0, 4, 8, 12, 16]
SIG_OFS = [0, 15, 29, 44, 47]
ABS_OFS = [0, 10, 20, 30, 39]


class Encoder:
    """Clause 9.3.4.2: arithmetic encoder writing to a list of bits."""

    def __init__(self, bits):
        self.bits = bits
        self.bins = 0
        self.start()

    def start(self):
        self.low, self.range, self.first, self.outstanding = 0, 510, True, 0

    def put_bit(self, b):
        if self.first:
            self.first = False
        else:
            self.bits.append(b)
        while self.outstanding:
            self.bits.append(1 - b)
            self.outstanding -= 1

    def renorm(self):
        while self.range < 256:
            if self.low < 256:
                self.put_bit(0)
            elif self.low >= 512:
                self.low -= 512
                self.put_bit(1)
            else:
                self.low -= 256
                self.outstanding += 1
            self.range <<= 1
            self.low <<= 1

    def decision(self, ctx, b):
        p, mps = ctx.state
        lps = RANGE_TAB_LPS[p][(self.range >> 6) & 3]
        self.range -= lps
        if b != mps:
            self.low += self.range
            self.range = lps
            if p == 0:
                mps = 1 - mps
            p = TRANS_IDX_LPS[p]
        else:
            p = min(p + 1, 62)
        ctx.state = (p, mps)
        self.renorm()
        self.bins += 1

    def bypass(self, b):
        self.low <<= 1
        if b:
            self.low += self.range
        if self.low >= 1024:
            self.put_bit(1)
            self.low -= 1024
        elif self.low < 512:
            self.put_bit(0)
        else:
            self.low -= 512
            self.outstanding += 1
        self.bins += 1

    def terminate(self, b):
        self.range -= 2
        self.bins += 1
        if b:
            self.low += self.range
            self.range = 2
            self.renorm()
            self.put_bit((self.low >> 9) & 1)
            self.bits.append((self.low >> 8) & 1)
            self.bits.append(1)
        else:
            self.renorm()


class Decoder:
    """Clause 9.3.3.2: arithmetic decoder reading a list of bits."""

    def __init__(self, bits, pos):
        self.bits = bits
        self.pos = pos
        self.start()

    def read(self, n):
        v = 0
        for _ in range(n):
            v = (v << 1) | (self.bits[self.pos] if self.pos < len(self.bits) else 0)
            self.pos += 1
        return v

    def start(self):
        self.range, self.offset = 510, self.read(9)

    def decision(self, ctx):
        p, mps = ctx.state
        lps = RANGE_TAB_LPS[p][(self.range >> 6) & 3]
        self.range -= lps
        if self.offset >= self.range:
            b = 1 - mps
            self.offset -= self.range
            self.range = lps
            if p == 0:
                mps = 1 - mps
            p = TRANS_IDX_LPS[p]
        else:
            b = mps
            p = min(p + 1, 62)
        ctx.state = (p, mps)
        while self.range < 256:
            self.range <<= 1
            self.offset = (self.offset << 1) | self.read(1)
        return b

    def bypass(self):
        self.offset = (self.offset << 1) | self.read(1)
        if self.offset >= self.range:
            self.offset -= self.range
            return 1
        return 0

    def terminate(self):
        self.range -= 2
        if self.offset >= self.range:
            return 1
        while self.range < 256:
            self.range <<= 1
            self.offset = (self.offset << 1) | self.read(1)
        return 0


class Ctx:
    __slots__ = ["state"]

    def __init__(self, state):
        self.state = state


class Coder:
    """Binarization and context selection, shared by coding and decoding: the
    coder calls bin(ctxIdx, value) and gets the value back, so one routine
    describes both directions."""

    def __init__(self, engine, encode):
        self.engine = engine
        self.encode = encode
        self.ctx = []

    def init(self, slice_type, idc, qp):
        model = 0 if slice_type == SLICE_I else 1 + idc
        self.ctx = [Ctx(gen_cabac_init.init_state(model, i, qp)) for i in range(1024)]

    def dec(self, idx, b=0):
        if self.encode:
            self.engine.decision(self.ctx[idx], b)
            return b
        return self.engine.decision(self.ctx[idx])

    def byp(self, b=0):
        if self.encode:
            self.engine.bypass(b)
            return b
        return self.engine.bypass()

    def term(self, b=0):
        if self.encode:
            self.engine.terminate(b)
            return b
        return self.engine.terminate()

    # Unary and Exp-Golomb pieces
    def unary(self, ctx_of_bin, value, limit=None):
        """Unary or truncated unary; returns the value (decoded or given)."""
        n = 0
        while limit is None or n < limit:
            b = self.dec(ctx_of_bin(n), 1 if (value is not None and n < value) else 0)
            if not b:
                return n
            n += 1
        return n

    def exp_golomb(self, k, value, k_limit=None):
        """Clause 9.3.2.3 suffix; returns (value, error)."""
        if self.encode:
            while value >= (1 << k):
                self.byp(1)
                value -= 1 << k
                k += 1
            self.byp(0)
            while k > 0:
                k -= 1
                self.byp((value >> k) & 1)
            return None, False
        result = 0
        while self.byp():
            result += 1 << k
            k += 1
            if k_limit is not None and k > k_limit:
                return result, True
        while k > 0:
            k -= 1
            result += self.byp() << k
        return result, False

    # Syntax elements: each returns (value, num_coeff, err, coefficients)
    def element(self, req, value=None):
        kind, inc, aux = req["kind"], req["ctx_inc"], req["aux"]
        st = aux & 3
        if kind == SE["MB_SKIP"]:
            return self.dec((24 if st == SLICE_B else 11) + inc, value), 0, 0, []
        if kind == SE["T8X8"]:
            return self.dec(399 + inc, value), 0, 0, []
        if kind == SE["PREV_INTRA"]:
            return self.dec(68, value), 0, 0, []
        if kind == SE["END_OF_SLICE"]:
            return self.term(value), 0, 0, []
        if kind == SE["REM_INTRA"]:
            v = 0
            for i in range(3):
                v |= self.dec(69, (value >> i) & 1 if self.encode else 0) << i
            return v, 0, 0, []
        if kind == SE["CHROMA_PRED"]:
            return self.unary(lambda n: 64 + (inc if n == 0 else 3), value, 3), 0, 0, []
        if kind == SE["REF_IDX"]:
            v = self.unary(lambda n: 54 + (inc if n == 0 else 4 if n == 1 else 5), value, 32)
            return v, 0, int(v >= 32), []
        if kind == SE["QP_DELTA"]:
            k = None
            if self.encode:
                k = 2 * value - 1 if value > 0 else -2 * value
            k = self.unary(lambda n: 60 + (inc if n == 0 else 2 if n == 1 else 3), k, 53)
            if k > 52:
                return 0, 0, 1, []
            return ((k + 1) // 2 if k & 1 else -(k // 2)), 0, 0, []
        if kind in (SE["MVD_X"], SE["MVD_Y"]):
            base = 47 if kind == SE["MVD_Y"] else 40
            mag = abs(value) if self.encode else None
            pre = self.unary(lambda n: base + (inc if n == 0 else min(n + 2, 6)),
                             min(mag, 9) if self.encode else None, 9)
            total = pre
            if pre == 9:
                suffix, err = self.exp_golomb(3, mag - 9 if self.encode else None, 15)
                if err:
                    return 0, 0, 1, []
                total = mag if self.encode else 9 + suffix
            if total == 0:
                return 0, 0, 0, []
            sign = self.byp(int(value < 0) if self.encode else 0)
            return (-total if sign else total), 0, 0, []
        if kind == SE["MB_TYPE"]:
            return self.mb_type(st, inc, value)
        if kind == SE["SUB_MB_TYPE"]:
            if st == SLICE_B:
                return self.sub_mb_type_b(value), 0, 0, []
            if st != SLICE_P:
                return 0, 0, 1, []
            bins = {0: [1], 1: [0, 0], 2: [0, 1, 1], 3: [0, 1, 0]}
            if self.encode:
                for i, b in enumerate(bins[value]):
                    self.dec(21 + i, b)
                return value, 0, 0, []
            if self.dec(21):
                return 0, 0, 0, []
            if not self.dec(22):
                return 1, 0, 0, []
            return (2 if self.dec(23) else 3), 0, 0, []
        if kind == SE["CBP"]:
            return self.cbp(aux, value), 0, 0, []
        if kind == SE["RESIDUAL"]:
            return self.residual(req, value)
        raise ValueError(kind)

    def sub_mb_type_b(self, value):
        """Table 9-38 B rows, with the ctxIdx of Table 9-39 (offset 36)."""
        enc = self.encode
        if not self.dec(36, int(value != 0) if enc else 0):
            return 0
        if not self.dec(37, int(value >= 3) if enc else 0):
            return 1 + self.dec(39, (value - 1) if enc else 0)
        if enc:
            if value <= 6:
                self.dec(38, 0)
                t = value - 3
                self.dec(39, t >> 1)
                self.dec(39, t & 1)
            elif value <= 10:
                self.dec(38, 1)
                self.dec(39, 0)
                t = value - 7
                self.dec(39, t >> 1)
                self.dec(39, t & 1)
            else:
                self.dec(38, 1)
                self.dec(39, 1)
                self.dec(39, value - 11)
            return value
        if self.dec(38):
            if self.dec(39):
                return 11 + self.dec(39)
            base = 7
        else:
            base = 3
        b = self.dec(39)
        return base + 2 * b + self.dec(39)

    def mb_type_b(self, inc, value):
        """Table 9-37 B rows, with the ctxIdx of Table 9-39 (offset 27)."""
        enc = self.encode
        if not self.dec(27 + inc, int(value != 0) if enc else 0):
            return 0, 0, 0, []
        if not self.dec(30, int(value >= 3) if enc else 0):
            return 1 + self.dec(32, (value - 1) if enc else 0), 0, 0, []
        last = None
        if enc:
            if value >= 23:
                bits = 13
            elif value == 11:
                bits = 14
            elif value == 22:
                bits = 15
            elif value <= 10:
                bits = value - 3
            else:
                bits, last = (value + 4) >> 1, (value + 4) & 1
        got = 0
        for k, ctx in enumerate((31, 32, 32, 32)):
            got = (got << 1) | self.dec(ctx, (bits >> (3 - k)) & 1 if enc else 0)
        if got < 8:
            return got + 3, 0, 0, []
        if got == 13:
            v, _, _, _ = self.intra_type(32, False, 0, (value - 23) if enc else None)
            return v + 23, 0, 0, []
        if got == 14:
            return 11, 0, 0, []
        if got == 15:
            return 22, 0, 0, []
        return ((got << 1) | self.dec(32, last if enc else 0)) - 4, 0, 0, []

    def mb_type(self, st, inc, value):
        if st == SLICE_B:
            return self.mb_type_b(inc, value)
        if st == SLICE_P:
            if self.encode:
                if value < 5:
                    bins = {0: (0, 0, 0), 1: (0, 1, 1), 2: (0, 1, 0), 3: (0, 0, 1)}[value]
                    self.dec(14, bins[0])
                    self.dec(15, bins[1])
                    self.dec(17 if bins[1] else 16, bins[2])
                    return value, 0, 0, []
                self.dec(14, 1)
                v, _, _, _ = self.intra_type(17, False, 0, value - 5)
                return value, 0, 0, []
            if not self.dec(14):
                b1 = self.dec(15)
                b2 = self.dec(17 if b1 else 16)
                return (1 if b2 else 2) if b1 else (3 if b2 else 0), 0, 0, []
            v, _, _, _ = self.intra_type(17, False, 0, None)
            return v + 5, 0, 0, []
        return self.intra_type(3, True, inc, value)

    def intra_type(self, base, islice, inc, value):
        """Table 9-36 bin strings with the ctxIdx of Table 9-39."""
        enc = self.encode
        if not self.dec(base + (inc if islice else 0), int(value != 0) if enc else 0):
            return 0, 0, 0, []
        if self.term(int(value == 25) if enc else 0):
            return 25, 0, 0, []
        if enc:
            t = value - 1
            pred, chroma, luma = t % 4, (t // 4) % 3, t // 12
        luma = self.dec(base + (3 if islice else 1), luma if enc else 0)
        c1 = self.dec(base + (4 if islice else 2), int(chroma != 0) if enc else 0)
        chroma_v = 0
        if c1:
            c2 = self.dec(base + (5 if islice else 2), int(chroma == 2) if enc else 0)
            chroma_v = 2 if c2 else 1
        p1 = self.dec(base + (6 if islice else 3), (pred >> 1) if enc else 0)
        p0 = self.dec(base + (7 if islice else 3), (pred & 1) if enc else 0)
        return 1 + 2 * p1 + p0 + 4 * chroma_v + 12 * luma, 0, 0, []

    def cbp(self, aux, value):
        cond = [(aux >> i) & 1 for i in range(8)]
        luma = 0
        for b8 in range(4):
            if b8 == 0:
                a, b = cond[0], cond[2]
            elif b8 == 1:
                a, b = 1 - (luma & 1), cond[3]
            elif b8 == 2:
                a, b = cond[1], 1 - (luma & 1)
            else:
                a, b = 1 - ((luma >> 2) & 1), 1 - ((luma >> 1) & 1)
            bit = self.dec(73 + a + 2 * b, (value >> b8) & 1 if self.encode else 0)
            luma |= bit << b8
        chroma = 0
        if self.dec(77 + cond[4] + 2 * cond[5], int((value >> 4) != 0) if self.encode else 0):
            chroma = 2 if self.dec(81 + cond[6] + 2 * cond[7],
                                   int((value >> 4) == 2) if self.encode else 0) else 1
        return luma | (chroma << 4)

    def residual(self, req, coeffs):
        """Clause 7.3.5.3.3 with the contexts of clause 9.3.3.1.3."""
        cat, inc, maxc = req["cat"], req["ctx_inc"], req["max_coeff"]
        enc = self.encode
        if cat != CAT_LUMA_8X8:
            coded = self.dec(85 + CBF_OFS[cat] + inc, int(any(coeffs)) if enc else 0)
            if not coded:
                return 0, 0, 0, []
        if cat == CAT_LUMA_8X8:
            sig_base, last_base, abs_base = 402, 417, 426
        else:
            sig_base, last_base = 105 + SIG_OFS[cat], 166 + SIG_OFS[cat]
            abs_base = 227 + ABS_OFS[cat]
        if enc:
            nz = [i for i, v in enumerate(coeffs) if v]
            last_nz = nz[-1]
        sig = []
        i = 0
        while i < maxc - 1:
            if cat == CAT_CHROMA_DC:
                si = li = min(i, 2)
            elif cat == CAT_LUMA_8X8:
                si, li = SIG8[i], LAST8[i]
            else:
                si = li = i
            s = self.dec(sig_base + si, int(coeffs[i] != 0) if enc else 0)
            if s:
                sig.append(i)
                if self.dec(last_base + li, int(i == last_nz) if enc else 0):
                    break
            i += 1
        else:
            sig.append(maxc - 1)
        eq1 = gt1 = 0
        levels = {}
        for pos in reversed(sig):
            mag = abs(coeffs[pos]) - 1 if enc else None
            first_ctx = abs_base + (0 if gt1 else min(4, 1 + eq1))
            rest_ctx = abs_base + 5 + min(4 - (1 if cat == CAT_CHROMA_DC else 0), gt1)
            pre = self.unary(lambda n: first_ctx if n == 0 else rest_ctx,
                             min(mag, 14) if enc else None, 14)
            value = pre
            if pre == 14:
                suffix, err = self.exp_golomb(0, mag - 14 if enc else None, 15)
                if err:
                    return 0, 0, 1, []
                value = mag if enc else 14 + suffix
            sign = self.byp(int(coeffs[pos] < 0) if enc else 0)
            level = -(value + 1) if sign else value + 1
            levels[pos] = level
            if value == 0:
                eq1 += 1
            else:
                gt1 += 1
        out = []
        for pos in sig:
            out.append((coef_index(cat, req["coef_base"], pos), levels[pos]))
        return 1, len(sig), 0, out


def coef_index(cat, base, i):
    if cat == CAT_LUMA_DC:
        r = ZIGZAG4[i]
        row, col = r // 4, r % 4
        return 16 * (8 * (row // 2) + 4 * (col // 2) + 2 * (row % 2) + (col % 2))
    if cat in (CAT_LUMA_AC, CAT_CHROMA_AC):
        return base + ZIGZAG4[i + 1]
    if cat == CAT_CHROMA_DC:
        return base + 16 * i
    if cat == CAT_LUMA_8X8:
        return base + ZIGZAG8[i]
    return base + ZIGZAG4[i]


# -----------------------------------------------------------------------------
# Random macroblock layer
# -----------------------------------------------------------------------------

class Slice:
    def __init__(self, rng, mode):
        self.rng = rng
        self.mode = mode
        self.items = []

    def req(self, kind, value, ctx_inc=0, aux=0, cat=0, coef_base=0, max_coeff=0):
        self.items.append(("R", dict(kind=SE[kind], ctx_inc=ctx_inc, aux=aux, cat=cat,
                                     coef_base=coef_base, max_coeff=max_coeff), value))

    def block(self, cat, base, maxc, density):
        rng = self.rng
        heavy = self.mode == "heavy"
        coeffs = [0] * maxc
        if rng.random() < (0.97 if heavy else 0.7):
            for i in range(maxc):
                if rng.random() < density:
                    r = rng.random()
                    if heavy:
                        mag = rng.randint(1, 3) if r < 0.6 else rng.randint(4, 20)
                    elif r < 0.6:
                        mag = 1
                    elif r < 0.9:
                        mag = rng.randint(2, 6)
                    elif r < 0.98:
                        mag = rng.randint(7, 40)
                    else:
                        mag = rng.randint(41, 3000)
                    coeffs[i] = mag if rng.random() < 0.5 else -mag
        if not any(coeffs) and (cat == CAT_LUMA_8X8 or rng.random() < 0.5):
            coeffs[rng.randrange(maxc)] = rng.choice([1, -1, 2])
        inc = rng.randrange(4)
        self.req("RESIDUAL", coeffs, ctx_inc=inc, cat=cat, coef_base=base, max_coeff=maxc)

    def macroblock(self, st):
        rng = self.rng
        heavy = self.mode == "heavy"
        density = 0.85 if heavy else rng.choice([0.1, 0.3, 0.6])
        st_aux = st
        if st != SLICE_I:
            skip = 0 if heavy else int(rng.random() < 0.3)
            self.req("MB_SKIP", skip, ctx_inc=rng.randrange(3), aux=st_aux)
            if skip:
                return False
        if st == SLICE_P:
            mbt = rng.choice([0, 1, 2, 3, 5, 6, 17, 30]) if not heavy else 5
            first_intra = 5
        elif st == SLICE_B:
            mbt = rng.choice([0, 1, 2, 3, 4, 7, 10, 11, 12, 16, 21, 22, 22, 23, 24, 36, 48])
            first_intra = 23
        else:
            mbt = 0 if heavy else rng.choice([0, 0, 0, 1, 5, 13, 24, 25, 25])
            first_intra = 0
        self.req("MB_TYPE", mbt, ctx_inc=rng.randrange(3), aux=st_aux)
        inter = mbt < first_intra
        intra_type = mbt - first_intra
        if intra_type == 25:
            return True
        t8 = 0
        i16 = intra_type >= 1
        if inter:
            sub_types = 4 if st == SLICE_P else 13
            if (st == SLICE_P and mbt == 3) or (st == SLICE_B and mbt == 22):
                for _ in range(4):
                    self.req("SUB_MB_TYPE", rng.randrange(sub_types), aux=st_aux)
            parts = 4 if mbt in (3, 22) else 1 if mbt < 4 else 2
            for _ in range(parts):
                self.req("REF_IDX", rng.choice([0, 0, 1, 2, 5]), ctx_inc=rng.randrange(4),
                         aux=st_aux | (rng.randrange(2) << 2))
            for _ in range(parts * (1 if mbt < 3 else 2)):
                for kind in ("MVD_X", "MVD_Y"):
                    r = rng.random()
                    mag = 0 if r < 0.3 else rng.randint(1, 8) if r < 0.7 else \
                        rng.randint(9, 100) if r < 0.95 else rng.randint(101, 20000)
                    self.req(kind, mag if rng.random() < 0.5 else -mag,
                             ctx_inc=rng.randrange(3), aux=st_aux)
        elif not i16:
            t8 = rng.randrange(2)
            self.req("T8X8", t8, ctx_inc=rng.randrange(3), aux=st_aux)
            for _ in range(4 if t8 else 16):
                prev = rng.randrange(2)
                self.req("PREV_INTRA", prev)
                if not prev:
                    self.req("REM_INTRA", rng.randrange(8))
        if not inter:
            self.req("CHROMA_PRED", rng.randrange(4), ctx_inc=rng.randrange(3))
        if i16 and not inter:
            t = intra_type - 1
            cbp = (15 if t >= 12 else 0) | (((t // 4) % 3) << 4)
        else:
            cbp = 47 if heavy else rng.randrange(48)
            self.req("CBP", cbp, aux=rng.randrange(256))
            if (cbp & 15) and inter and rng.random() < 0.5:
                t8 = rng.randrange(2)
                self.req("T8X8", t8, ctx_inc=rng.randrange(3), aux=st_aux)
        if cbp or i16:
            qpd = rng.choice([0, 0, 1, -1, 2, -3, 12, -26, 25]) if not heavy else 0
            self.req("QP_DELTA", qpd, ctx_inc=rng.randrange(2))
        if i16:
            self.block(CAT_LUMA_DC, 0, 16, density)
        for b8 in range(4):
            if not (cbp >> b8) & 1:
                continue
            if t8:
                self.block(CAT_LUMA_8X8, 64 * b8, 64, density)
            else:
                for b4 in range(4):
                    blk = 4 * b8 + b4
                    if i16:
                        self.block(CAT_LUMA_AC, 16 * blk, 15, density)
                    else:
                        self.block(CAT_LUMA_4X4, 16 * blk, 16, density)
        if cbp >> 4:
            self.block(CAT_CHROMA_DC, COEF_CB_BASE, 4, density)
            self.block(CAT_CHROMA_DC, COEF_CR_BASE, 4, density)
        if (cbp >> 4) == 2:
            for base in (COEF_CB_BASE, COEF_CR_BASE):
                for b in range(4):
                    self.block(CAT_CHROMA_AC, base + 16 * b, 15, density)
        return False

    def error_element(self, st):
        """An element that runs past its range."""
        rng = self.rng
        choice = rng.randrange(5)
        if choice == 0:
            self.req("REF_IDX", 40, ctx_inc=rng.randrange(4), aux=st)
        elif choice == 1:
            self.items.append(("X", "qp", None))
        elif choice == 2:
            self.items.append(("X", "mvd", rng.randrange(3)))
        elif choice == 3:
            self.items.append(("X", "level", rng.randrange(3)))
        else:
            self.req("MB_TYPE", 0, aux=SLICE_B)


def build(opts):
    rng = random.Random(opts.seed)
    bits = []
    records = []
    enc = Encoder(bits)
    coder = Coder(enc, True)
    for number in range(opts.slices):
        while len(bits) % 8:
            bits.append(1 if number == 0 else 0)
        start = len(bits)
        records.append(("J", start))
        if opts.mode == "heavy":
            st, qp = SLICE_I, rng.randint(0, 12)
        else:
            st = rng.choice(opts.types)
            qp = rng.randint(0, 51)
        idc = rng.randrange(3)
        aux = qp | (idc << 6) | (st << 8)
        coder.init(st, idc, qp)
        enc.start()
        plan = [("R", dict(kind=SE["SLICE_INIT"], ctx_inc=0, aux=aux, cat=0, coef_base=0,
                           max_coeff=0), None),
                ("R", dict(kind=SE["ENGINE_INIT"], ctx_inc=0, aux=0, cat=0, coef_base=0,
                           max_coeff=0), None)]
        records.extend(item_record(p) for p in plan)
        sl = Slice(rng, opts.mode)
        error_at = rng.randrange(opts.mbs) if opts.mode == "errors" else -1
        failed = False
        for mb in range(opts.mbs):
            sl.items = []
            if mb == error_at:
                sl.error_element(st)
                failed = True
            else:
                pcm = sl.macroblock(st)
            for item in sl.items:
                records.append(code_item(coder, enc, item, rng, st))
            if failed:
                break
            if pcm and mb != error_at:
                records.append(("P", len(bits)))
                while len(bits) % 8:
                    bits.append(0)
                for _ in range(384):
                    v = rng.randrange(256)
                    bits.extend((v >> (7 - k)) & 1 for k in range(8))
                records[-1] = ("P", records[-1][1], len(bits))
                records.append(("M",))
                enc.start()
                records.append(item_record(("R", dict(kind=SE["ENGINE_INIT"], ctx_inc=0, aux=0,
                                                       cat=0, coef_base=0, max_coeff=0), None)))
                pcm = False
                continue
            last = mb == opts.mbs - 1
            records.append(code_item(coder, enc, ("R", dict(kind=SE["END_OF_SLICE"], ctx_inc=0,
                                                            aux=0, cat=0, coef_base=0,
                                                            max_coeff=0), int(last)), rng, st))
            if last:
                records.append(("E", len(bits)))
            else:
                records.append(("M",))
        if failed:
            enc.terminate(1)
            # Slack bits so that the reader can run past an error without starving
            bits.extend(rng.randrange(2) for _ in range(256))
        elif opts.zero_words and rng.random() < 0.5:
            while len(bits) % 8:
                bits.append(0)
            bits.extend([0] * 16 * rng.randint(1, 4))
    while len(bits) % 8:
        bits.append(0)
    bits.extend([0] * 64)
    return bits, records, enc.bins


def item_record(item):
    _, req, value = item
    return ("R", req, value, 0, 0, [])


def code_item(coder, enc, item, rng, st):
    if item[0] == "X":
        return error_item(coder, enc, item, rng)
    _, req, value = item
    v, num, err, coefs = coder.element(req, value)
    return ("R", req, v, num, err, coefs)


def error_item(coder, enc, item, rng):
    """Writes bins that run an element past its range."""
    _, what, inc = item
    if what == "qp":
        req = dict(kind=SE["QP_DELTA"], ctx_inc=0, aux=0, cat=0, coef_base=0, max_coeff=0)
        for n in range(60):
            coder.dec(60 + (0 if n == 0 else 2 if n == 1 else 3), 1)
        return ("R", req, None, 0, 1, [])
    if what == "mvd":
        req = dict(kind=SE["MVD_X"], ctx_inc=inc, aux=0, cat=0, coef_base=0, max_coeff=0)
        for n in range(9):
            coder.dec(40 + (inc if n == 0 else min(n + 2, 6)), 1)
        for _ in range(20):
            coder.byp(1)
        return ("R", req, None, 0, 1, [])
    req = dict(kind=SE["RESIDUAL"], ctx_inc=inc, aux=0, cat=CAT_LUMA_4X4, coef_base=0,
               max_coeff=16)
    coder.dec(85 + 8 + inc, 1)
    coder.dec(105 + 29, 1)
    coder.dec(166 + 29, 1)
    for n in range(14):
        coder.dec(227 + 20 + (1 if n == 0 else 5), 1)
    for _ in range(20):
        coder.byp(1)
    return ("R", req, None, 0, 1, [])


def check(bits, records):
    """Decodes the stream again from the request list."""
    dec = None
    coder = None
    pos = None
    for rec in records:
        if rec[0] == "J":
            pos = rec[1]
            continue
        if rec[0] == "P":
            if dec.pos != rec[1]:
                raise AssertionError(f"I_PCM at bit {dec.pos}, expected {rec[1]}")
            pos = rec[2]
            continue
        if rec[0] == "E":
            if dec.pos != rec[1]:
                raise AssertionError(f"slice end at bit {dec.pos}, expected {rec[1]}")
            continue
        if rec[0] != "R":
            continue
        _, req, value, num, err, coefs = rec
        kind = req["kind"]
        if kind == SE["SLICE_INIT"]:
            aux = req["aux"]
            coder = Coder(None, False)
            coder.init(aux >> 8, (aux >> 6) & 3, aux & 63)
            continue
        if kind == SE["ENGINE_INIT"]:
            dec = Decoder(bits, pos if pos is not None else dec.pos)
            coder.engine = dec
            pos = None
            continue
        got = coder.element(req)
        if err:
            if not got[2]:
                raise AssertionError(f"no error on {req}")
            continue
        if got[2] or got[0] != value or got[1] != num or got[3] != coefs:
            raise AssertionError(f"decode mismatch on {req}: {got} vs {(value, num, err, coefs)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", default="mixed", choices=["mixed", "heavy", "errors"])
    parser.add_argument("--slices", type=int, default=4)
    parser.add_argument("--mbs", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--zero-words", action="store_true")
    parser.add_argument("--b-slices", action="store_true")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    opts.types = [SLICE_I, SLICE_P, SLICE_B] if opts.b_slices else [SLICE_I, SLICE_P]
    bits, records, bins = build(opts)
    check(bits, records)

    data = bytearray()
    for i in range(0, len(bits), 8):
        v = 0
        for b in bits[i:i + 8]:
            v = (v << 1) | b
        data.append(v)
    with open(opts.out + ".hex", "w") as handle:
        handle.write("\n".join(f"{b:02x}" for b in data) + "\n")
    with open(opts.out + ".txt", "w") as handle:
        for rec in records:
            if rec[0] == "R":
                _, req, value, num, err, coefs = rec
                value = 0 if value is None or err else value
                fields = [req["kind"], req["ctx_inc"], req["aux"], req["cat"],
                          req["coef_base"], req["max_coeff"], value, num, err, len(coefs)]
                for idx, level in coefs:
                    fields += [idx, level]
                handle.write("R " + " ".join(str(f) for f in fields) + "\n")
            else:
                handle.write(" ".join(str(f) for f in rec) + "\n")
        handle.write(f"B {bins} {len(data)}\n")


if __name__ == "__main__":
    main()
