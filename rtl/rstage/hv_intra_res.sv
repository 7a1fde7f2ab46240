// ============================================================================
// hv_intra_res.sv : residual store of hv_intra in two RAMs
// ============================================================================

`include "hv_assert.svh"

module hv_intra_res
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Residual columns from hv_iqit, into one of two banks
  input logic     [1:0] res_valid_i,
  input res_col_t [1:0] res_i,
  input logic           res_bank_i,

  // One word of each RAM, in the cycle after the read
  input  logic                                     re_i,
  input  logic      [RES_RAMS-1:0][RES_ADDR_W-1:0] raddr_i,
  output res_word_t [RES_RAMS-1:0]                 rdata_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic      [         1:0]                 place_ram;
  logic      [         1:0][RES_ADDR_W-1:0] place_addr;
  logic      [         1:0][           2:0] place_col;
  logic      [         1:0]                 place_last;
  res_word_t [RES_RAMS-1:0]                 res_stage_q;
  res_word_t [RES_RAMS-1:0]                 res_wdata;
  logic      [RES_RAMS-1:0]                 res_we;
  logic      [RES_RAMS-1:0][RES_ADDR_W-1:0] res_waddr;

  // ==========================================================================
  // Column placement and staging
  // ==========================================================================

  // Place of each column: RAM, word and column in the word. A word holds the
  // left and right 4x4 blocks of one half of a block row, and the two halves
  // alternate between the RAMs from one block row to the next, so a row of
  // the macroblock and an 8x8 block both read one word of each RAM.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [3:0] pos;
      logic [2:0] chroma;
      logic       half;
      logic       side;
      logic [1:0] band;
      pos    = blk_pos(res_i[p].blk[3:0]);
      chroma = 3'(res_i[p].blk - BLK_W'(16));
      if (!res_i[p].blk[4]) begin
        half = pos[1];
        side = pos[0];
        band = pos[3:2];
      end else begin
        half = chroma[2];
        side = chroma[0];
        band = {1'b0, chroma[1]};
      end
      place_ram[p]  = half ^ band[0];
      place_addr[p] = {res_bank_i, res_i[p].blk[4], band};
      place_col[p]  = {side, res_i[p].col};
      place_last[p] = side && (res_i[p].col == 2'd3);
    end
  end

  // Columns gather in a staging word per RAM, and the word is written with
  // the last column of its right block
  always_comb begin
    res_wdata = res_stage_q;
    res_we    = '0;
    res_waddr = '0;
    for (int r = 0; r < int'(RES_RAMS); r++) begin
      for (int p = 0; p < 2; p++) begin
        if (res_valid_i[p] && place_ram[p] == 1'(r)) begin
          for (int c = 0; c < int'(RES_COLS); c++) begin
            if (place_col[p] == 3'(c)) begin
              for (int y = 0; y < int'(RES_ROWS); y++) begin
                res_wdata[r][y][c] = res_i[p].data[y];
              end
            end
          end
          if (place_last[p]) begin
            res_we[r]    = 1'b1;
            res_waddr[r] = place_addr[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i != '0) begin
      res_stage_q <= res_wdata;
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  for (genvar r = 0; r < int'(RES_RAMS); r++) begin : g_res_ram
    hv_ram_1r1w #(
      .WIDTH(RES_WORD_W),
      .DEPTH(RES_DEPTH)
    ) u_res (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (res_we[r]),
      .waddr_i(res_waddr[r]),
      .wdata_i(res_wdata[r]),
      .re_i   (re_i),
      .raddr_i(raddr_i[r]),
      .rdata_o(rdata_o[r])
    );
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_one_write_per_ram,
             !(res_valid_i == 2'b11 && place_last == 2'b11) || place_ram[0] != place_ram[1])

endmodule
