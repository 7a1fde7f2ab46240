// ============================================================================
// hv_mbsyn_rec.sv : macroblock record and edge records
// ============================================================================

module hv_mbsyn_rec
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  // Slice and position
  /* verilator lint_off UNUSEDSIGNAL */
  input slice_hdr_t             hdr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [MBX_W-1:0] mb_x_i,
  input logic       [MBY_W-1:0] mb_y_i,
  input logic                   first_in_pic_i,
  input logic                   last_in_pic_i,
  input logic                   first_in_slice_i,
  input logic                   row_end_i,
  input logic                   conceal_i,

  // Macroblock layer
  input mb_class_e                 mbc_i,
  input logic      [QP_W-1:0]      qp_i,
  input logic                      t8x8_i,
  input logic      [     1:0]      i16_mode_i,
  input logic      [     1:0]      chroma_mode_i,
  input logic      [     5:0]      cbp_i,
  input nb_avail_t                 nb_avail_i,
  input nb_avail_t                 intra_avail_i,
  input logic      [    15:0][3:0] mode_i,

  // Prediction
  input part_e                                               part_i,
  input sub_part_e [ 3:0]                                    sub_i,
  input logic                                                direct16_i,
  input logic      [ 3:0]                                    direct8_i,
  input logic      [ 1:0][ 3:0]                              pred_flag_i,
  input logic      [ 1:0][ 3:0][REFIDX_W-1:0]                ref_idx_i,
  input logic      [ 1:0][ 3:0]                              ref_gt0_i,
  input mv_t       [ 1:0][15:0]                              mvd_i,
  input logic      [15:0][ 1:0][         1:0][MVD_ABS_W-1:0] mvd_abs_i,

  // Residual
  input logic [15:0][4:0]      tc_y_i,
  input logic [15:0]           cbf_y_i,
  input logic [15:0]           nz_y_i,
  input logic [ 1:0][3:0][4:0] tc_c_i,
  input logic [ 1:0][3:0]      cbf_c_i,
  input logic [ 2:0]           cbf_dc_i,

  output mb_syn_t   rec_o,
  output syn_edge_t bottom_o,
  output syn_edge_t right_o
);

  logic      intra;
  logic      skip_b;
  logic      direct16;
  sub_part_e direct_sub;

  assign intra      = is_intra(mbc_i);
  assign skip_b     = (mbc_i == MBC_B_SKIP);
  assign direct16   = skip_b || direct16_i;
  assign direct_sub = hdr_i.direct_8x8_inference ? SUB_8X8 : SUB_4X4;

  // ==========================================================================
  // Record
  // ==========================================================================

  always_comb begin
    rec_o                    = '0;
    rec_o.hdr.kind           = REC_MB;
    rec_o.hdr.ctx            = hdr_i.ctx;
    rec_o.hdr.sp_tag         = hdr_i.sp_tag;
    rec_o.hdr.mb_x           = mb_x_i;
    rec_o.hdr.mb_y           = mb_y_i;
    rec_o.hdr.first_in_pic   = first_in_pic_i;
    rec_o.hdr.last_in_pic    = last_in_pic_i;
    rec_o.hdr.first_in_slice = first_in_slice_i && !conceal_i;
    rec_o.hdr.row_end        = row_end_i;
    rec_o.mbc                = conceal_i ? MBC_CONCEAL : mbc_i;
    rec_o.slice_id           = hdr_i.slice_id;
    // I_PCM and concealed records carry QP 0; the prediction keeps QP_Y,PRED
    if (conceal_i || mbc_i == MBC_IPCM) begin
      rec_o.qp_y = '0;
    end else begin
      rec_o.qp_y = qp_i;
    end
    rec_o.qp_cb = chroma_qp(rec_o.qp_y, hdr_i.chroma_qp_ofs);
    rec_o.qp_cr = chroma_qp(rec_o.qp_y, hdr_i.chroma_qp_ofs2);
    if (!conceal_i) begin
      rec_o.part        = direct16 ? PART_8X8 : part_i;
      rec_o.sub_part    = direct16 ? {4{direct_sub}} : sub_i;
      rec_o.direct16    = direct16;
      rec_o.direct8     = direct16 ? 4'hF : direct8_i;
      rec_o.t8x8        = t8x8_i;
      rec_o.i16_mode    = i16_mode_i;
      rec_o.chroma_mode = chroma_mode_i;
      rec_o.nb_avail    = intra ? intra_avail_i : nb_avail_i;
      rec_o.cbf.luma    = nz_y_i;
      rec_o.cbf.luma_dc = cbf_dc_i[0];
      rec_o.cbf.cb_dc   = cbf_dc_i[1];
      rec_o.cbf.cr_dc   = cbf_dc_i[2];
      rec_o.cbf.cb_ac   = cbf_c_i[0];
      rec_o.cbf.cr_ac   = cbf_c_i[1];
      rec_o.nz_luma     = nz_y_i;
      if (mbc_i == MBC_I4X4 || mbc_i == MBC_I8X8) begin
        rec_o.intra_mode = mode_i;
      end
      // P_Skip predicts from list 0 index 0, direct blocks are left to the predictor
      if (mbc_i == MBC_P_SKIP) begin
        rec_o.pred_flag[0] = 4'hF;
      end else if (!intra && !skip_b) begin
        rec_o.pred_flag = pred_flag_i;
        rec_o.ref_idx   = ref_idx_i;
        rec_o.mvd       = mvd_i;
      end
    end
  end

  // ==========================================================================
  // Bottom and right edges
  // ==========================================================================

  always_comb begin
    bottom_o             = '0;
    bottom_o.avail       = !conceal_i;
    bottom_o.slice_id    = hdr_i.slice_id;
    bottom_o.mbc         = conceal_i ? MBC_CONCEAL : mbc_i;
    bottom_o.t8x8        = t8x8_i && !conceal_i;
    bottom_o.cbp         = (mbc_i == MBC_IPCM) ? 6'h2F : cbp_i;
    bottom_o.cbf_dc_y    = cbf_dc_i[0];
    bottom_o.cbf_dc_cb   = cbf_dc_i[1];
    bottom_o.cbf_dc_cr   = cbf_dc_i[2];
    bottom_o.chroma_mode = chroma_mode_i;
    bottom_o.direct16    = direct16;
    right_o              = bottom_o;
    for (int i = 0; i < 4; i++) begin
      bottom_o.cbf_y[i]   = cbf_y_i[blk_idx(2'(i), 2'd3)];
      bottom_o.tc_y[i]    = tc_y_i[blk_idx(2'(i), 2'd3)];
      bottom_o.mode[i]    = mode_i[blk_idx(2'(i), 2'd3)];
      bottom_o.mvd_abs[i] = mvd_abs_i[blk_idx(2'(i), 2'd3)];
      right_o.cbf_y[i]    = cbf_y_i[blk_idx(2'd3, 2'(i))];
      right_o.tc_y[i]     = tc_y_i[blk_idx(2'd3, 2'(i))];
      right_o.mode[i]     = mode_i[blk_idx(2'd3, 2'(i))];
      right_o.mvd_abs[i]  = mvd_abs_i[blk_idx(2'd3, 2'(i))];
    end
    for (int i = 0; i < 2; i++) begin
      bottom_o.cbf_cb[i] = cbf_c_i[0][2+i];
      bottom_o.cbf_cr[i] = cbf_c_i[1][2+i];
      bottom_o.tc_cb[i]  = tc_c_i[0][2+i];
      bottom_o.tc_cr[i]  = tc_c_i[1][2+i];
      right_o.cbf_cb[i]  = cbf_c_i[0][2*i+1];
      right_o.cbf_cr[i]  = cbf_c_i[1][2*i+1];
      right_o.tc_cb[i]   = tc_c_i[0][2*i+1];
      right_o.tc_cr[i]   = tc_c_i[1][2*i+1];
    end
    for (int l = 0; l < 2; l++) begin
      bottom_o.ref_gt0[l] = {ref_gt0_i[l][3], ref_gt0_i[l][2]};
      right_o.ref_gt0[l]  = {ref_gt0_i[l][3], ref_gt0_i[l][1]};
    end
  end

endmodule
