// ============================================================================
// hv_mem_rob.sv : read response buffer of one client
// ============================================================================

`include "hv_assert.svh"

module hv_mem_rob
  import hv_pkg::*;
  import hv_mem_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NUM_CTX-1:0] stop_i,

  // Beat space for one burst, taken at issue
  input  logic                 res_valid_i,
  input  logic [ BEAT_SHIFT:0] res_beats_i,
  output logic [  ROB_PTR_W:0] free_o,
  output logic [ROB_PTR_W-1:0] base_o,

  // One descriptor per client request, in issue order
  input  logic                       desc_valid_i,
  output logic                       desc_ready_o,
  output logic      [DESC_CNT_W-1:0] desc_free_o,
  input  rob_desc_t                  desc_i,

  // Read data from the R channel
  input logic                  wr_valid_i,
  input logic [ ROB_PTR_W-1:0] wr_ptr_i,
  input logic [AXI_DATA_W-1:0] wr_data_i,
  input logic                  wr_err_i,

  // Client response port
  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,
  output mem_rsp_t rsp_o,

  // Last beat of a request taken by the client
  output logic             done_o,
  output logic [CTX_W-1:0] done_ctx_o
);

  localparam int unsigned OUT_DEPTH = 4;

  logic [DESC_CNT_W-1:0] desc_count;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic      [  ROB_PTR_W:0] free_q;
  logic      [ROB_PTR_W-1:0] res_ptr_q;
  logic      [ROB_PTR_W-1:0] rd_ptr_q;
  logic      [ROB_BEATS-1:0] filled_q;
  logic      [AXI_LEN_W-1:0] beat_q;

  logic                      head_valid;
  rob_desc_t                 head;
  logic                      head_pop;
  logic                      fetch;
  logic                      fetch_ram;
  logic                      fetch_last;

  logic                      pend_q;
  logic                      pend_zero_q;
  logic                      pend_synth_q;
  logic                      pend_last_q;
  logic      [MEM_TAG_W-1:0] pend_tag_q;
  logic      [    CTX_W-1:0] pend_ctx_q;
  logic      [ AXI_DATA_W:0] ram_rdata;

  rob_beat_t                 out_in;
  rob_beat_t                 out_beat;
  logic                      out_valid;
  logic      [OUT_CNT_W-1:0] out_count;

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  hv_fifo #(
    .T    (rob_desc_t),
    .DEPTH(ROB_DESCS)
  ) u_desc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (desc_valid_i),
    .in_ready_o (desc_ready_o),
    .in_data_i  (desc_i),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (desc_count)
  );

  // ==========================================================================
  // Beat storage
  // ==========================================================================

  hv_ram_1r1w #(
    .WIDTH(AXI_DATA_W + 1),
    .DEPTH(ROB_BEATS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (wr_valid_i),
    .waddr_i(wr_ptr_i),
    .wdata_i({wr_err_i, wr_data_i}),
    .re_i   (fetch_ram),
    .raddr_i(rd_ptr_q),
    .rdata_o(ram_rdata)
  );

  assign free_o = free_q;
  assign desc_free_o = DESC_CNT_W'(ROB_DESCS) - desc_count;
  assign base_o = res_ptr_q;

  // ==========================================================================
  // Fetch toward the client
  // ==========================================================================

  // A synthetic request has no beats stored and reads as zeros with err
  assign fetch      = head_valid
                   && (head.synth || filled_q[rd_ptr_q])
                   && ((OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(pend_q)
                       < (OUT_CNT_W + 1)'(OUT_DEPTH));
  assign fetch_ram = fetch && !head.synth;
  assign fetch_last = (beat_q == head.len);
  assign head_pop = fetch && fetch_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= (ROB_PTR_W + 1)'(ROB_BEATS);
      res_ptr_q <= '0;
      rd_ptr_q  <= '0;
      filled_q  <= '0;
      beat_q    <= '0;
    end else begin
      free_q <= free_q + (ROB_PTR_W + 1)'(fetch_ram)
              - (res_valid_i ? (ROB_PTR_W + 1)'(res_beats_i) : '0);
      if (res_valid_i) begin
        res_ptr_q <= res_ptr_q + ROB_PTR_W'(res_beats_i);
      end
      if (fetch_ram) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      for (int unsigned b = 0; b < ROB_BEATS; b++) begin
        if (wr_valid_i && (wr_ptr_i == ROB_PTR_W'(b))) begin
          filled_q[b] <= 1'b1;
        end else if (fetch_ram && (rd_ptr_q == ROB_PTR_W'(b))) begin
          filled_q[b] <= 1'b0;
        end
      end
      if (fetch) begin
        beat_q <= fetch_last ? '0 : beat_q + 1'b1;
      end
    end
  end

  // Zeroing is decided when the beat is fetched, so a beat waiting at the
  // port keeps its payload when a drain starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= 1'b0;
      pend_zero_q  <= 1'b0;
      pend_synth_q <= 1'b0;
      pend_last_q  <= 1'b0;
      pend_tag_q   <= '0;
      pend_ctx_q   <= '0;
    end else begin
      pend_q <= fetch;
      if (fetch) begin
        pend_zero_q  <= head.synth || stop_i[head.ctx];
        pend_synth_q <= head.synth;
        pend_last_q  <= fetch_last;
        pend_tag_q   <= head.tag;
        pend_ctx_q   <= head.ctx;
      end
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  always_comb begin
    out_in          = '0;
    out_in.ctx      = pend_ctx_q;
    out_in.rsp.tag  = pend_tag_q;
    out_in.rsp.last = pend_last_q;
    if (pend_zero_q || (!pend_synth_q && ram_rdata[AXI_DATA_W])) begin
      out_in.rsp.err = 1'b1;
    end else begin
      out_in.rsp.data = ram_rdata[AXI_DATA_W-1:0];
    end
  end

  hv_fifo #(
    .T    (rob_beat_t),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pend_q),
    .in_ready_o (),
    .in_data_i  (out_in),
    .out_valid_o(out_valid),
    .out_ready_i(rsp_ready_i),
    .out_data_o (out_beat),
    .count_o    (out_count)
  );

  assign rsp_valid_o = out_valid;
  assign rsp_o       = out_beat.rsp;
  assign done_o      = out_valid && rsp_ready_i && out_beat.rsp.last;
  assign done_ctx_o  = out_beat.ctx;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_res_space, !res_valid_i || ((ROB_PTR_W + 1)'(res_beats_i) <= free_o))
  `HV_ASSERT(a_res_beats, !res_valid_i || ((res_beats_i != '0) && (res_beats_i <= 5'(PIECE_BEATS))))
  `HV_ASSERT(a_desc_space, !desc_valid_i || desc_ready_o)
  `HV_ASSERT(a_write_empty, !wr_valid_i || !filled_q[wr_ptr_i])
  `HV_ASSERT(a_free_range, free_q <= (ROB_PTR_W + 1)'(ROB_BEATS))
  `HV_ASSERT_HANDSHAKE(a_rsp, rsp_valid_o, rsp_ready_i, rsp_o)

endmodule
