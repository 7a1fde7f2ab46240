// ============================================================================
// hv_iqit_tx8.sv : 8x8 inverse transform, one row in per cycle
// ============================================================================

`include "hv_assert.svh"

module hv_iqit_tx8
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic       in_valid_i,
  input logic [1:0] in_blk8_i,
  input logic [2:0] in_row_i,
  input deq_t [7:0] in_data_i,

  output logic           idle_o,
  output logic     [1:0] res_valid_o,
  output res_col_t [1:0] res_o
);

  logic     [1:0]           full_q;
  logic     [1:0][1:0]      blk8_q;
  tx_t      [1:0][7:0][7:0] bank_q;
  logic                     wr_bank_q;
  logic                     rd_bank_q;
  logic                     filling_q;
  logic     [2:0]           col_q;
  tx_t      [7:0]           row_in;
  logic                     col_fire;

  // Row pass, two register stages
  logic                     row_valid_q;
  logic     [1:0]           row_blk8_q;
  logic     [2:0]           row_index_q;
  tx_t      [7:0]           row_half_q;

  // Column pass, two register stages and rounding
  logic                     col_valid_q;
  logic     [1:0]           col_blk8_q;
  logic     [2:0]           col_index_q;
  tx_t      [7:0]           col_half_q;
  logic                     sum_valid_q;
  logic     [1:0]           sum_blk8_q;
  logic     [2:0]           sum_index_q;
  tx_t      [7:0]           sum_q;
  logic                     out_valid_q;
  res_col_t [1:0]           out_q;

  // The butterfly is cut after its first adder layer to fit the cycle
  function automatic tx_t [7:0] butterfly_even(input tx_t [7:0] d);
    tx_t [7:0] e;
    e[0] = d[0] + d[4];
    e[1] = d[5] - d[3] - d[7] - (d[7] >>> 1);
    e[2] = d[0] - d[4];
    e[3] = d[1] + d[7] - d[3] - (d[3] >>> 1);
    e[4] = (d[2] >>> 1) - d[6];
    e[5] = d[7] - d[1] + d[5] + (d[5] >>> 1);
    e[6] = d[2] + (d[6] >>> 1);
    e[7] = d[3] + d[5] + d[1] + (d[1] >>> 1);
    return e;
  endfunction

  function automatic tx_t [7:0] butterfly_odd(input tx_t [7:0] e);
    tx_t [7:0] f;
    tx_t [7:0] g;
    f[0] = e[0] + e[6];
    f[1] = e[1] + (e[7] >>> 2);
    f[2] = e[2] + e[4];
    f[3] = e[3] + (e[5] >>> 2);
    f[4] = e[2] - e[4];
    f[5] = (e[3] >>> 2) - e[5];
    f[6] = e[0] - e[6];
    f[7] = e[7] - (e[1] >>> 2);

    g[0] = f[0] + f[7];
    g[1] = f[2] + f[5];
    g[2] = f[4] + f[3];
    g[3] = f[6] + f[1];
    g[4] = f[6] - f[1];
    g[5] = f[4] - f[3];
    g[6] = f[2] - f[5];
    g[7] = f[0] - f[7];
    return g;
  endfunction

  // ==========================================================================
  // Row pass into the free bank
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      row_in[c] = TX_W'(in_data_i[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      row_blk8_q  <= in_blk8_i;
      row_index_q <= in_row_i;
      row_half_q  <= butterfly_even(row_in);
    end
    if (row_valid_q) begin
      bank_q[wr_bank_q][row_index_q] <= butterfly_odd(row_half_q);
    end
  end

  // ==========================================================================
  // Bank control
  // ==========================================================================

  assign col_fire = full_q[rd_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q    <= '0;
      blk8_q    <= '0;
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
      filling_q <= 1'b0;
      col_q     <= '0;
    end else begin
      if (row_valid_q) begin
        filling_q <= (row_index_q != 3'd7);
        if (row_index_q == 3'd7) begin
          full_q[wr_bank_q] <= 1'b1;
          blk8_q[wr_bank_q] <= row_blk8_q;
          wr_bank_q         <= !wr_bank_q;
        end
      end
      if (col_fire) begin
        col_q <= col_q + 1'b1;
        if (col_q == 3'd7) begin
          full_q[rd_bank_q] <= 1'b0;
          rd_bank_q         <= !rd_bank_q;
        end
      end
    end
  end

  // ==========================================================================
  // Column pass, one column a cycle split over two 4x4 blocks
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      col_valid_q <= col_fire;
      sum_valid_q <= col_valid_q;
      out_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_fire) begin
      tx_t [7:0] column;
      for (int r = 0; r < 8; r++) begin
        column[r] = bank_q[rd_bank_q][r][col_q];
      end
      col_blk8_q  <= blk8_q[rd_bank_q];
      col_index_q <= col_q;
      col_half_q  <= butterfly_even(column);
    end
    if (col_valid_q) begin
      sum_blk8_q  <= col_blk8_q;
      sum_index_q <= col_index_q;
      sum_q       <= butterfly_odd(col_half_q);
    end
    if (sum_valid_q) begin
      for (int p = 0; p < 2; p++) begin
        out_q[p].blk <= BLK_W'({sum_blk8_q, 1'(p), sum_index_q[2]});
        out_q[p].col <= sum_index_q[1:0];
        for (int r = 0; r < 4; r++) begin
          out_q[p].data[r] <= RES_W'((sum_q[4*p+r] + TX_W'(32)) >>> 6);
        end
      end
    end
  end

  assign res_valid_o = {2{out_valid_q}};
  assign res_o = out_q;
  assign idle_o      = (full_q == '0) && !filling_q && !out_valid_q && !row_valid_q
                    && !col_valid_q && !sum_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_bank_free, !row_valid_q || !full_q[wr_bank_q])

endmodule
