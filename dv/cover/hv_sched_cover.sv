// ============================================================================
// hv_sched_cover.sv : scheduler cover points
// ============================================================================

module hv_sched_cover
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic               saving_i,
  input logic               stop_i,
  input logic [NUM_CTX-1:0] waiting_i,
  input logic [NUM_CTX-1:0] room_i
);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_sched_budget_in_save :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saving_i && stop_i);
  cp_sched_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (waiting_i & ~room_i) != '0);

endmodule

bind hv_sched hv_sched_cover u_cover (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .saving_i (estate_q == ES_SAVE),
  .stop_i   (stop_q),
  .waiting_i(active & ring_busy & ~job_active & ~rec_two),
  .room_i   (room_q)
);
