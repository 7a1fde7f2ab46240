// ============================================================================
// hv_estage_cnt.sv : job counter beat of the E save record
// ============================================================================

`include "hv_assert.svh"

module hv_estage_cnt
  import hv_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] addr_i,

  input cnt_rec_t cnt_now_i,

  input  logic save_req_i,
  output logic save_done_o,
  input  logic restore_req_i,
  output logic restore_done_o,
  output logic idle_o,

  // Save record port
  output logic      sv_req_valid_o,
  input  logic      sv_req_ready_i,
  output mem_req_t  sv_req_o,
  input  logic      sv_rsp_valid_i,
  output logic      sv_rsp_ready_o,
  output logic      sv_wreq_valid_o,
  input  logic      sv_wreq_ready_i,
  output mem_req_t  sv_wreq_o,
  output logic      sv_wdat_valid_o,
  input  logic      sv_wdat_ready_i,
  output mem_wdat_t sv_wdat_o,
  input  logic      sv_wrsp_valid_i,
  output logic      sv_wrsp_ready_o
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_WREQ,
    C_WDAT,
    C_WRSP,
    C_RREQ,
    C_RDAT
  } cnt_state_e;

  cnt_state_e cnt_state_q;

  always_comb begin
    sv_req_o        = '0;
    sv_req_o.ctx    = ctx_i;
    sv_req_o.win    = WIN_WORK;
    sv_req_o.addr   = addr_i;
    sv_wreq_o       = sv_req_o;
    sv_req_valid_o  = (cnt_state_q == C_RREQ);
    sv_rsp_ready_o  = (cnt_state_q == C_RDAT);
    sv_wreq_valid_o = (cnt_state_q == C_WREQ);
    sv_wdat_valid_o = (cnt_state_q == C_WDAT);
    sv_wdat_o.data  = AXI_DATA_W'(cnt_now_i);
    sv_wdat_o.strb  = '1;
    sv_wdat_o.last  = 1'b1;
    sv_wrsp_ready_o = (cnt_state_q == C_WRSP);
    save_done_o     = (cnt_state_q == C_WRSP) && sv_wrsp_valid_i;
    restore_done_o  = (cnt_state_q == C_RDAT) && sv_rsp_valid_i;
    idle_o          = (cnt_state_q == C_IDLE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_state_q <= C_IDLE;
    end else begin
      case (cnt_state_q)
        C_IDLE: begin
          if (save_req_i) begin
            cnt_state_q <= C_WREQ;
          end else if (restore_req_i) begin
            cnt_state_q <= C_RREQ;
          end
        end
        C_WREQ:  if (sv_wreq_ready_i) cnt_state_q <= C_WDAT;
        C_WDAT:  if (sv_wdat_ready_i) cnt_state_q <= C_WRSP;
        C_WRSP:  if (sv_wrsp_valid_i) cnt_state_q <= C_IDLE;
        C_RREQ:  if (sv_req_ready_i) cnt_state_q <= C_RDAT;
        C_RDAT:  if (sv_rsp_valid_i) cnt_state_q <= C_IDLE;
        default: cnt_state_q <= C_IDLE;
      endcase
    end
  end

  `HV_ASSERT_KNOWN(a_cnt_state_known, cnt_state_q)

endmodule
