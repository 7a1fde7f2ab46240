// ============================================================================
// hv_bsfe_cover.sv : front-end cover points
// ============================================================================

module hv_bsfe_cover #(
  parameter int unsigned LANES  = 8,
  parameter int unsigned LANE_W = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // Raw bytes taken by the NAL filter
  input logic [ LANE_W-1:0] take_i,
  input logic [8*LANES-1:0] bytes_i,
  input logic [  LANES-1:0] lane_ep_i,
  input logic               inside_i,
  input logic               nal_end_i,

  input logic byte_point_i
);

  // ==========================================================================
  // Prevention byte after the last nonzero byte of a unit
  // ==========================================================================

  // Only cabac_zero_words put a prevention byte behind the last nonzero
  // byte of a NAL unit, so the flag is checked when the unit ends
  logic tail_ep_q;
  logic tail_ep_d;

  always_comb begin
    tail_ep_d = tail_ep_q;
    for (int i = 0; i < LANES; i++) begin
      if (LANE_W'(i) < take_i) begin
        if (lane_ep_i[i] && inside_i) begin
          tail_ep_d = 1'b1;
        end else if (bytes_i[8*i+:8] != 8'h00) begin
          tail_ep_d = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_ep_q <= 1'b0;
    end else if (nal_end_i) begin
      tail_ep_q <= 1'b0;
    end else begin
      tail_ep_q <= tail_ep_d;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_bsfe_zero_words :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nal_end_i && tail_ep_q);
  cp_bsfe_byte_switch_point :
  cover property (@(posedge clk_i) disable iff (!rst_ni) byte_point_i);

endmodule

bind hv_bsfe hv_bsfe_cover #(
  .LANES ($bits(u_bytes.u_nal.lane_ep)),
  .LANE_W($bits(u_bytes.u_nal.take_o))
) u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .take_i      (u_bytes.u_nal.take_o),
  .bytes_i     (u_bytes.u_nal.bytes_i),
  .lane_ep_i   (u_bytes.u_nal.lane_ep),
  .inside_i    (u_bytes.u_nal.in_nal_q && !u_bytes.u_nal.first_q),
  .nal_end_i   (u_bytes.u_nal.nal_end),
  .byte_point_i(u_ctl.state_q == T_SP_BYTES)
);
