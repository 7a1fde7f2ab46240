// ============================================================================
// hv_mbsyn_mb.sv : macroblock layer of one macroblock
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_mb
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Slice and position
  input slice_hdr_t             hdr_i,
  input logic       [MBX_W-1:0] mb_x_i,
  input logic       [MBY_W-1:0] mb_y_i,
  input logic                   first_in_pic_i,
  input logic                   last_in_pic_i,
  input logic                   first_in_slice_i,
  input logic                   row_end_i,
  input logic                   conceal_i,
  input syn_edge_t              left_i,
  input above_win_t             above_i,
  input logic       [ QP_W-1:0] qp_pred_i,
  input logic                   qpd_inc_i,

  // Macroblock control
  input  logic       clear_i,
  input  logic       start_i,
  output logic       done_o,
  output logic       fail_o,
  output logic [3:0] fail_bit_o,
  output logic       busy_o,

  // Elements
  output elem_req_t                  req_o,
  input  logic                       taken_i,
  input  elem_rsp_t                  rsp_i,
  input  logic      [           2:0] bit_ofs_i,
  output blk_cat_e                   res_cat_o,
  output logic      [COEF_IDX_W-1:0] res_base_o,
  output logic      [           6:0] res_max_o,
  input  se_rsp_t                    se_rsp_i,
  output logic      [           1:0] skip_inc_o,

  // CAVLC residual
  output logic       res_req_valid_o,
  input  logic       res_req_ready_i,
  output cavlc_req_t res_req_o,
  output cavlc_nb_t  res_nb_o,
  input  logic       res_rsp_valid_i,
  input  cavlc_rsp_t res_rsp_i,

  // I_PCM samples
  output logic     pcm_wr_valid_o,
  input  logic     pcm_wr_ready_i,
  output coef_wr_t pcm_wr_o,

  // Record and edges
  output logic      [QP_W-1:0] qp_o,
  output logic                 qpd_nz_o,
  output mb_syn_t              rec_o,
  output syn_edge_t            bottom_o,
  output syn_edge_t            right_o
);

  typedef enum logic [3:0] {
    M_IDLE,
    M_TYPE,
    M_INTRA,
    M_PRED,
    M_CBP,
    M_T8X8,
    M_QPD,
    M_RES,
    M_PCM,
    M_DONE
  } mb_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  mb_state_e              state_q;
  mb_class_e              mbc_q;
  logic        [     1:0] i16_mode_q;
  logic        [     5:0] cbp_q;
  logic                   t8x8_q;
  logic signed [     6:0] qpd_q;
  logic        [QP_W-1:0] qp_q;

  logic                   cabac;
  logic                   slice_b;
  logic                   cur_intra;
  logic        [    15:0] slice_aux;

  assign cabac     = hdr_i.cabac;
  assign slice_b   = (hdr_i.slice_type == SLICE_B);
  assign cur_intra = is_intra(mbc_q);
  assign slice_aux = {14'd0, hdr_i.slice_type};

  // ==========================================================================
  // Neighbour terms
  // ==========================================================================

  logic      [ 3:0]                                    nb_blk;
  logic      [ 1:0]                                    nb_cblk;
  logic                                                nb_plane;
  logic                                                nb_list;
  nb_avail_t                                           nb_avail;
  nb_avail_t                                           intra_avail;
  logic      [ 4:0]                                    nc_luma;
  logic      [ 4:0]                                    nc_chroma;
  logic      [ 1:0]                                    nc_ok_luma;
  logic      [ 1:0]                                    nc_ok_chroma;
  logic      [ 4:0]                                    tc_a_luma;
  logic      [ 4:0]                                    tc_b_luma;
  logic      [ 4:0]                                    tc_a_chroma;
  logic      [ 4:0]                                    tc_b_chroma;
  logic      [ 1:0]                                    cbf_inc_luma;
  logic      [ 1:0]                                    cbf_inc_chroma;
  logic      [ 1:0]                                    cbf_inc_dc_y;
  logic      [ 1:0]                                    cbf_inc_dc_c;
  logic      [ 3:0]                                    pred_mode;
  logic                                                blk_left_ok;
  logic                                                blk_top_ok;
  logic                                                blk_corner_ok;
  logic      [ 1:0]                                    ref_inc;
  logic      [ 1:0]                                    mvd_inc_x;
  logic      [ 1:0]                                    mvd_inc_y;
  logic      [ 1:0]                                    mbtype_inc;
  logic      [ 1:0]                                    mbtype_inc_b;
  logic      [ 1:0]                                    t8x8_inc;
  logic      [ 1:0]                                    chroma_inc;
  logic      [ 7:0]                                    cbp_cond;

  // Fields of the sequencers
  logic      [15:0][ 3:0]                              mode;
  logic                                                intra_t8x8;
  logic      [ 1:0]                                    chroma_mode;
  part_e                                               part;
  sub_part_e [ 3:0]                                    sub;
  logic                                                direct16;
  logic      [ 3:0]                                    direct8;
  logic                                                small_parts;
  logic      [ 1:0][ 3:0]                              pred_flag;
  logic      [ 1:0][ 3:0][REFIDX_W-1:0]                ref_idx;
  logic      [ 1:0][ 3:0]                              ref_gt0;
  mv_t       [ 1:0][15:0]                              mvd;
  logic      [15:0][ 1:0][         1:0][MVD_ABS_W-1:0] mvd_abs;
  logic      [15:0][ 4:0]                              tc_y;
  logic      [15:0]                                    cbf_y;
  logic      [15:0]                                    nz_y;
  logic      [ 1:0][ 3:0][         4:0]                tc_c;
  logic      [ 1:0][ 3:0]                              cbf_c;
  logic      [ 2:0]                                    cbf_dc;

  hv_mbsyn_nb u_nb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (hdr_i.slice_id),
    .constrained_intra_i(hdr_i.constrained_intra),
    .cur_intra_i        (cur_intra),
    .mb_x_i             (mb_x_i),
    .mb_y_i             (mb_y_i),
    .width_mbs_i        (hdr_i.width_mbs),
    .left_i             (left_i),
    .above_i            (above_i),
    .cur_tc_y_i         (tc_y),
    .cur_cbf_y_i        (cbf_y),
    .cur_mode_i         (mode),
    .cur_mvd_abs_i      (mvd_abs),
    .cur_ref_gt0_i      (ref_gt0),
    .cur_tc_c_i         (tc_c),
    .cur_cbf_c_i        (cbf_c),
    .blk_i              (nb_blk),
    .cblk_i             (nb_cblk),
    .plane_i            (nb_plane),
    .list_i             (nb_list),
    .nb_avail_o         (nb_avail),
    .intra_avail_o      (intra_avail),
    .nc_luma_o          (nc_luma),
    .nc_chroma_o        (nc_chroma),
    .nc_ok_luma_o       (nc_ok_luma),
    .nc_ok_chroma_o     (nc_ok_chroma),
    .tc_a_luma_o        (tc_a_luma),
    .tc_b_luma_o        (tc_b_luma),
    .tc_a_chroma_o      (tc_a_chroma),
    .tc_b_chroma_o      (tc_b_chroma),
    .cbf_inc_luma_o     (cbf_inc_luma),
    .cbf_inc_chroma_o   (cbf_inc_chroma),
    .cbf_inc_dc_y_o     (cbf_inc_dc_y),
    .cbf_inc_dc_c_o     (cbf_inc_dc_c),
    .pred_mode_o        (pred_mode),
    .blk_left_ok_o      (blk_left_ok),
    .blk_top_ok_o       (blk_top_ok),
    .blk_corner_ok_o    (blk_corner_ok),
    .ref_inc_o          (ref_inc),
    .mvd_inc_x_o        (mvd_inc_x),
    .mvd_inc_y_o        (mvd_inc_y),
    .skip_inc_o         (skip_inc_o),
    .mbtype_inc_o       (mbtype_inc),
    .mbtype_inc_b_o     (mbtype_inc_b),
    .t8x8_inc_o         (t8x8_inc),
    .chroma_inc_o       (chroma_inc),
    .cbp_cond_o         (cbp_cond)
  );

  // ==========================================================================
  // Requests of this level and of the sequencers below
  // ==========================================================================

  elem_req_t own_req;
  elem_req_t intra_req;
  elem_req_t pred_req;
  elem_req_t res_req;
  elem_req_t pcm_req;
  elem_rsp_t intra_rsp;
  elem_rsp_t pred_rsp;
  elem_rsp_t pcm_rsp;
  logic      t8x8_present;

  always_comb begin
    unique case (state_q)
      M_INTRA: req_o = intra_req;
      M_PRED: begin
        req_o             = pred_req;
        req_o.from_reader = !cabac;
      end
      M_RES:   req_o = res_req;
      M_PCM:   req_o = pcm_req;
      default: req_o = own_req;
    endcase
  end

  always_comb begin
    intra_rsp      = rsp_i;
    pred_rsp       = rsp_i;
    pcm_rsp        = rsp_i;
    intra_rsp.done = rsp_i.done && (state_q == M_INTRA);
    pred_rsp.done  = rsp_i.done && (state_q == M_PRED);
    pcm_rsp.done   = rsp_i.done && (state_q == M_PCM);
  end

  // transform_size_8x8_flag of inter macroblocks
  logic [5:0] cbp_new;
  logic       t8x8_after_cbp;

  always_comb begin
    if (cabac) begin
      cbp_new = rsp_i.value[5:0];
    end else if (cur_intra) begin
      cbp_new = cbp_intra(rsp_i.value[5:0]);
    end else begin
      cbp_new = cbp_inter(rsp_i.value[5:0]);
    end
  end

  assign t8x8_present   = hdr_i.t8x8_mode && !cur_intra && (cbp_q[3:0] != 4'd0) && !small_parts;
  assign t8x8_after_cbp = hdr_i.t8x8_mode && !cur_intra && (cbp_new[3:0] != 4'd0) && !small_parts;

  // ==========================================================================
  // Own elements of the layer
  // ==========================================================================

  own_elem_e            own_elem;
  logic                 own_fail;
  logic      [QP_W-1:0] qp_new;
  logic      [     5:0] intra_base;

  always_comb begin
    unique case (state_q)
      M_TYPE:  own_elem = OWN_TYPE;
      M_CBP:   own_elem = OWN_CBP;
      M_T8X8:  own_elem = OWN_T8X8;
      M_QPD:   own_elem = OWN_QPD;
      default: own_elem = OWN_NONE;
    endcase
  end

  hv_mbsyn_own u_own (
    .elem_i        (own_elem),
    .cabac_i       (cabac),
    .slice_type_i  (hdr_i.slice_type),
    .mbtype_inc_i  (mbtype_inc),
    .mbtype_inc_b_i(mbtype_inc_b),
    .cbp_cond_i    (cbp_cond),
    .t8x8_present_i(t8x8_present),
    .t8x8_inc_i    (t8x8_inc),
    .qpd_inc_i     (qpd_inc_i),
    .intra_base_i  (intra_base),
    .qp_pred_i     (qp_pred_i),
    .rsp_i         (rsp_i),
    .req_o         (own_req),
    .fail_o        (own_fail),
    .qp_o          (qp_new)
  );

  // ==========================================================================
  // Sequencers below the macroblock layer
  // ==========================================================================

  logic             intra_start;
  logic             intra_i16;
  logic             intra_done;
  logic             intra_fail;
  logic  [3:0]      intra_blk;
  logic             pred_start;
  part_e            pred_part;
  logic  [1:0][1:0] pred_lists;
  logic             pred_direct16;
  logic             pred_ref0;
  logic             pred_done;
  logic             pred_fail;
  logic  [3:0]      pred_fail_bit;
  logic  [3:0]      pred_blk;
  logic             res_done;
  logic             res_fail;
  logic  [3:0]      res_blk;
  logic             pcm_start;
  logic             pcm_done;
  logic             pcm_fail;
  logic             pcm_fill;
  logic             pcm_busy;

  hv_mbsyn_intra u_intra (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cabac_i        (cabac),
    .t8x8_mode_i    (hdr_i.t8x8_mode),
    .slice_aux_i    (slice_aux),
    .clear_i        (clear_i),
    .start_i        (intra_start),
    .i16_i          (intra_i16),
    .i16_mode_i     (i16_mode_q),
    .done_o         (intra_done),
    .fail_o         (intra_fail),
    .req_o          (intra_req),
    .taken_i        (taken_i && state_q == M_INTRA),
    .rsp_i          (intra_rsp),
    .nb_blk_o       (intra_blk),
    .intra_avail_i  (intra_avail),
    .pred_mode_i    (pred_mode),
    .blk_left_ok_i  (blk_left_ok),
    .blk_top_ok_i   (blk_top_ok),
    .blk_corner_ok_i(blk_corner_ok),
    .t8x8_inc_i     (t8x8_inc),
    .chroma_inc_i   (chroma_inc),
    .t8x8_o         (intra_t8x8),
    .mode_o         (mode),
    .chroma_mode_o  (chroma_mode)
  );

  hv_mbsyn_pred u_pred (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slice_b_i   (slice_b),
    .inference_i (hdr_i.direct_8x8_inference),
    .num_ref_l0_i(hdr_i.num_ref_l0),
    .num_ref_l1_i(hdr_i.num_ref_l1),
    .slice_aux_i (slice_aux),
    .clear_i     (clear_i),
    .start_i     (pred_start),
    .part_i      (pred_part),
    .lists_i     (pred_lists),
    .direct16_i  (pred_direct16),
    .ref0_i      (pred_ref0),
    .done_o      (pred_done),
    .fail_o      (pred_fail),
    .fail_bit_o  (pred_fail_bit),
    .req_o       (pred_req),
    .taken_i     (taken_i && state_q == M_PRED),
    .rsp_i       (pred_rsp),
    .nb_blk_o    (pred_blk),
    .nb_list_o   (nb_list),
    .ref_inc_i   (ref_inc),
    .mvd_inc_x_i (mvd_inc_x),
    .mvd_inc_y_i (mvd_inc_y),
    .part_o      (part),
    .sub_o       (sub),
    .direct16_o  (direct16),
    .direct8_o   (direct8),
    .small_o     (small_parts),
    .pred_flag_o (pred_flag),
    .ref_idx_o   (ref_idx),
    .ref_gt0_o   (ref_gt0),
    .mvd_o       (mvd),
    .mvd_abs_o   (mvd_abs)
  );

  hv_mbsyn_res u_res (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .stop_i          (stop_i),
    .clear_i         (clear_i),
    .drop_i          (fail_o),
    .active_i        (state_q == M_RES),
    .pcm_fill_i      (pcm_fill),
    .cabac_i         (cabac),
    .mbc_i           (mbc_q),
    .cbp_i           (cbp_q),
    .t8x8_i          (t8x8_q),
    .done_o          (res_done),
    .fail_o          (res_fail),
    .nb_blk_o        (res_blk),
    .nb_cblk_o       (nb_cblk),
    .nb_plane_o      (nb_plane),
    .nc_luma_i       (nc_luma),
    .nc_chroma_i     (nc_chroma),
    .nc_ok_luma_i    (nc_ok_luma),
    .nc_ok_chroma_i  (nc_ok_chroma),
    .tc_a_luma_i     (tc_a_luma),
    .tc_b_luma_i     (tc_b_luma),
    .tc_a_chroma_i   (tc_a_chroma),
    .tc_b_chroma_i   (tc_b_chroma),
    .cbf_inc_luma_i  (cbf_inc_luma),
    .cbf_inc_chroma_i(cbf_inc_chroma),
    .cbf_inc_dc_y_i  (cbf_inc_dc_y),
    .cbf_inc_dc_c_i  (cbf_inc_dc_c),
    .req_o           (res_req),
    .cat_o           (res_cat_o),
    .base_o          (res_base_o),
    .max_o           (res_max_o),
    .se_taken_i      (taken_i),
    .se_done_i       (rsp_i.done && state_q == M_RES),
    .se_rsp_i        (se_rsp_i),
    .res_req_valid_o (res_req_valid_o),
    .res_req_ready_i (res_req_ready_i),
    .res_req_o       (res_req_o),
    .res_nb_o        (res_nb_o),
    .res_rsp_valid_i (res_rsp_valid_i),
    .res_rsp_i       (res_rsp_i),
    .tc_y_o          (tc_y),
    .cbf_y_o         (cbf_y),
    .nz_y_o          (nz_y),
    .tc_c_o          (tc_c),
    .cbf_c_o         (cbf_c),
    .cbf_dc_o        (cbf_dc)
  );

  hv_mbsyn_pcm u_pcm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stop_i        (stop_i),
    .cabac_i       (cabac),
    .start_i       (pcm_start),
    .done_o        (pcm_done),
    .fail_o        (pcm_fail),
    .fill_o        (pcm_fill),
    .busy_o        (pcm_busy),
    .bit_ofs_i     (bit_ofs_i),
    .req_o         (pcm_req),
    .rsp_i         (pcm_rsp),
    .pcm_wr_valid_o(pcm_wr_valid_o),
    .pcm_wr_ready_i(pcm_wr_ready_i),
    .pcm_wr_o      (pcm_wr_o)
  );

  always_comb begin
    unique case (state_q)
      M_INTRA: nb_blk = intra_blk;
      M_PRED:  nb_blk = pred_blk;
      default: nb_blk = res_blk;
    endcase
  end

  // ==========================================================================
  // mb_type
  // ==========================================================================

  logic       type_inter;
  logic [1:0] i16_mode;
  logic [5:0] i16_cbp;

  hv_mbsyn_type u_type (
    .slice_type_i (hdr_i.slice_type),
    .type_ok_i    ((state_q == M_TYPE) && rsp_i.done && !rsp_i.err),
    .value_i      (rsp_i.value),
    .intra_base_o (intra_base),
    .inter_o      (type_inter),
    .i16_o        (intra_i16),
    .i16_mode_o   (i16_mode),
    .i16_cbp_o    (i16_cbp),
    .part_o       (pred_part),
    .lists_o      (pred_lists),
    .direct16_o   (pred_direct16),
    .ref0_o       (pred_ref0),
    .pred_start_o (pred_start),
    .intra_start_o(intra_start),
    .pcm_start_o  (pcm_start)
  );

  // ==========================================================================
  // Element checks
  // ==========================================================================

  always_comb begin
    fail_o     = own_fail;
    fail_bit_o = rsp_i.trunc ? 4'(ERR_TRUNCATED) : 4'(ERR_SYNTAX);
    unique case (state_q)
      M_INTRA: fail_o = intra_fail;
      M_PRED: begin
        fail_o     = pred_fail;
        fail_bit_o = pred_fail_bit;
      end
      M_RES: begin
        fail_o = res_fail || (rsp_i.done && rsp_i.trunc);
        if (!cabac && res_rsp_i.trunc) begin
          fail_bit_o = 4'(ERR_TRUNCATED);
        end
      end
      M_PCM: begin
        fail_o     = pcm_fail;
        fail_bit_o = 4'(ERR_TRUNCATED);
      end
      default: ;
    endcase
  end

  // The residual sequencer is done once its last answer is in its
  // registers, so the macroblock is reported done in that cycle
  assign done_o = (state_q == M_DONE) || ((state_q == M_RES) && res_done && !stop_i);
  assign busy_o = pcm_busy;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= M_IDLE;
      mbc_q      <= MBC_P_SKIP;
      i16_mode_q <= '0;
      cbp_q      <= '0;
      t8x8_q     <= 1'b0;
      qpd_q      <= '0;
      qp_q       <= '0;
    end else if (clear_i) begin
      state_q    <= start_i ? M_TYPE : M_IDLE;
      mbc_q      <= slice_b ? MBC_B_SKIP : MBC_P_SKIP;
      i16_mode_q <= '0;
      cbp_q      <= '0;
      t8x8_q     <= 1'b0;
      qpd_q      <= '0;
      qp_q       <= qp_pred_i;
    end else if (fail_o || stop_i) begin
      state_q <= M_IDLE;
    end else begin
      unique case (state_q)
        M_IDLE: begin
          if (start_i) begin
            state_q <= M_TYPE;
          end
        end

        M_TYPE: begin
          if (rsp_i.done) begin
            if (type_inter) begin
              mbc_q   <= slice_b ? MBC_B : MBC_P;
              state_q <= M_PRED;
            end else if (rsp_i.value == 32'(intra_base)) begin
              mbc_q   <= MBC_I4X4;
              state_q <= M_INTRA;
            end else if (pcm_start) begin
              mbc_q   <= MBC_IPCM;
              state_q <= M_PCM;
            end else begin
              mbc_q      <= MBC_I16X16;
              i16_mode_q <= i16_mode;
              cbp_q      <= i16_cbp;
              state_q    <= M_INTRA;
            end
          end
        end

        M_INTRA: begin
          if (intra_done) begin
            if (intra_t8x8) begin
              t8x8_q <= 1'b1;
              mbc_q  <= MBC_I8X8;
            end
            state_q <= (mbc_q == MBC_I16X16) ? M_QPD : M_CBP;
          end
        end

        M_PRED: begin
          if (pred_done) begin
            state_q <= M_CBP;
          end
        end

        // transform_size_8x8_flag is skipped at once when it is absent
        M_CBP: begin
          if (rsp_i.done) begin
            cbp_q <= cbp_new;
            if (t8x8_after_cbp) begin
              state_q <= M_T8X8;
            end else begin
              state_q <= (cbp_new != 6'd0) ? M_QPD : M_RES;
            end
          end
        end

        M_T8X8: begin
          if (rsp_i.done) begin
            t8x8_q  <= rsp_i.value[0];
            state_q <= M_QPD;
          end
        end

        M_QPD: begin
          if (rsp_i.done) begin
            qpd_q   <= 7'(rsp_i.value);
            qp_q    <= qp_new;
            state_q <= M_RES;
          end
        end

        M_RES: begin
          if (res_done) begin
            state_q <= M_IDLE;
          end
        end

        M_PCM: begin
          if (pcm_done) begin
            state_q <= M_DONE;
          end
        end

        M_DONE: begin
          state_q <= M_IDLE;
        end

        default: state_q <= M_IDLE;
      endcase
    end
  end

  assign qp_o     = qp_q;
  assign qpd_nz_o = (qpd_q != '0);

  // ==========================================================================
  // Record and edges
  // ==========================================================================

  hv_mbsyn_rec u_rec (
    .hdr_i           (hdr_i),
    .mb_x_i          (mb_x_i),
    .mb_y_i          (mb_y_i),
    .first_in_pic_i  (first_in_pic_i),
    .last_in_pic_i   (last_in_pic_i),
    .first_in_slice_i(first_in_slice_i),
    .row_end_i       (row_end_i),
    .conceal_i       (conceal_i),
    .mbc_i           (mbc_q),
    .qp_i            (qp_q),
    .t8x8_i          (t8x8_q),
    .i16_mode_i      (i16_mode_q),
    .chroma_mode_i   (chroma_mode),
    .cbp_i           (cbp_q),
    .nb_avail_i      (nb_avail),
    .intra_avail_i   (intra_avail),
    .mode_i          (mode),
    .part_i          (part),
    .sub_i           (sub),
    .direct16_i      (direct16),
    .direct8_i       (direct8),
    .pred_flag_i     (pred_flag),
    .ref_idx_i       (ref_idx),
    .ref_gt0_i       (ref_gt0),
    .mvd_i           (mvd),
    .mvd_abs_i       (mvd_abs),
    .tc_y_i          (tc_y),
    .cbf_y_i         (cbf_y),
    .nz_y_i          (nz_y),
    .tc_c_i          (tc_c),
    .cbf_c_i         (cbf_c),
    .cbf_dc_i        (cbf_dc),
    .rec_o           (rec_o),
    .bottom_o        (bottom_o),
    .right_o         (right_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_one_sequencer, $onehot0({intra_start, pred_start, pcm_start}))
  `HV_ASSERT(a_t8x8_present, (state_q != M_T8X8) || t8x8_present)
  `HV_ASSERT_KNOWN(a_mb_state_known, state_q)

endmodule
