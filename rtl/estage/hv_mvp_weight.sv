// ============================================================================
// hv_mvp_weight.sv : implicit bi-prediction weights per 8x8 block
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_weight
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                                     start_i,
  input logic      [      1:0][3:0]               pred_i,
  input logic      [      1:0][3:0][REFIDX_W-1:0] ref_idx_i,
  input ref_list_t                                list0_i,
  input ref_list_t                                list1_i,
  input logic      [POC_W-1:0]                    cur_poc_i,

  output logic                            done_o,
  output logic signed [3:0][WEIGHT_W-1:0] w1_o
);

  localparam logic signed [WEIGHT_W-1:0] W_DEFAULT = WEIGHT_W'(32);

  typedef struct packed {
    logic [1:0] block;
    logic       bi;
    logic       long_term;
  } item_t;

  logic                    running_q;
  logic        [      2:0] issue_q;
  logic        [      2:0] written_q;
  item_t                   issue;
  logic                    scale_valid;
  logic signed [DSF_W-1:0] dsf;
  logic                    td_zero;
  item_t                   scale_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  ref_info_t               pic0;
  ref_info_t               pic1;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // One 8x8 block a cycle through the DistScaleFactor pipeline
  // ==========================================================================

  always_comb begin
    pic0            = list0_i[ref_idx_i[0][issue_q[1:0]]];
    pic1            = list1_i[ref_idx_i[1][issue_q[1:0]]];
    issue.block     = issue_q[1:0];
    issue.bi        = pred_i[0][issue_q[1:0]] && pred_i[1][issue_q[1:0]];
    issue.long_term = pic0.long_term || pic1.long_term;
  end

  hv_mvp_scale #(
    .TAG_W($bits(item_t))
  ) u_scale (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (running_q && !issue_q[2]),
    .cur_poc_i(cur_poc_i),
    .poc0_i   (pic0.poc),
    .poc1_i   (pic1.poc),
    .tag_i    (issue),
    .valid_o  (scale_valid),
    .dsf_o    (dsf),
    .td_zero_o(td_zero),
    .tag_o    (scale_tag)
  );

  // ==========================================================================
  // Weight of list 1, or the default pair outside the implicit range
  // ==========================================================================

  logic signed [   DSF_W-3:0] quarter;
  logic signed [WEIGHT_W-1:0] weight;

  always_comb begin
    quarter = (DSF_W - 2)'(dsf >>> 2);
    if (!scale_tag.bi) begin
      weight = '0;
    end else if (td_zero || scale_tag.long_term || quarter < -(DSF_W-2)'(64)
                 || quarter > (DSF_W-2)'(128)) begin
      weight = W_DEFAULT;
    end else begin
      weight = WEIGHT_W'(quarter);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      issue_q   <= '0;
      written_q <= '0;
      done_o    <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        running_q <= 1'b1;
        issue_q   <= '0;
        written_q <= '0;
      end else if (running_q) begin
        if (!issue_q[2]) begin
          issue_q <= issue_q + 1'b1;
        end
        if (scale_valid) begin
          written_q <= written_q + 1'b1;
          if (written_q == 3'd3) begin
            running_q <= 1'b0;
            done_o    <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid) begin
      w1_o[scale_tag.block] <= weight;
    end
  end

  `HV_ASSERT(a_no_restart, !(start_i && running_q))

endmodule
