#!/usr/bin/env python3
# =============================================================================
# gen_bsfe_cases.py : streams and expected values for the front-end testbench
# =============================================================================
"""Writes dv/tests/cases/bsfe/NAME.hex (one byte a line) and NAME.exp for each
case. The syntax is written from the H.264 Recommendation (clauses 7.3.1 to
7.3.4, 7.3.2.1.1.1 and Annex E), and the expected values come from the
parameters given to the writer, not from the design."""

import os
import random
import sys

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests",
                   "cases", "bsfe")

ERR_TRUNCATED, ERR_SYNTAX, ERR_HEADER, ERR_SLICE_ORDER = 0, 1, 4, 5

# Frame zig-zag scans, scan index to raster position (clause 8.5.6)
ZZ4 = [0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15]
ZZ8 = [0, 1, 8, 16, 9, 2, 3, 10, 17, 24, 32, 25, 18, 11, 4, 5,
       12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6, 7, 14, 21, 28,
       35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
       58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63]

# Default scaling lists in scan order (Tables 7-3 and 7-4)
DEF4_INTRA = [6, 13, 13, 20, 20, 20, 28, 28, 28, 28, 32, 32, 32, 37, 37, 42]
DEF4_INTER = [10, 14, 14, 20, 20, 20, 24, 24, 24, 24, 27, 27, 27, 30, 30, 34]
DEF8_INTRA = [6, 10, 10, 13, 11, 13, 16, 16, 16, 16, 18, 18, 18, 18, 18, 23,
              23, 23, 23, 23, 23, 25, 25, 25, 25, 25, 25, 25, 27, 27, 27, 27,
              27, 27, 27, 27, 29, 29, 29, 29, 29, 29, 29, 31, 31, 31, 31, 31,
              31, 33, 33, 33, 33, 33, 36, 36, 36, 36, 38, 38, 38, 40, 40, 42]
DEF8_INTER = [9, 13, 13, 15, 13, 15, 17, 17, 17, 17, 19, 19, 19, 19, 19, 21,
              21, 21, 21, 21, 21, 22, 22, 22, 22, 22, 22, 22, 24, 24, 24, 24,
              24, 24, 24, 24, 25, 25, 25, 25, 25, 25, 25, 27, 27, 27, 27, 27,
              27, 28, 28, 28, 28, 28, 30, 30, 30, 30, 32, 32, 32, 33, 33, 35]

SLICE_P, SLICE_B, SLICE_I = 0, 1, 2
WP_DEFAULT, WP_EXPLICIT, WP_IMPLICIT = 0, 1, 2
RCMD_RPLM_L0, RCMD_RPLM_L1, RCMD_MMCO = 0, 1, 2

# Slice parameter words
SPW_GEOM, SPW_POC, SPW_CROP, SPW_WP, SPW_QPOFS = 0x00, 0x01, 0x02, 0x03, 0x04
SPW_JOB, SPW_CROP_TB = 0x0C, 0x0D
SPW_WEIGHT_L0, SPW_WEIGHT_L1 = 0x60, 0xA0
SPW_SCALE4, SPW_SCALE8 = 0xE0, 0xE0 + 24


def default_list(i):
    return [DEF4_INTRA, DEF4_INTRA, DEF4_INTRA, DEF4_INTER, DEF4_INTER,
            DEF4_INTER, DEF8_INTRA, DEF8_INTER][i]


class Bits:
    def __init__(self):
        self.bits = []
        # Kind, first bit and end of every element written
        self.fields = []

    def put(self, n, value):
        for b in range(n - 1, -1, -1):
            self.bits.append((value >> b) & 1)

    def golomb(self, kind, code_num):
        start = len(self.bits)
        code = code_num + 1
        n = code.bit_length()
        self.put(n - 1, 0)
        self.put(n, code)
        self.fields.append((kind, start, len(self.bits)))

    def u(self, n, value):
        start = len(self.bits)
        self.put(n, value)
        self.fields.append(("flag" if n == 1 else "u", start, len(self.bits)))

    def ue(self, value):
        self.golomb("ue", value)

    def se(self, value):
        self.golomb("se", 2 * value - 1 if value > 0 else -2 * value)

    def align_zero(self):
        while len(self.bits) % 8:
            self.bits.append(0)

    def trailing(self):
        self.bits.append(1)
        self.align_zero()

    def to_bytes(self):
        assert len(self.bits) % 8 == 0
        out = bytearray()
        for i in range(0, len(self.bits), 8):
            value = 0
            for b in self.bits[i:i + 8]:
                value = (value << 1) | b
            out.append(value)
        return bytes(out)


def nal(ref_idc, nal_type, rbsp, long_start=False):
    out = bytearray(b"\x00\x00\x00\x01" if long_start else b"\x00\x00\x01")
    out.append((ref_idc << 5) | nal_type)
    zeros = 0
    for byte in rbsp:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    if rbsp and rbsp[-1] == 0:
        out.append(3)
    return bytes(out)


