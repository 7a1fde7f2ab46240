// ============================================================================
// hv_mbsyn_out.sv : output register of the syntax decoder
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_out
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Macroblock record or slice marker
  input logic                   emit_mb_i,
  input logic                   emit_marker_i,
  input rec_kind_e              marker_kind_i,
  input mb_syn_t                rec_i,
  input above_win_t             above_i,
  input syn_edge_t              edge_i,
  input slice_hdr_t             hdr_i,
  input logic       [MBX_W-1:0] mb_x_i,
  input logic       [MBY_W-1:0] mb_y_i,

  // Records to the motion-vector predictor
  output logic       syn_valid_o,
  input  logic       syn_ready_i,
  output mb_syn_t    syn_o,
  output above_win_t syn_above_o,
  output syn_edge_t  syn_edge_o,
  output slice_hdr_t syn_hdr_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_valid_o <= 1'b0;
      syn_o       <= '0;
      syn_above_o <= '0;
      syn_edge_o  <= '0;
      syn_hdr_o   <= '0;
    end else if (emit_mb_i) begin
      syn_valid_o <= 1'b1;
      syn_o       <= rec_i;
      syn_above_o <= above_i;
      syn_edge_o  <= edge_i;
      syn_hdr_o   <= hdr_i;
    end else if (emit_marker_i) begin
      syn_valid_o      <= 1'b1;
      syn_o            <= '0;
      syn_o.hdr.kind   <= marker_kind_i;
      syn_o.hdr.ctx    <= hdr_i.ctx;
      syn_o.hdr.sp_tag <= hdr_i.sp_tag;
      syn_o.hdr.mb_x   <= mb_x_i;
      syn_o.hdr.mb_y   <= mb_y_i;
      syn_o.slice_id   <= hdr_i.slice_id;
      syn_above_o      <= '0;
      syn_edge_o       <= '0;
      syn_hdr_o        <= hdr_i;
    end else if (syn_ready_i) begin
      syn_valid_o <= 1'b0;
    end
  end

  `HV_ASSERT(a_one_emit, !(emit_mb_i && emit_marker_i))
  `HV_ASSERT(a_emit_free, !(emit_mb_i || emit_marker_i) || !syn_valid_o || syn_ready_i)

endmodule
