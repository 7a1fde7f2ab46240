// ============================================================================
// hv_mc_out.sv : macroblock prediction buffer and beat output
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

  logic                                           fifo_ready;
  logic                                           fifo_valid;
  mc_blk_t                                        fifo_out;
  logic                                           take;

  // Two macroblock buffers, one filling while the other streams
  logic                                           fill_q;
  logic                                           send_q;
  logic    [           1:0]                       full_q;
  logic    [           1:0]                       zero_q;
  logic    [           1:0][CTX_W-1:0]            buf_ctx_q;
  logic    [PIX_BEAT_W-1:0]                       beat_q;
  logic    [           1:0][     15:0][15:0][7:0] luma_q;
  logic    [           1:0][      7:0][ 7:0][7:0] cb_q;
  logic    [           1:0][      7:0][ 7:0][7:0] cr_q;
  logic    [   NUM_CTX-1:0][CNT_W-1:0]            ctx_cnt_q;
  logic                                           sent;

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
  // Buffer write
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (take) begin
      logic [3:0] x;
      logic [3:0] y;
      x = {fifo_out.blk[2], fifo_out.blk[0], 2'd0};
      y = {fifo_out.blk[3], fifo_out.blk[1], 2'd0};
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          luma_q[fill_q][y+4'(r)][x+4'(c)] <= fifo_out.luma[4*r+c];
        end
      end
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 2; c++) begin
          cb_q[fill_q][y[3:1]+3'(r)][x[3:1]+3'(c)] <= fifo_out.cb[2*r+c];
          cr_q[fill_q][y[3:1]+3'(r)][x[3:1]+3'(c)] <= fifo_out.cr[2*r+c];
        end
      end
    end
  end

  // ==========================================================================
  // Beat output
  // ==========================================================================

  assign sent = pred_valid_o && pred_ready_i && (beat_q == PIX_BEAT_W'(PIX_BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q    <= 1'b0;
      send_q    <= 1'b0;
      full_q    <= '0;
      zero_q    <= '0;
      buf_ctx_q <= '0;
      beat_q    <= '0;
    end else begin
      if (take) begin
        if (fifo_out.noop) begin
          zero_q[fill_q] <= 1'b1;
        end
        if (fifo_out.last) begin
          full_q[fill_q]    <= 1'b1;
          buf_ctx_q[fill_q] <= fifo_out.ctx;
          fill_q            <= !fill_q;
        end
      end
      if (pred_valid_o && pred_ready_i) begin
        beat_q <= beat_q + 1'b1;
      end
      if (sent) begin
        beat_q         <= '0;
        full_q[send_q] <= 1'b0;
        zero_q[send_q] <= 1'b0;
        send_q         <= !send_q;
      end
    end
  end

  always_comb begin
    pred_pix_o = '0;
    if (!zero_q[send_q]) begin
      if (beat_q < PIX_BEAT_W'(16)) begin
        pred_pix_o = luma_q[send_q][beat_q[3:0]];
      end else begin
        pred_pix_o = {cr_q[send_q][beat_q[2:0]], cb_q[send_q][beat_q[2:0]]};
      end
    end
  end

  assign pred_valid_o = full_q[send_q];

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
    for (int i = 0; i < 2; i++) begin
      if (full_q[i]) begin
        busy_o[buf_ctx_q[i]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_no_overflow, !blk_valid_i || fifo_ready)
  `HV_ASSERT_HANDSHAKE(a_pred, pred_valid_o, pred_ready_i, pred_pix_o)
  `HV_ASSERT_KNOWN(a_full_known, full_q)

endmodule
