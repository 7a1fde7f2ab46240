# ===========================================================================
# recon.py : scaling, inverse transforms, intra and inter prediction
# ===========================================================================

import numpy as np

from . import tables
from .dpb import LONG
from .motion import dist_scale
from .syntax import (COEF_CB_BASE, COEF_CR_BASE, MBC_I16X16, MBC_I4X4,
                     MBC_I8X8, MBC_IPCM, blk4, blk4_xy)


def clip1(value):
    return 0 if value < 0 else (255 if value > 255 else value)


def chroma_qp(qp, offset):
    index = max(0, min(51, qp + offset))
    return index if index < 30 else tables.CHROMA_QP_HIGH[index - 30]


# ---------------------------------------------------------------------------
# Scaling (clauses 8.5.9 to 8.5.13)
# ---------------------------------------------------------------------------

def _class4(k):
    i, j = k >> 2, k & 3
    if i % 2 == 0 and j % 2 == 0:
        return 0
    if i % 2 == 1 and j % 2 == 1:
        return 1
    return 2


def _class8(k):
    i, j = k >> 3, k & 7
    if i % 4 == 0 and j % 4 == 0:
        return 0
    if i % 2 == 1 and j % 2 == 1:
        return 1
    if i % 4 == 2 and j % 4 == 2:
        return 2
    if (i % 4 == 0 and j % 2 == 1) or (i % 2 == 1 and j % 4 == 0):
        return 3
    if (i % 4 == 0 and j % 4 == 2) or (i % 4 == 2 and j % 4 == 0):
        return 4
    return 5


CLASS4 = tuple(_class4(k) for k in range(16))
CLASS8 = tuple(_class8(k) for k in range(64))


def level_scale4(weights, qp):
    row = tables.NORM4[qp % 6]
    return [weights[k] * row[CLASS4[k]] for k in range(16)]


def level_scale8(weights, qp):
    row = tables.NORM8[qp % 6]
    return [weights[k] * row[CLASS8[k]] for k in range(64)]


def scale4(coef, qp, scale, skip_dc):
    out = list(coef)
    shift = qp // 6
    for k in range(1 if skip_dc else 0, 16):
        if coef[k]:
            if qp >= 24:
                out[k] = (coef[k] * scale[k]) << (shift - 4)
            else:
                out[k] = (coef[k] * scale[k] + (1 << (3 - shift))) >> (4 - shift)
    return out


def scale8(coef, qp, scale):
    out = [0] * 64
    shift = qp // 6
    for k in range(64):
        if coef[k]:
            if qp >= 36:
                out[k] = (coef[k] * scale[k]) << (shift - 6)
            else:
                out[k] = (coef[k] * scale[k] + (1 << (5 - shift))) >> (6 - shift)
    return out


# ---------------------------------------------------------------------------
# Inverse transforms
# ---------------------------------------------------------------------------

def _idct4_1d(v0, v1, v2, v3):
    e0 = v0 + v2
    e1 = v0 - v2
    e2 = (v1 >> 1) - v3
    e3 = v1 + (v3 >> 1)
    return e0 + e3, e1 + e2, e1 - e2, e0 - e3


def idct4(d):
    rows = [_idct4_1d(*d[4 * i:4 * i + 4]) for i in range(4)]
    out = [0] * 16
    for j in range(4):
        col = _idct4_1d(rows[0][j], rows[1][j], rows[2][j], rows[3][j])
        for i in range(4):
            out[4 * i + j] = (col[i] + 32) >> 6
    return out


def _idct8_1d(d):
    a0 = d[0] + d[4]
    a4 = d[0] - d[4]
    a2 = (d[2] >> 1) - d[6]
    a6 = d[2] + (d[6] >> 1)
    b0 = a0 + a6
    b2 = a4 + a2
    b4 = a4 - a2
    b6 = a0 - a6
    a1 = -d[3] + d[5] - d[7] - (d[7] >> 1)
    a3 = d[1] + d[7] - d[3] - (d[3] >> 1)
    a5 = -d[1] + d[7] + d[5] + (d[5] >> 1)
    a7 = d[3] + d[5] + d[1] + (d[1] >> 1)
    b1 = a1 + (a7 >> 2)
    b7 = a7 - (a1 >> 2)
    b3 = a3 + (a5 >> 2)
    b5 = (a3 >> 2) - a5
    return (b0 + b7, b2 + b5, b4 + b3, b6 + b1, b6 - b1, b4 - b3, b2 - b5, b0 - b7)


