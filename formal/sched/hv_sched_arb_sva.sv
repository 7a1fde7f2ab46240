// ============================================================================
// hv_sched_arb_sva.sv : concurrent twins of the arbiter proof
// ============================================================================

module hv_sched_arb_sva
  import hv_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic [NUM_CTX-1:0] runnable_i,
  input logic [NUM_CTX-1:0] def_pos,
  input logic               commit_grant,
  input logic [  CTX_W-1:0] pick_ctx
);

  localparam int unsigned GRANT_BOUND = 4 * NUM_CTX * NUM_CTX + 8 * NUM_CTX;

  // Grants to others while a context waits runnable with credit
  logic [NUM_CTX-1:0][15:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!(runnable_i[c] && def_pos[c]) || (commit_grant && (pick_ctx == CTX_W'(c)))) begin
          wait_q[c] <= '0;
        end else if (commit_grant) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  // At the bound, the next grant goes to the waiting context
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_grant && runnable_i[c] && def_pos[c] && (wait_q[c] == 16'(GRANT_BOUND)))
        |-> (pick_ctx == CTX_W'(c)));
  end

  a_grant_runnable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_grant |-> runnable_i[pick_ctx]);

endmodule

bind hv_sched_arb hv_sched_arb_sva u_arb_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .runnable_i  (runnable_i),
  .def_pos     (def_pos),
  .commit_grant(commit_grant),
  .pick_ctx    (pick_ctx)
);
