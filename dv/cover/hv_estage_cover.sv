// ============================================================================
// hv_estage_cover.sv : entropy stage switch cover points
// ============================================================================

module hv_estage_cover #(
  parameter int unsigned UNITS = 6
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [UNITS-1:0] save_req_i,
  input logic             stop_i,
  input logic             end_held_i
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_estage_stop_in_save :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (save_req_i != '0) && stop_i);
  cp_estage_save_held_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (save_req_i != '0) && end_held_i);

endmodule

bind hv_estage hv_estage_cover #(
  .UNITS($bits(u_ctl.save_req_o))
) u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .save_req_i(u_ctl.save_req_o),
  .stop_i    (u_ctl.stop_i),
  .end_held_i(u_ctl.end_held_i)
);
