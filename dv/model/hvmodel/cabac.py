# ===========================================================================
# cabac.py : CABAC decoding engine and binarizations
# ===========================================================================

from . import tables
from .bitstream import StreamError
from .cabac_init import MN

# ---------------------------------------------------------------------------
# Context offsets (clause 9.3.3.1, Tables 9-34 and 9-40)
# ---------------------------------------------------------------------------

CTX_MB_TYPE_I = 3
CTX_MB_SKIP_P = 11
CTX_MB_TYPE_P = 14
CTX_MB_TYPE_P_INTRA = 17
CTX_SUB_MB_TYPE_P = 21
CTX_MB_TYPE_B = 27
CTX_MB_TYPE_B_INTRA = 32
CTX_SUB_MB_TYPE_B = 36
CTX_MVD = (40, 47)
CTX_REF_IDX = 54
CTX_QP_DELTA = 60
CTX_CHROMA_PRED = 64
CTX_PREV_INTRA = 68
CTX_REM_INTRA = 69
CTX_CBP_LUMA = 73
CTX_CBP_CHROMA = 77
CTX_CBF = 85
CTX_TERMINATE = 276
CTX_T8X8 = 399

CAT_LUMA_DC = 0
CAT_LUMA_AC = 1
CAT_LUMA_4X4 = 2
CAT_CHROMA_DC = 3
CAT_CHROMA_AC = 4
CAT_LUMA_8X8 = 5
CAT_NAMES = ('CAT_LUMA_DC', 'CAT_LUMA_AC', 'CAT_LUMA_4X4', 'CAT_CHROMA_DC',
             'CAT_CHROMA_AC', 'CAT_LUMA_8X8')

CBF_OFS = (0, 4, 8, 12, 16)
SIG_OFS = (0, 15, 29, 44, 47)
ABS_OFS = (0, 10, 20, 30, 39)

# levelListIdx to ctxIdxInc for frame coded 8x8 blocks, Table 9-43
SIG8_INC = (
    0, 1, 2, 3, 4, 5, 5, 4, 4, 3, 3, 4, 4, 4, 5, 5,
    4, 4, 4, 4, 3, 3, 6, 7, 7, 7, 8, 9, 10, 9, 8, 7,
    7, 6, 11, 12, 13, 11, 6, 7, 8, 9, 14, 10, 9, 8, 6, 11,
    12, 13, 11, 6, 9, 14, 10, 9, 11, 12, 13, 11, 14, 10, 12,
)
LAST8_INC = (
    0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
    2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2,
    3, 3, 3, 3, 3, 3, 3, 3, 4, 4, 4, 4, 4, 4, 4, 4,
    5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8,
)


def scan_positions(cat):
    """Raster index within the block for each coefficient of a category."""
    if cat == CAT_LUMA_DC:
        return tuple(16 * _dc_block(raster) for raster in tables.ZIGZAG4)
    if cat == CAT_CHROMA_DC:
        return (0, 16, 32, 48)
    if cat in (CAT_LUMA_AC, CAT_CHROMA_AC):
        return tables.ZIGZAG4[1:]
    if cat == CAT_LUMA_8X8:
        return tables.ZIGZAG8
    return tables.ZIGZAG4


def _dc_block(raster):
    row, col = raster >> 2, raster & 3
    return 8 * (row >> 1) + 4 * (col >> 1) + 2 * (row & 1) + (col & 1)


SCAN = tuple(scan_positions(cat) for cat in range(6))