def scaling_list(bits, values, size):
    """values: None (not coded), 'default', or a list in scan order."""
    if values is None:
        bits.u(1, 0)
        return
    bits.u(1, 1)
    if values == "default":
        bits.se(-8)
        return
    last = 8
    j = 0
    while j < size:
        # Code a zero nextScale when the rest repeats the last value
        if j > 0 and all(v == values[j - 1] for v in values[j:]):
            delta = -last
            delta = (delta + 128) % 256 - 128
            bits.se(delta)
            return
        delta = (values[j] - last + 128) % 256 - 128
        bits.se(delta)
        last = values[j]
        j += 1


def resolve_lists(sps, pps):
    seq = []
    for i in range(8):
        if not sps.get("scaling"):
            seq.append([16] * (16 if i < 6 else 64))
            continue
        v = sps["scaling"][i]
        if v == "default":
            seq.append(default_list(i))
        elif v is None:
            seq.append(default_list(i) if i in (0, 3, 6, 7) else seq[i - 1])
        else:
            seq.append(v)
    pic = []
    for i in range(8):
        if not pps.get("scaling"):
            pic.append(seq[i])
            continue
        v = pps["scaling"][i] if i < len(pps["scaling"]) else None
        if v == "default":
            pic.append(default_list(i))
        elif v is None and i in (0, 3, 6, 7):
            pic.append(seq[i] if sps.get("scaling") else default_list(i))
        elif v is None:
            pic.append(pic[i - 1])
        else:
            pic.append(v)
    return pic


def raster(values):
    scan = ZZ4 if len(values) == 16 else ZZ8
    out = [0] * len(values)
    for k, pos in enumerate(scan):
        out[pos] = values[k]
    return out


def write_sps(p, fields=False):
    b = Bits()
    b.u(8, p.get("profile", 100))
    b.u(8, p.get("constraint", 0))
    b.u(8, p.get("level", 40))
    b.ue(p["id"])
    b.ue(1)
    b.ue(0)
    b.ue(0)
    b.u(1, 0)
    if p.get("scaling"):
        b.u(1, 1)
        for i in range(8):
            scaling_list(b, p["scaling"][i], 16 if i < 6 else 64)
    else:
        b.u(1, 0)
    b.ue(p["log2_fn"] - 4)
    b.ue(p["poc_type"])
    if p["poc_type"] == 0:
        b.ue(p["log2_poc"] - 4)
    elif p["poc_type"] == 1:
        b.u(1, p.get("dpz", 0))
        b.se(p.get("onr", 0))
        if p.get("otb_raw") is not None:
            b.ue(p["otb_raw"])
        else:
            b.se(p.get("otb", 0))
        cyc = p.get("cycle", [])
        b.ue(len(cyc))
        for v in cyc:
            b.se(v)
    b.ue(p["num_ref"])
    b.u(1, p.get("gaps", 0))
    b.ue(p["w"] - 1)
    b.ue(p["h"] - 1)
    b.u(1, 1)
    b.u(1, p.get("d8", 1))
    crop = p.get("crop")
    if crop:
        b.u(1, 1)
        for v in crop:
            b.ue(v)
    else:
        b.u(1, 0)
    vui = p.get("vui")
    if vui:
        b.u(1, 1)
        b.u(1, 1)
        b.u(8, 255)
        b.u(16, 4)
        b.u(16, 3)
        b.u(1, 1)
        b.u(1, 0)
        b.u(1, 1)
        b.u(3, 5)
        b.u(1, 0)
        b.u(1, 1)
        b.u(8, 1)
        b.u(8, 1)
        b.u(8, 1)
        b.u(1, 1)
        b.ue(0)
        b.ue(0)
        b.u(1, 1)
        b.u(32, 1001)
        b.u(32, 60000)
        b.u(1, 1)
        # NAL HRD with two schedules, no VCL HRD
        b.u(1, 1)
        b.ue(1)
        b.u(4, 2)
        b.u(4, 3)
        for _ in range(2):
            b.ue(1000)
            b.ue(2000)
            b.u(1, 0)
        b.u(5, 23)
        b.u(5, 23)
        b.u(5, 23)
        b.u(5, 24)
        b.u(1, 0)
        b.u(1, 0)
        b.u(1, 0)
        b.u(1, 1)
        b.u(1, 1)
        b.ue(2)
        b.ue(1)
        b.ue(16)
        b.ue(16)
        b.ue(vui["reorder"])
        b.ue(vui["dpb"])
    else:
        b.u(1, 0)
    if fields:
        return b
    b.trailing()
    return b.to_bytes()


