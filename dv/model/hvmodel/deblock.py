# ===========================================================================
# deblock.py : deblocking filter (clause 8.7)
# ===========================================================================

from . import tables
from .recon import chroma_qp
from .syntax import MBC_IPCM, blk4


def nonzero_blocks(mb):
    """Per 4x4 luma block: the transform block holding it has a coefficient."""
    if mb.mbc == MBC_IPCM:
        return [True] * 16
    if mb.t8x8:
        flags8 = [any(mb.coef[64 * k:64 * k + 64]) for k in range(4)]
        return [flags8[b >> 2] for b in range(16)]
    return [any(mb.coef[16 * b:16 * b + 16]) for b in range(16)]


def _mv_far(a, b):
    return abs(a[0] - b[0]) >= 4 or abs(a[1] - b[1]) >= 4


def motion_differs(p_mb, q_mb, p_blk, q_blk):
    """bS 1 test on reference pictures and motion vectors (clause 8.7.2.1)."""
    p8, q8 = p_blk >> 2, q_blk >> 2
    p_use = [(p_mb.ref_pics[l][p8], p_mb.mv[l][p_blk]) for l in range(2)
             if p_mb.ref_idx[l][p8] >= 0]
    q_use = [(q_mb.ref_pics[l][q8], q_mb.mv[l][q_blk]) for l in range(2)
             if q_mb.ref_idx[l][q8] >= 0]
    if len(p_use) != len(q_use):
        return True
    if sorted(id(r) for r, _ in p_use) != sorted(id(r) for r, _ in q_use):
        return True
    if len(p_use) == 1:
        return _mv_far(p_use[0][1], q_use[0][1])
    (pr0, pm0), (pr1, pm1) = p_use
    (qr0, qm0), (_, qm1) = q_use
    if pr0 is not pr1:
        if pr0 is qr0:
            return _mv_far(pm0, qm0) or _mv_far(pm1, qm1)
        return _mv_far(pm0, qm1) or _mv_far(pm1, qm0)
    return (_mv_far(pm0, qm0) or _mv_far(pm1, qm1)) and \
        (_mv_far(pm0, qm1) or _mv_far(pm1, qm0))


def strength(p_mb, q_mb, p_blk, q_blk, mb_edge, nonzero):
    if p_mb.intra or q_mb.intra:
        return 4 if mb_edge else 3
    if nonzero[id(p_mb)][p_blk] or nonzero[id(q_mb)][q_blk]:
        return 2
    return 1 if motion_differs(p_mb, q_mb, p_blk, q_blk) else 0


def filter_line(s, bs, alpha, beta, tc0, chroma):
    """s holds p3 p2 p1 p0 q0 q1 q2 q3; returns the filtered list or None."""
    p3, p2, p1, p0, q0, q1, q2, q3 = s
    if not (abs(p0 - q0) < alpha and abs(p1 - p0) < beta and abs(q1 - q0) < beta):
        return None
    out = list(s)
    ap = abs(p2 - p0)
    aq = abs(q2 - q0)
    if bs < 4:
        tc = tc0 + 1 if chroma else tc0 + (ap < beta) + (aq < beta)
        delta = max(-tc, min(tc, (((q0 - p0) << 2) + (p1 - q1) + 4) >> 3))
        out[3] = max(0, min(255, p0 + delta))
        out[4] = max(0, min(255, q0 - delta))
        if not chroma:
            if ap < beta:
                out[2] = p1 + max(-tc0, min(tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1))
            if aq < beta:
                out[5] = q1 + max(-tc0, min(tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1))
        return out
    if not chroma and ap < beta and abs(p0 - q0) < ((alpha >> 2) + 2):
        out[3] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3
        out[2] = (p2 + p1 + p0 + q0 + 2) >> 2
        out[1] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3
    else:
        out[3] = (2 * p1 + p0 + q1 + 2) >> 2
    if not chroma and aq < beta and abs(p0 - q0) < ((alpha >> 2) + 2):
        out[4] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3
        out[5] = (p0 + q0 + q1 + q2 + 2) >> 2
        out[6] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3
    else:
        out[4] = (2 * q1 + q0 + p1 + 2) >> 2
    return out


