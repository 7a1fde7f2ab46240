# ===========================================================================
# slice.py : slice header
# ===========================================================================

from .bitstream import StreamError

SLICE_P = 0
SLICE_B = 1
SLICE_I = 2
SLICE_NAMES = ('SLICE_P', 'SLICE_B', 'SLICE_I')

# slice_type % 5 to the hv_pkg slice_type_e value
_TYPE_MAP = {0: SLICE_P, 1: SLICE_B, 2: SLICE_I}


class SliceHeader:
    def __init__(self, reader, nal, sps_table, pps_table):
        self.nal_ref_idc = nal.nal_ref_idc
        self.idr = nal.nal_unit_type == 5
        self.first_mb = reader.ue()
        coded_type = reader.ue()
        if coded_type > 9 or coded_type % 5 not in _TYPE_MAP:
            raise StreamError('slice_type not decoded (SP or SI)')
        self.slice_type = _TYPE_MAP[coded_type % 5]
        self.pps_id = reader.ue()
        if self.pps_id not in pps_table:
            raise StreamError('slice names an undefined PPS')
        pps = pps_table[self.pps_id]
        sps = sps_table[pps.sps_id]
        self.pps = pps
        self.sps = sps
        if self.first_mb >= sps.width_mbs * sps.height_mbs:
            raise StreamError('first_mb_in_slice out of range')
        self.frame_num = reader.u(sps.log2_max_frame_num)
        self.idr_pic_id = reader.ue() if self.idr else 0
        self.poc_lsb = 0
        self.delta_poc_bottom = 0
        self.delta_poc = [0, 0]
        if sps.poc_type == 0:
            self.poc_lsb = reader.u(sps.log2_max_poc_lsb)
            if pps.bottom_field_poc_present:
                self.delta_poc_bottom = reader.se()
        if sps.poc_type == 1 and not sps.delta_always_zero:
            self.delta_poc[0] = reader.se()
            if pps.bottom_field_poc_present:
                self.delta_poc[1] = reader.se()
        if pps.redundant_pic_cnt_present:
            if reader.ue() != 0:
                raise StreamError('redundant pictures are not decoded')
        self.direct_spatial = 0
        if self.slice_type == SLICE_B:
            self.direct_spatial = reader.u(1)
        self.num_ref_l0 = pps.num_ref_l0
        self.num_ref_l1 = pps.num_ref_l1
        if self.slice_type in (SLICE_P, SLICE_B):
            if reader.u(1):
                self.num_ref_l0 = reader.ue() + 1
                if self.slice_type == SLICE_B:
                    self.num_ref_l1 = reader.ue() + 1
        if self.num_ref_l0 > 32 or self.num_ref_l1 > 32:
            raise StreamError('num_ref_idx_active out of range')
        if self.slice_type == SLICE_I:
            self.num_ref_l0 = 0
        if self.slice_type != SLICE_B:
            self.num_ref_l1 = 0

        # Reference list modification
        self.rplm = [[], []]
        for lst in range(2 if self.slice_type == SLICE_B else 1):
            if self.slice_type == SLICE_I:
                break
            if reader.u(1):
                while True:
                    op = reader.ue()
                    if op == 3:
                        break
                    if op > 3:
                        raise StreamError('modification_of_pic_nums_idc out of range')
                    self.rplm[lst].append((op, reader.ue()))

        # Prediction weight table
        self.wp_mode = 0
        self.luma_log2_denom = 0
        self.chroma_log2_denom = 0
        self.weights = [[], []]
        explicit = (pps.weighted_pred and self.slice_type == SLICE_P) or \
            (pps.weighted_bipred_idc == 1 and self.slice_type == SLICE_B)
        if pps.weighted_bipred_idc == 2 and self.slice_type == SLICE_B:
            self.wp_mode = 2
        if explicit:
            self.wp_mode = 1
            self.luma_log2_denom = reader.ue()
            self.chroma_log2_denom = reader.ue()
            if self.luma_log2_denom > 7 or self.chroma_log2_denom > 7:
                raise StreamError('log2_weight_denom out of range')
            counts = (self.num_ref_l0, self.num_ref_l1)
            for lst in range(2 if self.slice_type == SLICE_B else 1):
                for _ in range(counts[lst]):
                    luma = (1 << self.luma_log2_denom, 0)
                    chroma = [(1 << self.chroma_log2_denom, 0)] * 2
                    if reader.u(1):
                        luma = (reader.se(), reader.se())
                    if reader.u(1):
                        chroma = [(reader.se(), reader.se()) for _ in range(2)]
                    self.weights[lst].append((luma, chroma[0], chroma[1]))

        # Decoded reference picture marking
        self.no_output_of_prior_pics = 0
        self.long_term_reference = 0
        self.adaptive_marking = 0
        self.mmco = []
        if self.nal_ref_idc:
            if self.idr:
                self.no_output_of_prior_pics = reader.u(1)
                self.long_term_reference = reader.u(1)
            else:
                self.adaptive_marking = reader.u(1)
                if self.adaptive_marking:
                    while True:
                        op = reader.ue()
                        if op == 0:
                            break
                        if op > 6:
                            raise StreamError('memory_management_control_operation out of range')
                        arg1 = reader.ue() if op in (1, 2, 3, 6, 4) else 0
                        arg2 = 0
                        if op == 3:
                            arg2 = reader.ue()
                        if op in (4, 6):
                            arg2, arg1 = arg1, 0
                        self.mmco.append((op, arg1, arg2))

        self.cabac_init_idc = 0
        if pps.cabac and self.slice_type != SLICE_I:
            self.cabac_init_idc = reader.ue()
            if self.cabac_init_idc > 2:
                raise StreamError('cabac_init_idc out of range')
        self.slice_qp = pps.pic_init_qp + reader.se()
        if not 0 <= self.slice_qp <= 51:
            raise StreamError('SliceQPY out of range')
        self.dbf_idc = 0
        self.alpha_off = 0
        self.beta_off = 0
        if pps.dbf_control_present:
            self.dbf_idc = reader.ue()
            if self.dbf_idc > 2:
                raise StreamError('disable_deblocking_filter_idc out of range')
            if self.dbf_idc != 1:
                self.alpha_off = 2 * reader.se()
                self.beta_off = 2 * reader.se()
                if abs(self.alpha_off) > 12 or abs(self.beta_off) > 12:
                    raise StreamError('slice filter offset out of range')
        self.data_pos = reader.pos
