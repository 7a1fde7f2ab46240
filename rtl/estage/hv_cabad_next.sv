// ============================================================================
// hv_cabad_next.sv : queued element behind the one in decode
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_next
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Request taken into the queue, and stored unless it starts at once
  input logic                   queue_i,
  input logic                   store_i,
  input elem_t                  req_elem_i,
  input ctl_t                   req_state_i,
  input logic  [COEF_IDX_W-1:0] req_base_i,
  input logic  [           1:0] req_prev_i,
  input logic                   take_i,
  input logic                   flush_i,
  input logic                   handover_i,

  // coded_block_flag of the last result and of the element ending now
  input logic result_i,
  input logic result_flag_i,
  input logic end_flag_i,

  output logic                   valid_o,
  output logic  [COEF_IDX_W-1:0] base_o,
  output logic                   ahead_valid_o,
  output elem_t                  ahead_elem_o,
  output ctl_t                   ahead_state_o,
  output logic  [           1:0] ahead_prev_o,
  output elem_t                  chain_elem_o,
  output elem_t                  now_elem_o
);

  logic                   valid_q;
  elem_t                  elem_q;
  ctl_t                   state_q;
  logic  [COEF_IDX_W-1:0] base_q;
  logic  [           1:0] prev_q;
  logic                   last_flag_q;

  // Element that can take over from the one in decode. A request queued in
  // this cycle is passed on at once, so it can start with the next bins.
  // In the cycle of a handover the queue holds the element that has just
  // started, or nothing.
  always_comb begin
    ahead_valid_o = valid_q && !handover_i;
    ahead_elem_o  = elem_q;
    ahead_state_o = state_q;
    ahead_prev_o  = prev_q;
    if (queue_i) begin
      ahead_valid_o = 1'b1;
      ahead_elem_o  = req_elem_i;
      ahead_state_o = req_state_i;
      ahead_prev_o  = req_prev_i;
    end
  end

  // Neighbour terms marked as the block before
  always_comb begin
    chain_elem_o = ahead_elem_o;
    now_elem_o   = req_elem_i;
    for (int n = 0; n < 2; n++) begin
      if (ahead_prev_o[n]) begin
        chain_elem_o.inc[n] = end_flag_i;
      end
      if (req_prev_i[n]) begin
        now_elem_o.inc[n] = last_flag_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      elem_q      <= '0;
      state_q     <= '0;
      base_q      <= '0;
      prev_q      <= '0;
      last_flag_q <= 1'b0;
    end else begin
      if (result_i) begin
        last_flag_q <= result_flag_i;
      end

      if (store_i) begin
        valid_q <= 1'b1;
        elem_q  <= req_elem_i;
        state_q <= req_state_i;
        base_q  <= req_base_i;
        prev_q  <= req_prev_i;
      end else if (take_i) begin
        valid_q <= 1'b0;
      end
      if (flush_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign valid_o = valid_q;
  assign base_o  = base_q;

  `HV_ASSERT(a_queue_free, !(store_i && valid_q && !take_i))
  `HV_ASSERT(a_take_queued, !take_i || valid_q)
  `HV_ASSERT(a_store_queued, !store_i || queue_i)

endmodule
