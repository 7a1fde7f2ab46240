// ============================================================================
// hv_iqit_tx4.sv : 4x4 inverse transform, two rows in per cycle
// ============================================================================

`include "hv_assert.svh"

module hv_iqit_tx4
  import hv_pkg::*;
  import hv_rstage_pkg::*;
#(
  parameter int unsigned OUT_DELAY = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input logic             in_valid_i,
  input logic             in_half_i,
  input logic [BLK_W-1:0] in_blk_i,
  input logic             in_bypass_i,
  input deq_t [      7:0] in_data_i,

  output logic           idle_o,
  output logic     [1:0] res_valid_o,
  output res_col_t [1:0] res_o
);

  typedef struct packed {
    logic [BLK_W-1:0] blk;
    logic [1:0]       col;
    logic             bypass;
    tx_t [3:0]        data;
  } col_sum_t;

  logic     [1:0]                 full_q;
  logic     [1:0][BLK_W-1:0]      blk_q;
  logic     [1:0]                 bypass_q;
  tx_t      [1:0][      3:0][3:0] bank_q;
  logic                           wr_bank_q;
  logic                           rd_bank_q;
  logic                           half_seen_q;
  logic                           col_phase_q;
  logic                           sum_valid_q;
  col_sum_t [1:0]                 sum_q;
  logic                           out_valid_q;
  res_col_t [1:0]                 out_q;
  tx_t      [1:0][      3:0]      row_out;
  logic                           col_fire;

  function automatic tx_t [3:0] butterfly(input tx_t [3:0] d);
    tx_t       e0;
    tx_t       e1;
    tx_t       e2;
    tx_t       e3;
    tx_t [3:0] f;
    e0   = d[0] + d[2];
    e1   = d[0] - d[2];
    e2   = (d[1] >>> 1) - d[3];
    e3   = d[1] + (d[3] >>> 1);
    f[0] = e0 + e3;
    f[1] = e1 + e2;
    f[2] = e1 - e2;
    f[3] = e0 - e3;
    return f;
  endfunction

  // ==========================================================================
  // Row pass into the free bank
  // ==========================================================================

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      tx_t [3:0] row;
      for (int c = 0; c < 4; c++) begin
        row[c] = TX_W'(in_data_i[4*r+c]);
      end
      row_out[r] = in_bypass_i ? row : butterfly(row);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      bank_q[wr_bank_q][2*in_half_i]   <= row_out[0];
      bank_q[wr_bank_q][2*in_half_i+1] <= row_out[1];
    end
  end

  // ==========================================================================
  // Bank control
  // ==========================================================================

  assign col_fire = full_q[rd_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= '0;
      blk_q       <= '0;
      bypass_q    <= '0;
      wr_bank_q   <= 1'b0;
      rd_bank_q   <= 1'b0;
      half_seen_q <= 1'b0;
      col_phase_q <= 1'b0;
    end else begin
      if (in_valid_i) begin
        half_seen_q <= !in_half_i;
        if (in_half_i) begin
          full_q[wr_bank_q]   <= 1'b1;
          blk_q[wr_bank_q]    <= in_blk_i;
          bypass_q[wr_bank_q] <= in_bypass_i;
          wr_bank_q           <= !wr_bank_q;
        end
      end
      if (col_fire) begin
        col_phase_q <= !col_phase_q;
        if (col_phase_q) begin
          full_q[rd_bank_q] <= 1'b0;
          rd_bank_q         <= !rd_bank_q;
        end
      end
    end
  end

  // ==========================================================================
  // Column pass, two columns a cycle, then rounding
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= col_fire;
      out_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_fire) begin
      for (int p = 0; p < 2; p++) begin
        tx_t [3:0] column;
        for (int r = 0; r < 4; r++) begin
          column[r] = bank_q[rd_bank_q][r][2*col_phase_q+p];
        end
        sum_q[p].blk    <= blk_q[rd_bank_q];
        sum_q[p].col    <= 2'(2 * col_phase_q + p);
        sum_q[p].bypass <= bypass_q[rd_bank_q];
        sum_q[p].data   <= bypass_q[rd_bank_q] ? column : butterfly(column);
      end
    end
    if (sum_valid_q) begin
      for (int p = 0; p < 2; p++) begin
        out_q[p].blk <= sum_q[p].blk;
        out_q[p].col <= sum_q[p].col;
        for (int r = 0; r < 4; r++) begin
          if (sum_q[p].bypass) begin
            out_q[p].data[r] <= RES_W'(sum_q[p].data[r]);
          end else begin
            out_q[p].data[r] <= RES_W'((sum_q[p].data[r] + TX_W'(32)) >>> 6);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Output delay to the latency of the 8x8 transform
  // ==========================================================================

  if (OUT_DELAY == 0) begin : g_direct
    assign res_valid_o = {2{out_valid_q}};
    assign res_o       = out_q;
  end else begin : g_delay
    logic     [OUT_DELAY-1:0]      dly_valid_q;
    res_col_t [OUT_DELAY-1:0][1:0] dly_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dly_valid_q <= '0;
      end else begin
        dly_valid_q[0] <= out_valid_q;
        for (int s = 1; s < int'(OUT_DELAY); s++) begin
          dly_valid_q[s] <= dly_valid_q[s-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      dly_q[0] <= out_q;
      for (int s = 1; s < int'(OUT_DELAY); s++) begin
        dly_q[s] <= dly_q[s-1];
      end
    end

    assign res_valid_o = {2{dly_valid_q[OUT_DELAY-1]}};
    assign res_o       = dly_q[OUT_DELAY-1];
  end

  assign idle_o = (full_q == '0) && !half_seen_q && !sum_valid_q && !out_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_bank_free, !in_valid_i || !full_q[wr_bank_q])
  `HV_ASSERT(a_half_order, !in_valid_i || (in_half_i == half_seen_q))

endmodule
