// ============================================================================
// hv_coefbuf.sv : coefficient buffer between E and R
// ============================================================================

`include "hv_assert.svh"

module hv_coefbuf
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Write side (E): coefficients of the open slot, then commit
  output logic     wr_ready_o,
  input  logic     wr_valid_i,
  input  coef_wr_t wr_i,
  input  logic     commit_i,
  input  logic     discard_i,

  // Read side (R): eight coefficients of the head slot a cycle
  output logic                                          rd_avail_o,
  input  logic                                          rd_en_i,
  input  logic        [COEF_RD_ADDR_W-1:0]              rd_addr_i,
  output logic signed [ COEF_RD_LANES-1:0][LEVEL_W-1:0] rd_data_o,
  input  logic                                          release_i
);

  localparam int unsigned GROUPS = COEF_PER_MB / COEF_RD_LANES;
  localparam int unsigned ROWS = COEF_SLOTS * GROUPS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned CNT_W = $clog2(COEF_SLOTS + 1);

  logic [  COEF_SLOT_W-1:0]                  wr_slot_q;
  logic [  COEF_SLOT_W-1:0]                  rd_slot_q;
  logic [        CNT_W-1:0]                  used_q;
  logic [   COEF_SLOTS-1:0][COEF_PER_MB-1:0] written_q;
  logic [COEF_RD_LANES-1:0]                  rd_written_q;
  logic [COEF_RD_LANES-1:0][    LEVEL_W-1:0] ram_rdata;
  logic [        ROW_W-1:0]                  wr_row;
  logic [        ROW_W-1:0]                  rd_row;
  logic                                      wr_fire;

  // ==========================================================================
  // Slot bookkeeping
  // ==========================================================================

  assign wr_ready_o = (used_q != CNT_W'(COEF_SLOTS));
  assign rd_avail_o = (used_q != '0);
  assign wr_fire    = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      used_q    <= '0;
    end else begin
      if (commit_i) begin
        wr_slot_q <= wr_slot_q + 1'b1;
      end
      if (release_i) begin
        rd_slot_q <= rd_slot_q + 1'b1;
      end
      case ({
        commit_i, release_i
      })
        2'b10:   used_q <= used_q + 1'b1;
        2'b01:   used_q <= used_q - 1'b1;
        default: used_q <= used_q;
      endcase
    end
  end

  // Written flags make unwritten coefficients read as zero. While every
  // slot is committed the write slot is the head slot, so a discard then is
  // ignored to keep the head's flags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (discard_i && wr_ready_o) begin
        written_q[wr_slot_q] <= '0;
      end else if (wr_fire) begin
        written_q[wr_slot_q][wr_i.idx] <= 1'b1;
      end
      if (release_i) begin
        written_q[rd_slot_q] <= '0;
      end
    end
  end

  // ==========================================================================
  // Storage, one RAM per lane
  // ==========================================================================

  assign wr_row = ROW_W'(wr_slot_q) * ROW_W'(GROUPS) + ROW_W'(wr_i.idx[COEF_IDX_W-1:3]);
  assign rd_row = ROW_W'(rd_slot_q) * ROW_W'(GROUPS) + ROW_W'(rd_addr_i);

  for (genvar lane = 0; lane < COEF_RD_LANES; lane++) begin : g_lane
    hv_ram_1r1w #(
      .WIDTH(LEVEL_W),
      .DEPTH(ROWS)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_fire && (wr_i.idx[2:0] == 3'(lane))),
      .waddr_i(wr_row),
      .wdata_i(wr_i.level),
      .re_i   (rd_en_i),
      .raddr_i(rd_row),
      .rdata_o(ram_rdata[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_written_q <= '0;
    end else if (rd_en_i) begin
      rd_written_q <= written_q[rd_slot_q][8*rd_addr_i+:COEF_RD_LANES];
    end
  end

  for (genvar lane = 0; lane < COEF_RD_LANES; lane++) begin : g_out
    assign rd_data_o[lane] = rd_written_q[lane] ? ram_rdata[lane] : '0;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_commit_space, !commit_i || wr_ready_o || release_i)
  `HV_ASSERT(a_release_avail, !release_i || rd_avail_o)
  `HV_ASSERT(a_read_avail, !rd_en_i || rd_avail_o)
  `HV_ASSERT(a_idx_range, !wr_valid_i || (int'(wr_i.idx) < COEF_PER_MB))

endmodule
