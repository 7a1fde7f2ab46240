// ============================================================================
// hv_iqit_tx4.sv : 4x4 inverse transform, two rows in per cycle
// ============================================================================

`include "hv_assert.svh"

module hv_iqit_tx4
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  input  logic                in_valid_i,
  input  logic                in_half_i,
  input  logic [BLK_W-1:0]    in_blk_i,
  input  logic                in_bypass_i,
  input  deq_t [7:0]          in_data_i,

  output logic                idle_o,
  output logic [1:0]          res_valid_o,
  output res_col_t [1:0]      res_o
);

  logic [1:0]                 full_q;
  logic [1:0][BLK_W-1:0]      blk_q;
  logic [1:0]                 bypass_q;
  tx_t [1:0][3:0][3:0]        bank_q;
  logic                       wr_bank_q;
  logic                       rd_bank_q;
  logic                       half_seen_q;
  logic                       col_phase_q;
  logic                       out_valid_q;
  res_col_t [1:0]             out_q;
  tx_t [1:0][3:0]             row_out;
  logic                       col_fire;

  function automatic tx_t [3:0] butterfly(input tx_t [3:0] d);
    tx_t e0;
    tx_t e1;
    tx_t e2;
    tx_t e3;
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
  // Column pass, two columns a cycle
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= col_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_fire) begin
      for (int p = 0; p < 2; p++) begin
        tx_t [3:0] column;
        tx_t [3:0] result;
        for (int r = 0; r < 4; r++) begin
          column[r] = bank_q[rd_bank_q][r][2*col_phase_q+p];
        end
        result       = butterfly(column);
        out_q[p].blk <= blk_q[rd_bank_q];
        out_q[p].col <= 2'(2 * col_phase_q + p);
        for (int r = 0; r < 4; r++) begin
          if (bypass_q[rd_bank_q]) begin
            out_q[p].data[r] <= RES_W'(column[r]);
          end else begin
            out_q[p].data[r] <= RES_W'((result[r] + TX_W'(32)) >>> 6);
          end
        end
      end
    end
  end

  assign res_valid_o = {2{out_valid_q}};
  assign res_o       = out_q;
  assign idle_o      = (full_q == '0) && !half_seen_q && !out_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_bank_free, !in_valid_i || !full_q[wr_bank_q])
  `HV_ASSERT(a_half_order, !in_valid_i || (in_half_i == half_seen_q))

endmodule
