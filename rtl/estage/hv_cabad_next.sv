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

  // Request taken into the queue
  input logic                   queue_i,
  input elem_t                  req_elem_i,
  input ctl_t                   req_state_i,
  input logic  [COEF_IDX_W-1:0] req_base_i,
  input logic  [           1:0] req_prev_i,
  input logic                   take_i,
  input logic                   flush_i,

  // coded_block_flag of the last result
  input logic result_i,
  input logic result_flag_i,

  output logic                   valid_o,
  output elem_t                  elem_o,
  output ctl_t                   state_o,
  output logic  [COEF_IDX_W-1:0] base_o,
  output logic  [           1:0] prev_o,
  output elem_t                  now_elem_o
);

  logic                   valid_q;
  elem_t                  elem_q;
  ctl_t                   state_q;
  logic  [COEF_IDX_W-1:0] base_q;
  logic  [           1:0] prev_q;
  logic                   last_flag_q;

  // Neighbour terms marked as the block before
  always_comb begin
    now_elem_o = req_elem_i;
    for (int n = 0; n < 2; n++) begin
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

      if (queue_i) begin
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
  assign elem_o  = elem_q;
  assign state_o = state_q;
  assign base_o  = base_q;
  assign prev_o  = prev_q;

  `HV_ASSERT(a_queue_free, !(queue_i && valid_q && !take_i))
  `HV_ASSERT(a_take_queued, !take_i || valid_q)

endmodule
