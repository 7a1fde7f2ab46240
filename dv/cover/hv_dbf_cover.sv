// ============================================================================
// hv_dbf_cover.sv : deblocking cover points
// ============================================================================

module hv_dbf_cover (
  input logic clk_i,
  input logic rst_ni,

  input logic flush_other_i
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_dbf_flush_other :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_other_i);

endmodule

bind hv_dbf hv_dbf_cover u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .flush_other_i(u_seq.state_q == hv_dbf_pkg::ST_FLUSH_OTHER)
);
