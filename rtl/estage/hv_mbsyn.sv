// ============================================================================
// hv_mbsyn.sv : macroblock layer syntax decoder
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Configuration and control
  input  logic [7:0]            switch_n_i,
  input  logic [AXI_ADDR_W-1:0] work_base_i,
  input  logic                  stop_i,
  input  logic                  hold_i,
  input  logic [CTX_W-1:0]      ctx_i,

  // Slices from the front end
  input  logic                  slice_valid_i,
  output logic                  slice_ready_o,
  input  slice_hdr_t            slice_i,
  output logic                  pic_start_o,
  output logic                  slice_end_o,
  output logic                  slice_err_o,
  output logic [MBADDR_W-1:0]   slice_last_mb_o,
  output logic                  err_valid_o,
  output logic [ERR_W-1:0]      err_o,

  // Switch points
  output logic                  sp_valid_o,
  output sp_kind_e              sp_kind_o,
  input  logic                  sp_ack_i,
  input  logic                  sp_yield_i,
  output logic                  parked_o,

  // Save and restore
  input  logic                  save_req_i,
  output logic                  save_done_o,
  input  logic                  restore_req_i,
  output logic                  restore_done_o,
  input  logic                  resume_tag_valid_i,
  input  logic [SP_TAG_W-1:0]   resume_tag_i,
  output slice_hdr_t            cur_hdr_o,

  output logic                  sv_req_valid_o,
  input  logic                  sv_req_ready_i,
  output mem_req_t              sv_req_o,
  input  logic                  sv_rsp_valid_i,
  output logic                  sv_rsp_ready_o,
  input  mem_rsp_t              sv_rsp_i,
  output logic                  sv_wreq_valid_o,
  input  logic                  sv_wreq_ready_i,
  output mem_req_t              sv_wreq_o,
  output logic                  sv_wdat_valid_o,
  input  logic                  sv_wdat_ready_i,
  output mem_wdat_t             sv_wdat_o,
  input  logic                  sv_wrsp_valid_i,
  output logic                  sv_wrsp_ready_o,
  input  mem_wrsp_t             sv_wrsp_i,

  // Bit reader
  input  logic                  br_valid_i,
  input  br_view_t              br_view_i,
  output logic                  br_take_o,
  output logic [5:0]            br_count_o,

  // CABAD
  output logic                  se_req_valid_o,
  input  logic                  se_req_ready_i,
  output se_req_t               se_req_o,
  input  logic                  se_rsp_valid_i,
  input  se_rsp_t               se_rsp_i,

  // CAVLC residual
  output logic                  res_req_valid_o,
  input  logic                  res_req_ready_i,
  output cavlc_req_t            res_req_o,
  input  logic                  res_rsp_valid_i,
  input  cavlc_rsp_t            res_rsp_i,

  // I_PCM samples and coefficient slots
  output logic                  pcm_wr_valid_o,
  input  logic                  pcm_wr_ready_i,
  output coef_wr_t              pcm_wr_o,
  input  logic                  coef_room_i,
  output logic                  coef_commit_o,
  output logic                  coef_discard_o,

  // Above neighbours
  output logic                  above_start_valid_o,
  output above_start_t          above_start_o,
  input  logic                  above_valid_i,
  output logic                  above_ready_o,
  input  above_win_t            above_i,

  // Records to the motion-vector predictor
  output logic                  syn_valid_o,
  input  logic                  syn_ready_i,
  output mb_syn_t               syn_o,
  output above_win_t            syn_above_o,
  output syn_edge_t             syn_edge_o,
  output slice_hdr_t            syn_hdr_o,

  output logic                  busy_o
);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_SLICE,
    ST_GAP,
    ST_CINIT,
    ST_CALIGN,
    ST_EINIT,
    ST_MB,
    ST_SP,
    ST_SWITCH,
    ST_PARK,
    ST_SKIP_RUN,
    ST_SKIP_FLAG,
    ST_SKIP_EMIT,
    ST_MB_TYPE,
    ST_T8X8_I,
    ST_PREV_MODE,
    ST_REM_MODE,
    ST_MODE_SET,
    ST_CHROMA,
    ST_SUB_TYPE,
    ST_REF,
    ST_MVD_X,
    ST_MVD_Y,
    ST_CBP,
    ST_T8X8_P,
    ST_QPD,
    ST_RES,
    ST_PCM_ALIGN,
    ST_PCM,
    ST_PCM_INIT,
    ST_EMIT,
    ST_EOS,
    ST_ERR,
    ST_END,
    ST_SAVE,
    ST_RESTORE
  } state_e;

  typedef enum logic [2:0] {
    RP_LUMA_DC,
    RP_LUMA,
    RP_CHROMA_DC,
    RP_CHROMA_AC,
    RP_DONE
  } res_phase_e;

  // ==========================================================================
  // State
  // ==========================================================================

  state_e                     state_q;
  slice_hdr_t                 hdr_q;
  logic                       cabac;
  logic [MBADDR_W-1:0]        mb_addr_q;
  logic [MBX_W-1:0]           mb_x_q;
  logic [MBY_W-1:0]           mb_y_q;
  logic [MBADDR_W-1:0]        pic_size_q;
  logic                       first_mb_q;
  logic                       sp_skip_q;
  logic [7:0]                 sp_count_q;
  logic                       above_start_q;
  logic                       above_have_q;
  above_win_t                 above_q;

  // Picture coverage
  logic                       pic_open_q;
  logic [SLOT_W-1:0]          pic_slot_q;
  logic [POC_W-1:0]           pic_poc_q;
  logic [MBADDR_W-1:0]        next_expected_q;
  logic [MBX_W-1:0]           next_x_q;
  logic [MBY_W-1:0]           next_y_q;

  // Previous macroblock in decoding order and skip run
  logic [QP_W-1:0]            qp_pred_q;
  logic                       prev_valid_q;
  logic                       prev_qpd_nz_q;
  logic [MBADDR_W:0]          skip_left_q;
  logic                       run_read_q;
  syn_edge_t                  left_q;

  // Current macroblock
  mb_class_e                  mbc_q;
  part_e                      part_q;
  sub_part_e [3:0]            sub_q;
  logic                       p8x8_ref0_q;
  logic [1:0]                 i16_mode_q;
  logic [1:0]                 chroma_mode_q;
  logic [5:0]                 cbp_q;
  logic                       t8x8_q;
  logic signed [6:0]          qpd_q;
  logic [QP_W-1:0]            qp_q;
  logic [3:0][REFIDX_W-1:0]   ref_q;
  logic [3:0]                 ref_gt0_q;
  mv_t [15:0]                 mvd_q;
  logic [15:0][1:0][MVD_ABS_W-1:0] mvd_abs_q;
  logic [15:0][3:0]           mode_q;
  logic [15:0][4:0]           tc_y_q;
  logic [15:0]                cbf_y_q;
  logic [15:0]                nz_y_q;
  logic [1:0][3:0][4:0]       tc_c_q;
  logic [1:0][3:0]            cbf_c_q;
  logic [2:0]                 cbf_dc_q;

  // Loop indices
  logic [3:0]                 blk_q;
  logic [1:0]                 part_idx_q;
  logic [1:0]                 sub_idx_q;
  res_phase_e                 res_phase_q;
  logic [2:0]                 res_idx_q;
  logic [8:0]                 pcm_idx_q;
  logic [3:0]                 prev_mode_q;

  // Element transport
  logic                       se_sent_q;
  logic                       res_sent_q;
  logic                       err_q;
  logic [ERR_W-1:0]           err_bits_q;
  logic                       slice_err_q;

  // Output record
  logic                       syn_valid_q;
  mb_syn_t                    syn_q;
  above_win_t                 syn_above_q;
  syn_edge_t                  syn_edge_q;
  slice_hdr_t                 syn_hdr_q;
  logic                       out_free;

  blk_cat_e              res_cat;
  logic [COEF_IDX_W-1:0] res_base;
  logic [6:0]            res_max;
  logic [6:0]            res_start;
  logic [4:0]            res_nc;
  logic                  res_nc_dc;
  logic [1:0]            res_inc;
  logic                  res_active;
  logic                  res_done;
  logic [6:0]            res_count;
  logic                  res_err;
  logic                  res_skip;
  logic [1:0]            res_cblk;
  logic                  res_plane;
  logic                  t8x8_p_present;
  logic                  pcm_valid_q;

  assign cabac    = hdr_q.cabac;
  assign out_free = !syn_valid_q || syn_ready_i;

  // ==========================================================================
  // Neighbour terms
  // ==========================================================================

  logic       cur_intra;
  logic [3:0] nb_blk;
  logic [1:0] nb_cblk;
  logic       nb_plane;
  nb_avail_t  nb_avail;
  nb_avail_t  intra_avail;
  logic [4:0] nc_luma;
  logic [4:0] nc_chroma;
  logic [1:0] cbf_inc_luma;
  logic [1:0] cbf_inc_chroma;
  logic [1:0] cbf_inc_dc_y;
  logic [1:0] cbf_inc_dc_c;
  logic [3:0] pred_mode;
  logic       blk_left_ok;
  logic       blk_top_ok;
  logic       blk_corner_ok;
  logic [1:0] ref_inc;
  logic [1:0] mvd_inc_x;
  logic [1:0] mvd_inc_y;
  logic [1:0] skip_inc;
  logic [1:0] mbtype_inc;
  logic [1:0] t8x8_inc;
  logic [1:0] chroma_inc;
  logic [7:0] cbp_cond;

  assign cur_intra = is_intra(mbc_q);

  hv_mbsyn_nb u_nb (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .slice_id_i          (hdr_q.slice_id),
    .constrained_intra_i (hdr_q.constrained_intra),
    .cur_intra_i         (cur_intra),
    .mb_x_i              (mb_x_q),
    .mb_y_i              (mb_y_q),
    .width_mbs_i         (hdr_q.width_mbs),
    .left_i              (left_q),
    .above_i             (above_q),
    .cur_tc_y_i          (tc_y_q),
    .cur_cbf_y_i         (cbf_y_q),
    .cur_mode_i          (mode_q),
    .cur_mvd_abs_i       (mvd_abs_q),
    .cur_ref_gt0_i       (ref_gt0_q),
    .cur_tc_c_i          (tc_c_q),
    .cur_cbf_c_i         (cbf_c_q),
    .blk_i               (nb_blk),
    .cblk_i              (nb_cblk),
    .plane_i             (nb_plane),
    .nb_avail_o          (nb_avail),
    .intra_avail_o       (intra_avail),
    .nc_luma_o           (nc_luma),
    .nc_chroma_o         (nc_chroma),
    .cbf_inc_luma_o      (cbf_inc_luma),
    .cbf_inc_chroma_o    (cbf_inc_chroma),
    .cbf_inc_dc_y_o      (cbf_inc_dc_y),
    .cbf_inc_dc_c_o      (cbf_inc_dc_c),
    .pred_mode_o         (pred_mode),
    .blk_left_ok_o       (blk_left_ok),
    .blk_top_ok_o        (blk_top_ok),
    .blk_corner_ok_o     (blk_corner_ok),
    .ref_inc_o           (ref_inc),
    .mvd_inc_x_o         (mvd_inc_x),
    .mvd_inc_y_o         (mvd_inc_y),
    .skip_inc_o          (skip_inc),
    .mbtype_inc_o        (mbtype_inc),
    .t8x8_inc_o          (t8x8_inc),
    .chroma_inc_o        (chroma_inc),
    .cbp_cond_o          (cbp_cond)
  );

  // ==========================================================================
  // Partition geometry
  // ==========================================================================

  logic [1:0] part_x0;
  logic [1:0] part_y0;
  logic [2:0] part_w;
  logic [2:0] part_h;
  logic [2:0] num_parts;
  logic [2:0] num_subs;

  always_comb begin
    num_subs = 3'd1;
    case (sub_q[part_idx_q])
      SUB_8X4: num_subs = 3'd2;
      SUB_4X8: num_subs = 3'd2;
      SUB_4X4: num_subs = 3'd4;
      default: num_subs = 3'd1;
    endcase

    case (part_q)
      PART_16X16: begin
        num_parts = 3'd1;
        part_x0   = 2'd0;
        part_y0   = 2'd0;
        part_w    = 3'd4;
        part_h    = 3'd4;
      end
      PART_16X8: begin
        num_parts = 3'd2;
        part_x0   = 2'd0;
        part_y0   = {part_idx_q[0], 1'b0};
        part_w    = 3'd4;
        part_h    = 3'd2;
      end
      PART_8X16: begin
        num_parts = 3'd2;
        part_x0   = {part_idx_q[0], 1'b0};
        part_y0   = 2'd0;
        part_w    = 3'd2;
        part_h    = 3'd4;
      end
      default: begin
        num_parts = 3'd4;
        part_x0   = {part_idx_q[0], 1'b0};
        part_y0   = {part_idx_q[1], 1'b0};
        part_w    = 3'd2;
        part_h    = 3'd2;
        // Sub-partition offset only applies to motion vector differences
        if (state_q == ST_MVD_X || state_q == ST_MVD_Y) begin
          case (sub_q[part_idx_q])
            SUB_8X4: begin
              part_y0 = part_y0 + 2'(sub_idx_q[0]);
              part_h  = 3'd1;
            end
            SUB_4X8: begin
              part_x0 = part_x0 + 2'(sub_idx_q[0]);
              part_w  = 3'd1;
            end
            SUB_4X4: begin
              part_x0 = part_x0 + 2'(sub_idx_q[0]);
              part_y0 = part_y0 + 2'(sub_idx_q[1]);
              part_w  = 3'd1;
              part_h  = 3'd1;
            end
            default: ;
          endcase
        end
      end
    endcase
  end

  // ==========================================================================
  // Residual block sequencing
  // ==========================================================================

  assign res_plane = res_idx_q[2];
  assign res_cblk  = res_idx_q[1:0];

  always_comb begin
    res_skip = 1'b0;
    case (res_phase_q)
      RP_LUMA_DC:   res_skip = (mbc_q != MBC_I16X16);
      RP_LUMA: begin
        if (mbc_q == MBC_I16X16) begin
          res_skip = (cbp_q[3:0] == 4'd0);
        end else begin
          res_skip = !cbp_q[{1'b0, blk_q[3:2]}] || (cabac && t8x8_q && blk_q[1:0] != 2'd0);
        end
      end
      RP_CHROMA_DC: res_skip = (cbp_q[5:4] == 2'd0);
      RP_CHROMA_AC: res_skip = (cbp_q[5:4] != 2'd2);
      default:      res_skip = 1'b1;
    endcase
  end

  // Block selection for the neighbour unit
  always_comb begin
    nb_blk   = blk_q;
    nb_cblk  = res_cblk;
    nb_plane = res_plane;
    case (state_q)
      ST_PREV_MODE, ST_REM_MODE, ST_MODE_SET: nb_blk = t8x8_q ? {blk_q[1:0], 2'b00} : blk_q;
      ST_REF, ST_MVD_X, ST_MVD_Y: nb_blk = blk_idx(part_x0, part_y0);
      ST_RES: begin
        if (res_phase_q == RP_CHROMA_DC) begin
          nb_plane = res_idx_q[0];
        end
        if (res_phase_q == RP_LUMA_DC) begin
          nb_blk = 4'd0;
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Element requests
  // ==========================================================================

  logic             need_elem;
  logic             from_reader;
  cv_code_e         cv_code;
  logic [5:0]       cv_bits;
  logic [5:0]       te_max;
  se_kind_e         se_kind;
  logic [2:0]       se_inc;
  logic [15:0]      se_aux;
  logic [15:0]      slice_aux;

  assign slice_aux = {13'd0, 1'b0, hdr_q.slice_type};
  assign te_max    = hdr_q.num_ref_l0 - 6'd1;

  always_comb begin
    need_elem   = 1'b0;
    from_reader = !cabac;
    cv_code     = CV_UE;
    cv_bits     = 6'd1;
    se_kind     = SE_MB_TYPE;
    se_inc      = '0;
    se_aux      = '0;
    case (state_q)
      ST_CINIT: begin
        need_elem   = 1'b1;
        from_reader = 1'b0;
        se_kind     = SE_SLICE_INIT;
        se_aux      = {6'd0, hdr_q.slice_type, hdr_q.cabac_init_idc, hdr_q.slice_qp};
      end
      ST_CALIGN: begin
        need_elem   = (br_view_i.bit_ofs != 3'd0);
        from_reader = 1'b1;
        cv_code     = CV_BITS;
        cv_bits     = 6'(4'd8 - {1'b0, br_view_i.bit_ofs});
      end
      ST_EINIT, ST_PCM_INIT: begin
        need_elem   = 1'b1;
        from_reader = 1'b0;
        se_kind     = SE_ENGINE_INIT;
      end
      ST_SKIP_RUN: begin
        need_elem   = 1'b1;
        from_reader = 1'b1;
      end
      ST_SKIP_FLAG: begin
        need_elem = 1'b1;
        se_kind   = SE_MB_SKIP;
        se_aux    = slice_aux;
        se_inc    = 3'(skip_inc);
      end
      ST_MB_TYPE: begin
        need_elem = 1'b1;
        se_kind   = SE_MB_TYPE;
        se_aux    = slice_aux;
        se_inc    = (hdr_q.slice_type == SLICE_I) ? 3'(mbtype_inc) : 3'd0;
      end
      ST_T8X8_I, ST_T8X8_P: begin
        need_elem = (state_q == ST_T8X8_I) || t8x8_p_present;
        cv_code   = CV_BIT;
        se_kind   = SE_T8X8;
        se_aux    = slice_aux;
        se_inc    = 3'(t8x8_inc);
      end
      ST_PREV_MODE: begin
        need_elem = 1'b1;
        cv_code   = CV_MODE;
        se_kind   = SE_PREV_INTRA;
      end
      ST_REM_MODE: begin
        need_elem = 1'b1;
        se_kind   = SE_REM_INTRA;
      end
      ST_RES: begin
        need_elem   = cabac && !res_skip;
        from_reader = 1'b0;
        se_kind     = SE_RESIDUAL;
        se_inc      = 3'(res_inc);
      end
      ST_CHROMA: begin
        need_elem = 1'b1;
        se_kind   = SE_CHROMA_PRED;
        se_aux    = slice_aux;
        se_inc    = 3'(chroma_inc);
      end
      ST_SUB_TYPE: begin
        need_elem = 1'b1;
        se_kind   = SE_SUB_MB_TYPE;
        se_aux    = slice_aux;
      end
      ST_REF: begin
        need_elem = 1'b1;
        cv_code   = CV_TE;
        se_kind   = SE_REF_IDX;
        se_aux    = slice_aux;
        se_inc    = {1'b0, ref_inc[1], 1'b0} + {2'b0, ref_inc[0]};
      end
      ST_MVD_X: begin
        need_elem = 1'b1;
        cv_code   = CV_SE;
        se_kind   = SE_MVD_X;
        se_aux    = slice_aux;
        se_inc    = 3'(mvd_inc_x);
      end
      ST_MVD_Y: begin
        need_elem = 1'b1;
        cv_code   = CV_SE;
        se_kind   = SE_MVD_Y;
        se_aux    = slice_aux;
        se_inc    = 3'(mvd_inc_y);
      end
      ST_CBP: begin
        need_elem = 1'b1;
        se_kind   = SE_CBP;
        se_aux    = {8'd0, cbp_cond};
      end
      ST_QPD: begin
        need_elem = 1'b1;
        cv_code   = CV_SE;
        se_kind   = SE_QP_DELTA;
        se_aux    = slice_aux;
        se_inc    = 3'(prev_valid_q && prev_qpd_nz_q);
      end
      ST_PCM_ALIGN: begin
        need_elem   = (br_view_i.bit_ofs != 3'd0);
        from_reader = 1'b1;
        cv_code     = CV_BITS;
        cv_bits     = 6'(4'd8 - {1'b0, br_view_i.bit_ofs});
      end
      ST_PCM: begin
        need_elem   = pcm_wr_ready_i || !pcm_wr_valid_o;
        from_reader = 1'b1;
        cv_code     = CV_BITS;
        cv_bits     = 6'd8;
      end
      ST_EOS: begin
        need_elem = cabac;
        se_kind   = SE_END_OF_SLICE;
      end
      default: ;
    endcase
  end

  // Exp-Golomb and fixed-length codes from the reader
  logic signed [31:0] cv_value;
  logic [5:0]         cv_len;
  logic               cv_err;

  hv_mbsyn_expg u_expg (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .bits_i  (br_view_i.bits),
    .code_i  (cv_code),
    .nbits_i (cv_bits),
    .te_max_i(te_max),
    .value_o (cv_value),
    .len_o   (cv_len),
    .err_o   (cv_err)
  );

  // Element completion
  logic               elem_done;
  logic signed [31:0] elem_value;
  logic               elem_err;
  logic               elem_trunc;

  always_comb begin
    elem_done  = 1'b0;
    elem_value = cv_value;
    elem_err   = 1'b0;
    elem_trunc = 1'b0;
    if (need_elem && !stop_i) begin
      if (from_reader) begin
        elem_done  = br_valid_i;
        elem_err   = cv_err || br_view_i.at_end;
        elem_trunc = br_view_i.at_end;
      end else begin
        elem_done  = se_sent_q && se_rsp_valid_i;
        elem_value = se_rsp_i.value;
        elem_err   = se_rsp_i.err;
      end
    end
  end

  assign se_req_valid_o   = need_elem && !from_reader && !se_sent_q && !stop_i;
  assign se_req_o.kind      = se_kind;
  assign se_req_o.ctx_inc   = se_inc;
  assign se_req_o.aux       = se_aux;
  assign se_req_o.cat       = res_cat;
  assign se_req_o.coef_base = res_base;
  assign se_req_o.max_coeff = res_max;
  assign se_req_o.is_cb     = 1'b0;

  assign br_take_o  = elem_done && from_reader && !cv_err && !br_view_i.at_end;
  assign br_count_o = cv_len;

  // ==========================================================================
  // Residual requests
  // ==========================================================================


  always_comb begin
    res_cat   = CAT_LUMA_4X4;
    res_base  = COEF_IDX_W'({blk_q, 4'd0});
    res_max   = 7'd16;
    res_start = 7'd0;
    res_nc    = nc_luma;
    res_nc_dc = 1'b0;
    res_inc   = cbf_inc_luma;
    case (res_phase_q)
      RP_LUMA_DC: begin
        res_cat  = CAT_LUMA_DC;
        res_base = '0;
        res_inc  = cbf_inc_dc_y;
      end
      RP_LUMA: begin
        if (mbc_q == MBC_I16X16) begin
          res_cat   = CAT_LUMA_AC;
          res_max   = 7'd15;
          res_start = 7'd1;
        end else if (t8x8_q) begin
          res_cat  = CAT_LUMA_8X8;
          res_base = COEF_IDX_W'({blk_q[3:2], 6'd0});
          res_inc  = 2'd0;
          res_max  = cabac ? 7'd64 : 7'd16;
        end
      end
      RP_CHROMA_DC: begin
        res_cat   = CAT_CHROMA_DC;
        res_base  = res_idx_q[0] ? COEF_IDX_W'(COEF_CR_BASE) : COEF_IDX_W'(COEF_CB_BASE);
        res_max   = 7'd4;
        res_nc    = '0;
        res_nc_dc = 1'b1;
        res_inc   = cbf_inc_dc_c;
      end
      default: begin
        res_cat   = CAT_CHROMA_AC;
        res_base  = (res_plane ? COEF_IDX_W'(COEF_CR_BASE) : COEF_IDX_W'(COEF_CB_BASE))
                  + COEF_IDX_W'({res_cblk, 4'd0});
        res_max   = 7'd15;
        res_start = 7'd1;
        res_nc    = nc_chroma;
        res_inc   = cbf_inc_chroma;
      end
    endcase
  end

  assign res_active = (state_q == ST_RES) && !res_skip && !stop_i;

  assign res_req_valid_o        = res_active && !cabac && !res_sent_q;
  assign res_req_o.cat          = res_cat;
  assign res_req_o.nc           = res_nc;
  assign res_req_o.nc_chroma_dc = res_nc_dc;
  assign res_req_o.coef_base    = res_base;
  assign res_req_o.start_idx    = res_start;
  assign res_req_o.max_coeff    = res_max;
  assign res_req_o.interleave   = (res_cat == CAT_LUMA_8X8) ? blk_q[1:0] : 2'd0;

  always_comb begin
    if (cabac) begin
      res_done  = res_active && se_sent_q && se_rsp_valid_i;
      res_count = se_rsp_i.value[0] ? se_rsp_i.num_coeff : 7'd0;
      res_err   = se_rsp_i.err;
    end else begin
      res_done  = res_active && res_sent_q && res_rsp_valid_i;
      res_count = 7'(res_rsp_i.total_coeff);
      res_err   = res_rsp_i.err;
    end
  end

  assign t8x8_p_present = hdr_q.t8x8_mode && !cur_intra && (cbp_q[3:0] != 4'd0)
                       && !(part_q == PART_8X8 && sub_q != {4{SUB_8X8}});

  // ==========================================================================
  // Decoded element checks
  // ==========================================================================

  logic [QP_W-1:0]    qp_new;
  logic signed [7:0]  qp_wide;

  always_comb begin
    qp_wide = $signed({2'b00, qp_pred_q}) + $signed(elem_value[7:0]);
    if (qp_wide < 0) begin
      qp_new = QP_W'(qp_wide + 8'sd52);
    end else if (qp_wide > 8'sd51) begin
      qp_new = QP_W'(qp_wide - 8'sd52);
    end else begin
      qp_new = QP_W'(qp_wide);
    end
  end

  // Intra 16x16 fields of mb_type (I-slice numbering 1 to 24)
  logic [4:0] i16_code;
  logic [2:0] i16_group;
  logic [1:0] i16_chroma;

  always_comb begin
    i16_code   = 5'(elem_value) - 5'd1 - (hdr_q.slice_type == SLICE_I ? 5'd0 : 5'd5);
    i16_group  = 3'(i16_code >> 2);
    i16_chroma = (i16_group >= 3'd3) ? 2'(i16_group - 3'd3) : i16_group[1:0];
  end

  // Mode checks against the neighbours that a prediction reads
  logic [3:0] new_mode;
  logic       mode_bad;
  logic       i16_bad;
  logic       chroma_bad;

  assign new_mode = (prev_mode_q == 4'd8) ? pred_mode
                  : ((prev_mode_q < pred_mode) ? prev_mode_q : prev_mode_q + 4'd1);

  function automatic logic pred_bad(input logic [3:0] mode, input logic left_ok_in,
                                    input logic top_ok_in, input logic corner_ok_in);
    return (mode_needs_left(mode) && !left_ok_in) || (mode_needs_top(mode) && !top_ok_in)
        || (mode_needs_corner(mode) && !corner_ok_in);
  endfunction

  assign mode_bad   = pred_bad(new_mode, blk_left_ok, blk_top_ok, blk_corner_ok);
  assign i16_bad    = ((i16_mode_q == 2'd0 || i16_mode_q == 2'd3) && !intra_avail.b)
                   || ((i16_mode_q == 2'd1 || i16_mode_q == 2'd3) && !intra_avail.a)
                   || (i16_mode_q == 2'd3 && !intra_avail.d);
  assign chroma_bad = ((elem_value[1:0] == 2'd2 || elem_value[1:0] == 2'd3) && !intra_avail.b)
                   || ((elem_value[1:0] == 2'd1 || elem_value[1:0] == 2'd3) && !intra_avail.a)
                   || (elem_value[1:0] == 2'd3 && !intra_avail.d);

  // 4x4 blocks covered by the current partition
  logic [15:0] part_mask;

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      logic [1:0] x;
      logic [1:0] y;
      x = blk_x(4'(b));
      y = blk_y(4'(b));
      part_mask[b] = ({1'b0, x} >= {1'b0, part_x0}) && ({1'b0, x} < {1'b0, part_x0} + part_w)
                  && ({1'b0, y} >= {1'b0, part_y0}) && ({1'b0, y} < {1'b0, part_y0} + part_h);
    end
  end

  function automatic logic [MVD_ABS_W-1:0] sat_abs(input logic signed [31:0] value);
    logic [31:0] magnitude;
    magnitude = value[31] ? 32'(-value) : 32'(value);
    return (magnitude > 32'd127) ? 7'd127 : MVD_ABS_W'(magnitude);
  endfunction

  logic mvd_range_bad;
  assign mvd_range_bad = (elem_value > 32'sd32767) || (elem_value < -32'sd32768);

  // ==========================================================================
  // Records
  // ==========================================================================

  logic       pic_last;
  logic       row_last;
  mb_syn_t    rec;
  syn_edge_t  bottom;
  syn_edge_t  right;
  logic       emit_mb;
  logic       emit_marker;
  rec_kind_e  marker_kind;
  logic       conceal_now;

  assign pic_last = (mb_addr_q == pic_size_q - 1'b1);
  assign row_last = ({1'b0, mb_x_q} == hdr_q.width_mbs - 1'b1);

  always_comb begin
    rec                    = '0;
    rec.hdr.kind           = REC_MB;
    rec.hdr.ctx            = hdr_q.ctx;
    rec.hdr.sp_tag         = hdr_q.sp_tag;
    rec.hdr.mb_x           = mb_x_q;
    rec.hdr.mb_y           = mb_y_q;
    rec.hdr.first_in_pic   = (mb_addr_q == '0);
    rec.hdr.last_in_pic    = pic_last;
    rec.hdr.first_in_slice = first_mb_q && !conceal_now;
    rec.hdr.row_end        = row_last;
    rec.mbc                = conceal_now ? MBC_CONCEAL : mbc_q;
    rec.slice_id           = hdr_q.slice_id;
    // I_PCM and concealed records carry QP 0; the prediction keeps QP_Y,PRED
    if (conceal_now || mbc_q == MBC_IPCM) begin
      rec.qp_y = '0;
    end else begin
      rec.qp_y = qp_q;
    end
    rec.qp_cb              = chroma_qp(rec.qp_y, hdr_q.chroma_qp_ofs);
    rec.qp_cr              = chroma_qp(rec.qp_y, hdr_q.chroma_qp_ofs2);
    if (!conceal_now) begin
      rec.part               = part_q;
      rec.sub_part           = sub_q;
      rec.t8x8               = t8x8_q;
      rec.i16_mode           = i16_mode_q;
      rec.chroma_mode        = chroma_mode_q;
      rec.nb_avail           = cur_intra ? intra_avail : nb_avail;
      rec.cbf.luma           = nz_y_q;
      rec.cbf.luma_dc        = cbf_dc_q[0];
      rec.cbf.cb_dc          = cbf_dc_q[1];
      rec.cbf.cr_dc          = cbf_dc_q[2];
      rec.cbf.cb_ac          = cbf_c_q[0];
      rec.cbf.cr_ac          = cbf_c_q[1];
      rec.nz_luma            = nz_y_q;
      if (mbc_q == MBC_I4X4 || mbc_q == MBC_I8X8) begin
        rec.intra_mode = mode_q;
      end
      if (!cur_intra) begin
        rec.pred_flag[0] = 4'hF;
        rec.ref_idx[0]   = ref_q;
        rec.mvd[0]       = mvd_q;
      end
    end
  end

  // Bottom and right edges of the current macroblock
  always_comb begin
    bottom             = '0;
    bottom.avail       = !conceal_now;
    bottom.slice_id    = hdr_q.slice_id;
    bottom.mbc         = conceal_now ? MBC_CONCEAL : mbc_q;
    bottom.t8x8        = t8x8_q && !conceal_now;
    bottom.cbp         = (mbc_q == MBC_IPCM) ? 6'h2F : cbp_q;
    bottom.cbf_dc_y    = cbf_dc_q[0];
    bottom.cbf_dc_cb   = cbf_dc_q[1];
    bottom.cbf_dc_cr   = cbf_dc_q[2];
    bottom.chroma_mode = chroma_mode_q;
    right              = bottom;
    for (int i = 0; i < 4; i++) begin
      bottom.cbf_y[i]   = cbf_y_q[blk_idx(2'(i), 2'd3)];
      bottom.tc_y[i]    = tc_y_q[blk_idx(2'(i), 2'd3)];
      bottom.mode[i]    = mode_q[blk_idx(2'(i), 2'd3)];
      bottom.mvd_abs[i] = mvd_abs_q[blk_idx(2'(i), 2'd3)];
      right.cbf_y[i]    = cbf_y_q[blk_idx(2'd3, 2'(i))];
      right.tc_y[i]     = tc_y_q[blk_idx(2'd3, 2'(i))];
      right.mode[i]     = mode_q[blk_idx(2'd3, 2'(i))];
      right.mvd_abs[i]  = mvd_abs_q[blk_idx(2'd3, 2'(i))];
    end
    for (int i = 0; i < 2; i++) begin
      bottom.cbf_cb[i]  = cbf_c_q[0][2 + i];
      bottom.cbf_cr[i]  = cbf_c_q[1][2 + i];
      bottom.tc_cb[i]   = tc_c_q[0][2 + i];
      bottom.tc_cr[i]   = tc_c_q[1][2 + i];
      right.cbf_cb[i]   = cbf_c_q[0][2 * i + 1];
      right.cbf_cr[i]   = cbf_c_q[1][2 * i + 1];
      right.tc_cb[i]    = tc_c_q[0][2 * i + 1];
      right.tc_cr[i]    = tc_c_q[1][2 * i + 1];
    end
    bottom.ref_gt0 = {ref_gt0_q[3], ref_gt0_q[2]};
    right.ref_gt0  = {ref_gt0_q[3], ref_gt0_q[1]};
  end

  // ==========================================================================
  // Switch points
  // ==========================================================================

  logic    sp_row;
  logic    sp_interval;
  logic    sp_due;

  assign sp_row      = (mb_x_q == '0) && !first_mb_q;
  assign sp_interval = (switch_n_i != 8'd0) && (sp_count_q >= switch_n_i) && !first_mb_q;
  assign sp_due      = (sp_row || sp_interval) && !sp_skip_q;

  assign sp_valid_o = (state_q == ST_SP);
  assign sp_kind_o  = sp_row ? SP_ROW_END : SP_INTERVAL;
  assign parked_o   = (state_q == ST_PARK) && !syn_valid_q;

  // ==========================================================================
  // Save record transfer
  // ==========================================================================

  localparam logic [23:0] SAVE_OFS = WK_SAVE_E + 24'h80;

  mbsyn_save_t save_now;
  mbsyn_save_t save_back;
  logic        save_go;
  logic        restore_go;
  logic        sv_idle;
  logic        sv_write_done;
  logic        sv_read_done;

  always_comb begin
    save_now               = '0;
    save_now.in_slice      = (state_q == ST_PARK);
    save_now.hdr           = hdr_q;
    save_now.mb_addr       = mb_addr_q;
    save_now.mb_x          = mb_x_q;
    save_now.mb_y          = mb_y_q;
    save_now.pic_size      = pic_size_q;
    save_now.skip_left     = skip_left_q;
    save_now.run_read      = run_read_q;
    save_now.qp_pred       = qp_pred_q;
    save_now.prev_valid    = prev_valid_q;
    save_now.prev_qpd_nz   = prev_qpd_nz_q;
    save_now.sp_count      = sp_count_q;
    save_now.pic_open      = pic_open_q;
    save_now.next_expected = next_expected_q;
    save_now.pic_slot      = pic_slot_q;
    save_now.pic_poc       = pic_poc_q;
    save_now.left          = left_q;
  end

  assign save_go    = save_req_i && (state_q == ST_PARK || state_q == ST_IDLE) && !syn_valid_q
                   && sv_idle;
  assign restore_go = restore_req_i && state_q == ST_IDLE && sv_idle;

  hv_mbsyn_save u_save (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_i           (ctx_i),
    .addr_i          (work_base_i + AXI_ADDR_W'(SAVE_OFS)),
    .save_go_i       (save_go),
    .restore_go_i    (restore_go),
    .snapshot_i      (save_now),
    .back_o          (save_back),
    .idle_o          (sv_idle),
    .write_done_o    (sv_write_done),
    .read_done_o     (sv_read_done),
    .sv_req_valid_o  (sv_req_valid_o),
    .sv_req_ready_i  (sv_req_ready_i),
    .sv_req_o        (sv_req_o),
    .sv_rsp_valid_i  (sv_rsp_valid_i),
    .sv_rsp_ready_o  (sv_rsp_ready_o),
    .sv_rsp_i        (sv_rsp_i),
    .sv_wreq_valid_o (sv_wreq_valid_o),
    .sv_wreq_ready_i (sv_wreq_ready_i),
    .sv_wreq_o       (sv_wreq_o),
    .sv_wdat_valid_o (sv_wdat_valid_o),
    .sv_wdat_ready_i (sv_wdat_ready_i),
    .sv_wdat_o       (sv_wdat_o),
    .sv_wrsp_valid_i (sv_wrsp_valid_i),
    .sv_wrsp_ready_o (sv_wrsp_ready_o),
    .sv_wrsp_i       (sv_wrsp_i)
  );

  assign save_done_o    = (state_q == ST_SAVE) && sv_write_done;
  assign restore_done_o = (state_q == ST_RESTORE) && sv_read_done;

  // ==========================================================================
  // Above stream
  // ==========================================================================

  assign above_start_valid_o     = above_start_q;
  assign above_start_o.mb_x      = mb_x_q;
  assign above_start_o.mb_y      = mb_y_q;
  assign above_start_o.width_mbs = hdr_q.width_mbs;
  assign above_ready_o           = (state_q == ST_MB) && !above_have_q && !above_start_q;

  // ==========================================================================
  // Main sequencer
  // ==========================================================================

  logic [MBADDR_W-1:0] mb_next_addr;
  logic [MBX_W-1:0]    mb_next_x;
  logic [MBY_W-1:0]    mb_next_y;
  logic                new_pic;

  assign mb_next_addr = mb_addr_q + 1'b1;
  assign mb_next_x    = row_last ? '0 : mb_x_q + 1'b1;
  assign mb_next_y    = row_last ? mb_y_q + 1'b1 : mb_y_q;
  assign new_pic      = !pic_open_q || (slice_i.cur_slot != pic_slot_q)
                     || (slice_i.cur_poc != pic_poc_q) || (slice_i.first_mb == '0);

  assign slice_ready_o = (state_q == ST_IDLE) && !stop_i && !hold_i && !save_req_i && !restore_req_i;
  assign pic_start_o   = slice_valid_i && slice_ready_o && new_pic;

  // Emission conditions
  assign conceal_now = (state_q == ST_GAP) || (state_q == ST_ERR);
  assign emit_mb     = ((state_q == ST_EMIT) || (state_q == ST_SKIP_EMIT)
                     || (state_q == ST_GAP && mb_addr_q != hdr_q.first_mb && mb_addr_q < pic_size_q)
                     || (state_q == ST_ERR && mb_addr_q < pic_size_q))
                    && out_free && coef_room_i && !pcm_valid_q && !stop_i;
  assign emit_marker = ((state_q == ST_END) || (state_q == ST_SWITCH)) && out_free;
  assign marker_kind = (state_q == ST_SWITCH) ? REC_SWITCH : REC_END;

  assign coef_commit_o  = emit_mb;
  assign coef_discard_o = (state_q == ST_ERR && emit_mb) || (stop_i && state_q != ST_IDLE);

  // Clear of the current macroblock fields
  task automatic clear_mb();
    mbc_q         <= MBC_P_SKIP;
    part_q        <= PART_16X16;
    sub_q         <= {4{SUB_8X8}};
    p8x8_ref0_q   <= 1'b0;
    i16_mode_q    <= '0;
    chroma_mode_q <= '0;
    cbp_q         <= '0;
    t8x8_q        <= 1'b0;
    qpd_q         <= '0;
    qp_q          <= qp_pred_q;
    ref_q         <= '0;
    ref_gt0_q     <= '0;
    mvd_q         <= '0;
    mvd_abs_q     <= '0;
    mode_q        <= {16{4'd2}};
    tc_y_q        <= '0;
    cbf_y_q       <= '0;
    nz_y_q        <= '0;
    tc_c_q        <= '0;
    cbf_c_q       <= '0;
    cbf_dc_q      <= '0;
    blk_q         <= '0;
    part_idx_q    <= '0;
    sub_idx_q     <= '0;
    res_phase_q   <= RP_LUMA_DC;
    res_idx_q     <= '0;
    pcm_idx_q     <= '0;
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic fail(input int unsigned bit_index);
    err_q                 <= 1'b1;
    err_bits_q[bit_index] <= 1'b1;
    state_q               <= ST_ERR;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // After the macroblock layer: move to the next macroblock or end the slice
  task automatic advance();
    next_x_q   <= mb_next_x;
    next_y_q   <= mb_next_y;
    mb_addr_q  <= mb_next_addr;
    mb_x_q     <= mb_next_x;
    mb_y_q     <= mb_next_y;
    first_mb_q <= 1'b0;
    sp_skip_q  <= 1'b0;
    sp_count_q <= row_last ? 8'd0 : sp_count_q + 8'd1;
    above_have_q <= 1'b0;
    next_expected_q <= mb_next_addr;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      hdr_q           <= '0;
      mb_addr_q       <= '0;
      mb_x_q          <= '0;
      mb_y_q          <= '0;
      pic_size_q      <= '0;
      first_mb_q      <= 1'b0;
      sp_skip_q       <= 1'b0;
      sp_count_q      <= '0;
      above_start_q   <= 1'b0;
      above_have_q    <= 1'b0;
      above_q         <= '0;
      pic_open_q      <= 1'b0;
      pic_slot_q      <= '0;
      pic_poc_q       <= '0;
      next_expected_q <= '0;
      next_x_q        <= '0;
      next_y_q        <= '0;
      qp_pred_q       <= '0;
      prev_valid_q    <= 1'b0;
      prev_qpd_nz_q   <= 1'b0;
      skip_left_q     <= '0;
      run_read_q      <= 1'b0;
      left_q          <= '0;
      mbc_q           <= MBC_P_SKIP;
      part_q          <= PART_16X16;
      sub_q           <= '0;
      p8x8_ref0_q     <= 1'b0;
      i16_mode_q      <= '0;
      chroma_mode_q   <= '0;
      cbp_q           <= '0;
      t8x8_q          <= 1'b0;
      qpd_q           <= '0;
      qp_q            <= '0;
      ref_q           <= '0;
      ref_gt0_q       <= '0;
      mvd_q           <= '0;
      mvd_abs_q       <= '0;
      mode_q          <= '0;
      tc_y_q          <= '0;
      cbf_y_q         <= '0;
      nz_y_q          <= '0;
      tc_c_q          <= '0;
      cbf_c_q         <= '0;
      cbf_dc_q        <= '0;
      blk_q           <= '0;
      part_idx_q      <= '0;
      sub_idx_q       <= '0;
      res_phase_q     <= RP_LUMA_DC;
      res_idx_q       <= '0;
      pcm_idx_q       <= '0;
      prev_mode_q     <= '0;
      se_sent_q       <= 1'b0;
      res_sent_q      <= 1'b0;
      err_q           <= 1'b0;
      err_bits_q      <= '0;
      slice_err_q     <= 1'b0;
    end else begin
      // Transport flags
      if (se_req_valid_o && se_req_ready_i) begin
        se_sent_q <= 1'b1;
      end
      if ((se_sent_q && se_rsp_valid_i) || stop_i) begin
        se_sent_q <= 1'b0;
      end
      if (res_req_valid_o && res_req_ready_i) begin
        res_sent_q <= 1'b1;
      end
      if ((res_sent_q && res_rsp_valid_i) || stop_i) begin
        res_sent_q <= 1'b0;
      end
      if (above_start_q) begin
        above_start_q <= 1'b0;
      end
      if (above_valid_i && above_ready_o) begin
        above_q      <= above_i;
        above_have_q <= 1'b1;
      end

      if (stop_i && state_q != ST_IDLE && state_q != ST_PARK && state_q != ST_SAVE
          && state_q != ST_RESTORE && state_q != ST_END) begin
        err_bits_q[ERR_TIMEOUT] <= 1'b1;
        state_q                 <= ST_END;
      end else begin
        case (state_q)
          // ------------------------------------------------------------------
          // Slice start and gap concealment
          // ------------------------------------------------------------------
          ST_IDLE: begin
            err_q       <= 1'b0;
            err_bits_q  <= '0;
            slice_err_q <= 1'b0;
            if (save_go) begin
              state_q <= ST_SAVE;
            end else if (restore_go) begin
              state_q <= ST_RESTORE;
            end else if (slice_valid_i && slice_ready_o) begin
              hdr_q      <= slice_i;
              pic_size_q <= MBADDR_W'(slice_i.width_mbs) * MBADDR_W'(slice_i.height_mbs);
              qp_pred_q  <= slice_i.slice_qp;
              if (new_pic) begin
                next_expected_q <= '0;
                next_x_q        <= '0;
                next_y_q        <= '0;
                pic_open_q      <= 1'b1;
                pic_slot_q      <= slice_i.cur_slot;
                pic_poc_q       <= slice_i.cur_poc;
              end
              state_q <= ST_SLICE;
            end
          end

          ST_SLICE: begin
            prev_valid_q  <= 1'b0;
            prev_qpd_nz_q <= 1'b0;
            skip_left_q   <= '0;
            run_read_q    <= 1'b0;
            first_mb_q    <= 1'b1;
            sp_skip_q     <= 1'b1;
            sp_count_q    <= '0;
            mb_addr_q     <= next_expected_q;
            mb_x_q        <= next_x_q;
            mb_y_q        <= next_y_q;
            clear_mb();
            if (hdr_q.first_mb < next_expected_q) begin
              err_bits_q[ERR_SLICE_ORDER] <= 1'b1;
              slice_err_q                 <= 1'b1;
              state_q                     <= ST_END;
            end else begin
              state_q <= ST_GAP;
            end
          end

          // Conceal from the first uncovered macroblock up to first_mb
          ST_GAP: begin
            if (mb_addr_q == hdr_q.first_mb || mb_addr_q >= pic_size_q) begin
              if (mb_addr_q >= pic_size_q) begin
                state_q <= ST_END;
              end else if (hdr_q.slice_type == SLICE_B) begin
                fail(ERR_SYNTAX);
              end else if (cabac) begin
                state_q       <= ST_CINIT;
                above_start_q <= 1'b1;
                above_have_q  <= 1'b0;
              end else begin
                state_q       <= ST_MB;
                above_start_q <= 1'b1;
                above_have_q  <= 1'b0;
              end
            end else if (emit_mb) begin
              mb_addr_q       <= mb_next_addr;
              mb_x_q          <= mb_next_x;
              mb_y_q          <= mb_next_y;
              next_expected_q <= mb_next_addr;
              next_x_q        <= mb_next_x;
              next_y_q        <= mb_next_y;
              left_q.avail    <= 1'b0;
            end
          end

          ST_CINIT: begin
            if (elem_done) begin
              state_q <= ST_CALIGN;
            end
          end

          ST_CALIGN: begin
            if (!need_elem || elem_done) begin
              state_q <= ST_EINIT;
            end
          end

          ST_EINIT: begin
            if (elem_done) begin
              state_q <= ST_MB;
            end
          end

          // ------------------------------------------------------------------
          // Macroblock start, switch points
          // ------------------------------------------------------------------
          // The other units may still be restoring, so hold before the first element
          ST_MB: begin
            clear_mb();
            if (hold_i) begin
              state_q <= ST_MB;
            end else if (mb_addr_q >= pic_size_q) begin
              fail(ERR_SKIP_RUN);
            end else if (sp_due) begin
              state_q <= ST_SP;
            end else if (above_have_q) begin
              if (hdr_q.slice_type == SLICE_I) begin
                state_q <= ST_MB_TYPE;
              end else if (cabac) begin
                state_q <= ST_SKIP_FLAG;
              end else if (!run_read_q) begin
                state_q <= ST_SKIP_RUN;
              end else if (skip_left_q != '0) begin
                state_q <= ST_SKIP_EMIT;
              end else begin
                state_q <= ST_MB_TYPE;
              end
            end
          end

          ST_SP: begin
            if (sp_ack_i) begin
              sp_count_q <= '0;
              sp_skip_q  <= 1'b1;
              state_q    <= sp_yield_i ? ST_SWITCH : ST_MB;
            end
          end

          ST_SWITCH: begin
            if (emit_marker) begin
              state_q <= ST_PARK;
            end
          end

          ST_PARK: begin
            if (save_go) begin
              state_q <= ST_SAVE;
            end
          end

          // ------------------------------------------------------------------
          // Skipped macroblocks
          // ------------------------------------------------------------------
          ST_SKIP_RUN: begin
            if (elem_done) begin
              run_read_q  <= 1'b1;
              skip_left_q <= (MBADDR_W+1)'(elem_value);
              if (elem_err) begin
                fail(elem_trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else if (elem_value > 32'(pic_size_q - mb_addr_q)) begin
                fail(ERR_SKIP_RUN);
              end else if (elem_value == 0) begin
                state_q <= ST_MB_TYPE;
              end else begin
                state_q <= ST_SKIP_EMIT;
              end
            end
          end

          ST_SKIP_FLAG: begin
            if (elem_done) begin
              if (elem_err) begin
                fail(ERR_SYNTAX);
              end else if (elem_value[0]) begin
                state_q <= ST_SKIP_EMIT;
              end else begin
                state_q <= ST_MB_TYPE;
              end
            end
          end

          ST_SKIP_EMIT: begin
            if (emit_mb) begin
              left_q        <= right;
              prev_valid_q  <= 1'b1;
              prev_qpd_nz_q <= 1'b0;
              advance();
              if (cabac) begin
                state_q <= ST_EOS;
              end else begin
                skip_left_q <= skip_left_q - 1'b1;
                // The last macroblock of a run is followed by a more-data check
                state_q     <= (skip_left_q == (MBADDR_W+1)'(1)) ? ST_EOS : ST_MB;
              end
            end
          end

          // ------------------------------------------------------------------
          // mb_type and prediction
          // ------------------------------------------------------------------
          ST_MB_TYPE: begin
            run_read_q <= 1'b0;
            if (elem_done) begin
              if (elem_err) begin
                fail(elem_trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else if (hdr_q.slice_type != SLICE_I && elem_value < 5) begin
                mbc_q <= MBC_P;
                case (elem_value[2:0])
                  3'd0:    part_q <= PART_16X16;
                  3'd1:    part_q <= PART_16X8;
                  3'd2:    part_q <= PART_8X16;
                  default: part_q <= PART_8X8;
                endcase
                p8x8_ref0_q <= (elem_value[2:0] == 3'd4);
                if (elem_value[2:0] >= 3'd3) begin
                  state_q <= ST_SUB_TYPE;
                end else if (hdr_q.num_ref_l0 > 6'd1) begin
                  state_q <= ST_REF;
                end else begin
                  state_q <= ST_MVD_X;
                end
              end else if (elem_value > (hdr_q.slice_type == SLICE_I ? 32'sd25 : 32'sd30)) begin
                fail(ERR_SYNTAX);
              end else if (elem_value == (hdr_q.slice_type == SLICE_I ? 32'sd0 : 32'sd5)) begin
                mbc_q <= MBC_I4X4;
                state_q <= hdr_q.t8x8_mode ? ST_T8X8_I : ST_PREV_MODE;
              end else if (elem_value == (hdr_q.slice_type == SLICE_I ? 32'sd25 : 32'sd30)) begin
                mbc_q   <= MBC_IPCM;
                state_q <= ST_PCM_ALIGN;
              end else begin
                mbc_q      <= MBC_I16X16;
                i16_mode_q <= i16_code[1:0];
                cbp_q      <= {i16_chroma, (i16_code >= 5'd12) ? 4'hF : 4'h0};
                state_q    <= ST_CHROMA;
              end
            end
          end

          ST_T8X8_I: begin
            if (elem_done) begin
              if (elem_err) begin
                fail(ERR_SYNTAX);
              end else begin
                t8x8_q  <= elem_value[0];
                mbc_q   <= elem_value[0] ? MBC_I8X8 : MBC_I4X4;
                state_q <= ST_PREV_MODE;
              end
            end
          end

          ST_PREV_MODE: begin
            if (elem_done) begin
              if (elem_err) begin
                fail(ERR_SYNTAX);
              end else if (cabac && !elem_value[0]) begin
                state_q <= ST_REM_MODE;
              end else begin
                prev_mode_q <= cabac ? 4'd8 : elem_value[3:0];
                state_q     <= ST_MODE_SET;
              end
            end
          end

          ST_REM_MODE: begin
            if (elem_done) begin
              if (elem_err) begin
                fail(ERR_SYNTAX);
              end else begin
                prev_mode_q <= {1'b0, elem_value[2:0]};
                state_q     <= ST_MODE_SET;
              end
            end
          end

          ST_MODE_SET: begin
            if (mode_bad) begin
              fail(ERR_SYNTAX);
            end else begin
              if (t8x8_q) begin
                for (int b = 0; b < 4; b++) begin
                  mode_q[{blk_q[1:0], 2'(b)}] <= new_mode;
                end
              end else begin
                mode_q[blk_q] <= new_mode;
              end
              blk_q <= blk_q + 1'b1;
              if ((t8x8_q && blk_q == 4'd3) || blk_q == 4'd15) begin
                blk_q   <= '0;
                state_q <= ST_CHROMA;
              end else begin
                state_q <= ST_PREV_MODE;
              end
            end
          end

          ST_CHROMA: begin
            if (elem_done) begin
              if (elem_err || elem_value > 3 || chroma_bad || (mbc_q == MBC_I16X16 && i16_bad)) begin
                fail(ERR_SYNTAX);
              end else begin
                chroma_mode_q <= elem_value[1:0];
                state_q       <= (mbc_q == MBC_I16X16) ? ST_QPD : ST_CBP;
              end
            end
          end

          ST_SUB_TYPE: begin
            if (elem_done) begin
              if (elem_err || elem_value > 3) begin
                fail(ERR_SYNTAX);
              end else begin
                sub_q[part_idx_q] <= sub_part_e'(elem_value[1:0]);
                part_idx_q        <= part_idx_q + 1'b1;
                if (part_idx_q == 2'd3) begin
                  part_idx_q <= '0;
                  state_q    <= (hdr_q.num_ref_l0 > 6'd1 && !p8x8_ref0_q) ? ST_REF : ST_MVD_X;
                end
              end
            end
          end

          ST_REF: begin
            if (elem_done) begin
              if (elem_err || elem_value >= 32'(hdr_q.num_ref_l0)) begin
                fail(ERR_REF_IDX);
              end else begin
                for (int k = 0; k < 4; k++) begin
                  if (part_mask[4*k]) begin
                    ref_q[k]     <= REFIDX_W'(elem_value);
                    ref_gt0_q[k] <= (elem_value != 0);
                  end
                end
                part_idx_q <= part_idx_q + 1'b1;
                if (3'(part_idx_q) + 3'd1 == num_parts) begin
                  part_idx_q <= '0;
                  state_q    <= ST_MVD_X;
                end
              end
            end
          end

          ST_MVD_X, ST_MVD_Y: begin
            if (elem_done) begin
              if (elem_err || mvd_range_bad) begin
                fail(ERR_SYNTAX);
              end else begin
                for (int b = 0; b < 16; b++) begin
                  if (part_mask[b]) begin
                    if (state_q == ST_MVD_X) begin
                      mvd_q[b].x        <= MV_W'(elem_value);
                      mvd_abs_q[b][0]   <= sat_abs(elem_value);
                    end else begin
                      mvd_q[b].y        <= MV_W'(elem_value);
                      mvd_abs_q[b][1]   <= sat_abs(elem_value);
                    end
                  end
                end
                if (state_q == ST_MVD_X) begin
                  state_q <= ST_MVD_Y;
                end else if (part_q == PART_8X8 && 3'(sub_idx_q) + 3'd1 != num_subs) begin
                  sub_idx_q <= sub_idx_q + 1'b1;
                  state_q   <= ST_MVD_X;
                end else if (3'(part_idx_q) + 3'd1 != num_parts) begin
                  sub_idx_q  <= '0;
                  part_idx_q <= part_idx_q + 1'b1;
                  state_q    <= ST_MVD_X;
                end else begin
                  state_q <= ST_CBP;
                end
              end
            end
          end

          // ------------------------------------------------------------------
          // coded_block_pattern, transform size, QP
          // ------------------------------------------------------------------
          ST_CBP: begin
            if (elem_done) begin
              if (elem_err || (!cabac && elem_value > 47)) begin
                fail(ERR_SYNTAX);
              end else begin
                if (cabac) begin
                  cbp_q <= elem_value[5:0];
                end else if (cur_intra) begin
                  cbp_q <= cbp_intra(elem_value[5:0]);
                end else begin
                  cbp_q <= cbp_inter(elem_value[5:0]);
                end
                state_q <= ST_T8X8_P;
              end
            end
          end

          ST_T8X8_P: begin
            // transform_size_8x8_flag of inter macroblocks, and the QP step
            if (!t8x8_p_present) begin
              state_q <= (cbp_q != 6'd0) ? ST_QPD : ST_RES;
            end else if (elem_done) begin
              if (elem_err) begin
                fail(ERR_SYNTAX);
              end else begin
                t8x8_q  <= elem_value[0];
                state_q <= ST_QPD;
              end
            end
          end

          ST_QPD: begin
            if (elem_done) begin
              if (elem_err || elem_value < -26 || elem_value > 25) begin
                fail(ERR_SYNTAX);
              end else begin
                qpd_q   <= 7'(elem_value);
                qp_q    <= qp_new;
                state_q <= ST_RES;
              end
            end
          end

          // ------------------------------------------------------------------
          // Residual blocks
          // ------------------------------------------------------------------
          ST_RES: begin
            if (res_skip) begin
              case (res_phase_q)
                RP_LUMA_DC: res_phase_q <= RP_LUMA;
                RP_LUMA: begin
                  if (mbc_q == MBC_I16X16 || blk_q[3:2] == 2'd3) begin
                    blk_q       <= '0;
                    res_phase_q <= RP_CHROMA_DC;
                  end else if (!cbp_q[{1'b0, blk_q[3:2]}]) begin
                    blk_q <= {blk_q[3:2] + 2'd1, 2'd0};
                  end else begin
                    blk_q <= blk_q + 1'b1;
                  end
                end
                RP_CHROMA_DC: res_phase_q <= RP_CHROMA_AC;
                RP_CHROMA_AC: res_phase_q <= RP_DONE;
                default: state_q <= ST_EMIT;
              endcase
            end else if (res_done) begin
              if (res_err) begin
                fail(ERR_SYNTAX);
              end else begin
                case (res_phase_q)
                  RP_LUMA_DC: begin
                    cbf_dc_q[0] <= (res_count != '0);
                    res_phase_q <= RP_LUMA;
                  end
                  RP_LUMA: begin
                    if (cabac && t8x8_q) begin
                      for (int b = 0; b < 4; b++) begin
                        tc_y_q[{blk_q[3:2], 2'(b)}]  <= (res_count > 7'd16) ? 5'd16 : 5'(res_count);
                        cbf_y_q[{blk_q[3:2], 2'(b)}] <= 1'b1;
                        nz_y_q[{blk_q[3:2], 2'(b)}]  <= (res_count != '0);
                      end
                    end else begin
                      tc_y_q[blk_q]  <= 5'(res_count);
                      cbf_y_q[blk_q] <= (res_count != '0) || t8x8_q;
                      if (t8x8_q) begin
                        if (res_count != '0) begin
                          for (int b = 0; b < 4; b++) begin
                            nz_y_q[{blk_q[3:2], 2'(b)}] <= 1'b1;
                          end
                        end
                      end else begin
                        nz_y_q[blk_q] <= (res_count != '0);
                      end
                    end
                    if (blk_q == 4'd15) begin
                      blk_q       <= '0;
                      res_phase_q <= RP_CHROMA_DC;
                    end else begin
                      blk_q <= blk_q + 1'b1;
                    end
                  end
                  RP_CHROMA_DC: begin
                    cbf_dc_q[1 + int'(res_idx_q[0])] <= (res_count != '0);
                    res_idx_q <= res_idx_q + 1'b1;
                    if (res_idx_q[0]) begin
                      res_idx_q   <= '0;
                      res_phase_q <= RP_CHROMA_AC;
                    end
                  end
                  default: begin
                    tc_c_q[res_plane][res_cblk]  <= 5'(res_count);
                    cbf_c_q[res_plane][res_cblk] <= (res_count != '0);
                    res_idx_q <= res_idx_q + 1'b1;
                    if (res_idx_q == 3'd7) begin
                      res_phase_q <= RP_DONE;
                    end
                  end
                endcase
              end
            end
          end

          // ------------------------------------------------------------------
          // I_PCM
          // ------------------------------------------------------------------
          ST_PCM_ALIGN: begin
            if (need_elem && elem_done && elem_err) begin
              fail(ERR_TRUNCATED);
            end else if (!need_elem || elem_done) begin
              state_q <= ST_PCM;
            end
          end

          ST_PCM: begin
            if (elem_done && elem_err) begin
              fail(ERR_TRUNCATED);
            end else if (elem_done) begin
              pcm_idx_q <= pcm_idx_q + 1'b1;
              if (pcm_idx_q == 9'd383) begin
                tc_y_q   <= {16{5'd16}};
                cbf_y_q  <= '1;
                nz_y_q   <= '1;
                tc_c_q   <= {8{5'd16}};
                cbf_c_q  <= '1;
                cbf_dc_q <= '1;
                state_q  <= cabac ? ST_PCM_INIT : ST_EMIT;
              end
            end
          end

          ST_PCM_INIT: begin
            if (elem_done) begin
              state_q <= ST_EMIT;
            end
          end

          // ------------------------------------------------------------------
          // Record out, end of slice
          // ------------------------------------------------------------------
          ST_EMIT: begin
            if (emit_mb) begin
              left_q        <= right;
              prev_valid_q  <= 1'b1;
              prev_qpd_nz_q <= (qpd_q != '0);
              qp_pred_q     <= qp_q;
              advance();
              state_q <= ST_EOS;
            end
          end

          ST_EOS: begin
            if (!cabac) begin
              if (br_valid_i) begin
                state_q <= br_view_i.more_data ? ST_MB : ST_END;
              end
            end else if (elem_done) begin
              if (elem_err) begin
                fail(ERR_SYNTAX);
              end else if (elem_value[0]) begin
                state_q <= ST_END;
              end else begin
                state_q <= ST_MB;
              end
            end
          end

          ST_ERR: begin
            // The failing macroblock is concealed within its own slice
            slice_err_q <= 1'b1;
            if (mb_addr_q >= pic_size_q) begin
              state_q <= ST_END;
            end else if (emit_mb) begin
              left_q.avail    <= 1'b0;
              next_expected_q <= mb_next_addr;
              next_x_q        <= mb_next_x;
              next_y_q        <= mb_next_y;
              state_q         <= ST_END;
            end
          end

          ST_END: begin
            if (emit_marker) begin
              state_q <= ST_IDLE;
            end
          end

          // ------------------------------------------------------------------
          // Save and restore
          // ------------------------------------------------------------------
          ST_SAVE: begin
            if (sv_write_done) begin
              state_q <= ST_IDLE;
            end
          end

          ST_RESTORE: begin
            if (sv_read_done) begin
              hdr_q           <= save_back.hdr;
              if (resume_tag_valid_i) begin
                hdr_q.sp_tag <= resume_tag_i;
              end
              mb_addr_q       <= save_back.mb_addr;
              mb_x_q          <= save_back.mb_x;
              mb_y_q          <= save_back.mb_y;
              pic_size_q      <= save_back.pic_size;
              skip_left_q     <= save_back.skip_left;
              run_read_q      <= save_back.run_read;
              qp_pred_q       <= save_back.qp_pred;
              prev_valid_q    <= save_back.prev_valid;
              prev_qpd_nz_q   <= save_back.prev_qpd_nz;
              sp_count_q      <= save_back.sp_count;
              pic_open_q      <= save_back.pic_open;
              next_expected_q <= save_back.next_expected;
              pic_slot_q      <= save_back.pic_slot;
              pic_poc_q       <= save_back.pic_poc;
              left_q          <= save_back.left;
              first_mb_q      <= 1'b0;
              sp_skip_q       <= 1'b1;
              above_have_q    <= 1'b0;
              above_start_q   <= save_back.in_slice;
              state_q         <= save_back.in_slice ? ST_MB : ST_IDLE;
            end
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // I_PCM samples
  // ==========================================================================

  coef_wr_t              pcm_q;
  logic [COEF_IDX_W-1:0] pcm_pos;

  // Luma sample (y, x) of the raster scan goes to block b at 4*(y%4) + x%4
  always_comb begin
    logic [3:0] y;
    logic [3:0] x;
    logic [2:0] cy;
    logic [2:0] cx;
    y  = pcm_idx_q[7:4];
    x  = pcm_idx_q[3:0];
    cy = pcm_idx_q[5:3];
    cx = pcm_idx_q[2:0];
    if (pcm_idx_q < 9'd256) begin
      pcm_pos = COEF_IDX_W'({blk_idx(x[3:2], y[3:2]), y[1:0], x[1:0]});
    end else if (pcm_idx_q < 9'd320) begin
      pcm_pos = COEF_IDX_W'(COEF_CB_BASE) + COEF_IDX_W'({cy[2], cx[2], cy[1:0], cx[1:0]});
    end else begin
      pcm_pos = COEF_IDX_W'(COEF_CR_BASE) + COEF_IDX_W'({cy[2], cx[2], cy[1:0], cx[1:0]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pcm_valid_q <= 1'b0;
      pcm_q       <= '0;
    end else if (stop_i) begin
      pcm_valid_q <= 1'b0;
    end else if (state_q == ST_PCM && elem_done) begin
      pcm_valid_q <= 1'b1;
      pcm_q.idx   <= pcm_pos;
      pcm_q.level <= LEVEL_W'(elem_value[7:0]);
    end else if (pcm_wr_ready_i) begin
      pcm_valid_q <= 1'b0;
    end
  end

  assign pcm_wr_valid_o = pcm_valid_q;
  assign pcm_wr_o       = pcm_q;

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_valid_q <= 1'b0;
      syn_q       <= '0;
      syn_above_q <= '0;
      syn_edge_q  <= '0;
      syn_hdr_q   <= '0;
    end else if (emit_mb) begin
      syn_hdr_q   <= hdr_q;
      syn_valid_q <= 1'b1;
      syn_q       <= rec;
      syn_above_q <= (state_q == ST_GAP) ? '0 : above_q;
      syn_edge_q  <= bottom;
    end else if (emit_marker) begin
      syn_valid_q          <= 1'b1;
      syn_q                <= '0;
      syn_q.hdr.kind       <= marker_kind;
      syn_q.hdr.ctx        <= hdr_q.ctx;
      syn_q.hdr.sp_tag     <= hdr_q.sp_tag;
      syn_q.hdr.mb_x       <= mb_x_q;
      syn_q.hdr.mb_y       <= mb_y_q;
      syn_q.slice_id       <= hdr_q.slice_id;
      syn_above_q          <= '0;
      syn_edge_q           <= '0;
      syn_hdr_q            <= hdr_q;
    end else if (syn_ready_i) begin
      syn_valid_q <= 1'b0;
    end
  end

  assign syn_valid_o = syn_valid_q;
  assign syn_o       = syn_q;
  assign syn_above_o = syn_above_q;
  assign syn_edge_o  = syn_edge_q;
  assign syn_hdr_o   = syn_hdr_q;
  assign cur_hdr_o   = hdr_q;

  // ==========================================================================
  // Slice end and errors
  // ==========================================================================

  assign slice_end_o     = (state_q == ST_END) && emit_marker;
  assign slice_last_mb_o = next_expected_q - 1'b1;
  assign slice_err_o = slice_err_q || err_q || (err_bits_q != '0);
  assign err_valid_o = slice_end_o && (err_bits_q != '0);
  assign err_o       = err_bits_q;

  assign busy_o = (state_q != ST_IDLE) || syn_valid_q || pcm_valid_q || !sv_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_syn, syn_valid_o, syn_ready_i, syn_o)
  `HV_ASSERT_HANDSHAKE(a_se_req, se_req_valid_o && !stop_i, se_req_ready_i, se_req_o)
  `HV_ASSERT_HANDSHAKE(a_res_req, res_req_valid_o && !stop_i, res_req_ready_i, res_req_o)
  `HV_ASSERT_HANDSHAKE(a_pcm_wr, pcm_wr_valid_o && !stop_i, pcm_wr_ready_i, pcm_wr_o)
  `HV_ASSERT(a_take_valid, !br_take_o || br_valid_i)
  `HV_ASSERT(a_take_count, !br_take_o || (br_count_o != '0 && br_count_o <= 6'd32))
  `HV_ASSERT(a_one_requester, !(se_req_valid_o && res_req_valid_o))
  `HV_ASSERT(a_commit_room, !coef_commit_o || coef_room_i)
  `HV_ASSERT(a_mb_in_pic, !(emit_mb && !conceal_now) || mb_addr_q < pic_size_q)
  `HV_ASSERT(a_sp_hold, !(sp_valid_o && !sp_ack_i) || (state_q == ST_SP))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
