// ============================================================================
// hv_mbsyn_nb.sv : neighbour terms for the macroblock syntax decoder
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_nb
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Slice and position
  input logic [      7:0] slice_id_i,
  input logic             constrained_intra_i,
  input logic             cur_intra_i,
  input logic [MBX_W-1:0] mb_x_i,
  input logic [MBY_W-1:0] mb_y_i,
  input logic [  MBX_W:0] width_mbs_i,

  // Neighbour macroblocks
  input syn_edge_t  left_i,
  input above_win_t above_i,

  // Current macroblock so far
  input logic [15:0][4:0]                     cur_tc_y_i,
  input logic [15:0]                          cur_cbf_y_i,
  input logic [15:0][3:0]                     cur_mode_i,
  input logic [15:0][1:0][1:0][MVD_ABS_W-1:0] cur_mvd_abs_i,
  input logic [ 1:0][3:0]                     cur_ref_gt0_i,
  input logic [ 1:0][3:0][4:0]                cur_tc_c_i,
  input logic [ 1:0][3:0]                     cur_cbf_c_i,

  // Block of interest
  input logic [3:0] blk_i,
  input logic [1:0] cblk_i,
  input logic       plane_i,
  input logic       list_i,

  // Macroblock availability
  output nb_avail_t nb_avail_o,
  output nb_avail_t intra_avail_o,

  // Terms for the block of interest
  output logic [4:0] nc_luma_o,
  output logic [4:0] nc_chroma_o,
  output logic [1:0] nc_ok_luma_o,
  output logic [1:0] nc_ok_chroma_o,
  output logic [4:0] tc_a_luma_o,
  output logic [4:0] tc_b_luma_o,
  output logic [4:0] tc_a_chroma_o,
  output logic [4:0] tc_b_chroma_o,
  output logic [1:0] cbf_inc_luma_o,
  output logic [1:0] cbf_inc_chroma_o,
  output logic [1:0] cbf_inc_dc_y_o,
  output logic [1:0] cbf_inc_dc_c_o,
  output logic [3:0] pred_mode_o,
  output logic       blk_left_ok_o,
  output logic       blk_top_ok_o,
  output logic       blk_corner_ok_o,
  output logic [1:0] ref_inc_o,
  output logic [1:0] mvd_inc_x_o,
  output logic [1:0] mvd_inc_y_o,

  // Macroblock-level terms
  output logic [1:0] skip_inc_o,
  output logic [1:0] mbtype_inc_o,
  output logic [1:0] mbtype_inc_b_o,
  output logic [1:0] t8x8_inc_o,
  output logic [1:0] chroma_inc_o,
  output logic [7:0] cbp_cond_o
);

  syn_edge_t above;
  logic      left_ok;
  logic      above_ok;
  logic      c_ok;
  logic      d_ok;

  // Only availability is read from the diagonal neighbours
  /* verilator lint_off UNUSEDSIGNAL */
  syn_edge_t above_left;
  syn_edge_t above_right;
  /* verilator lint_on UNUSEDSIGNAL */

  assign above = above_i.b.syn;
  assign above_left = above_i.d.syn;
  assign above_right = above_i.c.syn;

  // ==========================================================================
  // Macroblock availability
  // ==========================================================================

  assign left_ok = (mb_x_i != '0) && left_i.avail && (left_i.slice_id == slice_id_i);
  assign above_ok = (mb_y_i != '0) && above_i.b_valid && above.avail
                   && (above.slice_id == slice_id_i);
  assign c_ok       = (mb_y_i != '0) && ({1'b0, mb_x_i} + 1'b1 < width_mbs_i) && above_i.c_valid
                   && above_right.avail && (above_right.slice_id == slice_id_i);
  assign d_ok       = (mb_y_i != '0) && (mb_x_i != '0) && above_i.d_valid
                   && above_left.avail && (above_left.slice_id == slice_id_i);

  assign nb_avail_o = '{d: d_ok, c: c_ok, b: above_ok, a: left_ok};

  // Inter neighbours are not used for intra prediction under constrained_intra_pred
  always_comb begin
    intra_avail_o.a = left_ok && (!constrained_intra_i || is_intra(left_i.mbc));
    intra_avail_o.b = above_ok && (!constrained_intra_i || is_intra(above.mbc));
    intra_avail_o.c = c_ok && (!constrained_intra_i || is_intra(above_right.mbc));
    intra_avail_o.d = d_ok && (!constrained_intra_i || is_intra(above_left.mbc));
  end

  // ==========================================================================
  // Luma block neighbours
  // ==========================================================================

  logic [1:0] bx;
  logic [1:0] by;
  logic       a_int;
  logic       b_int;
  logic [3:0] a_blk;
  logic [3:0] b_blk;
  logic       a_ok;
  logic       b_ok;

  assign bx    = blk_x(blk_i);
  assign by    = blk_y(blk_i);
  assign a_int = (bx != 2'd0);
  assign b_int = (by != 2'd0);
  assign a_blk = blk_idx(bx - 2'd1, by);
  assign b_blk = blk_idx(bx, by - 2'd1);
  assign a_ok  = a_int || left_ok;
  assign b_ok  = b_int || above_ok;

  // nC, clause 9.2.1
  logic [4:0] tc_a;
  logic [4:0] tc_b;

  assign tc_a = a_int ? cur_tc_y_i[a_blk] : left_i.tc_y[by];
  assign tc_b = b_int ? cur_tc_y_i[b_blk] : above.tc_y[bx];

  always_comb begin
    case ({
      a_ok, b_ok
    })
      2'b11:   nc_luma_o = 5'((6'(tc_a) + 6'(tc_b) + 6'd1) >> 1);
      2'b10:   nc_luma_o = tc_a;
      2'b01:   nc_luma_o = tc_b;
      default: nc_luma_o = '0;
    endcase
  end

  // coded_block_flag, clause 9.3.3.1.1.9
  logic cbf_a;
  logic cbf_b;

  assign cbf_a = a_int ? cur_cbf_y_i[a_blk] : (left_ok ? left_i.cbf_y[by] : cur_intra_i);
  assign cbf_b = b_int ? cur_cbf_y_i[b_blk] : (above_ok ? above.cbf_y[bx] : cur_intra_i);
  assign cbf_inc_luma_o = {cbf_b, cbf_a};
  assign nc_ok_luma_o = {b_ok, a_ok};
  assign tc_a_luma_o = tc_a;
  assign tc_b_luma_o = tc_b;

  assign cbf_inc_dc_y_o = {
    above_ok ? above.cbf_dc_y : cur_intra_i, left_ok ? left_i.cbf_dc_y : cur_intra_i
  };

  // Intra prediction modes, clauses 8.3.1.1 and 8.3.2.1
  logic       a_intra_ok;
  logic       b_intra_ok;
  logic [3:0] mode_a;
  logic [3:0] mode_b;

  assign a_intra_ok = a_int || intra_avail_o.a;
  assign b_intra_ok = b_int || intra_avail_o.b;
  assign mode_a     = a_int ? cur_mode_i[a_blk] : left_i.mode[by];
  assign mode_b     = b_int ? cur_mode_i[b_blk] : above.mode[bx];

  always_comb begin
    if (!a_intra_ok || !b_intra_ok) begin
      pred_mode_o = 4'd2;
    end else if (mode_a < mode_b) begin
      pred_mode_o = mode_a;
    end else begin
      pred_mode_o = mode_b;
    end
  end

  assign blk_left_ok_o = a_intra_ok;
  assign blk_top_ok_o  = b_intra_ok;

  always_comb begin
    case ({
      a_int, b_int
    })
      2'b11:   blk_corner_ok_o = 1'b1;
      2'b01:   blk_corner_ok_o = intra_avail_o.a;
      2'b10:   blk_corner_ok_o = intra_avail_o.b;
      default: blk_corner_ok_o = intra_avail_o.d;
    endcase
  end

  // ref_idx and mvd of list list_i, clauses 9.3.3.1.1.6 and 9.3.3.1.1.7.
  // Skipped, direct and intra blocks and unused lists carry ref_gt0 and
  // mvd_abs of zero, so no further condition is needed here.
  logic                              ref_a;
  logic                              ref_b;
  logic [MVD_ABS_W:0]                sum_x;
  logic [MVD_ABS_W:0]                sum_y;
  logic [        1:0][MVD_ABS_W-1:0] mvd_a;
  logic [        1:0][MVD_ABS_W-1:0] mvd_b;

  assign ref_a = a_int ? cur_ref_gt0_i[list_i][a_blk[3:2]]
                       : (left_ok && left_i.ref_gt0[list_i][by[1]]);
  assign ref_b = b_int ? cur_ref_gt0_i[list_i][b_blk[3:2]]
                       : (above_ok && above.ref_gt0[list_i][bx[1]]);
  assign ref_inc_o = {ref_b, ref_a};

  assign mvd_a = a_int ? cur_mvd_abs_i[a_blk][list_i] : (left_ok ? left_i.mvd_abs[by][list_i] : '0);
  assign mvd_b = b_int ? cur_mvd_abs_i[b_blk][list_i] : (above_ok ? above.mvd_abs[bx][list_i] : '0);
  assign sum_x = {1'b0, mvd_a[0]} + {1'b0, mvd_b[0]};
  assign sum_y = {1'b0, mvd_a[1]} + {1'b0, mvd_b[1]};

  function automatic logic [1:0] mvd_class(input logic [MVD_ABS_W:0] sum);
    if (sum < 3) begin
      return 2'd0;
    end else if (sum > 32) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

  assign mvd_inc_x_o = mvd_class(sum_x);
  assign mvd_inc_y_o = mvd_class(sum_y);

  // ==========================================================================
  // Chroma block neighbours
  // ==========================================================================

  logic       ca_int;
  logic       cb_int;
  logic [1:0] ca_blk;
  logic [1:0] cb_blk;
  logic [4:0] ctc_a;
  logic [4:0] ctc_b;
  logic       ccbf_a;
  logic       ccbf_b;
  logic       ca_ok;
  logic       cb_ok;

  assign ca_int = cblk_i[0];
  assign cb_int = cblk_i[1];
  assign ca_blk = cblk_i - 2'd1;
  assign cb_blk = cblk_i - 2'd2;
  assign ca_ok  = ca_int || left_ok;
  assign cb_ok  = cb_int || above_ok;

  always_comb begin
    if (plane_i) begin
      ctc_a = ca_int ? cur_tc_c_i[1][ca_blk] : left_i.tc_cr[cblk_i[1]];
      ctc_b = cb_int ? cur_tc_c_i[1][cb_blk] : above.tc_cr[cblk_i[0]];
      ccbf_a = ca_int ? cur_cbf_c_i[1][ca_blk] : (left_ok ? left_i.cbf_cr[cblk_i[1]] : cur_intra_i);
      ccbf_b = cb_int ? cur_cbf_c_i[1][cb_blk] : (above_ok ? above.cbf_cr[cblk_i[0]] : cur_intra_i);
    end else begin
      ctc_a = ca_int ? cur_tc_c_i[0][ca_blk] : left_i.tc_cb[cblk_i[1]];
      ctc_b = cb_int ? cur_tc_c_i[0][cb_blk] : above.tc_cb[cblk_i[0]];
      ccbf_a = ca_int ? cur_cbf_c_i[0][ca_blk] : (left_ok ? left_i.cbf_cb[cblk_i[1]] : cur_intra_i);
      ccbf_b = cb_int ? cur_cbf_c_i[0][cb_blk] : (above_ok ? above.cbf_cb[cblk_i[0]] : cur_intra_i);
    end

    case ({
      ca_ok, cb_ok
    })
      2'b11:   nc_chroma_o = 5'((6'(ctc_a) + 6'(ctc_b) + 6'd1) >> 1);
      2'b10:   nc_chroma_o = ctc_a;
      2'b01:   nc_chroma_o = ctc_b;
      default: nc_chroma_o = '0;
    endcase
  end

  assign cbf_inc_chroma_o = {ccbf_b, ccbf_a};
  assign nc_ok_chroma_o   = {cb_ok, ca_ok};
  assign tc_a_chroma_o    = ctc_a;
  assign tc_b_chroma_o    = ctc_b;

  always_comb begin
    if (plane_i) begin
      cbf_inc_dc_c_o = {
        above_ok ? above.cbf_dc_cr : cur_intra_i, left_ok ? left_i.cbf_dc_cr : cur_intra_i
      };
    end else begin
      cbf_inc_dc_c_o = {
        above_ok ? above.cbf_dc_cb : cur_intra_i, left_ok ? left_i.cbf_dc_cb : cur_intra_i
      };
    end
  end

  // ==========================================================================
  // Macroblock-level context terms, clause 9.3.3.1.1
  // ==========================================================================

  assign skip_inc_o = 2'(left_ok && !is_skip(left_i.mbc)) + 2'(above_ok && !is_skip(above.mbc));

  assign mbtype_inc_o = 2'(left_ok && left_i.mbc != MBC_I4X4 && left_i.mbc != MBC_I8X8)
                      + 2'(above_ok && above.mbc != MBC_I4X4 && above.mbc != MBC_I8X8);

  // B_Skip and B_Direct_16x16 neighbours count as absent
  assign mbtype_inc_b_o = 2'(left_ok && !is_skip(
    left_i.mbc
  ) && !left_i.direct16) + 2'(above_ok && !is_skip(
    above.mbc
  ) && !above.direct16);

  assign t8x8_inc_o = 2'(left_ok && left_i.t8x8) + 2'(above_ok && above.t8x8);

  assign chroma_inc_o = 2'(left_ok && left_i.mbc != MBC_IPCM && is_intra(
    left_i.mbc
  ) && left_i.chroma_mode != 2'd0) + 2'(above_ok && above.mbc != MBC_IPCM && is_intra(
    above.mbc
  ) && above.chroma_mode != 2'd0);

  // I_PCM neighbours carry cbp 0x2F, so the one rule covers them
  always_comb begin
    cbp_cond_o[0] = left_ok && !left_i.cbp[1];
    cbp_cond_o[1] = left_ok && !left_i.cbp[3];
    cbp_cond_o[2] = above_ok && !above.cbp[2];
    cbp_cond_o[3] = above_ok && !above.cbp[3];
    cbp_cond_o[4] = left_ok && left_i.cbp[5:4] != 2'd0;
    cbp_cond_o[5] = above_ok && above.cbp[5:4] != 2'd0;
    cbp_cond_o[6] = left_ok && left_i.cbp[5:4] == 2'd2;
    cbp_cond_o[7] = above_ok && above.cbp[5:4] == 2'd2;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_chroma_plane_blk, !(ca_int && cb_int) || cblk_i == 2'd3)

endmodule