class Deblocker:
    def __init__(self, picture):
        self.pic = picture
        self.width = picture.width_mbs
        self.nonzero = {}

    def mb_qp(self, mb, plane):
        qp = 0 if mb.mbc == MBC_IPCM else mb.qp
        if plane == 0:
            return qp
        pps = mb.header.pps
        return chroma_qp(qp, pps.chroma_qp_ofs if plane == 1 else pps.chroma_qp_ofs2)

    def edge_flags(self, mb):
        hdr = mb.header
        idc = hdr.dbf_idc
        left = top = inner = idc != 1
        if mb.mb_x == 0:
            left = False
        elif idc == 2 and self.pic.mbs[mb.addr - 1].slice != mb.slice:
            left = False
        if mb.mb_y == 0:
            top = False
        elif idc == 2 and self.pic.mbs[mb.addr - self.width].slice != mb.slice:
            top = False
        return left, top, inner

    def strengths(self, mb):
        """bS per [direction][edge][segment], 0 where the edge is not filtered."""
        left, top, inner = self.edge_flags(mb)
        out = [[[0] * 4 for _ in range(4)] for _ in range(2)]
        if mb.conceal:
            return out, (left, top, inner)
        for direction in range(2):
            for edge in range(4):
                if edge == 0 and not (left if direction == 0 else top):
                    continue
                if edge and (not inner or (mb.t8x8 and edge & 1)):
                    continue
                for seg in range(4):
                    if direction == 0:
                        qx, qy = 4 * edge, 4 * seg
                        px, py = qx - 1, qy
                    else:
                        qx, qy = 4 * seg, 4 * edge
                        px, py = qx, qy - 1
                    if edge == 0:
                        p_mb = self.pic.mbs[mb.addr - (1 if direction == 0 else self.width)]
                        px, py = px % 16, py % 16
                    else:
                        p_mb = mb
                    if p_mb.conceal:
                        continue
                    out[direction][edge][seg] = strength(
                        p_mb, mb, blk4(px, py), blk4(qx, qy), edge == 0, self.nonzero)
        return out, (left, top, inner)

    def run(self):
        for mb in self.pic.mbs:
            self.nonzero[id(mb)] = nonzero_blocks(mb)
        for mb in self.pic.mbs:
            bs, flags = self.strengths(mb)
            mb.bs = bs
            mb.dbf_flags = flags
            self.filter_mb(mb, bs)

    def filter_mb(self, mb, bs):
        hdr = mb.header
        for plane in range(3):
            chroma = plane > 0
            size = 8 if chroma else 16
            frame = self.pic.planes[plane]
            ox, oy = size * mb.mb_x, size * mb.mb_y
            for direction in range(2):
                p_mb_edge = self.pic.mbs[mb.addr - (1 if direction == 0 else self.width)] \
                    if (mb.mb_x if direction == 0 else mb.mb_y) > 0 else None
                edges = (0, 2) if chroma else (0, 1, 2, 3)
                for edge in edges:
                    luma_edge = edge
                    pos = 2 * edge if chroma else 4 * edge
                    strengths = bs[direction][luma_edge]
                    if not any(strengths):
                        continue
                    p_mb = p_mb_edge if edge == 0 else mb
                    qp_av = (self.mb_qp(p_mb, plane) + self.mb_qp(mb, plane) + 1) >> 1
                    index_a = max(0, min(51, qp_av + hdr.alpha_off))
                    index_b = max(0, min(51, qp_av + hdr.beta_off))
                    alpha = tables.ALPHA[index_a]
                    beta = tables.BETA[index_b]
                    for k in range(size):
                        value = strengths[(k >> 1) if chroma else (k >> 2)]
                        if not value:
                            continue
                        tc0 = tables.TC0[index_a][value - 1] if value < 4 else 0
                        if direction == 0:
                            y = oy + k
                            xs = [ox + pos + d for d in range(-4, 4)]
                            line = [int(frame[y, x]) for x in xs]
                        else:
                            x = ox + k
                            ys = [oy + pos + d for d in range(-4, 4)]
                            line = [int(frame[y, x]) for y in ys]
                        out = filter_line(line, value, alpha, beta, tc0, chroma)
                        if out is None:
                            continue
                        if direction == 0:
                            for n in range(1, 7):
                                frame[y, xs[n]] = out[n]
                        else:
                            for n in range(1, 7):
                                frame[ys[n], x] = out[n]
