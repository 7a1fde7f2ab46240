// ============================================================================
// hv_mvp_scale.sv : pipelined DistScaleFactor of two POC distances
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_scale
  import hv_pkg::*;
  import hv_mvp_pkg::*;
#(
  parameter int unsigned TAG_W = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input logic             valid_i,
  input logic [POC_W-1:0] cur_poc_i,
  input logic [POC_W-1:0] poc0_i,
  input logic [POC_W-1:0] poc1_i,
  input logic [TAG_W-1:0] tag_i,

  output logic                    valid_o,
  output logic signed [DSF_W-1:0] dsf_o,
  output logic                    td_zero_o,
  output logic        [TAG_W-1:0] tag_o
);

  localparam int unsigned DIFF_W = POC_W + 1;
  localparam int unsigned PROD_W = 8 + TX_W;

  function automatic logic signed [7:0] clip8(input logic signed [DIFF_W-1:0] value);
    if (value < -DIFF_W'(128)) begin
      return -8'sd128;
    end else if (value > DIFF_W'(127)) begin
      return 8'sd127;
    end
    return 8'(value);
  endfunction

  // ==========================================================================
  // Stage 1: tb and td
  // ==========================================================================

  logic                     s1_valid_q;
  logic signed [       7:0] s1_tb_q;
  logic signed [       7:0] s1_td_q;
  logic        [ TAG_W-1:0] s1_tag_q;
  logic signed [DIFF_W-1:0] tb_full;
  logic signed [DIFF_W-1:0] td_full;

  assign tb_full = $signed({cur_poc_i[POC_W-1], cur_poc_i}) - $signed({poc0_i[POC_W-1], poc0_i});
  assign td_full = $signed({poc1_i[POC_W-1], poc1_i}) - $signed({poc0_i[POC_W-1], poc0_i});

  // ==========================================================================
  // Stage 2: tx from the reciprocal table
  // ==========================================================================

  logic                    s2_valid_q;
  logic signed [      7:0] s2_tb_q;
  logic signed [ TX_W-1:0] s2_tx_q;
  logic                    s2_zero_q;
  logic        [TAG_W-1:0] s2_tag_q;
  logic signed [ TX_W-1:0] tx;

  hv_mvp_recip u_recip (
    .td_i(s1_td_q),
    .tx_o(tx)
  );

  // ==========================================================================
  // Stage 3 and 4: tb * tx, rounding and clipping
  // ==========================================================================

  logic                     s3_valid_q;
  logic signed [PROD_W-1:0] s3_prod_q;
  logic                     s3_zero_q;
  logic        [ TAG_W-1:0] s3_tag_q;
  logic signed [PROD_W-1:0] rounded;
  logic signed [ DSF_W-1:0] dsf;

  always_comb begin
    rounded = (s3_prod_q + PROD_W'(32)) >>> 6;
    if (rounded < -PROD_W'(1024)) begin
      dsf = -DSF_W'(1024);
    end else if (rounded > PROD_W'(1023)) begin
      dsf = DSF_W'(1023);
    end else begin
      dsf = DSF_W'(rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      valid_o    <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      valid_o    <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_tb_q   <= clip8(tb_full);
    s1_td_q   <= clip8(td_full);
    s1_tag_q  <= tag_i;
    s2_tb_q   <= s1_tb_q;
    s2_tx_q   <= tx;
    s2_zero_q <= (s1_td_q == '0);
    s2_tag_q  <= s1_tag_q;
    s3_prod_q <= PROD_W'(s2_tb_q) * PROD_W'(s2_tx_q);
    s3_zero_q <= s2_zero_q;
    s3_tag_q  <= s2_tag_q;
    dsf_o     <= dsf;
    td_zero_o <= s3_zero_q;
    tag_o     <= s3_tag_q;
  end

  `HV_ASSERT(a_tx_range, !s2_valid_q || s2_zero_q || s2_tx_q != '0)

endmodule
