// ============================================================================
// hv_sched_arb_formal.sv : formal harness of the E-stage arbiter
// ============================================================================

module hv_sched_arb_formal
  import hv_pkg::*;
  import hv_sched_pkg::*;
#(
  parameter int unsigned MAX_QUANTUM = 3
) (
  input logic clk_i,
  input logic rst_ni,

  // Configuration, taken in the reset cycle
  input logic [       19:0]      quantum_i,
  input logic [NUM_CTX-1:0][3:0] weight_i,
  input logic [NUM_CTX-1:0]      latency_i,
  input logic [NUM_CTX-1:0]      clear_i,

  // Contexts and the E stage
  input logic [NUM_CTX-1:0] backlogged_i,
  input logic [NUM_CTX-1:0] runnable_i,
  input logic [NUM_CTX-1:0] pending_i,
  input logic               loaded_i,
  input logic               sp_i,
  input logic               continue_i,
  input logic               end_i
);

  localparam int unsigned GRANT_BOUND = 4 * NUM_CTX * NUM_CTX + 8 * NUM_CTX;
  localparam int unsigned WAIT_W = $clog2(GRANT_BOUND + 2);

  typedef enum logic [1:0] {
    E_FREE = 2'd0,
    E_LOAD = 2'd1,
    E_RUN  = 2'd2,
    E_SAVE = 2'd3
  } e_state_e;

  logic       [       19:0]      quantum_q;
  logic       [NUM_CTX-1:0][3:0] weight_q;
  logic       [NUM_CTX-1:0]      latency_q;
  e_state_e                      estate_q;
  logic       [  CTX_W-1:0]      hold_ctx_q;
  logic       [NUM_CTX-1:0]      in_e;
  logic       [NUM_CTX-1:0]      runnable;
  logic       [NUM_CTX-1:0]      cand;
  logic       [NUM_CTX-1:0]      want;
  logic       [NUM_CTX-1:0]      runnable_q;
  logic       [NUM_CTX-1:0]      cand_q;
  logic       [NUM_CTX-1:0]      want_q;
  logic                          charge;
  logic                          hold_sp;
  logic                          commit;
  sched_dec_e                    dec;
  logic       [  CTX_W-1:0]      dec_ctx;

  hv_sched_arb u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .quantum_i   (quantum_q),
    .weight_i    (weight_q),
    .latency_i   (latency_q),
    .clear_i     (clear_i),
    .backlogged_i(backlogged_i),
    .cand_i      (cand_q),
    .runnable_i  (runnable_q),
    .want_i      (want_q),
    .charge_i    (charge),
    .hold_ctx_i  (hold_ctx_q),
    .hold_sp_i   (hold_sp),
    .dec_o       (dec),
    .dec_ctx_o   (dec_ctx),
    .commit_i    (commit),
    .credit_o    ()
  );

  // ==========================================================================
  // Reset in the first cycle, configuration and context sets
  // ==========================================================================

  logic first_q = 1'b1;

  // Configuration is taken in the reset cycle and then held
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (first_q) begin
      quantum_q <= quantum_i;
      weight_q  <= weight_i;
      latency_q <= latency_i;
    end
  end

  // Contexts form their sets as hv_sched does: a context in E is not a
  // candidate, and every candidate is backlogged
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      in_e[c] = (estate_q != E_FREE) && (hold_ctx_q == CTX_W'(c));
    end
    runnable = runnable_i & backlogged_i & ~in_e;
    cand     = runnable | (pending_i & backlogged_i & ~in_e);
    want     = cand | (in_e & backlogged_i & {NUM_CTX{estate_q == E_RUN}});
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      assume (quantum_q <= 20'(MAX_QUANTUM));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runnable_q <= '0;
      cand_q     <= '0;
      want_q     <= '0;
    end else begin
      runnable_q <= runnable;
      cand_q     <= cand;
      want_q     <= want;
    end
  end

  // ==========================================================================
  // E stage: load, run to a switch point or the end of the job, save
  // ==========================================================================

  assign charge  = (estate_q == E_RUN) || (estate_q == E_SAVE);
  assign hold_sp = (estate_q == E_RUN) && sp_i && continue_i;

  always_comb begin
    commit = 1'b0;
    if (estate_q == E_FREE) begin
      commit = (dec == DEC_GRANT);
    end else if (hold_sp) begin
      commit = (dec == DEC_CONTINUE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estate_q   <= E_FREE;
      hold_ctx_q <= '0;
    end else begin
      unique case (estate_q)
        E_FREE: begin
          if (dec == DEC_GRANT) begin
            hold_ctx_q <= dec_ctx;
            estate_q   <= E_LOAD;
          end
        end
        E_LOAD: begin
          estate_q <= loaded_i ? E_RUN : E_FREE;
        end
        E_RUN: begin
          if (end_i || (sp_i && !commit)) begin
            estate_q <= E_SAVE;
          end
        end
        default: begin
          estate_q <= E_FREE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Grants to others while a context waits runnable with credit
  // ==========================================================================

  logic                           commit_grant;
  logic [NUM_CTX-1:0]             credit;
  logic [NUM_CTX-1:0][WAIT_W-1:0] wait_q;

  assign commit_grant = commit && (dec == DEC_GRANT) && !hold_sp;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      credit[c] = !u_dut.deficit_q[c][DEF_W-1] && (u_dut.deficit_q[c] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!(runnable_q[c] && credit[c]) || (commit_grant && (dec_ctx == CTX_W'(c)))) begin
          wait_q[c] <= '0;
        end else if (commit_grant && (wait_q[c] <= WAIT_W'(GRANT_BOUND))) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A context that waits runnable with credit sees at most GRANT_BOUND
  // grants to other contexts before its own
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    p_wait_bound :
    assert property (@(posedge clk_i) !rst_ni || (wait_q[c] <= WAIT_W'(GRANT_BOUND)));
  end

  // Only a runnable context is granted
  p_grant_runnable :
  assert property (@(posedge clk_i) !rst_ni || !commit_grant || runnable_q[dec_ctx]);

  // E is not left idle while a context can run: a free E is granted, and a
  // holder at its switch point is answered
  p_free_granted :
  assert property (@(posedge clk_i) !rst_ni || !(estate_q == E_FREE) || (runnable_q == '0) ||
                   (dec == DEC_GRANT));

  p_sp_answered :
  assert property (@(posedge clk_i) !rst_ni || !hold_sp ||
                   (dec inside {DEC_CONTINUE, DEC_GRANT}));

endmodule
