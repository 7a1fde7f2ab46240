// ============================================================================
// hv_mvp_pred.sv : motion vector prediction of one partition and list
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_pred
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Partition: top-left 4x4 block, size in 4x4 blocks, shape rule
  input logic        [1:0] x0_i,
  input logic        [1:0] y0_i,
  input logic        [2:0] w_i,
  input part_e             part_i,
  input logic              part_second_i,
  input logic              skip_i,
  input logic signed [5:0] ref_i,

  // Current macroblock so far, this list
  input mv_t  [15:0]               cur_mv_i,
  input logic [ 3:0][REFIDX_W-1:0] cur_ref_i,
  input logic [ 3:0]               cur_pred_i,
  input logic [15:0]               done_i,

  // Neighbour macroblocks, this list
  input logic       left_ok_i,
  input list_edge_t left_i,
  input logic       above_ok_i,
  input list_edge_t above_i,
  input logic       above_right_ok_i,
  input list_edge_t above_right_i,
  input logic       above_left_ok_i,
  input list_edge_t above_left_i,

  output mv_t mvp_o,

  // Reference indices of A, B and C for spatial direct
  output logic signed [5:0] ref_a_o,
  output logic signed [5:0] ref_b_o,
  output logic signed [5:0] ref_c_o
);

  typedef struct packed {
    logic              avail;
    logic signed [5:0] ref_idx;
    mv_t               mv;
  } nb_t;

  // ==========================================================================
  // Neighbour partitions, clause 8.4.1.3.2
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic nb_t from_edge(input logic ok, input list_edge_t edge_rec,
                                    input logic [1:0] index);
    nb_t result;
    result.avail   = ok;
    result.ref_idx = (ok && edge_rec.pred[index[1]]) ? 6'(edge_rec.ref_idx[index[1]]) : -6'sd1;
    result.mv      = (ok && edge_rec.pred[index[1]]) ? edge_rec.mv[index] : '0;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic nb_t from_cur(input logic [1:0] bx, input logic [1:0] by,
                                   input mv_t [15:0] mvs, input logic [3:0][REFIDX_W-1:0] refs,
                                   input logic [3:0] preds, input logic [15:0] done);
    nb_t        result;
    logic [3:0] blk;
    blk            = blk_idx(bx, by);
    result.avail   = done[blk];
    result.ref_idx = (done[blk] && preds[blk[3:2]]) ? 6'(refs[blk[3:2]]) : -6'sd1;
    result.mv      = (done[blk] && preds[blk[3:2]]) ? mvs[blk] : '0;
    return result;
  endfunction

  nb_t        nb_a;
  nb_t        nb_b;
  nb_t        nb_c;
  nb_t        nb_d;
  logic [2:0] xc;

  assign xc = {1'b0, x0_i} + w_i;

  always_comb begin
    if (x0_i != 2'd0) begin
      nb_a = from_cur(x0_i - 2'd1, y0_i, cur_mv_i, cur_ref_i, cur_pred_i, done_i);
    end else begin
      nb_a = from_edge(left_ok_i, left_i, y0_i);
    end

    if (y0_i != 2'd0) begin
      nb_b = from_cur(x0_i, y0_i - 2'd1, cur_mv_i, cur_ref_i, cur_pred_i, done_i);
    end else begin
      nb_b = from_edge(above_ok_i, above_i, x0_i);
    end

    if (y0_i == 2'd0) begin
      if (xc < 3'd4) begin
        nb_c = from_edge(above_ok_i, above_i, xc[1:0]);
      end else begin
        nb_c = from_edge(above_right_ok_i, above_right_i, 2'd0);
      end
    end else if (xc < 3'd4) begin
      nb_c = from_cur(xc[1:0], y0_i - 2'd1, cur_mv_i, cur_ref_i, cur_pred_i, done_i);
    end else begin
      nb_c = '{avail: 1'b0, ref_idx: -6'sd1, mv: '0};
    end

    case ({
      x0_i != 2'd0, y0_i != 2'd0
    })
      2'b11:   nb_d = from_cur(x0_i - 2'd1, y0_i - 2'd1, cur_mv_i, cur_ref_i, cur_pred_i, done_i);
      2'b01:   nb_d = from_edge(left_ok_i, left_i, y0_i - 2'd1);
      2'b10:   nb_d = from_edge(above_ok_i, above_i, x0_i - 2'd1);
      default: nb_d = from_edge(above_left_ok_i, above_left_i, 2'd3);
    endcase

    if (!nb_c.avail) begin
      nb_c = nb_d;
    end
  end

  // ==========================================================================
  // Median and directional prediction, clause 8.4.1.3
  // ==========================================================================

  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) begin
      return low;
    end else if (c > high) begin
      return high;
    end
    return c;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  nb_t  a_eff;
  nb_t  b_eff;
  nb_t  c_eff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic match_a;
  logic match_b;
  logic match_c;
  mv_t  median;
  mv_t  pred;

  always_comb begin
    a_eff = nb_a;
    b_eff = nb_b;
    c_eff = nb_c;
    if (!nb_b.avail && !nb_c.avail && nb_a.avail) begin
      b_eff = nb_a;
      c_eff = nb_a;
    end

    match_a  = (a_eff.ref_idx == ref_i);
    match_b  = (b_eff.ref_idx == ref_i);
    match_c  = (c_eff.ref_idx == ref_i);

    median.x = median3(a_eff.mv.x, b_eff.mv.x, c_eff.mv.x);
    median.y = median3(a_eff.mv.y, b_eff.mv.y, c_eff.mv.y);

    if (part_i == PART_16X8 && !part_second_i && nb_b.ref_idx == ref_i) begin
      pred = nb_b.mv;
    end else if (part_i == PART_16X8 && part_second_i && nb_a.ref_idx == ref_i) begin
      pred = nb_a.mv;
    end else if (part_i == PART_8X16 && !part_second_i && nb_a.ref_idx == ref_i) begin
      pred = nb_a.mv;
    end else if (part_i == PART_8X16 && part_second_i && nb_c.ref_idx == ref_i) begin
      pred = nb_c.mv;
    end else if (match_a && !match_b && !match_c) begin
      pred = a_eff.mv;
    end else if (!match_a && match_b && !match_c) begin
      pred = b_eff.mv;
    end else if (!match_a && !match_b && match_c) begin
      pred = c_eff.mv;
    end else begin
      pred = median;
    end

    // P_Skip, clause 8.4.1.1
    if (skip_i && (!nb_a.avail || !nb_b.avail
                   || (nb_a.ref_idx == 6'sd0 && nb_a.mv == '0)
                   || (nb_b.ref_idx == 6'sd0 && nb_b.mv == '0))) begin
      pred = '0;
    end
  end

  assign mvp_o   = pred;
  assign ref_a_o = nb_a.ref_idx;
  assign ref_b_o = nb_b.ref_idx;
  assign ref_c_o = nb_c.ref_idx;

  `HV_ASSERT(a_width, w_i != '0 && w_i <= 3'd4)

endmodule
