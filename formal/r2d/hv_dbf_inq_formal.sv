// ============================================================================
// hv_dbf_inq_formal.sv : formal harness of the R-to-D buffer
// ============================================================================

module hv_dbf_inq_formal
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic    hdr_valid_i,
  input rd_hdr_t hdr_i,
  input logic    pix_valid_i,
  input rd_pix_t pix_i,
  input logic    hq_pop_i,
  input logic    pq_pop_i,
  input logic    track_i
);

  localparam int unsigned PIX_DEPTH = R2D_DEPTH * PIX_BEATS;
  localparam int unsigned PIX_CNT_W = $clog2(PIX_DEPTH + 1);
  localparam int unsigned CHECK_W = 8;

  logic                  hdr_ready;
  logic                  pix_ready;
  logic                  hq_valid;
  rd_hdr_t               head;
  logic                  next_valid;
  rd_hdr_t               next_hdr;
  logic                  pq_valid;
  rd_pix_t               pq_data;
  logic    [NUM_CTX-1:0] queued;

  hv_dbf_inq u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .hdr_valid_i (hdr_valid_i),
    .hdr_ready_o (hdr_ready),
    .hdr_i       (hdr_i),
    .pix_valid_i (pix_valid_i),
    .pix_ready_o (pix_ready),
    .pix_i       (pix_i),
    .hq_pop_i    (hq_pop_i),
    .hq_valid_o  (hq_valid),
    .head_o      (head),
    .next_valid_o(next_valid),
    .next_hdr_o  (next_hdr),
    .pq_pop_i    (pq_pop_i),
    .pq_valid_o  (pq_valid),
    .pq_data_o   (pq_data),
    .queued_o    (queued)
  );

  // ==========================================================================
  // Reset in the first cycle, and the reader contract
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!hq_pop_i || hq_valid);
    end
  end

  // ==========================================================================
  // Occupancy, records per context and one tracked record
  // ==========================================================================

  logic                      push;
  logic                      pix_push;
  logic                      pix_pop;
  logic [          1:0]      used_q;
  logic [PIX_CNT_W-1:0]      pix_used_q;
  logic [  NUM_CTX-1:0][1:0] ctx_used_q;
  logic                      armed_q;
  logic                      ahead_q;
  logic [  CHECK_W-1:0]      word_q;
  logic [    CTX_W-1:0]      ctx_q;

  assign push     = hdr_valid_i && hdr_ready;
  assign pix_push = pix_valid_i && pix_ready;
  assign pix_pop  = pq_valid && pq_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      pix_used_q <= '0;
      ctx_used_q <= '0;
      armed_q    <= 1'b0;
      ahead_q    <= 1'b0;
      word_q     <= '0;
      ctx_q      <= '0;
    end else begin
      used_q     <= used_q + 2'(push) - 2'(hq_pop_i);
      pix_used_q <= pix_used_q + PIX_CNT_W'(pix_push) - PIX_CNT_W'(pix_pop);
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_used_q[c] <= ctx_used_q[c] + 2'(push && hdr_i.hdr.ctx == CTX_W'(c))
                       - 2'(hq_pop_i && head.hdr.ctx == CTX_W'(c));
      end
      if (push && track_i && !armed_q) begin
        armed_q <= 1'b1;
        ahead_q <= (used_q - 2'(hq_pop_i)) != '0;
        word_q  <= hdr_i[CHECK_W-1:0];
        ctx_q   <= hdr_i.hdr.ctx;
      end else if (armed_q && hq_pop_i) begin
        armed_q <= ahead_q;
        ahead_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No overflow and no stall on either queue
  p_hdr_ready :
  assert property (@(posedge clk_i) !rst_ni || (hdr_ready == (used_q < 2'(R2D_DEPTH))));
  p_hdr_valid :
  assert property (@(posedge clk_i) !rst_ni || (hq_valid == (used_q != '0)));
  p_next_valid :
  assert property (@(posedge clk_i) !rst_ni || (next_valid == (used_q == 2'd2)));
  p_pix_ready :
  assert property (@(posedge clk_i) !rst_ni || (pix_ready == (pix_used_q < PIX_CNT_W'(PIX_DEPTH))));
  p_pix_valid :
  assert property (@(posedge clk_i) !rst_ni || (pq_valid == (pix_used_q != '0)));

  // Order, nothing lost or duplicated: the tracked record is the head or
  // the next record at its place
  p_track_head :
  assert property (@(posedge clk_i) !rst_ni || !armed_q || ahead_q || ((head[CHECK_W-1:0] == word_q) && (head.hdr.ctx == ctx_q)));
  p_track_next :
  assert property (@(posedge clk_i) !rst_ni || !armed_q || !ahead_q || ((next_hdr[CHECK_W-1:0] == word_q) && (next_hdr.hdr.ctx == ctx_q) && next_valid));

  // Each context is reported queued exactly while it has a record inside
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    p_queued :
    assert property (@(posedge clk_i) !rst_ni || (queued[c] == (ctx_used_q[c] != '0)));
  end

endmodule
