// ============================================================================
// hv_regs_cover.sv : register block cover points
// ============================================================================

module hv_regs_cover (
  input logic clk_i,
  input logic rst_ni,

  input logic cfg_refused_i,
  input logic enable_refused_i
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_regs_config_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_refused_i);
  cp_regs_enable_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable_refused_i);

endmodule

bind hv_regs hv_regs_cover u_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .cfg_refused_i   (cfg_refused),
  .enable_refused_i(enable_refused)
);
