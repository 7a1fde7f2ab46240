// ============================================================================
// hv_cavlc_cover.sv : CAVLC residual decoder cover points
// ============================================================================

module hv_cavlc_cover (
  input logic clk_i,
  input logic rst_ni,

  input logic       level_take_i,
  input logic [5:0] prefix_i,
  input logic       rsp_valid_i,
  input logic       rsp_trunc_i
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_cavlc_level_escape :
  cover property (@(posedge clk_i) disable iff (!rst_ni) level_take_i && (prefix_i >= 6'd16));
  cp_cavlc_truncated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i && rsp_trunc_i);

endmodule

bind hv_cavlc hv_cavlc_cover u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .level_take_i((state_q == ST_LEVEL) && br_valid_i && !level_err),
  .prefix_i    (prefix),
  .rsp_valid_i (res_rsp_valid_o),
  .rsp_trunc_i (res_rsp_o.trunc)
);