def write_pps(p, fields=False):
    b = Bits()
    b.ue(p["id"])
    b.ue(p["sps_id"])
    b.u(1, p.get("cabac", 0))
    b.u(1, p.get("bottom", 0))
    b.ue(0)
    b.ue(p.get("nl0", 1) - 1)
    b.ue(p.get("nl1", 1) - 1)
    b.u(1, p.get("wp", 0))
    b.u(2, p.get("wbp", 0))
    b.se(p.get("qp", 26) - 26)
    b.se(0)
    b.se(p.get("cqo", 0))
    b.u(1, p.get("dbf", 1))
    b.u(1, p.get("cip", 0))
    b.u(1, 0)
    if p.get("ext"):
        b.u(1, p.get("t8", 0))
        if p.get("scaling"):
            b.u(1, 1)
            for i in range(6 + 2 * p.get("t8", 0)):
                scaling_list(b, p["scaling"][i], 16 if i < 6 else 64)
        else:
            b.u(1, 0)
        b.se(p.get("cqo2", p.get("cqo", 0)))
    if fields:
        return b
    b.trailing()
    return b.to_bytes()


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.stream = bytearray()
        self.exp = []
        self.jobs = []
        self.sps = {}
        self.pps = {}
        self.job_start = 0

    def add(self, data):
        self.stream += data

    def sps_nal(self, p, store=True):
        self.add(nal(3, 7, write_sps(p), long_start=True))
        if store:
            self.sps[p["id"]] = p
            self.exp_sps(p)
        else:
            self.exp.append("NOSPS %d" % p["id"])

    def exp_sps(self, p):
        cyc = p.get("cycle", [])
        oversize = int(p["num_ref"] > 16 or p["w"] > 256 or p["h"] > 256)
        states = 0
        if p.get("scaling"):
            for i, v in enumerate(p["scaling"]):
                code = 0 if v is None else (2 if v == "default" else 1)
                states |= code << (2 * i)
        crop = p.get("crop") or [0, 0, 0, 0]
        vui = p.get("vui") or {}
        self.exp.append(
            "SPS %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %x"
            % (p["id"], oversize, p.get("profile", 100), p.get("level", 40),
               p["log2_fn"], p["poc_type"], p.get("log2_poc", 4) if p["poc_type"] == 0 else 0,
               p.get("dpz", 0), p.get("onr", 0), p.get("otb", 0), len(cyc),
               sum(cyc), p["num_ref"], p.get("gaps", 0),
               p["w"] - 1, p["h"] - 1, p.get("d8", 1), int(bool(p.get("crop"))),
               crop[0], crop[1], crop[2], crop[3], int(bool(vui)), vui.get("reorder", 0),
               vui.get("dpb", 0), int(bool(p.get("scaling"))), states))
        if len(cyc) > 1 and not oversize:
            total = 0
            for i, v in enumerate(cyc):
                total += v
                self.exp.append("CYC %d %d %d" % (p["id"], i, total))

    def pps_nal(self, p):
        self.add(nal(3, 8, write_pps(p)))
        self.pps[p["id"]] = p
        self.exp.append("PPS %d %d %d %d %d %d %d %d %d %d"
                        % (p["id"], p["sps_id"], p.get("cabac", 0), p.get("nl0", 1) - 1,
                           p.get("nl1", 1) - 1, p.get("wp", 0), p.get("wbp", 0),
                           p.get("qp", 26) - 26, p.get("t8", 0),
                           p.get("cqo2", p.get("cqo", 0))))

    def raw(self, data):
        self.add(data)

    def pps_cut(self, p, cut):
        """PPS whose RBSP keeps its first cut bytes, dropped with ERROR bit 4."""
        self.add(nal(3, 8, write_pps(p)[:cut]))
        self.exp.append("NOPPS %d" % p["id"])

    def sps_cut(self, p, cut):
        self.add(nal(3, 7, write_sps(p)[:cut], long_start=True))
        self.exp.append("NOSPS %d" % p["id"])

    def slice_nal(self, s, payload_bits, zero_words=0, truncate=None, expect=True, density=2,
                  payload=None, cut=None, dry=False):
        pps = self.pps[s["pps"]]
        sps = self.sps.get(pps["sps_id"], base_sps())
        idr = s.get("idr", 0)
        ref_idc = s.get("ref_idc", 3 if idr else 2)
        stype = s["type"] % 5
        b = Bits()
        b.ue(s.get("first_mb", 0))
        b.ue(s["type"])
        b.ue(s["pps"])
        b.u(sps["log2_fn"], s.get("frame_num", 0))
        if idr:
            b.ue(s.get("idr_id", 0))
        if sps["poc_type"] == 0:
            b.u(sps["log2_poc"], s.get("poc_lsb", 0))
            if pps.get("bottom"):
                b.se(s.get("dpb_bottom", 0))
        elif sps["poc_type"] == 1 and not sps.get("dpz"):
            b.se(s.get("dp0", 0))
            if pps.get("bottom"):
                b.se(s.get("dp1", 0))
        if stype == SLICE_B:
            b.u(1, s.get("direct_spatial", 1))
        nl0 = pps.get("nl0", 1)
        nl1 = pps.get("nl1", 1)
        if stype in (SLICE_P, SLICE_B):
            if "nl0" in s:
                b.u(1, 1)
                b.ue(s["nl0"] - 1)
                nl0 = s["nl0"]
                if stype == SLICE_B:
                    b.ue(s["nl1"] - 1)
                    nl1 = s["nl1"]
            else:
                b.u(1, 0)
        if stype == SLICE_I:
            nl0 = nl1 = 0
        if stype == SLICE_P:
            nl1 = 0
        cmds = []
        if stype != SLICE_I:
            for lst in ([0, 1] if stype == SLICE_B else [0]):
                mods = s.get("rplm%d" % lst, [])
                b.u(1, 1 if mods else 0)
                if mods:
                    for op, val in mods:
                        b.ue(op)
                        b.ue(val)
                        cmds.append((RCMD_RPLM_L0 + lst, op, val, 0))
                    b.ue(3)
        weights = None
        wp_mode = WP_DEFAULT
        if stype == SLICE_P and pps.get("wp"):
            wp_mode = WP_EXPLICIT
        if stype == SLICE_B and pps.get("wbp") == 1:
            wp_mode = WP_EXPLICIT
        if stype == SLICE_B and pps.get("wbp") == 2:
            wp_mode = WP_IMPLICIT
        if wp_mode == WP_EXPLICIT:
            ld, cd = s["denoms"]
            b.ue(ld)
            b.ue(cd)
            weights = []
            for lst, count in ((0, nl0), (1, nl1)):
                if lst == 1 and stype != SLICE_B:
                    break
                for idx in range(count):
                    lw = s["weights"].get((lst, idx, "l"))
                    cw = s["weights"].get((lst, idx, "c"))
                    entry = [1 << ld, 0, 1 << cd, 0, 1 << cd, 0]
                    b.u(1, 1 if lw else 0)
                    if lw:
                        b.se(lw[0])
                        b.se(lw[1])
                        entry[0:2] = lw
                    b.u(1, 1 if cw else 0)
                    if cw:
                        for pair in cw:
                            b.se(pair[0])
                            b.se(pair[1])
                        entry[2:6] = [cw[0][0], cw[0][1], cw[1][0], cw[1][1]]
                    weights.append((lst, idx, entry))
        if ref_idc:
            if idr:
                b.u(1, s.get("no_out", 0))
                b.u(1, s.get("ltr", 0))
            else:
                mm = s.get("mmco")
                b.u(1, 1 if mm else 0)
                if mm:
                    for op, a1, a2 in mm:
                        b.ue(op)
                        if op in (1, 3):
                            b.ue(a1)
                        if op == 2:
                            b.ue(a1)
                        if op in (3, 6):
                            b.ue(a2)
                        if op == 4:
                            b.ue(a1)
                        if op == 3:
                            cmds.append((RCMD_MMCO, op, a1, a2))
                        elif op == 6:
                            cmds.append((RCMD_MMCO, op, a2, 0))
                        elif op == 5:
                            cmds.append((RCMD_MMCO, op, 0, 0))
                        else:
                            cmds.append((RCMD_MMCO, op, a1, 0))
                    b.ue(0)
        cabac = pps.get("cabac", 0)
        init_idc = 0
        if cabac and stype != SLICE_I:
            init_idc = s.get("init_idc", 0)
            b.ue(init_idc)
        qp = pps.get("qp", 26) + s.get("qpd", 0)
        b.se(s.get("qpd", 0))
        dbf_idc, alpha, beta = s.get("dbf", (0, 0, 0))
        if pps.get("dbf", 1):
            b.ue(dbf_idc)
            if dbf_idc != 1:
                b.se(alpha)
                b.se(beta)
        header_bits = len(b.bits)
        if dry:
            return b
        data_start = len(b.bits)
        if cabac:
            while len(b.bits) % 8:
                b.bits.append(1)
        # Sparse payloads give long zero runs and many emulation-prevention bytes
        if payload is not None:
            for byte in payload:
                b.u(8, byte)
            payload_bits = 8 * len(payload)
        for _ in range(payload_bits if payload is None else 0):
            b.bits.append(1 if self.rng.randrange(density) == 0 else 0)
        # Payloads end on a one bit, so the stop bit is unambiguous
        if payload_bits:
            b.bits[-1] = 1
        data = b.bits[data_start:]
        b.trailing()
        rbsp = b.to_bytes() + b"\x00\x00" * zero_words
        if cut is not None:
            rbsp = rbsp[:cut]
        unit = nal(ref_idc, 5 if idr else 1, rbsp)
        if truncate is not None:
            unit = unit[:truncate]
        self.add(unit)
        if not expect:
            return header_bits
        t8 = pps.get("t8", 0)
        self.exp.append(
            "SLICE %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d"
            % (s.get("first_mb", 0), stype, idr, ref_idc, s.get("frame_num", 0),
               sps["w"], sps["h"], cabac, init_idc, qp, pps.get("cqo", 0),
               pps.get("cqo2", pps.get("cqo", 0)), t8, pps.get("cip", 0),
               s.get("direct_spatial", 1) if stype == SLICE_B else 0, sps.get("d8", 1),
               wp_mode, nl0, nl1, dbf_idc if pps.get("dbf", 1) else 0,
               2 * alpha if pps.get("dbf", 1) and dbf_idc != 1 else 0,
               2 * beta if pps.get("dbf", 1) and dbf_idc != 1 else 0,
               header_bits))
        for c in cmds:
            self.exp.append("CMD %d %d %d %d" % c)
        hexbits = "".join(str(x) for x in data)
        self.exp.append("DATA %d %s" % (len(data), hexbits if data else "-"))
        words = {}
        if weights:
            for lst, idx, e in weights:
                base = (SPW_WEIGHT_L1 if lst else SPW_WEIGHT_L0) + 2 * idx
                words[base] = ((e[3] & 255) << 17) | ((e[1] & 255) << 9) | \
                              (e[0] & 511)
                words[base + 1] = ((e[5] & 255) << 18) | ((e[4] & 511) << 9) | \
                                  (e[2] & 511)
        lists = resolve_lists(sps, pps)
        for i in range(8):
            r = raster(lists[i])
            base = SPW_SCALE4 + 4 * i if i < 6 else SPW_SCALE8 + 16 * (i - 6)
            for w in range(len(r) // 4):
                words[base + w] = r[4 * w] | (r[4 * w + 1] << 8) | \
                    (r[4 * w + 2] << 16) | (r[4 * w + 3] << 24)
        words[SPW_QPOFS] = ((pps.get("cqo2", pps.get("cqo", 0)) & 31) << 8) | \
            (pps.get("cqo", 0) & 31)
        crop = sps.get("crop")
        if crop:
            px = [2 * v for v in crop]
            words[SPW_CROP] = px[0] | (px[1] << 16)
            words[SPW_CROP_TB] = px[2] | (px[3] << 16)
        else:
            words[SPW_CROP] = 0
            words[SPW_CROP_TB] = 0
        words[SPW_WP] = (wp_mode << 19) | (nl1 << 13) | (nl0 << 7) | \
            ((s["denoms"][1] if weights else 0) << 3) | (s["denoms"][0] if weights else 0)
        for w in sorted(words):
            self.exp.append("SPW %d %08x" % (w, words[w] & 0xFFFFFFFF))
        return header_bits

    def job(self, eos=0, errors=0, mask=0xFFFF, failed=0):
        self.exp.append("END %x %x %d" % (errors, mask, failed))
        self.jobs.append((self.job_start, len(self.stream) - self.job_start, eos))
        self.job_start = len(self.stream)

    def write(self):
        os.makedirs(OUT, exist_ok=True)
        with open(os.path.join(OUT, self.name + ".hex"), "w") as f:
            f.write("// generated by dv/bsfe/gen_bsfe_cases.py\n")
            for byte in self.stream:
                f.write("%02x\n" % byte)
        with open(os.path.join(OUT, self.name + ".exp"), "w") as f:
            f.write("# generated by dv/bsfe/gen_bsfe_cases.py\n")
            jobs_iter = iter(self.jobs)
            for line in self.exp:
                if line.startswith("END"):
                    start, length, eos = next(jobs_iter)
                    f.write("JOB %d %d %d\n" % (start, length, eos))
                f.write(line + "\n")


def base_sps(**kw):
    p = dict(id=0, log2_fn=8, poc_type=0, log2_poc=8, num_ref=4, w=20, h=15)
    p.update(kw)
    return p


def case_basic():
    c = Case("basic", 1)
    rng = c.rng
    lists = [None] * 8
    lists[0] = [rng.randrange(4, 60) for _ in range(16)]
    lists[1] = None
    lists[2] = "default"
    lists[3] = [rng.randrange(4, 60) for _ in range(10)] + [33] * 6
    lists[6] = [rng.randrange(4, 80) for _ in range(64)]
    sps = base_sps(id=3, crop=[0, 4, 0, 6], vui=dict(reorder=2, dpb=4),
                   scaling=lists, profile=100, level=40)
    c.sps_nal(sps)
    plists = [None] * 8
    plists[4] = [rng.randrange(4, 60) for _ in range(16)]
    plists[7] = "default"
    c.pps_nal(dict(id=17, sps_id=3, cabac=1, nl0=2, nl1=1, wp=1, qp=30, cqo=-3,
                   cqo2=5, ext=1, t8=1, scaling=plists))
    c.pps_nal(dict(id=2, sps_id=3, cabac=0, nl0=3, qp=24, cqo=2, bottom=1))
    c.slice_nal(dict(pps=17, type=7, idr=1, idr_id=5, poc_lsb=0, qpd=-4,
                     dbf=(0, 3, -2), no_out=1), 900)
    c.job()
    # P slices: list modification, weights, marking, a long payload
    c.slice_nal(dict(pps=17, type=5, frame_num=1, poc_lsb=4, nl0=3,
                     rplm0=[(0, 2), (1, 0), (2, 7)], denoms=(5, 3),
                     weights={(0, 0, "l"): (40, -3), (0, 2, "c"): ((9, 1), (-7, 2))},
                     mmco=[(1, 3, 0), (2, 9, 0), (3, 1, 4), (4, 6, 0), (6, 0, 2)],
                     init_idc=2, qpd=3, dbf=(1, 0, 0)), 14000)
    c.slice_nal(dict(pps=2, type=0, frame_num=1, first_mb=150, poc_lsb=4,
                     dpb_bottom=-1, qpd=0, dbf=(2, -6, 6)), 3000, zero_words=40)
    c.job()
    c.slice_nal(dict(pps=2, type=0, frame_num=2, poc_lsb=8, ref_idc=0, qpd=1,
                     dbf=(0, 0, 0)), 0)
    c.job(eos=1)
    return c


def case_expg():
    c = Case("expg", 2)
    top = (1 << 31) - 1
    sps = base_sps(id=5, poc_type=1, onr=top, otb=-top, cycle=[-17], num_ref=2)
    c.sps_nal(sps)
    # 32 leading zeros in offset_for_top_to_bottom_field: refused, not stored
    bad = base_sps(id=6, poc_type=1, onr=1, otb_raw=(1 << 32) - 1, cycle=[1])
    c.sps_nal(bad, store=False)
    c.sps_nal(base_sps(id=7, poc_type=1, onr=-3, otb=2, cycle=[3, -1, 7, 100, -40, 9]))
    c.pps_nal(dict(id=0, sps_id=5))
    c.slice_nal(dict(pps=0, type=7, idr=1, dp0=-5), 40)
    c.job(errors=(1 << ERR_SYNTAX) | (1 << ERR_HEADER))
    return c


def case_cycle():
    # POC cycles of 255 entries beside scaling lists and without them, and
    # cycles longer than the 14 beats of the scaling lists
    c = Case("cycle", 10)
    rng = c.rng
    lists = [[rng.randrange(4, 60) for _ in range(16 if i < 6 else 64)] for i in range(8)]

    def cycle(count):
        return [rng.randrange(-5000, 5000) for _ in range(count)]

    c.sps_nal(base_sps(id=3, poc_type=1, onr=-2, otb=1, cycle=cycle(255), scaling=lists))
    c.sps_nal(base_sps(id=4, poc_type=1, onr=5, otb=0, cycle=cycle(255)))
    c.sps_nal(base_sps(id=9, poc_type=1, cycle=cycle(57)))
    c.sps_nal(base_sps(id=10, poc_type=1, cycle=cycle(2), scaling=lists))
    c.sps_nal(base_sps(id=12, poc_type=1, onr=1, otb=3, cycle=cycle(130)))
    c.pps_nal(dict(id=0, sps_id=3))
    c.slice_nal(dict(pps=0, type=7, idr=1), 2000)
    c.job()
    return c


def case_filler():
    c = Case("filler", 3)
    sps = base_sps(id=0, poc_type=2)
    c.sps_nal(sps)
    c.pps_nal(dict(id=0, sps_id=0, cabac=1))
    c.raw(nal(0, 9, bytes([0xF0])))
    c.raw(nal(0, 12, b"\xff" * 12000 + b"\x80"))
    c.raw(nal(0, 6, bytes(c.rng.randrange(256) for _ in range(300)) + b"\x80"))
    c.slice_nal(dict(pps=0, type=7, idr=1), 2000, zero_words=3000)
    c.job()
    return c


def case_errors():
    c = Case("errors", 4)
    sps = base_sps(id=1)
    c.sps_nal(sps)
    c.pps_nal(dict(id=1, sps_id=1))
    # PPS naming an SPS id never sent
    c.pps_nal(dict(id=9, sps_id=30))
    c.slice_nal(dict(pps=9, type=7, idr=1), 64, expect=False)
    # Truncated slice header
    c.sps[1] = sps
    c.slice_nal(dict(pps=1, type=7, idr=1, idr_id=3000), 0, truncate=6, expect=False)
    # Slice start beyond the picture
    c.slice_nal(dict(pps=1, type=7, idr=1, first_mb=300), 16, expect=False)
    c.slice_nal(dict(pps=1, type=7, idr=1, first_mb=2), 48)
    # A slice that starts before the previous one is dropped
    c.slice_nal(dict(pps=1, type=7, idr=1, first_mb=1), 24, expect=False)
    c.slice_nal(dict(pps=1, type=7, idr=1, first_mb=40), 24)
    c.job(errors=(1 << ERR_HEADER) | (1 << ERR_SLICE_ORDER),
          mask=(1 << ERR_HEADER) | (1 << ERR_SLICE_ORDER))
    return c


def case_ep():
    c = Case("ep", 5)
    sps = base_sps(id=2, poc_type=2)
    c.sps_nal(sps)
    c.pps_nal(dict(id=4, sps_id=2, cabac=0))
    c.pps_nal(dict(id=5, sps_id=2, cabac=1))
    c.slice_nal(dict(pps=4, type=7, idr=1), 24000, density=60)
    c.slice_nal(dict(pps=5, type=7, idr=1, first_mb=100), 30000, density=200, zero_words=500)
    c.slice_nal(dict(pps=4, type=7, idr=1, first_mb=200), 8000, density=9)
    c.job()
    unit = bytes(c.stream)
    eps = [i for i in range(2, len(unit)) if unit[i] == 3 and unit[i - 1] == 0 and unit[i - 2] == 0]
    edge = [i for i in eps if i % 128 in (0, 1, 127)]
    c.exp.insert(0, "# %d emulation-prevention bytes, %d next to a 128-byte burst edge"
                 % (len(eps), len(edge)))
    return c


def case_crop():
    c = Case("crop", 6)
    # 4096x2304 with a left crop of 6 pixels and right and bottom crops past 255
    sps = base_sps(id=4, poc_type=2, w=256, h=144, crop=[3, 150, 1, 140], level=52)
    c.sps_nal(sps)
    c.pps_nal(dict(id=3, sps_id=4))
    c.slice_nal(dict(pps=3, type=7, idr=1), 64)
    c.job()
    return c


def case_dense():
    # Long CABAC slices of random bits, for the bit rate of slice data
    c = Case("dense", 6)
    sps = base_sps(id=0, poc_type=2)
    c.sps_nal(sps)
    c.pps_nal(dict(id=0, sps_id=0, cabac=1))
    c.slice_nal(dict(pps=0, type=7, idr=1), 160000)
    c.slice_nal(dict(pps=0, type=7, idr=1, first_mb=150), 96000, zero_words=20)
    c.job()
    return c


def case_dense_cavlc():
    # The same for CAVLC slices, whose data passes the filter a byte a cycle
    c = Case("dense_cavlc", 8)
    sps = base_sps(id=0, poc_type=2)
    c.sps_nal(sps)
    c.pps_nal(dict(id=0, sps_id=0, cabac=0))
    c.slice_nal(dict(pps=0, type=7, idr=1), 160000)
    c.slice_nal(dict(pps=0, type=7, idr=1, first_mb=150), 96000)
    c.job()
    return c


def ep_payload(rng, count, step):
    # Three zero bytes and a byte of 0 to 3 every step bytes, so that the
    # prevention bytes fall at every offset of a beat and of a burst
    data = bytearray()
    for i in range(count):
        data += bytes(rng.randrange(1, 256) for _ in range(step))
        data += bytes([0, 0, rng.randrange(4)])
        if i % 5 == 0:
            data += bytes([0, 0, 0, 0])
    data += bytes([0x5A])
    return bytes(data)


def case_ep_align():
    c = Case("ep_align", 7)
    sps = base_sps(id=1, poc_type=2)
    c.sps_nal(sps)
    c.pps_nal(dict(id=0, sps_id=1, cabac=1))
    c.pps_nal(dict(id=1, sps_id=1, cabac=0))
    rng = c.rng
    for k, step in enumerate((0, 1, 2, 5, 13)):
        c.slice_nal(dict(pps=k % 2, type=7, idr=1, first_mb=20 * k), 0,
                    payload=ep_payload(rng, 300, step), zero_words=3 * (1 - k % 2))
    c.job()
    unit = bytes(c.stream)
    eps = [i for i in range(2, len(unit)) if unit[i] == 3 and unit[i - 1] == 0 and unit[i - 2] == 0]
    beat = sorted(set(i % 16 for i in eps))
    c.exp.insert(0, "# %d emulation-prevention bytes at %d of 16 beat offsets"
                 % (len(eps), len(beat)))
    return c


def cut_bytes(b, field, mode):
    """RBSP bytes to keep for a cut of the given mode at one field, or None.

    "inside" puts a byte boundary inside the field after one of its one
    bits, so the element starts before the stop bit and runs past the last
    byte. "start" puts it at the first bit of the field, and "last" one bit
    before the end of the header, with a one bit of the last field kept.
    "whole" keeps every bit of a header or set that ends on a one bit at a
    byte boundary, so that bit stands as the stop bit. The last kept byte
    must not be zero, because trailing zero bytes are not part of the
    unit."""
    _, start, end = field
    if mode == "inside":
        cuts = [k for k in range(start // 8 + 1, (end - 1) // 8 + 1) if 1 in b.bits[start:8 * k]]
    elif mode == "start":
        cuts = [start // 8] if start % 8 == 0 else []
    elif mode == "whole":
        size = len(b.bits)
        cuts = [size // 8] if size % 8 == 0 and b.bits[-1] == 1 else []
    else:
        size = len(b.bits)
        cuts = [size // 8] if size % 8 == 1 and 1 in b.bits[start:size - 1] else []
    for k in cuts:
        if k > 0 and any(b.bits[8 * k - 8:8 * k]):
            return k
    return None


def nth(kind, index):
    return lambda fields: [f for f in fields if f[0] == kind][index]


def case_cut_header():
    # Slice headers cut inside each kind of element and in their last bit,
    # each in a job of its own. The first_mb_in_slice or nal_ref_idc of a
    # slice moves its fields against the byte boundaries until the cut falls
    # as asked.
    c = Case("cut_header", 11)
    c.sps_nal(base_sps(id=0))
    c.pps_nal(dict(id=174, sps_id=0))
    c.pps_nal(dict(id=75, sps_id=0, cabac=1))
    c.pps_nal(dict(id=3, sps_id=0, dbf=0))
    p_slice = dict(pps=174, type=0, frame_num=0xA5, poc_lsb=0x3C, qpd=2, dbf=(0, 2, -3))
    align = [dict(first_mb=fm, ref_idc=r) for r in (2, 0) for fm in range(100)]
    cuts = [
        ("first_mb_in_slice ue(v)", dict(p_slice), nth("ue", 0), "inside",
         [dict(first_mb=fm) for fm in range(200, 300)]),
        ("slice_type ue(v)", dict(p_slice, type=5), nth("ue", 1), "inside", align),
        ("pic_parameter_set_id ue(v)", dict(p_slice), nth("ue", 2), "inside", align),
        ("idr_pic_id ue(v) of 16 leading zeros", dict(pps=174, type=7, idr=1, idr_id=65535, poc_lsb=0x3C),
         nth("ue", 3), "inside", align[:100]),
        ("cabac_init_idc ue(v)", dict(p_slice, pps=75, init_idc=2), nth("ue", 3), "inside", align),
        ("frame_num u(8)", dict(p_slice), nth("u", 0), "inside", align),
        ("pic_order_cnt_lsb u(8)", dict(p_slice), nth("u", 1), "inside", align),
        ("slice_qp_delta se(v)", dict(p_slice, qpd=13), nth("se", 0), "inside", align),
        ("slice_beta_offset_div2 se(v)", dict(p_slice, dbf=(0, 1, -5)), nth("se", 2), "inside",
         align),
        ("ref_pic_list_modification_flag_l0", dict(p_slice), nth("flag", 1), "start", align),
        ("no_output_of_prior_pics_flag", dict(pps=174, type=7, idr=1, idr_id=9, poc_lsb=0x3C), nth("flag", 0),
         "start", align[:100]),
        ("last bit, CAVLC", dict(p_slice), None, "last", align),
        ("last bit, CABAC", dict(p_slice, pps=75, init_idc=1), None, "last", align),
        ("last bit, no deblocking fields", dict(p_slice, pps=3, qpd=-5), None, "last", align),
        ("last one bit as the stop bit", dict(p_slice), None, "whole", align),
    ]
    for name, s, pick, mode, knobs in cuts:
        for knob in knobs:
            t = dict(s, **knob)
            b = c.slice_nal(t, 0, dry=True)
            field = b.fields[-1] if pick is None else pick(b.fields)
            keep = cut_bytes(b, field, mode)
            if keep is not None:
                break
        else:
            raise ValueError("no cut of " + name)
        c.exp.append("# %s: element at bit %d to %d, %d of %d header bits kept"
                     % (name, field[1], field[2], 8 * keep, len(b.bits)))
        c.slice_nal(t, 0, cut=keep, expect=False)
        c.job(errors=(1 << ERR_TRUNCATED) | (1 << ERR_HEADER))
    return c


def case_cut_psets():
    # Parameter sets cut inside an element are dropped with ERROR bit 4 alone
    c = Case("cut_psets", 12)
    sps = base_sps(id=0)
    c.sps_nal(sps)
    c.pps_nal(dict(id=1, sps_id=0))
    sets = [
        ("PPS", "second_chroma_qp_index_offset se(v)", dict(sps_id=0, ext=1, t8=1, cqo=2, cqo2=-9),
         nth("se", 3), "inside"),
        ("PPS", "num_ref_idx_l0_default_active_minus1 ue(v)", dict(sps_id=0, nl0=9), nth("ue", 3),
         "inside"),
        ("SPS", "max_dec_frame_buffering ue(v)", base_sps(vui=dict(reorder=2, dpb=12)), None,
         "inside"),
        ("SPS", "pic_width_in_mbs_minus1 ue(v)", base_sps(w=120), nth("ue", 7), "inside"),
        ("PPS", "its last one bit as the stop bit",
         dict(sps_id=0, ext=1, cqo2=-1, scaling=[None] * 5 + ["default"]), None, "whole"),
    ]
    for kind, name, p, pick, mode in sets:
        for ident in range(2, 32):
            q = dict(p, id=ident)
            b = write_pps(q, fields=True) if kind == "PPS" else write_sps(q, fields=True)
            field = b.fields[-1] if pick is None else pick(b.fields)
            keep = cut_bytes(b, field, mode)
            if keep is not None:
                break
        else:
            raise ValueError("no cut of " + name)
        c.exp.append("# %s %d cut in %s: element at bit %d to %d, %d of %d bits kept"
                     % (kind, ident, name, field[1], field[2], 8 * keep, len(b.bits)))
        if kind == "PPS":
            c.pps_cut(q, keep)
        else:
            c.sps_cut(q, keep)
        c.job(errors=1 << ERR_HEADER)
    return c


def main():
    for case in (case_basic(), case_expg(), case_filler(), case_errors(), case_ep(),
                 case_dense(), case_dense_cavlc(), case_ep_align(), case_crop(), case_cycle(),
                 case_cut_header(), case_cut_psets()):
        case.write()
    return 0


if __name__ == "__main__":
    sys.exit(main())
