// ============================================================================
// hv_estage_save.sv : one-burst save record transfer of a unit
// ============================================================================

`include "hv_assert.svh"

module hv_estage_save
  import hv_pkg::*;
#(
  parameter type         T     = logic,
  parameter int unsigned BEATS = 1
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] addr_i,

  // Record out at a save, back at a restore
  input  logic save_go_i,
  input  logic restore_go_i,
  input  logic restore_drop_i,  // read side only
  input  T     save_i,
  output T     save_o,
  output logic idle_o,
  output logic write_done_o,
  output logic read_done_o,

  // Save record port
  output logic      sv_req_valid_o,
  input  logic      sv_req_ready_i,
  output mem_req_t  sv_req_o,
  input  logic      sv_rsp_valid_i,
  output logic      sv_rsp_ready_o,
  input  mem_rsp_t  sv_rsp_i,
  output logic      sv_wreq_valid_o,
  input  logic      sv_wreq_ready_i,
  output mem_req_t  sv_wreq_o,
  output logic      sv_wdat_valid_o,
  input  logic      sv_wdat_ready_i,
  output mem_wdat_t sv_wdat_o,
  input  logic      sv_wrsp_valid_i,
  output logic      sv_wrsp_ready_o,
  input  mem_wrsp_t sv_wrsp_i
);

  typedef enum logic [2:0] {
    SV_IDLE,
    SV_WREQ,
    SV_WDAT,
    SV_WRSP,
    SV_RREQ,
    SV_RDAT
  } sv_state_e;

  localparam int unsigned SAVE_W = BEATS * AXI_DATA_W;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  sv_state_e              state_q;
  logic      [BEAT_W-1:0] beat_q;
  logic      [SAVE_W-1:0] data_q;
  logic                   last_beat;

  // The padding of the last beat is not part of the record
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [SAVE_W-1:0] back_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_beat = (beat_q == BEAT_W'(BEATS - 1));

  // The record is taken with the last beat, so that beat is merged in as it
  // arrives rather than read from the snapshot of the previous context
  always_comb begin
    back_bits = data_q;
    if (state_q == SV_RDAT && sv_rsp_valid_i) begin
      back_bits[beat_q*AXI_DATA_W+:AXI_DATA_W] = sv_rsp_i.data;
    end
  end

  assign save_o = T'(back_bits[$bits(T)-1:0]);
  assign idle_o = (state_q == SV_IDLE);

  // ==========================================================================
  // Requests and beats
  // ==========================================================================

  always_comb begin
    sv_req_valid_o  = (state_q == SV_RREQ);
    sv_req_o        = '0;
    sv_req_o.ctx    = ctx_i;
    sv_req_o.win    = WIN_WORK;
    sv_req_o.addr   = addr_i;
    sv_req_o.len    = AXI_LEN_W'(BEATS - 1);
    sv_wreq_valid_o = (state_q == SV_WREQ);
    sv_wreq_o       = sv_req_o;
    sv_wdat_valid_o = (state_q == SV_WDAT);
    sv_wdat_o.data  = data_q[beat_q*AXI_DATA_W+:AXI_DATA_W];
    sv_wdat_o.strb  = '1;
    sv_wdat_o.last  = last_beat;
  end

  assign sv_rsp_ready_o  = (state_q == SV_RDAT);
  assign sv_wrsp_ready_o = (state_q == SV_WRSP);
  assign write_done_o    = (state_q == SV_WRSP) && sv_wrsp_valid_i;
  assign read_done_o     = (state_q == SV_RDAT) && sv_rsp_valid_i && last_beat;

  // Save transfers are single bursts, and an error response reads as zeros.
  // Write errors are collected by the E stage from the real responses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  assign unused_rsp = ^{sv_rsp_i.tag, sv_rsp_i.last, sv_rsp_i.err, sv_wrsp_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SV_IDLE;
      beat_q  <= '0;
    end else begin
      case (state_q)
        SV_IDLE: begin
          beat_q <= '0;
          if (save_go_i) begin
            state_q <= SV_WREQ;
          end else if (restore_go_i) begin
            state_q <= SV_RREQ;
          end
        end
        SV_WREQ: if (sv_wreq_ready_i) state_q <= SV_WDAT;
        SV_WDAT: begin
          if (sv_wdat_ready_i) begin
            beat_q <= beat_q + 1'b1;
            if (last_beat) begin
              state_q <= SV_WRSP;
            end
          end
        end
        SV_WRSP: if (sv_wrsp_valid_i) state_q <= SV_IDLE;
        // A dropped restore leaves at once, and the save port takes over
        // the request it has shown and the beats still owed. A last beat
        // in the same cycle still completes the restore.
        SV_RREQ: begin
          if (restore_drop_i) begin
            state_q <= SV_IDLE;
          end else if (sv_req_ready_i) begin
            state_q <= SV_RDAT;
          end
        end
        SV_RDAT: begin
          if (sv_rsp_valid_i) begin
            beat_q <= beat_q + 1'b1;
          end
          if ((sv_rsp_valid_i && last_beat) || restore_drop_i) begin
            state_q <= SV_IDLE;
          end
        end
        default: state_q <= SV_IDLE;
      endcase
    end
  end

  // Snapshot on a save, beats filled on a restore
  always_ff @(posedge clk_i) begin
    if (state_q == SV_IDLE && save_go_i) begin
      data_q <= SAVE_W'(save_i);
    end else if (state_q == SV_RDAT && sv_rsp_valid_i) begin
      data_q[beat_q*AXI_DATA_W+:AXI_DATA_W] <= sv_rsp_i.data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_fits, $bits(T) <= SAVE_W)
  `HV_ASSERT(a_one_go, !(save_go_i && restore_go_i))
  `HV_ASSERT(a_go_idle, !(save_go_i || restore_go_i) || state_q == SV_IDLE)
  `HV_ASSERT_HANDSHAKE(a_wreq, sv_wreq_valid_o, sv_wreq_ready_i, sv_wreq_o)
  `HV_ASSERT_HANDSHAKE(a_wdat, sv_wdat_valid_o, sv_wdat_ready_i, sv_wdat_o)
  `HV_ASSERT_HANDSHAKE_ABORT(a_req, sv_req_valid_o, sv_req_ready_i, sv_req_o, restore_drop_i)

endmodule
