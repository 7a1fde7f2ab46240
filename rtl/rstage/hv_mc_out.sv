// ============================================================================
// hv_mc_out.sv : macroblock prediction buffers and beat output
// ============================================================================

`include "hv_assert.svh"

module hv_mc_out
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter int unsigned DEPTH = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic    blk_valid_i,
  input  mc_blk_t blk_i,
  output logic    credit_o,

  output logic                  pred_valid_o,
  input  logic                  pred_ready_i,
  output logic [AXI_DATA_W-1:0] pred_pix_o,

  output logic [NUM_CTX-1:0] busy_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // Four macroblock buffers, so hv_mc predicts up to three macroblocks ahead
  // of the one that R takes. Each luma block column has its own RAM, whose
  // word holds a 4x4 luma block with its 2x2 Cb and Cr blocks.
  localparam int unsigned BUFS = 4;
  localparam int unsigned BUF_W = $clog2(BUFS);
  localparam int unsigned COLS = 4;
  localparam int unsigned WORD_W = 192;
  localparam int unsigned WORDS = 4 * BUFS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned CB_LSB = 128;
  localparam int unsigned CR_LSB = 160;

  logic                                 fifo_ready;
  logic                                 fifo_valid;
  mc_blk_t                              fifo_out;
  logic                                 take;

  logic    [     BUF_W-1:0]             fill_q;
  logic    [     BUF_W-1:0]             send_q;
  logic    [      BUFS-1:0]             full_q;
  logic    [      BUFS-1:0]             zero_q;
  logic    [      BUFS-1:0][ CTX_W-1:0] buf_ctx_q;
  logic    [PIX_BEAT_W-1:0]             rd_beat_q;
  logic                                 rd_last;
  logic                                 read;
  logic    [           1:0]             rd_row;
  logic    [      COLS-1:0]             we;
  logic    [    ADDR_W-1:0]             waddr;
  logic    [    WORD_W-1:0]             wdata;
  logic    [    ADDR_W-1:0]             raddr;
  logic    [      COLS-1:0][WORD_W-1:0] rdata;

  logic                                 out_valid_q;
  logic    [PIX_BEAT_W-1:0]             out_beat_q;
  logic                                 out_zero_q;
  logic    [     CTX_W-1:0]             out_ctx_q;
  logic    [   NUM_CTX-1:0][ CNT_W-1:0] ctx_cnt_q;

  // ==========================================================================
  // Block queue
  // ==========================================================================

  hv_fifo #(
    .T    (mc_blk_t),
    .DEPTH(DEPTH)
  ) u_blocks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (blk_valid_i),
    .in_ready_o (fifo_ready),
    .in_data_i  (blk_i),
    .out_valid_o(fifo_valid),
    .out_ready_i(take),
    .out_data_o (fifo_out),
    .count_o    ()
  );

  assign take     = fifo_valid && !full_q[fill_q];
  assign credit_o = take;

  // ==========================================================================
  // Buffer RAMs
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < int'(COLS); c++) begin
      we[c] = take && ({fifo_out.blk[2], fifo_out.blk[0]} == 2'(c));
    end
    waddr = {fill_q, fifo_out.blk[3], fifo_out.blk[1]};
    wdata = {fifo_out.cr, fifo_out.cb, fifo_out.luma};
  end

  // Luma beats read the block row of their line, chroma beats the block row
  // that holds two of their lines
  assign rd_row = (rd_beat_q < PIX_BEAT_W'(16)) ? rd_beat_q[3:2] : rd_beat_q[2:1];
  assign raddr  = {send_q, rd_row};

  for (genvar c = 0; c < int'(COLS); c++) begin : g_col
    hv_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we[c]),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (read),
      .raddr_i(raddr),
      .rdata_o(rdata[c])
    );
  end

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  // A buffer is free again once its last beat has been read from the RAMs,
  // because the read register holds that beat until R takes it
  assign read    = full_q[send_q] && (!out_valid_q || pred_ready_i);
  assign rd_last = read && (rd_beat_q == PIX_BEAT_W'(PIX_BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      send_q      <= '0;
      full_q      <= '0;
      zero_q      <= '0;
      buf_ctx_q   <= '0;
      rd_beat_q   <= '0;
      out_valid_q <= 1'b0;
      out_beat_q  <= '0;
      out_zero_q  <= 1'b0;
      out_ctx_q   <= '0;
    end else begin
      if (take) begin
        if (fifo_out.noop) begin
          zero_q[fill_q] <= 1'b1;
        end
        if (fifo_out.last) begin
          full_q[fill_q]    <= 1'b1;
          buf_ctx_q[fill_q] <= fifo_out.ctx;
          fill_q            <= fill_q + 1'b1;
        end
      end

      if (read) begin
        rd_beat_q   <= rd_beat_q + 1'b1;
        out_valid_q <= 1'b1;
        out_beat_q  <= rd_beat_q;
        out_zero_q  <= zero_q[send_q];
        out_ctx_q   <= buf_ctx_q[send_q];
      end else if (pred_ready_i) begin
        out_valid_q <= 1'b0;
      end

      if (rd_last) begin
        rd_beat_q      <= '0;
        full_q[send_q] <= 1'b0;
        zero_q[send_q] <= 1'b0;
        send_q         <= send_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Beat output
  // ==========================================================================

  always_comb begin
    pred_pix_o = '0;
    if (!out_zero_q) begin
      for (int c = 0; c < int'(COLS); c++) begin
        if (out_beat_q < PIX_BEAT_W'(16)) begin
          pred_pix_o[32*c+:32] = rdata[c][32*out_beat_q[1:0]+:32];
        end else begin
          pred_pix_o[16*c+:16]    = rdata[c][CB_LSB+16*out_beat_q[0]+:16];
          pred_pix_o[64+16*c+:16] = rdata[c][CR_LSB+16*out_beat_q[0]+:16];
        end
      end
    end
  end

  assign pred_valid_o = out_valid_q;

  // ==========================================================================
  // Busy
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_cnt_q[c] <= ctx_cnt_q[c] + CNT_W'(blk_valid_i && fifo_ready && blk_i.ctx == CTX_W'(c)) -
                        CNT_W'(take && fifo_out.ctx == CTX_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy_o[c] = (ctx_cnt_q[c] != '0);
    end
    for (int i = 0; i < int'(BUFS); i++) begin
      if (full_q[i]) begin
        busy_o[buf_ctx_q[i]] = 1'b1;
      end
    end
    if (out_valid_q) begin
      busy_o[out_ctx_q] = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_no_overflow, !blk_valid_i || fifo_ready)
  `HV_ASSERT(a_fill_free, !take || !full_q[fill_q])
  `HV_ASSERT_HANDSHAKE(a_pred, pred_valid_o, pred_ready_i, pred_pix_o)
  `HV_ASSERT_KNOWN(a_full_known, full_q)

endmodule
