// ============================================================================
// hv_dbf_inq.sv : deblocking input queues from R
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_inq
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // From R
  input  logic    hdr_valid_i,
  output logic    hdr_ready_o,
  input  rd_hdr_t hdr_i,
  input  logic    pix_valid_i,
  output logic    pix_ready_o,
  input  rd_pix_t pix_i,

  // Head and next record, pixel beats
  input  logic    hq_pop_i,
  output logic    hq_valid_o,
  output rd_hdr_t head_o,
  output logic    next_valid_o,
  output rd_hdr_t next_hdr_o,
  input  logic    pq_pop_i,
  output logic    pq_valid_o,
  output rd_pix_t pq_data_o,

  // Records queued per context
  output logic [NUM_CTX-1:0] queued_o
);

  logic    [NUM_CTX-1:0][1:0] queued_q;

  // Header queue with both entries visible, for the above-row prefetch
  rd_hdr_t                    hq_q       [R2D_DEPTH];
  logic                       hq_rd_q;
  logic                       hq_wr_q;
  logic    [        1:0]      hq_count_q;

  assign hdr_ready_o  = (hq_count_q != 2'd2);
  assign hq_valid_o   = (hq_count_q != 2'd0);
  assign head_o       = hq_q[hq_rd_q];
  assign next_valid_o = (hq_count_q == 2'd2);
  assign next_hdr_o   = hq_q[!hq_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hq_rd_q    <= 1'b0;
      hq_wr_q    <= 1'b0;
      hq_count_q <= '0;
    end else begin
      if (hdr_valid_i && hdr_ready_o) begin
        hq_wr_q <= !hq_wr_q;
      end
      if (hq_pop_i) begin
        hq_rd_q <= !hq_rd_q;
      end
      case ({
        hdr_valid_i && hdr_ready_o, hq_pop_i
      })
        2'b10:   hq_count_q <= hq_count_q + 1'b1;
        2'b01:   hq_count_q <= hq_count_q - 1'b1;
        default: hq_count_q <= hq_count_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i && hdr_ready_o) begin
      hq_q[hq_wr_q] <= hdr_i;
    end
  end

  hv_fifo #(
    .T    (rd_pix_t),
    .DEPTH(R2D_DEPTH * PIX_BEATS)
  ) u_pix_q (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pix_valid_i),
    .in_ready_o (pix_ready_o),
    .in_data_i  (pix_i),
    .out_valid_o(pq_valid_o),
    .out_ready_i(pq_pop_i),
    .out_data_o (pq_data_o),
    .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        case ({
          hdr_valid_i && hdr_ready_o && (hdr_i.hdr.ctx == CTX_W'(c)),
          hq_pop_i && (head_o.hdr.ctx == CTX_W'(c))
        })
          2'b10:   queued_q[c] <= queued_q[c] + 1'b1;
          2'b01:   queued_q[c] <= queued_q[c] - 1'b1;
          default: queued_q[c] <= queued_q[c];
        endcase
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_queued
    assign queued_o[c] = (queued_q[c] != '0);
  end

  `HV_ASSERT(a_pop_valid, !hq_pop_i || hq_valid_o)

endmodule
