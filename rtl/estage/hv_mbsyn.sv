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
  input  logic                  job_end_i,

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
    ST_FLUSH,
    ST_FLUSH_END,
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
    ST_PRED,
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

  // ==========================================================================
  // State
  // ==========================================================================

  state_e                     state_q;
  slice_hdr_t                 hdr_q;
  logic                       cabac;
  logic                       slice_b;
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

  // Picture coverage and the held end of a slice that stopped short of the
  // picture end: its end marker waits until the macroblocks after it are
  // concealed under its own slice parameters
  logic                       pic_open_q;
  logic [SLOT_W-1:0]          pic_slot_q;
  logic [POC_W-1:0]           pic_poc_q;
  logic [MBADDR_W-1:0]        next_expected_q;
  logic [MBX_W-1:0]           next_x_q;
  logic [MBY_W-1:0]           next_y_q;
  logic                       end_held_q;
  logic [MBADDR_W-1:0]        flush_to_q;
  logic                       flush_tail_q;

  // Previous macroblock in decoding order and skip run
  logic [QP_W-1:0]            qp_pred_q;
  logic                       prev_valid_q;
  logic                       prev_qpd_nz_q;
  logic [MBADDR_W:0]          skip_left_q;
  logic                       run_read_q;
  syn_edge_t                  left_q;

  // Current macroblock
  mb_class_e                  mbc_q;
  logic [1:0]                 i16_mode_q;
  logic [1:0]                 chroma_mode_q;
  logic [5:0]                 cbp_q;
  logic                       t8x8_q;
  logic signed [6:0]          qpd_q;
  logic [QP_W-1:0]            qp_q;
  logic [15:0][3:0]           mode_q;
  logic [3:0]                 blk_q;
  logic [3:0]                 prev_mode_q;

  // Errors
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

  logic                       cur_intra;
  logic [15:0]                slice_aux;

  assign cabac     = hdr_q.cabac;
  assign slice_b   = (hdr_q.slice_type == SLICE_B);
  assign out_free  = !syn_valid_q || syn_ready_i;
  assign cur_intra = is_intra(mbc_q);
  assign slice_aux = {14'd0, hdr_q.slice_type};

  // ==========================================================================
  // Neighbour terms
  // ==========================================================================

  logic [3:0] nb_blk;
  logic [1:0] nb_cblk;
  logic       nb_plane;
  logic       nb_list;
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
  logic [1:0] mbtype_inc_b;
  logic [1:0] t8x8_inc;
  logic [1:0] chroma_inc;
  logic [7:0] cbp_cond;

  // Prediction fields
  part_e                               part;
  sub_part_e [3:0]                     sub;
  logic                                direct16;
  logic [3:0]                          direct8;
  logic                                small_parts;
  logic [1:0][3:0]                     pred_flag;
  logic [1:0][3:0][REFIDX_W-1:0]       ref_idx;
  logic [1:0][3:0]                     ref_gt0;
  mv_t [1:0][15:0]                     mvd;
  logic [15:0][1:0][1:0][MVD_ABS_W-1:0] mvd_abs;

  // Residual fields
  logic [15:0][4:0]                    tc_y;
  logic [15:0]                         cbf_y;
  logic [15:0]                         nz_y;
  logic [1:0][3:0][4:0]                tc_c;
  logic [1:0][3:0]                     cbf_c;
  logic [2:0]                          cbf_dc;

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
    .cur_tc_y_i          (tc_y),
    .cur_cbf_y_i         (cbf_y),
    .cur_mode_i          (mode_q),
    .cur_mvd_abs_i       (mvd_abs),
    .cur_ref_gt0_i       (ref_gt0),
    .cur_tc_c_i          (tc_c),
    .cur_cbf_c_i         (cbf_c),
    .blk_i               (nb_blk),
    .cblk_i              (nb_cblk),
    .plane_i             (nb_plane),
    .list_i              (nb_list),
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
    .mbtype_inc_b_o      (mbtype_inc_b),
    .t8x8_inc_o          (t8x8_inc),
    .chroma_inc_o        (chroma_inc),
    .cbp_cond_o          (cbp_cond)
  );

  // ==========================================================================
  // Element transport
  // ==========================================================================

  elem_req_t          own_req;
  elem_req_t          pred_req;
  elem_req_t          res_req;
  elem_req_t          req;
  elem_rsp_t          rsp;
  elem_rsp_t          pred_rsp;
  logic               elem_done;
  logic signed [31:0] elem_value;
  logic               elem_err;
  logic               elem_trunc;
  blk_cat_e           res_cat;
  logic [COEF_IDX_W-1:0] res_base;
  logic [6:0]         res_max;

  always_comb begin
    unique case (state_q)
      ST_PRED: begin
        req             = pred_req;
        req.from_reader = !cabac;
      end
      ST_RES:  req = res_req;
      default: req = own_req;
    endcase
  end

  hv_mbsyn_elem u_elem (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stop_i         (stop_i),
    .req_i          (req),
    .rsp_o          (rsp),
    .br_valid_i     (br_valid_i),
    .br_bits_i      (br_view_i.bits),
    .br_at_end_i    (br_view_i.at_end),
    .br_take_o      (br_take_o),
    .br_count_o     (br_count_o),
    .se_req_valid_o (se_req_valid_o),
    .se_req_ready_i (se_req_ready_i),
    .se_kind_o      (se_req_o.kind),
    .se_inc_o       (se_req_o.ctx_inc),
    .se_aux_o       (se_req_o.aux),
    .se_rsp_valid_i (se_rsp_valid_i),
    .se_value_i     (se_rsp_i.value),
    .se_err_i       (se_rsp_i.err)
  );

  assign se_req_o.cat       = res_cat;
  assign se_req_o.coef_base = res_base;
  assign se_req_o.max_coeff = res_max;
  assign se_req_o.is_cb     = 1'b0;

  assign elem_done  = rsp.done;
  assign elem_value = rsp.value;
  assign elem_err   = rsp.err;
  assign elem_trunc = rsp.trunc;

  always_comb begin
    pred_rsp      = rsp;
    pred_rsp.done = rsp.done && (state_q == ST_PRED);
  end

  // Requests of the macroblock-level sequencer
  logic t8x8_p_present;

  always_comb begin
    own_req             = '0;
    own_req.from_reader = !cabac;
    own_req.code        = CV_UE;
    own_req.nbits       = 6'd1;
    own_req.te_max      = 6'd1;
    own_req.kind        = SE_MB_TYPE;
    unique case (state_q)
      ST_CINIT: begin
        own_req.need        = 1'b1;
        own_req.from_reader = 1'b0;
        own_req.kind        = SE_SLICE_INIT;
        own_req.aux         = {6'd0, hdr_q.slice_type, hdr_q.cabac_init_idc, hdr_q.slice_qp};
      end
      ST_CALIGN, ST_PCM_ALIGN: begin
        own_req.need        = (br_view_i.bit_ofs != 3'd0);
        own_req.from_reader = 1'b1;
        own_req.code        = CV_BITS;
        own_req.nbits       = 6'(4'd8 - {1'b0, br_view_i.bit_ofs});
      end
      ST_EINIT, ST_PCM_INIT: begin
        own_req.need        = 1'b1;
        own_req.from_reader = 1'b0;
        own_req.kind        = SE_ENGINE_INIT;
      end
      ST_SKIP_RUN: begin
        own_req.need        = 1'b1;
        own_req.from_reader = 1'b1;
      end
      ST_SKIP_FLAG: begin
        own_req.need = 1'b1;
        own_req.kind = SE_MB_SKIP;
        own_req.aux  = slice_aux;
        own_req.inc  = 3'(skip_inc);
      end
      ST_MB_TYPE: begin
        own_req.need = 1'b1;
        own_req.kind = SE_MB_TYPE;
        own_req.aux  = slice_aux;
        if (hdr_q.slice_type == SLICE_I) begin
          own_req.inc = 3'(mbtype_inc);
        end else if (slice_b) begin
          own_req.inc = 3'(mbtype_inc_b);
        end
      end
      ST_T8X8_I, ST_T8X8_P: begin
        own_req.need = (state_q == ST_T8X8_I) || t8x8_p_present;
        own_req.code = CV_BIT;
        own_req.kind = SE_T8X8;
        own_req.aux  = slice_aux;
        own_req.inc  = 3'(t8x8_inc);
      end
      ST_PREV_MODE: begin
        own_req.need = 1'b1;
        own_req.code = CV_MODE;
        own_req.kind = SE_PREV_INTRA;
      end
      ST_REM_MODE: begin
        own_req.need = 1'b1;
        own_req.kind = SE_REM_INTRA;
      end
      ST_CHROMA: begin
        own_req.need = 1'b1;
        own_req.kind = SE_CHROMA_PRED;
        own_req.aux  = slice_aux;
        own_req.inc  = 3'(chroma_inc);
      end
      ST_CBP: begin
        own_req.need = 1'b1;
        own_req.kind = SE_CBP;
        own_req.aux  = {8'd0, cbp_cond};
      end
      ST_QPD: begin
        own_req.need = 1'b1;
        own_req.code = CV_SE;
        own_req.kind = SE_QP_DELTA;
        own_req.aux  = slice_aux;
        own_req.inc  = 3'(prev_valid_q && prev_qpd_nz_q);
      end
      ST_PCM: begin
        own_req.need        = pcm_wr_ready_i || !pcm_wr_valid_o;
        own_req.from_reader = 1'b1;
        own_req.code        = CV_BITS;
        own_req.nbits       = 6'd8;
      end
      ST_EOS: begin
        own_req.need = cabac;
        own_req.kind = SE_END_OF_SLICE;
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Inter prediction and residual sequencers
  // ==========================================================================

  logic            mb_clear;
  logic            pred_start;
  part_e           pred_part;
  logic [1:0][1:0] pred_lists;
  logic            pred_direct16;
  logic            pred_ref0;
  logic            pred_done;
  logic            pred_fail;
  logic [3:0]      pred_fail_bit;
  logic [3:0]      pred_blk;
  logic            res_done;
  logic            res_fail;
  logic [3:0]      res_blk;
  logic            pcm_fill;

  hv_mbsyn_pred u_pred (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slice_b_i     (slice_b),
    .inference_i   (hdr_q.direct_8x8_inference),
    .num_ref_l0_i  (hdr_q.num_ref_l0),
    .num_ref_l1_i  (hdr_q.num_ref_l1),
    .slice_aux_i   (slice_aux),
    .clear_i       (mb_clear),
    .start_i       (pred_start),
    .part_i        (pred_part),
    .lists_i       (pred_lists),
    .direct16_i    (pred_direct16),
    .ref0_i        (pred_ref0),
    .done_o        (pred_done),
    .fail_o        (pred_fail),
    .fail_bit_o    (pred_fail_bit),
    .req_o         (pred_req),
    .rsp_i         (pred_rsp),
    .nb_blk_o      (pred_blk),
    .nb_list_o     (nb_list),
    .ref_inc_i     (ref_inc),
    .mvd_inc_x_i   (mvd_inc_x),
    .mvd_inc_y_i   (mvd_inc_y),
    .part_o        (part),
    .sub_o         (sub),
    .direct16_o    (direct16),
    .direct8_o     (direct8),
    .small_o       (small_parts),
    .pred_flag_o   (pred_flag),
    .ref_idx_o     (ref_idx),
    .ref_gt0_o     (ref_gt0),
    .mvd_o         (mvd),
    .mvd_abs_o     (mvd_abs)
  );

  hv_mbsyn_res u_res (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop_i           (stop_i),
    .clear_i          (mb_clear),
    .active_i         (state_q == ST_RES),
    .pcm_fill_i       (pcm_fill),
    .cabac_i          (cabac),
    .mbc_i            (mbc_q),
    .cbp_i            (cbp_q),
    .t8x8_i           (t8x8_q),
    .done_o           (res_done),
    .fail_o           (res_fail),
    .nb_blk_o         (res_blk),
    .nb_cblk_o        (nb_cblk),
    .nb_plane_o       (nb_plane),
    .nc_luma_i        (nc_luma),
    .nc_chroma_i      (nc_chroma),
    .cbf_inc_luma_i   (cbf_inc_luma),
    .cbf_inc_chroma_i (cbf_inc_chroma),
    .cbf_inc_dc_y_i   (cbf_inc_dc_y),
    .cbf_inc_dc_c_i   (cbf_inc_dc_c),
    .req_o            (res_req),
    .cat_o            (res_cat),
    .base_o           (res_base),
    .max_o            (res_max),
    .se_done_i        (rsp.done && state_q == ST_RES),
    .se_rsp_i         (se_rsp_i),
    .res_req_valid_o  (res_req_valid_o),
    .res_req_ready_i  (res_req_ready_i),
    .res_req_o        (res_req_o),
    .res_rsp_valid_i  (res_rsp_valid_i),
    .res_rsp_i        (res_rsp_i),
    .tc_y_o           (tc_y),
    .cbf_y_o          (cbf_y),
    .nz_y_o           (nz_y),
    .tc_c_o           (tc_c),
    .cbf_c_o          (cbf_c),
    .cbf_dc_o         (cbf_dc)
  );

  // Block of interest for the neighbour unit
  always_comb begin
    unique case (state_q)
      ST_PREV_MODE, ST_REM_MODE, ST_MODE_SET: nb_blk = t8x8_q ? {blk_q[1:0], 2'b00} : blk_q;
      ST_PRED: nb_blk = pred_blk;
      default: nb_blk = res_blk;
    endcase
  end

  // transform_size_8x8_flag of inter macroblocks
  assign t8x8_p_present = hdr_q.t8x8_mode && !cur_intra && (cbp_q[3:0] != 4'd0) && !small_parts;

  // ==========================================================================
  // mb_type
  // ==========================================================================

  logic [5:0]  intra_base;
  logic        mbt_inter;
  b_type_t     b_info;
  logic [4:0]  i16_code;
  logic [2:0]  i16_group;
  logic [1:0]  i16_chroma;

  always_comb begin
    unique case (hdr_q.slice_type)
      SLICE_P: intra_base = 6'd5;
      SLICE_B: intra_base = 6'd23;
      default: intra_base = 6'd0;
    endcase
  end

  assign mbt_inter  = (elem_value < 32'(intra_base));
  assign b_info     = b_type(elem_value[4:0]);
  assign i16_code   = 5'(elem_value) - 5'd1 - 5'(intra_base);
  assign i16_group  = 3'(i16_code >> 2);
  assign i16_chroma = (i16_group >= 3'd3) ? 2'(i16_group - 3'd3) : i16_group[1:0];

  // Partition start of an inter mb_type
  always_comb begin
    pred_part     = PART_16X16;
    pred_lists    = {2'b01, 2'b01};
    pred_direct16 = 1'b0;
    pred_ref0     = 1'b0;
    if (slice_b) begin
      pred_direct16 = (elem_value[4:0] == 5'd0);
      if (elem_value[4:0] == 5'd22) begin
        pred_part = PART_8X8;
      end else begin
        pred_part  = b_info.part;
        pred_lists = b_info.lists;
      end
    end else begin
      unique case (elem_value[2:0])
        3'd0:    pred_part = PART_16X16;
        3'd1:    pred_part = PART_16X8;
        3'd2:    pred_part = PART_8X16;
        default: pred_part = PART_8X8;
      endcase
      pred_ref0 = (elem_value[2:0] == 3'd4);
    end
  end

  assign pred_start = (state_q == ST_MB_TYPE) && elem_done && !elem_err && mbt_inter;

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

  // Mode checks against the neighbours that a prediction reads
  logic [3:0] new_mode;
  logic       mode_bad;
  logic       i16_bad;
  logic       chroma_bad;

  assign new_mode = (prev_mode_q == 4'd8) ? pred_mode
                  : ((prev_mode_q < pred_mode) ? prev_mode_q : prev_mode_q + 4'd1);

  assign mode_bad   = (mode_needs_left(new_mode) && !blk_left_ok)
                   || (mode_needs_top(new_mode) && !blk_top_ok)
                   || (mode_needs_corner(new_mode) && !blk_corner_ok);
  assign i16_bad    = ((i16_mode_q == 2'd0 || i16_mode_q == 2'd3) && !intra_avail.b)
                   || ((i16_mode_q == 2'd1 || i16_mode_q == 2'd3) && !intra_avail.a)
                   || (i16_mode_q == 2'd3 && !intra_avail.d);
  assign chroma_bad = ((elem_value[1:0] == 2'd2 || elem_value[1:0] == 2'd3) && !intra_avail.b)
                   || ((elem_value[1:0] == 2'd1 || elem_value[1:0] == 2'd3) && !intra_avail.a)
                   || (elem_value[1:0] == 2'd3 && !intra_avail.d);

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
  logic       hold_end;
  rec_kind_e  marker_kind;
  logic       conceal_now;

  assign pic_last = (mb_addr_q == pic_size_q - 1'b1);
  assign row_last = ({1'b0, mb_x_q} == hdr_q.width_mbs - 1'b1);

  hv_mbsyn_rec u_rec (
    .hdr_i            (hdr_q),
    .mb_x_i           (mb_x_q),
    .mb_y_i           (mb_y_q),
    .first_in_pic_i   (mb_addr_q == '0),
    .last_in_pic_i    (pic_last),
    .first_in_slice_i (first_mb_q),
    .row_end_i        (row_last),
    .conceal_i        (conceal_now),
    .mbc_i            (mbc_q),
    .qp_i             (qp_q),
    .t8x8_i           (t8x8_q),
    .i16_mode_i       (i16_mode_q),
    .chroma_mode_i    (chroma_mode_q),
    .cbp_i            (cbp_q),
    .nb_avail_i       (nb_avail),
    .intra_avail_i    (intra_avail),
    .mode_i           (mode_q),
    .part_i           (part),
    .sub_i            (sub),
    .direct16_i       (direct16),
    .direct8_i        (direct8),
    .pred_flag_i      (pred_flag),
    .ref_idx_i        (ref_idx),
    .ref_gt0_i        (ref_gt0),
    .mvd_i            (mvd),
    .mvd_abs_i        (mvd_abs),
    .tc_y_i           (tc_y),
    .cbf_y_i          (cbf_y),
    .nz_y_i           (nz_y),
    .tc_c_i           (tc_c),
    .cbf_c_i          (cbf_c),
    .cbf_dc_i         (cbf_dc),
    .rec_o            (rec),
    .bottom_o         (bottom),
    .right_o          (right)
  );

  // ==========================================================================
  // I_PCM samples
  // ==========================================================================

  logic                  pcm_valid_q;
  coef_wr_t              pcm_q;
  logic [8:0]            pcm_idx_q;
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
  assign pcm_fill       = (state_q == ST_PCM) && elem_done && !elem_err && (pcm_idx_q == 9'd383);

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
      syn_above_q <= (state_q == ST_GAP || state_q == ST_FLUSH) ? '0 : above_q;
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
    save_now.end_held      = end_held_q;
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
  logic                flush_go;
  logic [MBADDR_W-1:0] flush_to;

  assign mb_next_addr = mb_addr_q + 1'b1;
  assign mb_next_x    = row_last ? '0 : mb_x_q + 1'b1;
  assign mb_next_y    = row_last ? mb_y_q + 1'b1 : mb_y_q;
  assign new_pic      = !pic_open_q || (slice_i.cur_slot != pic_slot_q)
                     || (slice_i.cur_poc != pic_poc_q) || (slice_i.first_mb == '0);

  assign slice_ready_o = (state_q == ST_IDLE) && !end_held_q && !stop_i && !hold_i && !save_req_i
                      && !restore_req_i;
  assign pic_start_o   = slice_valid_i && slice_ready_o && new_pic;

  // A held slice end is released by the job end or by the next slice, after
  // the macroblocks up to that slice or to the picture end are concealed
  assign flush_go = (state_q == ST_IDLE) && end_held_q && !hold_i && !save_req_i && !restore_req_i
                 && (job_end_i || slice_valid_i || stop_i);

  always_comb begin
    if (job_end_i || stop_i || new_pic || slice_i.first_mb > pic_size_q) begin
      flush_to = pic_size_q;
    end else if (slice_i.first_mb > next_expected_q) begin
      flush_to = slice_i.first_mb;
    end else begin
      flush_to = next_expected_q;
    end
  end

  // Emission conditions
  assign conceal_now = (state_q == ST_GAP) || (state_q == ST_ERR) || (state_q == ST_FLUSH);
  assign emit_mb     = ((state_q == ST_EMIT) || (state_q == ST_SKIP_EMIT)
                     || (state_q == ST_GAP && mb_addr_q != hdr_q.first_mb && mb_addr_q < pic_size_q)
                     || (state_q == ST_FLUSH && mb_addr_q < flush_to_q)
                     || (state_q == ST_ERR && mb_addr_q < pic_size_q))
                    && out_free && coef_room_i && !pcm_valid_q && !stop_i;
  assign hold_end    = (state_q == ST_END) && !stop_i && !err_bits_q[ERR_TIMEOUT] && pic_open_q
                    && (next_expected_q < pic_size_q);
  assign emit_marker = (((state_q == ST_END) && !hold_end) || (state_q == ST_SWITCH)
                     || (state_q == ST_FLUSH_END)) && out_free;
  assign marker_kind = (state_q == ST_SWITCH) ? REC_SWITCH : REC_END;

  assign coef_commit_o  = emit_mb;
  assign coef_discard_o = (state_q == ST_ERR && emit_mb) || (stop_i && state_q != ST_IDLE);

  assign mb_clear = (state_q == ST_SLICE) || (state_q == ST_MB);

  // Clear of the current macroblock fields
  task automatic clear_mb();
    mbc_q         <= slice_b ? MBC_B_SKIP : MBC_P_SKIP;
    i16_mode_q    <= '0;
    chroma_mode_q <= '0;
    cbp_q         <= '0;
    t8x8_q        <= 1'b0;
    qpd_q         <= '0;
    qp_q          <= qp_pred_q;
    mode_q        <= {16{4'd2}};
    blk_q         <= '0;
    pcm_idx_q     <= '0;
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic fail(input int unsigned bit_index);
    err_q                 <= 1'b1;
    err_bits_q[bit_index] <= 1'b1;
    state_q               <= ST_ERR;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Step to the next macroblock address
  task automatic step();
    mb_addr_q       <= mb_next_addr;
    mb_x_q          <= mb_next_x;
    mb_y_q          <= mb_next_y;
    next_expected_q <= mb_next_addr;
    next_x_q        <= mb_next_x;
    next_y_q        <= mb_next_y;
  endtask

  // After the macroblock layer: move to the next macroblock
  task automatic advance();
    step();
    first_mb_q   <= 1'b0;
    sp_skip_q    <= 1'b0;
    sp_count_q   <= row_last ? 8'd0 : sp_count_q + 8'd1;
    above_have_q <= 1'b0;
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
      end_held_q      <= 1'b0;
      flush_to_q      <= '0;
      flush_tail_q    <= 1'b0;
      qp_pred_q       <= '0;
      prev_valid_q    <= 1'b0;
      prev_qpd_nz_q   <= 1'b0;
      skip_left_q     <= '0;
      run_read_q      <= 1'b0;
      left_q          <= '0;
      mbc_q           <= MBC_P_SKIP;
      i16_mode_q      <= '0;
      chroma_mode_q   <= '0;
      cbp_q           <= '0;
      t8x8_q          <= 1'b0;
      qpd_q           <= '0;
      qp_q            <= '0;
      mode_q          <= '0;
      blk_q           <= '0;
      pcm_idx_q       <= '0;
      prev_mode_q     <= '0;
      err_q           <= 1'b0;
      err_bits_q      <= '0;
      slice_err_q     <= 1'b0;
    end else begin
      if (above_start_q) begin
        above_start_q <= 1'b0;
      end
      if (above_valid_i && above_ready_o) begin
        above_q      <= above_i;
        above_have_q <= 1'b1;
      end

      if (stop_i && state_q != ST_IDLE && state_q != ST_PARK && state_q != ST_SAVE
          && state_q != ST_RESTORE && state_q != ST_END && state_q != ST_FLUSH_END) begin
        err_bits_q[ERR_TIMEOUT] <= 1'b1;
        state_q                 <= (state_q == ST_FLUSH) ? ST_FLUSH_END : ST_END;
      end else begin
        unique case (state_q)
          // ------------------------------------------------------------------
          // Slice start, held slice ends and gap concealment
          // ------------------------------------------------------------------
          ST_IDLE: begin
            err_q       <= 1'b0;
            err_bits_q  <= '0;
            slice_err_q <= 1'b0;
            if (save_go) begin
              state_q <= ST_SAVE;
            end else if (restore_go) begin
              state_q <= ST_RESTORE;
            end else if (flush_go) begin
              flush_to_q   <= flush_to;
              flush_tail_q <= (flush_to == pic_size_q) && !stop_i;
              mb_addr_q    <= next_expected_q;
              mb_x_q       <= next_x_q;
              mb_y_q       <= next_y_q;
              state_q      <= stop_i ? ST_FLUSH_END : ST_FLUSH;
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

          // Rest of a held slice, up to the next slice or the picture end
          ST_FLUSH: begin
            if (mb_addr_q >= flush_to_q) begin
              state_q <= ST_FLUSH_END;
            end else if (emit_mb) begin
              step();
              left_q.avail <= 1'b0;
              if (flush_tail_q) begin
                err_bits_q[ERR_MISSING_MB] <= 1'b1;
              end
            end
          end

          ST_FLUSH_END: begin
            if (emit_marker) begin
              end_held_q <= 1'b0;
              state_q    <= ST_IDLE;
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
              end else begin
                state_q       <= cabac ? ST_CINIT : ST_MB;
                above_start_q <= 1'b1;
                above_have_q  <= 1'b0;
              end
            end else if (emit_mb) begin
              step();
              left_q.avail <= 1'b0;
            end
          end

          ST_CINIT: begin
            if (elem_done) begin
              state_q <= ST_CALIGN;
            end
          end

          ST_CALIGN: begin
            if (!req.need || elem_done) begin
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
          // mb_type and intra prediction
          // ------------------------------------------------------------------
          ST_MB_TYPE: begin
            run_read_q <= 1'b0;
            if (elem_done) begin
              if (elem_err) begin
                fail(elem_trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else if (mbt_inter) begin
                mbc_q   <= slice_b ? MBC_B : MBC_P;
                state_q <= ST_PRED;
              end else if (elem_value > 32'(intra_base) + 32'sd25) begin
                fail(ERR_SYNTAX);
              end else if (elem_value == 32'(intra_base)) begin
                mbc_q   <= MBC_I4X4;
                state_q <= hdr_q.t8x8_mode ? ST_T8X8_I : ST_PREV_MODE;
              end else if (elem_value == 32'(intra_base) + 32'sd25) begin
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

          // Inter prediction syntax in its own sequencer
          ST_PRED: begin
            if (pred_fail) begin
              fail(int'(pred_fail_bit));
            end else if (pred_done) begin
              state_q <= ST_CBP;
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

          // Residual blocks in their own sequencer
          ST_RES: begin
            if (res_fail) begin
              fail(ERR_SYNTAX);
            end else if (res_done) begin
              state_q <= ST_EMIT;
            end
          end

          // ------------------------------------------------------------------
          // I_PCM
          // ------------------------------------------------------------------
          ST_PCM_ALIGN: begin
            if (req.need && elem_done && elem_err) begin
              fail(ERR_TRUNCATED);
            end else if (!req.need || elem_done) begin
              state_q <= ST_PCM;
            end
          end

          ST_PCM: begin
            if (elem_done && elem_err) begin
              fail(ERR_TRUNCATED);
            end else if (elem_done) begin
              pcm_idx_q <= pcm_idx_q + 1'b1;
              if (pcm_idx_q == 9'd383) begin
                state_q <= cabac ? ST_PCM_INIT : ST_EMIT;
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

          // The failing macroblock is concealed, the rest of the slice later
          ST_ERR: begin
            slice_err_q <= 1'b1;
            if (mb_addr_q >= pic_size_q) begin
              state_q <= ST_END;
            end else if (emit_mb) begin
              left_q.avail <= 1'b0;
              step();
              state_q <= ST_END;
            end
          end

          ST_END: begin
            if (hold_end) begin
              end_held_q <= 1'b1;
              state_q    <= ST_IDLE;
            end else if (emit_marker) begin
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
              next_x_q        <= save_back.mb_x;
              next_y_q        <= save_back.mb_y;
              pic_slot_q      <= save_back.pic_slot;
              pic_poc_q       <= save_back.pic_poc;
              end_held_q      <= save_back.end_held;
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
  // Slice end and errors
  // ==========================================================================

  assign slice_end_o     = (state_q == ST_END) && (hold_end || emit_marker);
  assign slice_last_mb_o = next_expected_q - 1'b1;
  assign slice_err_o     = slice_err_q || err_q || (err_bits_q != '0);
  assign err_valid_o     = (slice_end_o || ((state_q == ST_FLUSH_END) && emit_marker))
                        && (err_bits_q != '0);
  assign err_o           = err_bits_q;

  assign busy_o = (state_q != ST_IDLE) || syn_valid_q || pcm_valid_q || !sv_idle
               || (end_held_q && (job_end_i || stop_i));

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_syn, syn_valid_o, syn_ready_i, syn_o)
  `HV_ASSERT_HANDSHAKE(a_se_req, se_req_valid_o && !stop_i, se_req_ready_i, se_req_o)
  `HV_ASSERT_HANDSHAKE(a_pcm_wr, pcm_wr_valid_o && !stop_i, pcm_wr_ready_i, pcm_wr_o)
  `HV_ASSERT(a_one_requester, !(se_req_valid_o && res_req_valid_o))
  `HV_ASSERT(a_commit_room, !coef_commit_o || coef_room_i)
  `HV_ASSERT(a_mb_in_pic, !(emit_mb && !conceal_now) || mb_addr_q < pic_size_q)
  `HV_ASSERT(a_sp_hold, !(sp_valid_o && !sp_ack_i) || (state_q == ST_SP))
  `HV_ASSERT(a_flush_held, !(state_q == ST_FLUSH) || end_held_q)
  `HV_ASSERT(a_no_slice_while_held, !(slice_ready_o && end_held_q))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
