// ============================================================================
// hv_mvp_cover.sv : motion-vector predictor cover points
// ============================================================================

module hv_mvp_cover (
  input logic clk_i,
  input logic rst_ni,

  input logic       temporal_start_i,
  input logic [3:0] col_intra_i
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_mvp_temporal_intra_col :
  cover property (@(posedge clk_i) disable iff (!rst_ni) temporal_start_i && (col_intra_i != '0));

endmodule

bind hv_mvp hv_mvp_cover u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .temporal_start_i(u_direct.u_temporal.start_i),
  .col_intra_i({
    u_direct.u_temporal.col_i.entry[3].intra,
    u_direct.u_temporal.col_i.entry[2].intra,
    u_direct.u_temporal.col_i.entry[1].intra,
    u_direct.u_temporal.col_i.entry[0].intra
  })
);
