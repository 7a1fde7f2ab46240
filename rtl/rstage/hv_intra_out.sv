// ============================================================================
// hv_intra_out.sv : output copy of rebuilt macroblocks
// ============================================================================

`include "hv_assert.svh"

module hv_intra_out
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Pixel store and the rows being built
  input  logic [15:0][     15:0][PIX_W-1:0]            pix_y_i,
  input  logic [ 1:0][      7:0][      7:0][PIX_W-1:0] pix_c_i,
  input  logic [15:0][PIX_W-1:0]                       luma_row_i,
  input  logic [ 1:0][      7:0][PIX_W-1:0]            chroma_row_i,
  input  logic [ 1:0]                                  band_i,
  input  logic                                         luma_band_i,
  input  logic                                         chroma_band_i,
  input  logic [ 3:0]                                  copy_set_i,
  input  logic                                         finish_i,
  output logic                                         copy_pending_o,

  // Pixel beats and bottom row
  input  logic                                  pix_rd_i,
  input  logic [PIX_BEAT_W-1:0]                 pix_beat_i,
  output logic [AXI_DATA_W-1:0]                 pix_data_o,
  output logic [           1:0][AXI_DATA_W-1:0] bottom_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // One RAM of four-row bands, two macroblocks deep
  localparam int unsigned OUT_ROWS = 4;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned OUT_ADDR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_WORD_W = OUT_ROWS * AXI_DATA_W;

  typedef logic [OUT_ROWS-1:0][AXI_DATA_W-1:0] out_word_t;

  logic                                       out_buf_q;
  logic      [           3:0]                 copy_q;
  logic      [           3:0]                 copy_clear;
  logic                                       out_we;
  logic      [OUT_ADDR_W-1:0]                 out_waddr;
  out_word_t                                  out_wdata;
  logic      [OUT_ADDR_W-1:0]                 out_raddr;
  out_word_t                                  out_rdata;
  logic      [           1:0]                 beat_row_q;
  logic      [           1:0][AXI_DATA_W-1:0] bottom_q;

  // ==========================================================================
  // Band writes
  // ==========================================================================

  // Row loops write a band as its fourth row is built. Queued luma bands of
  // the block loops are copied from the pixel store in the free cycles.
  always_comb begin
    out_we     = 1'b0;
    out_waddr  = {out_buf_q, 1'b0, 2'd0};
    out_wdata  = '0;
    copy_clear = '0;
    if (luma_band_i) begin
      out_we    = 1'b1;
      out_waddr = {out_buf_q, 1'b0, band_i};
      for (int y = 0; y < 3; y++) begin
        out_wdata[y] = pix_y_i[{band_i, 2'(y)}];
      end
      out_wdata[3] = luma_row_i;
    end else if (chroma_band_i) begin
      out_we    = 1'b1;
      out_waddr = {out_buf_q, 1'b1, 1'b0, band_i[0]};
      for (int y = 0; y < 3; y++) begin
        out_wdata[y] = {pix_c_i[1][{band_i[0], 2'(y)}], pix_c_i[0][{band_i[0], 2'(y)}]};
      end
      out_wdata[3] = {chroma_row_i[1], chroma_row_i[0]};
    end else begin
      for (int b = 3; b >= 0; b--) begin
        if (copy_q[b]) begin
          out_we     = 1'b1;
          out_waddr  = {out_buf_q, 1'b0, 2'(b)};
          copy_clear = 4'(1 << b);
          for (int y = 0; y < 4; y++) begin
            out_wdata[y] = pix_y_i[4*b+y];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q    <= '0;
      out_buf_q <= 1'b0;
    end else begin
      copy_q <= (copy_q & ~copy_clear) | copy_set_i;
      if (finish_i) begin
        out_buf_q <= !out_buf_q;
      end
    end
  end

  assign copy_pending_o = (copy_q != '0);

  // ==========================================================================
  // Copy RAM and beats
  // ==========================================================================

  // Beats read the buffer of the last finished macroblock
  assign out_raddr = (pix_beat_i < PIX_BEAT_W'(16)) ? {!out_buf_q, 1'b0, pix_beat_i[3:2]} :
                                                      {!out_buf_q, 1'b1, 1'b0, pix_beat_i[2]};

  hv_ram_1r1w #(
    .WIDTH(OUT_WORD_W),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (out_we),
    .waddr_i(out_waddr),
    .wdata_i(out_wdata),
    .re_i   (pix_rd_i),
    .raddr_i(out_raddr),
    .rdata_o(out_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_row_q <= '0;
    end else if (pix_rd_i) begin
      beat_row_q <= pix_beat_i[1:0];
    end
  end

  assign pix_data_o = out_rdata[beat_row_q];

  // ==========================================================================
  // Bottom row
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (finish_i) begin
      bottom_q[0] <= pix_y_i[15];
      bottom_q[1] <= {pix_c_i[1][7], pix_c_i[0][7]};
    end
  end

  assign bottom_o = bottom_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_one_band, !(luma_band_i && chroma_band_i))
  `HV_ASSERT(a_beat_range, !pix_rd_i || pix_beat_i < PIX_BEAT_W'(PIX_BEATS))
  `HV_ASSERT_KNOWN(a_copy_known, copy_q)

endmodule
