// ============================================================================
// hv_mc_weight.sv : default, explicit and implicit weighted prediction
// ============================================================================

`include "hv_assert.svh"

module hv_mc_weight
  import hv_pkg::*;
  import hv_mc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                 in_valid_i,
  input logic     [15:0][7:0] in_luma_i,
  input logic     [ 3:0][7:0] in_cb_i,
  input logic     [ 3:0][7:0] in_cr_i,
  input mc_side_t             in_side_i,

  // First window of a bi-predicted block is absorbed here
  output logic absorb_o,

  output logic                  out_valid_o,
  output mc_blk_t               out_o,
  output logic    [NUM_CTX-1:0] busy_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int unsigned SUM_W = 20;
  localparam int unsigned HOLD_DEPTH = 16;

  // First-list prediction of a block, kept in the hold RAM
  typedef struct packed {
    mc_wp_t           wp;
    logic [3:0][7:0]  cr;
    logic [3:0][7:0]  cb;
    logic [15:0][7:0] luma;
  } hold_t;

  // First-list prediction of each block of a partition until its second
  // list arrives
  logic        [HOLD_DEPTH-1:0]            hold_valid_q;
  logic        [HOLD_DEPTH-1:0][CTX_W-1:0] hold_ctx_q;
  hold_t                                   hold_wdata;
  hold_t                                   hold_rdata;

  logic                                    s0_valid_q;
  logic        [          15:0][      7:0] s0_luma_q;
  logic        [           3:0][      7:0] s0_cb_q;
  logic        [           3:0][      7:0] s0_cr_q;
  mc_side_t                                s0_side_q;

  logic                                    s1_valid_q;
  mc_side_t                                s1_side_q;
  logic signed [     SUM_W-1:0]            s1_sum_q     [24];
  logic signed [     SUM_W-1:0]            s1_offset_q  [ 3];
  logic        [           3:0]            s1_shift_q   [ 3];

  logic                                    finish;

  assign absorb_o = in_valid_i && in_side_i.bi_first;
  assign finish   = in_valid_i && !in_side_i.bi_first;

  // ==========================================================================
  // First list of a bi-predicted block
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else if (absorb_o) begin
      hold_valid_q[in_side_i.blk] <= 1'b1;
    end else if (finish && in_side_i.bi_second) begin
      hold_valid_q[in_side_i.blk] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (absorb_o) begin
      hold_ctx_q[in_side_i.blk] <= in_side_i.ctx;
    end
  end

  assign hold_wdata.wp   = in_side_i.wp;
  assign hold_wdata.cr   = in_cr_i;
  assign hold_wdata.cb   = in_cb_i;
  assign hold_wdata.luma = in_luma_i;

  // A second list reads its first list here, so its block waits a cycle in
  // stage 0 for the RAM
  hv_ram_1r1w #(
    .WIDTH($bits(hold_t)),
    .DEPTH(HOLD_DEPTH)
  ) u_hold (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (absorb_o),
    .waddr_i(in_side_i.blk),
    .wdata_i(hold_wdata),
    .re_i   (finish && in_side_i.bi_second),
    .raddr_i(in_side_i.blk),
    .rdata_o(hold_rdata)
  );

  // ==========================================================================
  // Stage 0: hold read
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= finish;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      s0_luma_q <= in_luma_i;
      s0_cb_q   <= in_cb_i;
      s0_cr_q   <= in_cr_i;
      s0_side_q <= in_side_i;
    end
  end

  // ==========================================================================
  // Stage 1: products and sums
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  // Every mode is one weighted sum per sample and one shift per plane.
  // Default prediction weighs each list by 2, so the sums carry one
  // fractional bit and the single-list shift of 1 is exact.
  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      logic [23:0][7:0] first;
      logic [23:0][7:0] second;
      logic             bi;
      logic             weighted;

      second   = {s0_cr_q, s0_cb_q, s0_luma_q};
      bi       = s0_side_q.bi_second;
      first    = bi ? {hold_rdata.cr, hold_rdata.cb, hold_rdata.luma} : '0;
      weighted = (s0_side_q.wp.mode != WP_DEFAULT);

      for (int p = 0; p < 3; p++) begin
        logic        [      2:0] den;
        logic signed [SUM_W-1:0] first_w;
        logic signed [SUM_W-1:0] second_w;
        logic signed [SUM_W-1:0] round;
        logic signed [SUM_W-1:0] first_o;
        logic signed [SUM_W-1:0] second_o;
        den      = (p == 0) ? s0_side_q.wp.luma_den : s0_side_q.wp.chroma_den;
        first_o  = SUM_W'(signed'(hold_rdata.wp.wgt[p].o));
        second_o = SUM_W'(signed'(s0_side_q.wp.wgt[p].o));
        if (!weighted) begin
          first_w  = bi ? SUM_W'(2) : '0;
          second_w = SUM_W'(2);
          round    = bi ? SUM_W'(2) : '0;
          s1_shift_q[p]  <= bi ? 4'd2 : 4'd1;
          s1_offset_q[p] <= '0;
        end else if (bi) begin
          first_w  = SUM_W'(signed'(hold_rdata.wp.wgt[p].w));
          second_w = SUM_W'(signed'(s0_side_q.wp.wgt[p].w));
          round    = signed'(SUM_W'(1) << den);
          s1_shift_q[p]  <= 4'(den) + 4'd1;
          s1_offset_q[p] <= (first_o + second_o + 1) >>> 1;
        end else begin
          first_w  = '0;
          second_w = SUM_W'(signed'(s0_side_q.wp.wgt[p].w));
          round    = (den == 3'd0) ? '0 : signed'(SUM_W'(1) << (den - 3'd1));
          s1_shift_q[p]  <= 4'(den);
          s1_offset_q[p] <= second_o;
        end

        for (int k = 0; k < 24; k++) begin
          if (((k < 16) ? 0 : (k < 20) ? 1 : 2) == p) begin
            s1_sum_q[k] <= signed'(SUM_W'(first[k])) * first_w
                         + signed'(SUM_W'(second[k])) * second_w + round;
          end
        end
      end

      s1_side_q <= s0_side_q;
    end
  end

  // ==========================================================================
  // Stage 2: shift, offset and clip
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      logic [23:0][7:0] pel;
      for (int k = 0; k < 24; k++) begin
        logic        [      1:0] plane;
        logic signed [SUM_W-1:0] value;
        plane  = (k < 16) ? 0 : (k < 20) ? 1 : 2;
        value  = (s1_sum_q[k] >>> s1_shift_q[plane]) + s1_offset_q[plane];
        pel[k] = clip8(24'(value));
      end
      out_o.ctx  <= s1_side_q.ctx;
      out_o.noop <= s1_side_q.noop;
      out_o.blk  <= s1_side_q.blk;
      out_o.last <= s1_side_q.last;
      out_o.luma <= pel[15:0];
      out_o.cb   <= pel[19:16];
      out_o.cr   <= pel[23:20];
    end
  end

  // ==========================================================================
  // Busy
  // ==========================================================================

  always_comb begin
    busy_o = '0;
    if (s0_valid_q) begin
      busy_o[s0_side_q.ctx] = 1'b1;
    end
    if (s1_valid_q) begin
      busy_o[s1_side_q.ctx] = 1'b1;
    end
    if (out_valid_o) begin
      busy_o[out_o.ctx] = 1'b1;
    end
    for (int k = 0; k < int'(HOLD_DEPTH); k++) begin
      if (hold_valid_q[k]) begin
        busy_o[hold_ctx_q[k]] = 1'b1;
      end
    end
  end

  `HV_ASSERT(a_bi_pairs, !(in_valid_i && in_side_i.bi_second) || hold_valid_q[in_side_i.blk])
  `HV_ASSERT(a_no_double_hold, !(absorb_o && hold_valid_q[in_side_i.blk]))

endmodule
