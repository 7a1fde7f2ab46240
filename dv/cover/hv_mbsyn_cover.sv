// ============================================================================
// hv_mbsyn_cover.sv : macroblock syntax decoder cover points
// ============================================================================

module hv_mbsyn_cover
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic             rec_take_i,
  input logic [CTX_W-1:0] rec_ctx_i,
  input logic             rec_pcm_i,
  input logic             rec_row_end_i,
  input logic             rec_first_in_slice_i,
  input logic             yield_i
);

  // ==========================================================================
  // Row ending in I_PCM, then a yield
  // ==========================================================================

  // The next record of the same context shows whether the row started in
  // mid-slice. Records of other contexts may come between.
  logic             armed_q;
  logic             yielded_q;
  logic [CTX_W-1:0] ctx_q;
  logic             resumed_mid_slice;

  assign resumed_mid_slice = rec_take_i && armed_q && yielded_q && (rec_ctx_i == ctx_q) &&
                             !rec_first_in_slice_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      yielded_q <= 1'b0;
      ctx_q     <= '0;
    end else begin
      if (rec_take_i && (!armed_q || rec_ctx_i == ctx_q)) begin
        armed_q   <= rec_pcm_i && rec_row_end_i;
        yielded_q <= 1'b0;
        ctx_q     <= rec_ctx_i;
      end else if (armed_q && yield_i) begin
        yielded_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_mbsyn_pcm_row_switch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resumed_mid_slice);

endmodule

bind hv_mbsyn hv_mbsyn_cover u_cover (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .rec_take_i          (syn_valid_o && syn_ready_i),
  .rec_ctx_i           (syn_o.hdr.ctx),
  .rec_pcm_i           (syn_o.mbc == hv_pkg::MBC_IPCM),
  .rec_row_end_i       (syn_o.hdr.row_end),
  .rec_first_in_slice_i(syn_o.hdr.first_in_slice),
  .yield_i             (sp_ack_i && sp_yield_i)
);