def idct8(d):
    rows = [_idct8_1d(d[8 * i:8 * i + 8]) for i in range(8)]
    out = [0] * 64
    for j in range(8):
        col = _idct8_1d([rows[i][j] for i in range(8)])
        for i in range(8):
            out[8 * i + j] = (col[i] + 32) >> 6
    return out


def luma_dc(c, qp, scale00):
    """Intra 16x16 DC: c is the 4x4 DC matrix in raster order."""
    tmp = [0] * 16
    for i in range(4):
        a, b, cc, d = c[4 * i:4 * i + 4]
        tmp[4 * i:4 * i + 4] = [a + b + cc + d, a + b - cc - d, a - b - cc + d, a - b + cc - d]
    f = [0] * 16
    for j in range(4):
        a, b, cc, d = tmp[j], tmp[4 + j], tmp[8 + j], tmp[12 + j]
        f[j], f[4 + j], f[8 + j], f[12 + j] = (a + b + cc + d, a + b - cc - d,
                                                a - b - cc + d, a - b + cc - d)
    shift = qp // 6
    if qp >= 36:
        return [(v * scale00) << (shift - 6) for v in f]
    return [(v * scale00 + (1 << (5 - shift))) >> (6 - shift) for v in f]


def chroma_dc(c, qp, scale00):
    f = [c[0] + c[1] + c[2] + c[3], c[0] - c[1] + c[2] - c[3],
         c[0] + c[1] - c[2] - c[3], c[0] - c[1] - c[2] + c[3]]
    return [((v * scale00) << (qp // 6)) >> 5 for v in f]


# ---------------------------------------------------------------------------
# Intra prediction (clause 8.3)
# ---------------------------------------------------------------------------

def _avg2(a, b):
    return (a + b + 1) >> 1


def _avg3(a, b, c):
    return (a + 2 * b + c + 2) >> 2


def _directional(mode, size, top, left, corner):
    """Modes 3 to 8 of Intra 4x4 and 8x8 on prepared references."""
    def p(x, y):
        if y == -1:
            return corner if x == -1 else top[x]
        return left[y]

    last = 2 * size - 1
    pred = [0] * (size * size)
    for y in range(size):
        for x in range(size):
            if mode == 3:
                if x == size - 1 and y == size - 1:
                    v = (top[last - 1] + 3 * top[last] + 2) >> 2
                else:
                    v = _avg3(top[x + y], top[x + y + 1], top[x + y + 2])
            elif mode == 4:
                if x > y:
                    v = _avg3(p(x - y - 2, -1), p(x - y - 1, -1), p(x - y, -1))
                elif x < y:
                    v = _avg3(p(-1, y - x - 2), p(-1, y - x - 1), p(-1, y - x))
                else:
                    v = _avg3(p(0, -1), corner, p(-1, 0))
            elif mode == 5:
                z = 2 * x - y
                if z >= 0 and z % 2 == 0:
                    v = _avg2(p(x - (y >> 1) - 1, -1), p(x - (y >> 1), -1))
                elif z > 0:
                    v = _avg3(p(x - (y >> 1) - 2, -1), p(x - (y >> 1) - 1, -1), p(x - (y >> 1), -1))
                elif z == -1:
                    v = _avg3(p(-1, 0), corner, p(0, -1))
                else:
                    v = _avg3(p(-1, y - 2 * x - 1), p(-1, y - 2 * x - 2), p(-1, y - 2 * x - 3))
            elif mode == 6:
                z = 2 * y - x
                if z >= 0 and z % 2 == 0:
                    v = _avg2(p(-1, y - (x >> 1) - 1), p(-1, y - (x >> 1)))
                elif z > 0:
                    v = _avg3(p(-1, y - (x >> 1) - 2), p(-1, y - (x >> 1) - 1), p(-1, y - (x >> 1)))
                elif z == -1:
                    v = _avg3(p(-1, 0), corner, p(0, -1))
                else:
                    v = _avg3(p(x - 2 * y - 1, -1), p(x - 2 * y - 2, -1), p(x - 2 * y - 3, -1))
            elif mode == 7:
                k = x + (y >> 1)
                if y % 2 == 0:
                    v = _avg2(top[k], top[k + 1])
                else:
                    v = _avg3(top[k], top[k + 1], top[k + 2])
            else:
                z = x + 2 * y
                k = y + (x >> 1)
                limit = 2 * size - 3
                if z < limit and z % 2 == 0:
                    v = _avg2(left[k], left[k + 1])
                elif z < limit:
                    v = _avg3(left[k], left[k + 1], left[k + 2])
                elif z == limit:
                    v = (left[size - 2] + 3 * left[size - 1] + 2) >> 2
                else:
                    v = left[size - 1]
            pred[size * y + x] = v
    return pred


def _dc(size, top, left):
    if top is not None and left is not None:
        return (sum(top[:size]) + sum(left[:size]) + size) >> (size.bit_length())
    if left is not None:
        return (sum(left[:size]) + (size >> 1)) >> (size.bit_length() - 1)
    if top is not None:
        return (sum(top[:size]) + (size >> 1)) >> (size.bit_length() - 1)
    return 128


def intra4x4(mode, top, left, corner):
    if mode == 0:
        return [top[x] for y in range(4) for x in range(4)]
    if mode == 1:
        return [left[y] for y in range(4) for x in range(4)]
    if mode == 2:
        return [_dc(4, top, left)] * 16
    return _directional(mode, 4, top, left, corner)


def filter8(top, left, corner):
    """Reference sample filtering of Intra 8x8 (clause 8.3.2.2.1)."""
    new_top = new_left = None
    new_corner = corner
    if top is not None:
        first = _avg3(corner, top[0], top[1]) if corner is not None \
            else (3 * top[0] + top[1] + 2) >> 2
        new_top = [first] + [_avg3(top[x - 1], top[x], top[x + 1]) for x in range(1, 15)] \
            + [(top[14] + 3 * top[15] + 2) >> 2]
    if corner is not None:
        if top is None or left is None:
            if top is not None:
                new_corner = (3 * corner + top[0] + 2) >> 2
            elif left is not None:
                new_corner = (3 * corner + left[0] + 2) >> 2
        else:
            new_corner = _avg3(top[0], corner, left[0])
    if left is not None:
        first = _avg3(corner, left[0], left[1]) if corner is not None \
            else (3 * left[0] + left[1] + 2) >> 2
        new_left = [first] + [_avg3(left[y - 1], left[y], left[y + 1]) for y in range(1, 7)] \
            + [(left[6] + 3 * left[7] + 2) >> 2]
    return new_top, new_left, new_corner


def intra8x8(mode, top, left, corner):
    top, left, corner = filter8(top, left, corner)
    if mode == 0:
        return [top[x] for y in range(8) for x in range(8)]
    if mode == 1:
        return [left[y] for y in range(8) for x in range(8)]
    if mode == 2:
        return [_dc(8, top, left)] * 64
    return _directional(mode, 8, top, left, corner)


def intra16x16(mode, top, left, corner):
    if mode == 0:
        return [top[x] for y in range(16) for x in range(16)]
    if mode == 1:
        return [left[y] for y in range(16) for x in range(16)]
    if mode == 2:
        return [_dc(16, top, left)] * 256
    h = sum((x + 1) * (top[8 + x] - (top[6 - x] if x < 7 else corner)) for x in range(8))
    v = sum((y + 1) * (left[8 + y] - (left[6 - y] if y < 7 else corner)) for y in range(8))
    a = 16 * (left[15] + top[15])
    b = (5 * h + 32) >> 6
    c = (5 * v + 32) >> 6
    return [clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5) for y in range(16) for x in range(16)]


def intra_chroma(mode, top, left, corner):
    pred = [0] * 64
    if mode == 0:
        for block in range(4):
            xo, yo = 4 * (block & 1), 4 * (block >> 1)
            t = top[xo:xo + 4] if top is not None else None
            lf = left[yo:yo + 4] if left is not None else None
            if (xo, yo) in ((0, 0), (4, 4)):
                value = _dc(4, t, lf)
            elif xo == 4:
                value = _dc(4, t, None) if t is not None else _dc(4, None, lf)
            else:
                value = _dc(4, None, lf) if lf is not None else _dc(4, t, None)
            for y in range(4):
                for x in range(4):
                    pred[8 * (yo + y) + xo + x] = value
        return pred
    if mode == 1:
        return [left[y] for y in range(8) for x in range(8)]
    if mode == 2:
        return [top[x] for y in range(8) for x in range(8)]
    h = sum((x + 1) * (top[4 + x] - (top[2 - x] if x < 3 else corner)) for x in range(4))
    v = sum((y + 1) * (left[4 + y] - (left[2 - y] if y < 3 else corner)) for y in range(4))
    a = 16 * (left[7] + top[7])
    b = (34 * h + 32) >> 6
    c = (34 * v + 32) >> 6
    return [clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5) for y in range(8) for x in range(8)]


# ---------------------------------------------------------------------------
# Inter prediction (clause 8.4.2)
# ---------------------------------------------------------------------------

def _tap(a, b, c, d, e, f):
    return a - 5 * b + 20 * c + 20 * d - 5 * e + f


def luma_mc(ref, x0, y0, w, h, mv):
    height, width = ref.shape
    xi, yi = x0 + (mv[0] >> 2), y0 + (mv[1] >> 2)
    xf, yf = mv[0] & 3, mv[1] & 3
    ys = np.clip(np.arange(yi - 2, yi + h + 4), 0, height - 1)
    xs = np.clip(np.arange(xi - 2, xi + w + 4), 0, width - 1)
    win = ref[np.ix_(ys, xs)].astype(np.int32)
    full = win[2:2 + h, 2:2 + w]
    if xf == 0 and yf == 0:
        return full.copy()
    b1 = _tap(win[:, 0:w + 1], win[:, 1:w + 2], win[:, 2:w + 3],
              win[:, 3:w + 4], win[:, 4:w + 5], win[:, 5:w + 6])
    h1 = _tap(win[0:h + 1], win[1:h + 2], win[2:h + 3],
              win[3:h + 4], win[4:h + 5], win[5:h + 6])
    bh = np.clip((b1 + 16) >> 5, 0, 255)
    hv = np.clip((h1 + 16) >> 5, 0, 255)
    j1 = _tap(b1[0:h + 1], b1[1:h + 2], b1[2:h + 3], b1[3:h + 4], b1[4:h + 5], b1[5:h + 6])
    jj = np.clip((j1 + 512) >> 10, 0, 255)

    g = full
    b = bh[2:2 + h, 0:w]
    s = bh[3:3 + h, 0:w]
    hh = hv[0:h, 2:2 + w]
    m = hv[0:h, 3:3 + w]
    j = jj[0:h, 0:w]
    right = win[2:2 + h, 3:3 + w]
    below = win[3:3 + h, 2:2 + w]

    def avg(p, q):
        return (p + q + 1) >> 1

    table = {
        (0, 1): lambda: avg(g, hh), (0, 2): lambda: hh, (0, 3): lambda: avg(below, hh),
        (1, 0): lambda: avg(g, b), (1, 1): lambda: avg(b, hh), (1, 2): lambda: avg(hh, j),
        (1, 3): lambda: avg(hh, s), (2, 0): lambda: b, (2, 1): lambda: avg(b, j),
        (2, 2): lambda: j, (2, 3): lambda: avg(j, s), (3, 0): lambda: avg(right, b),
        (3, 1): lambda: avg(b, m), (3, 2): lambda: avg(j, m), (3, 3): lambda: avg(m, s),
    }
    return table[(xf, yf)]().copy()


def chroma_mc(ref, x0, y0, w, h, mv):
    height, width = ref.shape
    xi, yi = x0 + (mv[0] >> 3), y0 + (mv[1] >> 3)
    xf, yf = mv[0] & 7, mv[1] & 7
    ys = np.clip(np.arange(yi, yi + h + 1), 0, height - 1)
    xs = np.clip(np.arange(xi, xi + w + 1), 0, width - 1)
    win = ref[np.ix_(ys, xs)].astype(np.int32)
    return ((8 - xf) * (8 - yf) * win[:h, :w] + xf * (8 - yf) * win[:h, 1:]
            + (8 - xf) * yf * win[1:, :w] + xf * yf * win[1:, 1:] + 32) >> 6


def weight(pred, log_wd, w, o):
    if log_wd >= 1:
        out = ((pred * w + (1 << (log_wd - 1))) >> log_wd) + o
    else:
        out = pred * w + o
    return np.clip(out, 0, 255)


# ---------------------------------------------------------------------------
# Macroblock reconstruction
# ---------------------------------------------------------------------------

class Reconstructor:
    """Builds prediction, residual and samples of one macroblock."""

    def __init__(self, picture, dec):
        self.pic = picture
        self.dec = dec
        self.hdr = dec.hdr
        self.planes = picture.planes

    def sample_ok(self, mb, x, y, size, order, unit):
        """Availability of the neighbouring sample at (x, y), relative to mb."""
        nb, xw, yw = self.dec.neighbour(mb, x, y, size)
        if nb is None:
            return False
        if nb is mb:
            if unit == 4:
                return blk4(xw, yw) < order
            if unit == 8:
                return 2 * (yw >> 3) + (xw >> 3) < order
            return False
        if mb.intra and self.hdr.pps.constrained_intra and not nb.intra:
            return False
        return True

    def references(self, mb, plane, bx, by, size, count_top, order, unit):
        """Top (count_top samples), left and corner references or None."""
        frame = self.planes[plane]
        msize = 16 if plane == 0 else 8
        ox, oy = mb.mb_x * msize, mb.mb_y * msize
        top = left = corner = None
        if self.sample_ok(mb, bx, by - 1, msize, order, unit):
            top = [int(v) for v in frame[oy + by - 1, ox + bx:ox + bx + size]]
            if count_top > size:
                if self.sample_ok(mb, bx + size, by - 1, msize, order, unit):
                    top += [int(v) for v in frame[oy + by - 1, ox + bx + size:ox + bx + count_top]]
                else:
                    top += [top[-1]] * (count_top - size)
        if self.sample_ok(mb, bx - 1, by, msize, order, unit):
            left = [int(v) for v in frame[oy + by:oy + by + size, ox + bx - 1]]
        if self.sample_ok(mb, bx - 1, by - 1, msize, order, unit):
            corner = int(frame[oy + by - 1, ox + bx - 1])
        return top, left, corner

    def scaling(self, mb):
        lists = self.dec.scaling
        base = 0 if mb.intra else 3
        return lists[base], lists[base + 1], lists[base + 2], lists[6 if mb.intra else 7]

    def run(self, mb):
        """Return (deq, res, pred, rec) in the dump layouts."""
        deq = [0] * 384
        res = [0] * 384
        pred = [0] * 384
        rec = [0] * 384
        if mb.mbc == MBC_IPCM:
            rec = list(mb.pcm)
            self.store(mb, rec)
            return deq, res, pred, rec
        pps = self.hdr.pps
        mb.qp_cb = chroma_qp(mb.qp, pps.chroma_qp_ofs)
        mb.qp_cr = chroma_qp(mb.qp, pps.chroma_qp_ofs2)
        w_y, w_cb, w_cr, w_y8 = self.scaling(mb)

        # Luma scaling
        if mb.t8x8:
            scale = level_scale8(w_y8, mb.qp)
            for b8 in range(4):
                deq[64 * b8:64 * b8 + 64] = scale8(mb.coef[64 * b8:64 * b8 + 64], mb.qp, scale)
        else:
            scale = level_scale4(w_y, mb.qp)
            dc = None
            if mb.mbc == MBC_I16X16:
                c = [0] * 16
                for r in range(4):
                    for col in range(4):
                        c[4 * r + col] = mb.coef[16 * blk4(4 * col, 4 * r)]
                dc = luma_dc(c, mb.qp, scale[0])
            for b in range(16):
                block = scale4(mb.coef[16 * b:16 * b + 16], mb.qp, scale, dc is not None)
                if dc is not None:
                    x, y = blk4_xy(b)
                    block[0] = dc[4 * (y >> 2) + (x >> 2)]
                deq[16 * b:16 * b + 16] = block

        # Chroma scaling
        for base, qpc, weights in ((COEF_CB_BASE, mb.qp_cb, w_cb), (COEF_CR_BASE, mb.qp_cr, w_cr)):
            scale = level_scale4(weights, qpc)
            dc = chroma_dc([mb.coef[base + 16 * k] for k in range(4)], qpc, scale[0])
            for k in range(4):
                block = scale4(mb.coef[base + 16 * k:base + 16 * k + 16], qpc, scale, True)
                block[0] = dc[k]
                deq[base + 16 * k:base + 16 * k + 16] = block

        # Residual in pixel layout
        if mb.t8x8:
            for b8 in range(4):
                out = idct8(deq[64 * b8:64 * b8 + 64])
                x0, y0 = 8 * (b8 & 1), 8 * (b8 >> 1)
                for k in range(64):
                    res[16 * (y0 + (k >> 3)) + x0 + (k & 7)] = out[k]
        else:
            for b in range(16):
                out = idct4(deq[16 * b:16 * b + 16])
                x0, y0 = blk4_xy(b)
                for k in range(16):
                    res[16 * (y0 + (k >> 2)) + x0 + (k & 3)] = out[k]
        for plane, base in ((0, COEF_CB_BASE), (1, COEF_CR_BASE)):
            for k in range(4):
                out = idct4(deq[base + 16 * k:base + 16 * k + 16])
                x0, y0 = 4 * (k & 1), 4 * (k >> 1)
                for n in range(16):
                    res[256 + 64 * plane + 8 * (y0 + (n >> 2)) + x0 + (n & 3)] = out[n]

        # Prediction and reconstruction
        luma = self.planes[0]
        lx, ly = 16 * mb.mb_x, 16 * mb.mb_y
        if mb.mbc == MBC_I4X4:
            for b in range(16):
                x0, y0 = blk4_xy(b)
                top, left, corner = self.references(mb, 0, x0, y0, 4, 8, b, 4)
                block = intra4x4(mb.modes[b], top, left, corner)
                for k in range(16):
                    pos = 16 * (y0 + (k >> 2)) + x0 + (k & 3)
                    pred[pos] = block[k]
                    rec[pos] = clip1(block[k] + res[pos])
                    luma[ly + y0 + (k >> 2), lx + x0 + (k & 3)] = rec[pos]
        elif mb.mbc == MBC_I8X8:
            for b8 in range(4):
                x0, y0 = 8 * (b8 & 1), 8 * (b8 >> 1)
                top, left, corner = self.references(mb, 0, x0, y0, 8, 16, b8, 8)
                block = intra8x8(mb.modes[4 * b8], top, left, corner)
                for k in range(64):
                    pos = 16 * (y0 + (k >> 3)) + x0 + (k & 7)
                    pred[pos] = block[k]
                    rec[pos] = clip1(block[k] + res[pos])
                    luma[ly + y0 + (k >> 3), lx + x0 + (k & 7)] = rec[pos]
        elif mb.mbc == MBC_I16X16:
            top, left, corner = self.references(mb, 0, 0, 0, 16, 16, 0, 16)
            pred[:256] = intra16x16(mb.i16_mode, top, left, corner)
        else:
            self.inter(mb, pred)
        if mb.intra:
            for plane in (1, 2):
                top, left, corner = self.references(mb, plane, 0, 0, 8, 8, 0, 16)
                base = 256 + 64 * (plane - 1)
                pred[base:base + 64] = intra_chroma(mb.chroma_mode, top, left, corner)
        for pos in range(384):
            if mb.mbc in (MBC_I4X4, MBC_I8X8) and pos < 256:
                continue
            rec[pos] = clip1(pred[pos] + res[pos])
        self.store(mb, rec)
        return deq, res, pred, rec

    def store(self, mb, rec):
        lx, ly = 16 * mb.mb_x, 16 * mb.mb_y
        self.planes[0][ly:ly + 16, lx:lx + 16] = np.array(rec[:256]).reshape(16, 16)
        cx, cy = 8 * mb.mb_x, 8 * mb.mb_y
        self.planes[1][cy:cy + 8, cx:cx + 8] = np.array(rec[256:320]).reshape(8, 8)
        self.planes[2][cy:cy + 8, cx:cx + 8] = np.array(rec[320:384]).reshape(8, 8)

    def weights(self, mb, b8):
        """Per list (weight, offset) pairs and log2 denominators, or None."""
        hdr = self.hdr
        refs = [mb.ref_idx[lst][b8] for lst in range(2)]
        if hdr.wp_mode == 1:
            return [hdr.weights[lst][refs[lst]] if refs[lst] >= 0 else None
                    for lst in range(2)], hdr.luma_log2_denom, hdr.chroma_log2_denom
        if hdr.wp_mode == 2 and refs[0] >= 0 and refs[1] >= 0:
            w1 = implicit_w1(self.pic.poc, mb.ref_pics[0][b8], mb.ref_pics[1][b8])
            w0 = 64 - w1
            table = [((w0, 0), (w0, 0), (w0, 0)), ((w1, 0), (w1, 0), (w1, 0))]
            return table, 5, 5
        return None

    def inter(self, mb, pred):
        lx, ly = 16 * mb.mb_x, 16 * mb.mb_y
        luma = np.zeros((16, 16), dtype=np.int32)
        chroma = [np.zeros((8, 8), dtype=np.int32), np.zeros((8, 8), dtype=np.int32)]
        uniform = all(mb.mv[lst][b] == mb.mv[lst][0] for lst in range(2) for b in range(16)) \
            and all(mb.ref_idx[lst][k] == mb.ref_idx[lst][0] for lst in range(2) for k in range(4))
        blocks = [(0, 0, 16, 0)] if uniform else \
            [(blk4_xy(b)[0], blk4_xy(b)[1], 4, b) for b in range(16)]
        for x0, y0, size, b in blocks:
            b8 = 2 * (y0 >> 3) + (x0 >> 3)
            half = size >> 1
            samples = []
            for lst in range(2):
                if mb.ref_idx[lst][b8] < 0:
                    samples.append(None)
                    continue
                ref = mb.ref_pics[lst][b8]
                mv = mb.mv[lst][b]
                samples.append((
                    luma_mc(ref.planes[0], lx + x0, ly + y0, size, size, mv),
                    chroma_mc(ref.planes[1], (lx + x0) >> 1, (ly + y0) >> 1, half, half, mv),
                    chroma_mc(ref.planes[2], (lx + x0) >> 1, (ly + y0) >> 1, half, half, mv)))
            weighting = self.weights(mb, b8)
            out = []
            for comp in range(3):
                parts = [s[comp] if s is not None else None for s in samples]
                out.append(combine(parts, weighting, comp))
            luma[y0:y0 + size, x0:x0 + size] = out[0]
            chroma[0][y0 >> 1:(y0 >> 1) + half, x0 >> 1:(x0 >> 1) + half] = out[1]
            chroma[1][y0 >> 1:(y0 >> 1) + half, x0 >> 1:(x0 >> 1) + half] = out[2]
        pred[:256] = [int(v) for v in luma.flatten()]
        pred[256:320] = [int(v) for v in chroma[0].flatten()]
        pred[320:384] = [int(v) for v in chroma[1].flatten()]


def implicit_w1(cur_poc, pic0, pic1):
    """Implicit weight of list 1 (clause 8.4.2.3.1); list 0 takes 64 minus it."""
    scale = dist_scale(cur_poc, pic0.poc, pic1.poc)
    if scale is None or pic0.ref == LONG or pic1.ref == LONG \
            or not -64 <= (scale >> 2) <= 128:
        return 32
    return scale >> 2


def combine(parts, weighting, comp):
    """Default, explicit or implicit weighted sample prediction (clause 8.4.2.3)."""
    p0, p1 = parts
    if weighting is None:
        if p0 is not None and p1 is not None:
            return (p0 + p1 + 1) >> 1
        return p0 if p0 is not None else p1
    table, luma_denom, chroma_denom = weighting
    log_wd = luma_denom if comp == 0 else chroma_denom
    if p0 is not None and p1 is not None:
        w0, o0 = table[0][comp]
        w1, o1 = table[1][comp]
        out = ((p0 * w0 + p1 * w1 + (1 << log_wd)) >> (log_wd + 1)) + ((o0 + o1 + 1) >> 1)
        return np.clip(out, 0, 255)
    lst = 0 if p0 is not None else 1
    single = p0 if p0 is not None else p1
    w, o = table[lst][comp]
    return weight(single, log_wd, w, o)
