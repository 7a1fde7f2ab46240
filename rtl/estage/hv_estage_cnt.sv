// ============================================================================
// hv_estage_cnt.sv : job counters kept on chip per context
// ============================================================================

`include "hv_assert.svh"

module hv_estage_cnt
  import hv_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [CTX_W-1:0] ctx_i,

  input  cnt_rec_t cnt_now_i,
  output cnt_rec_t cnt_back_o,

  input  logic save_req_i,
  output logic save_done_o,
  input  logic restore_req_i,
  output logic restore_done_o,
  output logic idle_o
);

  // The counters stay on chip rather than in the save record, so that a
  // restore abandoned by a stop still ends the job with them at once
  typedef enum logic [1:0] {
    C_IDLE,
    C_SAVE,
    C_RESTORE
  } cnt_state_e;

  cnt_state_e cnt_state_q;

  hv_ram_1r1w #(
    .WIDTH($bits(cnt_rec_t)),
    .DEPTH(NUM_CTX)
  ) u_table (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   ((cnt_state_q == C_IDLE) && save_req_i),
    .waddr_i(ctx_i),
    .wdata_i(cnt_now_i),
    .re_i   ((cnt_state_q == C_IDLE) && !save_req_i && restore_req_i),
    .raddr_i(ctx_i),
    .rdata_o(cnt_back_o)
  );

  assign save_done_o    = (cnt_state_q == C_SAVE);
  assign restore_done_o = (cnt_state_q == C_RESTORE);
  assign idle_o         = (cnt_state_q == C_IDLE);

  // The requests stay up until their done, which comes one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_state_q <= C_IDLE;
    end else begin
      unique case (cnt_state_q)
        C_IDLE: begin
          if (save_req_i) begin
            cnt_state_q <= C_SAVE;
          end else if (restore_req_i) begin
            cnt_state_q <= C_RESTORE;
          end
        end
        default: cnt_state_q <= C_IDLE;
      endcase
    end
  end

  `HV_ASSERT_KNOWN(a_cnt_state_known, cnt_state_q)
  `HV_ASSERT(a_cnt_one_req, !(save_req_i && restore_req_i))

endmodule
