// ============================================================================
// hv_sptab.sv : slice parameter table with allocate and free
// ============================================================================

`include "hv_assert.svh"

module hv_sptab
  import hv_pkg::*;
#(
  parameter int unsigned              NUM_RD   = 4,
  parameter int unsigned              NUM_FREE = 2,
  // Read ports whose reads return a whole row of four words
  parameter logic        [NUM_RD-1:0] ROW_RD   = '0
) (
  input logic clk_i,
  input logic rst_ni,

  // Allocate
  input  logic                alloc_req_i,
  output logic                alloc_gnt_o,
  output logic [SP_TAG_W-1:0] alloc_tag_o,

  // Free
  input logic [NUM_FREE-1:0]               free_valid_i,
  input logic [NUM_FREE-1:0][SP_TAG_W-1:0] free_tag_i,

  // Write
  input logic   wr_valid_i,
  input sp_wr_t wr_i,

  // Read ports, data one cycle after the grant
  input  logic   [  NUM_RD-1:0] rd_valid_i,
  output logic   [  NUM_RD-1:0] rd_ready_o,
  input  sp_rd_t [  NUM_RD-1:0] rd_i,
  output logic   [  NUM_RD-1:0] rdata_valid_o,
  output logic   [        31:0] rdata_o,
  output logic   [SP_ROW_W-1:0] rdata_row_o,

  output logic [SP_ENTRIES-1:0] busy_o
);

  localparam int unsigned RD_IDX_W = (NUM_RD > 1) ? $clog2(NUM_RD) : 1;
  localparam int unsigned BANK_W = $clog2(SP_ROW_WORDS);
  localparam int unsigned ROW_ADDR_W = SP_TAG_W + SP_WORD_W - BANK_W;

  logic   [  SP_ENTRIES-1:0]       busy_q;
  logic   [  SP_ENTRIES-1:0]       free_pick;
  logic   [  SP_ENTRIES-1:0]       free_mask;
  logic   [    SP_TAG_W-1:0]       free_idx;
  logic   [      NUM_RD-1:0]       gnt;
  logic   [    RD_IDX_W-1:0]       gnt_idx;
  logic                            gnt_valid;
  logic   [      NUM_RD-1:0]       rdata_valid_q;
  sp_rd_t                          rd_sel;
  logic   [  ROW_ADDR_W-1:0]       rd_addr;
  logic   [SP_ROW_WORDS-1:0]       rd_bank_en;
  logic   [      BANK_W-1:0]       rd_bank_q;
  logic                            wr_valid_q;
  sp_wr_t                          wr_q;
  logic   [  ROW_ADDR_W-1:0]       wr_addr;
  logic   [SP_ROW_WORDS-1:0][ 3:0] wr_en;
  logic   [SP_ROW_WORDS-1:0][31:0] wr_data;
  logic   [SP_ROW_WORDS-1:0][ 3:0] fwd_q;
  logic   [SP_ROW_WORDS-1:0][31:0] fwd_data_q;
  logic   [SP_ROW_WORDS-1:0][31:0] ram_rdata;
  logic   [SP_ROW_WORDS-1:0][31:0] row_data;

  // ==========================================================================
  // Entry allocation
  // ==========================================================================

  assign free_pick = ~busy_q & (busy_q + 1'b1);

  always_comb begin
    free_idx = '0;
    for (int unsigned i = 0; i < SP_ENTRIES; i++) begin
      if (free_pick[i]) begin
        free_idx = SP_TAG_W'(i);
      end
    end
  end

  always_comb begin
    free_mask = '0;
    for (int unsigned f = 0; f < NUM_FREE; f++) begin
      if (free_valid_i[f]) begin
        free_mask[free_tag_i[f]] = 1'b1;
      end
    end
  end

  assign alloc_gnt_o = alloc_req_i && (free_pick != '0);
  assign alloc_tag_o = free_idx;
  assign busy_o      = busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~free_mask) | (alloc_gnt_o ? free_pick : '0);
    end
  end

  // ==========================================================================
  // Storage: four word banks of a row, one byte lane per RAM for byte enables
  // ==========================================================================

  hv_rr_arb #(
    .N(NUM_RD)
  ) u_rd_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rd_valid_i),
    .advance_i  (1'b1),
    .gnt_o      (gnt),
    .gnt_idx_o  (gnt_idx),
    .gnt_valid_o(gnt_valid)
  );

  assign rd_ready_o = gnt;
  assign rd_sel     = rd_i[gnt_idx];
  assign rd_addr    = {rd_sel.entry, rd_sel.word[SP_WORD_W-1:BANK_W]};

  // A word read enables only its own bank
  always_comb begin
    for (int b = 0; b < SP_ROW_WORDS; b++) begin
      rd_bank_en[b] = gnt_valid && (ROW_RD[gnt_idx] || rd_sel.word[BANK_W-1:0] == BANK_W'(b));
    end
  end

  // The write is registered here so that the paths from the writers end at
  // one flip-flop a bit, and not at the write pins of all the macros. A
  // read granted in the cycle after a write to its row takes the written
  // bytes from the register, because the RAM is written one cycle late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wr_q <= wr_i;
    end
  end

  assign wr_addr = {wr_q.entry, wr_q.word[SP_WORD_W-1:BANK_W]};

  always_comb begin
    for (int b = 0; b < SP_ROW_WORDS; b++) begin
      if (wr_q.row) begin
        wr_en[b]   = {4{wr_valid_q}};
        wr_data[b] = (b == 0) ? wr_q.data : wr_q.row_hi[32*(b-1)+:32];
      end else begin
        wr_en[b]   = (wr_valid_q && wr_q.word[BANK_W-1:0] == BANK_W'(b)) ? wr_q.be : 4'b0000;
        wr_data[b] = wr_q.data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q      <= '0;
      fwd_data_q <= '0;
      rd_bank_q  <= '0;
    end else if (gnt_valid) begin
      for (int b = 0; b < SP_ROW_WORDS; b++) begin
        fwd_q[b] <= (wr_addr == rd_addr) ? wr_en[b] : 4'b0000;
      end
      fwd_data_q <= wr_data;
      rd_bank_q  <= rd_sel.word[BANK_W-1:0];
    end
  end

  for (genvar bank = 0; bank < SP_ROW_WORDS; bank++) begin : g_bank
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      hv_ram_1r1w #(
        .WIDTH(8),
        .DEPTH(SP_ENTRIES * SP_ROWS)
      ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_en[bank][lane]),
        .waddr_i(wr_addr),
        .wdata_i(wr_data[bank][8*lane+:8]),
        .re_i   (rd_bank_en[bank]),
        .raddr_i(rd_addr),
        .rdata_o(ram_rdata[bank][8*lane+:8])
      );

      assign row_data[bank][8*lane+:8] = fwd_q[bank][lane] ? fwd_data_q[bank][8*lane+:8]
                                                           : ram_rdata[bank][8*lane+:8];
    end
  end

  assign rdata_o     = row_data[rd_bank_q];
  assign rdata_row_o = row_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_valid_q <= '0;
    end else begin
      rdata_valid_q <= gnt;
    end
  end

  assign rdata_valid_o = rdata_valid_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  for (genvar f = 0; f < NUM_FREE; f++) begin : g_free_chk
    `HV_ASSERT(a_free_busy, !free_valid_i[f] || busy_q[free_tag_i[f]])
  end
  `HV_ASSERT(a_write_busy,
             !wr_valid_i || busy_q[wr_i.entry] || (alloc_gnt_o && alloc_tag_o == wr_i.entry))
  `HV_ASSERT(a_row_whole, !(wr_valid_i && wr_i.row) || wr_i.be == 4'hF)
  `HV_ASSERT(a_row_banks, SP_WORDS % SP_ROW_WORDS == 0)

endmodule
