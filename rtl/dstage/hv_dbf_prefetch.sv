// ============================================================================
// hv_dbf_prefetch.sv : above-row read for the next deblocking record
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_prefetch
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Records at the head and behind it
  input logic                   next_valid_i,
  input rec_hdr_t               next_hdr_i,
  input rec_hdr_t               head_i,
  input logic                   head_valid_i,
  input logic                   idle_i,
  input logic     [NUM_CTX-1:0] drain_i,

  // Conflicts with the main sequencer and the writer
  input logic             main_reading_i,
  input logic             ahead_hit_i,
  input logic             pend_valid_i,
  input logic [CTX_W-1:0] pend_ctx_i,
  input logic [MBX_W-1:0] pend_x_i,
  input logic             copy_done_i,

  // Memory read client, shared with the sequencer
  input logic         req_ready_i,
  input logic         rsp_valid_i,
  input logic [127:0] rsp_data_i,

  // Prefetch state and its eight beats
  output logic                      req_o,
  output logic                      inflight_o,
  output logic                      match_o,
  output logic [  CTX_W-1:0]        ctx_o,
  output logic [  MBX_W-1:0]        x_o,
  output logic [        7:0][127:0] buf_o,
  output logic [NUM_CTX-1:0]        busy_o
);

  logic                    pf_req_q;
  logic                    pf_inflight_q;
  logic                    pf_valid_q;
  logic [CTX_W-1:0]        pf_ctx_q;
  logic [MBX_W-1:0]        pf_x_q;
  logic [MBY_W-1:0]        pf_y_q;
  logic [      2:0]        pf_beat_q;
  logic [      7:0][127:0] pf_buf_q;
  logic                    pf_start;
  logic                    pf_match;
  logic                    pf_drop;

  // The next record's column must not be one that the current or left
  // macroblock still writes, and no write to it may be in flight
  assign pf_start = next_valid_i && (next_hdr_i.kind == REC_MB) && (next_hdr_i.mb_y != '0)
                 && !drain_i[next_hdr_i.ctx] && !pf_req_q && !pf_inflight_q && !pf_valid_q
                 && !main_reading_i && !ahead_hit_i
                 && !((head_i.kind == REC_MB) && (head_i.ctx == next_hdr_i.ctx)
                      && ((next_hdr_i.mb_x == head_i.mb_x)
                          || (next_hdr_i.mb_x + 1'b1 == head_i.mb_x)))
                 && !(pend_valid_i && (pend_ctx_i == next_hdr_i.ctx) && (pend_x_i == next_hdr_i.mb_x));
  assign pf_match = pf_valid_q && (pf_ctx_q == head_i.ctx) && (pf_x_q == head_i.mb_x)
                 && (pf_y_q == head_i.mb_y);
  assign pf_drop = idle_i && head_valid_i && (head_i.kind == REC_MB) && pf_valid_q && !pf_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_req_q      <= 1'b0;
      pf_inflight_q <= 1'b0;
      pf_valid_q    <= 1'b0;
      pf_ctx_q      <= '0;
      pf_x_q        <= '0;
      pf_y_q        <= '0;
      pf_beat_q     <= '0;
    end else begin
      if (pf_start) begin
        pf_req_q <= 1'b1;
        pf_ctx_q <= next_hdr_i.ctx;
        pf_x_q   <= next_hdr_i.mb_x;
        pf_y_q   <= next_hdr_i.mb_y;
      end else if (pf_req_q && req_ready_i) begin
        pf_req_q      <= 1'b0;
        pf_inflight_q <= 1'b1;
        pf_beat_q     <= '0;
      end
      if (pf_inflight_q && rsp_valid_i) begin
        pf_beat_q <= pf_beat_q + 1'b1;
        if (pf_beat_q == 3'd7) begin
          pf_inflight_q <= 1'b0;
          pf_valid_q    <= 1'b1;
        end
      end
      if (pf_drop || copy_done_i) begin
        pf_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_inflight_q && rsp_valid_i) begin
      pf_buf_q[pf_beat_q] <= rsp_data_i;
    end
  end

  assign req_o      = pf_req_q;
  assign inflight_o = pf_inflight_q;
  assign match_o    = pf_match;
  assign ctx_o      = pf_ctx_q;
  assign x_o        = pf_x_q;
  assign buf_o      = pf_buf_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_busy
    assign busy_o[c] = (pf_req_q || pf_inflight_q) && (pf_ctx_q == CTX_W'(c));
  end

  logic unused_fields;
  assign unused_fields = ^{next_hdr_i.sp_tag, next_hdr_i.first_in_pic, next_hdr_i.last_in_pic,
                           next_hdr_i.first_in_slice, next_hdr_i.row_end, head_i.sp_tag,
                           head_i.first_in_pic, head_i.last_in_pic, head_i.first_in_slice, head_i.row_end};

  `HV_ASSERT(a_start_free, !pf_start || (!pf_req_q && !pf_inflight_q))

endmodule
