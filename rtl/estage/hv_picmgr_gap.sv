// ============================================================================
// hv_picmgr_gap.sv : frame_num gap detection, count and POC
// ============================================================================

`include "hv_assert.svh"

module hv_picmgr_gap
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_picmgr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic        start_i,
  input logic        step_i,
  input logic        idr_i,
  input logic [15:0] frame_num_i,
  input logic [15:0] prev_ref_frame_num_i,
  input logic [16:0] max_frame_num_i,

  // Picture order count state of the previous picture
  input logic [ 1:0] poc_type_i,
  input logic [15:0] prev_frame_num_i,
  input logic [31:0] prev_offset_i,

  // POC type 1: top and bottom POC of the frame from the POC unit
  input logic signed [31:0] frame_top_i,
  input logic signed [31:0] frame_bottom_i,

  output logic               gap_o,
  output logic        [15:0] frame_num_o,
  output logic        [ 5:0] left_o,
  output logic signed [31:0] poc_o
);

  logic [15:0] frame_num_q;
  logic [ 5:0] left_q;
  logic [31:0] cur_abs_q;
  logic [31:0] poc_q;
  logic [16:0] wrap_mask;
  logic [16:0] next_frame_num;
  logic [16:0] missing;
  logic [ 5:0] count;

  assign wrap_mask = max_frame_num_i - 17'd1;
  assign next_frame_num = (17'(prev_ref_frame_num_i) + 17'd1) & wrap_mask;
  assign missing = (17'(frame_num_i) - 17'(prev_ref_frame_num_i) - 17'd1) & wrap_mask;

  assign gap_o = !idr_i && frame_num_i != prev_ref_frame_num_i
              && 17'(frame_num_i) != next_frame_num;

  // Only the last GAP_MAX frames of a longer gap are inserted. The frames in
  // front of them would leave the DPB by the sliding window before the
  // current picture, because GAP_MAX is twice DPB_MAX.
  assign count = (missing > 17'(GAP_MAX)) ? 6'(GAP_MAX) : 6'(missing);

  // ==========================================================================
  // Picture order count of the inserted frames
  // ==========================================================================

  // With POC type 2 an inserted frame takes the POC of a reference frame.
  // The inserted frames and the current picture have consecutive absolute
  // frame numbers, so each POC is two above the last one. With POC type 1
  // the POC unit derives each inserted frame in turn, and type 0 gives 0,
  // which keeps the frames out of the B lists.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_abs_q <= '0;
    end else begin
      cur_abs_q <= prev_offset_i + 32'(frame_num_i)
                 + ((prev_frame_num_i > frame_num_i) ? 32'(max_frame_num_i) : 32'd0);
    end
  end

  always_comb begin
    unique case (poc_type_i)
      2'd1:    poc_o = (frame_top_i < frame_bottom_i) ? frame_top_i : frame_bottom_i;
      2'd2:    poc_o = $signed(poc_q);
      default: poc_o = 32'sd0;
    endcase
  end

  // ==========================================================================
  // Count
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_num_q <= '0;
      left_q      <= '0;
      poc_q       <= '0;
    end else begin
      if (start_i) begin
        left_q      <= count;
        frame_num_q <= 16'((17'(frame_num_i) - 17'(count)) & wrap_mask);
        poc_q       <= (cur_abs_q - 32'(count)) << 1;
      end else if (step_i) begin
        left_q      <= left_q - 6'd1;
        frame_num_q <= 16'((17'(frame_num_q) + 17'd1) & wrap_mask);
        poc_q       <= poc_q + 32'd2;
      end
    end
  end

  assign frame_num_o = frame_num_q;
  assign left_o      = left_q;

  `HV_ASSERT(a_step_left, !step_i || left_q != '0)

endmodule