class Cabad:
    """Arithmetic decoder and element binarizations, as the CABAD sees them."""

    def __init__(self):
        self.state = [0] * 1024
        self.mps = [0] * 1024
        self.reader = None
        self.range = 0
        self.offset = 0

    # -----------------------------------------------------------------------
    # Initialization
    # -----------------------------------------------------------------------

    def init_contexts(self, slice_type, init_idc, slice_qp):
        column = 0 if slice_type == 2 else 1 + init_idc
        qp = max(0, min(51, slice_qp))
        for ctx, row in enumerate(MN):
            m, n = row[2 * column], row[2 * column + 1]
            pre = max(1, min(126, ((m * qp) >> 4) + n))
            if pre <= 63:
                self.state[ctx], self.mps[ctx] = 63 - pre, 0
            else:
                self.state[ctx], self.mps[ctx] = pre - 64, 1
        self.state[CTX_TERMINATE], self.mps[CTX_TERMINATE] = 63, 0

    def init_engine(self, reader):
        self.reader = reader
        self.range = 510
        self.offset = reader.u(9)
        if self.offset >= 510:
            raise StreamError('codIOffset 510 or 511 at initialization')

    # -----------------------------------------------------------------------
    # Engine
    # -----------------------------------------------------------------------

    def decision(self, ctx):
        state = self.state[ctx]
        lps = tables.RANGE_LPS[state][(self.range >> 6) & 3]
        self.range -= lps
        if self.offset >= self.range:
            value = 1 - self.mps[ctx]
            self.offset -= self.range
            self.range = lps
            if state == 0:
                self.mps[ctx] = 1 - self.mps[ctx]
            self.state[ctx] = tables.TRANS_LPS[state]
        else:
            value = self.mps[ctx]
            self.state[ctx] = min(state + 1, 62)
        while self.range < 256:
            self.range <<= 1
            self.offset = (self.offset << 1) | self.reader.bit()
        return value

    def bypass(self):
        self.offset = (self.offset << 1) | self.reader.bit()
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
            self.offset = (self.offset << 1) | self.reader.bit()
        return 0

    # -----------------------------------------------------------------------
    # Macroblock level elements
    # -----------------------------------------------------------------------

    def mb_skip(self, slice_type, ctx_inc):
        return self.decision((CTX_MB_SKIP_P if slice_type == 0 else 24) + ctx_inc)

    def _mb_type_i(self, base, ctx_inc, prefix_ctx):
        if self.decision(base + ctx_inc) == 0:
            return 0
        if self.terminate():
            return 25
        # In P slices the suffix uses its own increments
        step = (3, 4, 5, 6, 7) if prefix_ctx else (1, 2, 2, 3, 3)
        luma = self.decision(base + step[0])
        chroma = self.decision(base + step[1])
        if chroma:
            chroma += self.decision(base + step[2])
        mode = self.decision(base + step[3]) << 1
        mode |= self.decision(base + step[4])
        return 1 + mode + 4 * chroma + 12 * luma

    def mb_type(self, slice_type, ctx_inc):
        if slice_type == 2:
            return self._mb_type_i(CTX_MB_TYPE_I, ctx_inc, True)
        if slice_type == 0:
            if self.decision(CTX_MB_TYPE_P) == 0:
                if self.decision(CTX_MB_TYPE_P + 1) == 0:
                    return 3 * self.decision(CTX_MB_TYPE_P + 2)
                return 1 if self.decision(CTX_MB_TYPE_P + 3) else 2
            return 5 + self._mb_type_i(CTX_MB_TYPE_P_INTRA, 0, False)
        return self._mb_type_b(ctx_inc)

    def _mb_type_b(self, ctx_inc):
        base = CTX_MB_TYPE_B
        if not self.decision(base + ctx_inc):
            return 0
        if not self.decision(base + 3):
            return 1 + self.decision(base + 5)
        bits = self.decision(base + 4) << 3
        for shift in (2, 1, 0):
            bits |= self.decision(base + 5) << shift
        if bits < 8:
            return bits + 3
        if bits == 13:
            return 23 + self._mb_type_i(CTX_MB_TYPE_B_INTRA, 0, False)
        if bits == 14:
            return 11
        if bits == 15:
            return 22
        return ((bits << 1) | self.decision(base + 5)) - 4

    def _sub_mb_type_b(self):
        if not self.decision(CTX_SUB_MB_TYPE_B):
            return 0
        if not self.decision(CTX_SUB_MB_TYPE_B + 1):
            return 1 + self.decision(CTX_SUB_MB_TYPE_B + 3)
        value = 3
        if self.decision(CTX_SUB_MB_TYPE_B + 2):
            if self.decision(CTX_SUB_MB_TYPE_B + 3):
                return 11 + self.decision(CTX_SUB_MB_TYPE_B + 3)
            value += 4
        value += 2 * self.decision(CTX_SUB_MB_TYPE_B + 3)
        return value + self.decision(CTX_SUB_MB_TYPE_B + 3)

    def sub_mb_type(self, slice_type):
        if slice_type == 1:
            return self._sub_mb_type_b()
        if self.decision(CTX_SUB_MB_TYPE_P):
            return 0
        if self.decision(CTX_SUB_MB_TYPE_P + 1) == 0:
            return 1
        return 2 if self.decision(CTX_SUB_MB_TYPE_P + 2) else 3

    def ref_idx(self, ctx_inc):
        value = 0
        ctx = CTX_REF_IDX + ctx_inc
        while self.decision(ctx):
            value += 1
            ctx = CTX_REF_IDX + (4 if value == 1 else 5)
            if value > 31:
                raise StreamError('ref_idx beyond 31')
        return value

    def mvd(self, comp, ctx_inc):
        base = CTX_MVD[comp]
        if not self.decision(base + ctx_inc):
            return 0
        prefix = 1
        while prefix < 9 and self.decision(base + (3, 4, 5, 6, 6, 6, 6, 6)[prefix - 1]):
            prefix += 1
        value = prefix
        if prefix >= 9:
            k = 3
            while self.bypass():
                value += 1 << k
                k += 1
                if k > 24:
                    raise StreamError('mvd suffix too long')
            while k:
                k -= 1
                value += self.bypass() << k
        return -value if self.bypass() else value

    def cbp(self, aux):
        cond_a = [aux & 1, (aux >> 1) & 1]
        cond_b = [(aux >> 2) & 1, (aux >> 3) & 1]
        luma = 0
        for b8 in range(4):
            if b8 & 1:
                flag_a = 0 if (luma >> (b8 - 1)) & 1 else 1
            else:
                flag_a = cond_a[b8 >> 1]
            if b8 & 2:
                flag_b = 0 if (luma >> (b8 - 2)) & 1 else 1
            else:
                flag_b = cond_b[b8]
            luma |= self.decision(CTX_CBP_LUMA + flag_a + 2 * flag_b) << b8
        chroma = 0
        inc = ((aux >> 4) & 1) + 2 * ((aux >> 5) & 1)
        if self.decision(CTX_CBP_CHROMA + inc):
            inc = ((aux >> 6) & 1) + 2 * ((aux >> 7) & 1) + 4
            chroma = 1 + self.decision(CTX_CBP_CHROMA + inc)
        return luma | (chroma << 4)

    def qp_delta(self, ctx_inc):
        if not self.decision(CTX_QP_DELTA + ctx_inc):
            return 0
        count = 1
        ctx = CTX_QP_DELTA + 2
        while self.decision(ctx):
            count += 1
            ctx = CTX_QP_DELTA + 3
            if count > 52:
                raise StreamError('mb_qp_delta beyond its range')
        value = (count + 1) // 2 if count & 1 else -(count // 2)
        if value < -26 or value > 25:
            raise StreamError('mb_qp_delta beyond its range')
        return value

    def prev_intra(self):
        return self.decision(CTX_PREV_INTRA)

    def rem_intra(self):
        value = 0
        for bit in range(3):
            value |= self.decision(CTX_REM_INTRA) << bit
        return value

    def chroma_pred(self, ctx_inc):
        if not self.decision(CTX_CHROMA_PRED + ctx_inc):
            return 0
        if not self.decision(CTX_CHROMA_PRED + 3):
            return 1
        return 2 + self.decision(CTX_CHROMA_PRED + 3)

    def t8x8(self, ctx_inc):
        return self.decision(CTX_T8X8 + ctx_inc)

    def end_of_slice(self):
        return self.terminate()

    # -----------------------------------------------------------------------
    # Residual block
    # -----------------------------------------------------------------------

    def residual(self, cat, ctx_inc, coef_base, max_coeff, coef):
        """Decode one block; return (coded_block_flag, [(idx, level)])."""
        if cat != CAT_LUMA_8X8:
            if not self.decision(CTX_CBF + CBF_OFS[cat] + ctx_inc):
                return 0, []
        if cat == CAT_LUMA_8X8:
            sig_base, last_base, abs_base = 402, 417, 426
        else:
            sig_base = 105 + SIG_OFS[cat]
            last_base = 166 + SIG_OFS[cat]
            abs_base = 227 + ABS_OFS[cat]
        significant = []
        count = max_coeff
        index = 0
        ended = False
        while index < count - 1:
            if cat == CAT_LUMA_8X8:
                sig_inc, last_inc = SIG8_INC[index], LAST8_INC[index]
            elif cat == CAT_CHROMA_DC:
                sig_inc = last_inc = min(index, 2)
            else:
                sig_inc = last_inc = index
            if self.decision(sig_base + sig_inc):
                significant.append(index)
                if self.decision(last_base + last_inc):
                    ended = True
                    break
            index += 1
        if not ended:
            significant.append(count - 1)

        levels = []
        greater = 0
        equal = 0
        gt_limit = 3 if cat == CAT_CHROMA_DC else 4
        for index in reversed(significant):
            inc = 0 if greater else min(4, 1 + equal)
            prefix = self.decision(abs_base + inc)
            if prefix:
                inc = 5 + min(gt_limit, greater)
                while prefix < 14 and self.decision(abs_base + inc):
                    prefix += 1
            value = prefix
            if prefix >= 14:
                k = 0
                while self.bypass():
                    value += 1 << k
                    k += 1
                    if k > 24:
                        raise StreamError('coeff_abs_level_minus1 suffix too long')
                while k:
                    k -= 1
                    value += self.bypass() << k
            level = value + 1
            if level == 1:
                equal += 1
            else:
                greater += 1
            if self.bypass():
                level = -level
            levels.append((index, level))

        pairs = []
        scan = SCAN[cat]
        for index, level in reversed(levels):
            position = coef_base + scan[index]
            coef[position] = level
            pairs.append((position, level))
        return 1, pairs
