// ============================================================================
// hv_cabad_engine.sv : arithmetic decoding engine, two bins a cycle
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_engine
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Bin requests
  input logic              fire_i,
  input bin_op_e           op0_i,
  input ctx_state_t        ctx0_i,
  input bin_op_e    [ 1:0] op1_i,
  input ctx_state_t [ 1:0] ctx1_i,
  input logic       [ 1:0] same_i,
  input logic       [15:0] bits_i,

  output logic             bin0_o,
  output logic             bin1_o,
  output logic             second_o,
  output logic       [4:0] used_o,
  output ctx_state_t       wr_state0_o,
  output ctx_state_t       wr_state1_o,

  // Initialization from the next 9 bits
  input  logic start_i,
  output logic start_err_o,

  // Saved state
  input  logic       restore_i,
  input  logic [8:0] restore_range_i,
  input  logic [8:0] restore_offset_i,
  input  logic       restore_pending_i,
  output logic [8:0] range_o,
  output logic [8:0] offset_o,
  output logic       pending_o
);

  logic       [8:0] range_q;
  logic       [8:0] offset_q;
  logic             pending_q;

  // Pair datapath
  logic             pair_bin0;
  logic             pair_bin1;
  logic             pair_second;
  logic       [8:0] pair_range;
  logic       [8:0] pair_offset;
  logic       [4:0] pair_used;
  ctx_state_t       pair_state0;
  ctx_state_t       pair_state1;

  hv_cabad_dual u_dual (
    .op0_i   (op0_i),
    .range_i (range_q),
    .offset_i(offset_q),
    .bits_i  (bits_i),
    .state0_i(ctx0_i),
    .op1_i   (op1_i),
    .state1_i(ctx1_i),
    .same_i  (same_i),
    .bin0_o  (pair_bin0),
    .bin1_o  (pair_bin1),
    .second_o(pair_second),
    .range_o (pair_range),
    .offset_o(pair_offset),
    .used_o  (pair_used),
    .state0_o(pair_state0),
    .state1_o(pair_state1)
  );

  // Terminate bins take the single-bin step
  logic             term_bin;
  logic       [8:0] term_range;
  logic       [8:0] term_offset;
  logic       [3:0] term_used;
  ctx_state_t       unused_term_state;

  hv_cabad_bin u_term (
    .op_i    (OP_TERM),
    .range_i (range_q),
    .offset_i(offset_q),
    .bits_i  (bits_i[15:8]),
    .state_i (ctx0_i),
    .bin_o   (term_bin),
    .range_o (term_range),
    .offset_o(term_offset),
    .used_o  (term_used),
    .state_o (unused_term_state)
  );

  logic term;

  assign term        = (op0_i == OP_TERM);
  assign bin0_o      = term ? term_bin : pair_bin0;
  assign bin1_o      = pair_bin1;
  assign second_o    = !term && pair_second;
  assign used_o      = start_i ? 5'd9 : term ? {1'b0, term_used} : pair_used;
  assign wr_state0_o = pair_state0;
  assign wr_state1_o = pair_state1;
  assign start_err_o = (bits_i[15:7] >= 9'd510);

  assign range_o     = range_q;
  assign offset_o    = offset_q;
  assign pending_o   = pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q   <= 9'd510;
      offset_q  <= '0;
      pending_q <= 1'b1;
    end else if (restore_i) begin
      range_q   <= restore_range_i;
      offset_q  <= restore_offset_i;
      pending_q <= restore_pending_i;
    end else if (start_i) begin
      range_q   <= 9'd510;
      offset_q  <= bits_i[15:7];
      pending_q <= 1'b0;
    end else if (fire_i) begin
      if (term) begin
        range_q   <= term_range;
        offset_q  <= term_offset;
        pending_q <= term_bin;
      end else begin
        range_q  <= pair_range;
        offset_q <= pair_offset;
      end
    end
  end

  `HV_ASSERT(a_fire_start_excl, !(fire_i && start_i))
  `HV_ASSERT(a_range_norm, pending_q || range_q[8])

endmodule
