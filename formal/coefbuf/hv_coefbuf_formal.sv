// ============================================================================
// hv_coefbuf_formal.sv : formal harness of hv_coefbuf
// ============================================================================

module hv_coefbuf_formal
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                          wr_valid_i,
  input coef_wr_t                      wr_i,
  input logic                          commit_i,
  input logic                          discard_i,
  input logic                          rd_en_i,
  input logic     [COEF_RD_ADDR_W-1:0] rd_addr_i,
  input logic                          release_i,

  // Tracked coefficient, picked when a slot opens
  input logic                  track_i,
  input logic [COEF_IDX_W-1:0] track_idx_i
);

  localparam int unsigned CNT_W = $clog2(COEF_SLOTS + 1);
  localparam int unsigned CHECK_W = 4;

  logic                                         wr_ready;
  logic                                         rd_avail;
  logic signed [COEF_RD_LANES-1:0][LEVEL_W-1:0] rd_data;

  hv_coefbuf u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_ready_o(wr_ready),
    .wr_valid_i(wr_valid_i),
    .wr_i      (wr_i),
    .commit_i  (commit_i),
    .discard_i (discard_i),
    .rd_avail_o(rd_avail),
    .rd_en_i   (rd_en_i),
    .rd_addr_i (rd_addr_i),
    .rd_data_o (rd_data),
    .release_i (release_i)
  );

  // ==========================================================================
  // Reset in the first cycle, and the writer and reader contracts
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!commit_i || wr_ready || release_i);
      assume (!release_i || rd_avail);
      assume (!rd_en_i || rd_avail);
      assume (!wr_valid_i || (int'(wr_i.idx) < COEF_PER_MB));
      assume (int'(rd_addr_i) < COEF_PER_MB / COEF_RD_LANES);
    end
  end

  // ==========================================================================
  // Committed slots and one tracked coefficient
  // ==========================================================================

  typedef enum logic [1:0] {
    TR_IDLE   = 2'd0,
    TR_OPEN   = 2'd1,
    TR_QUEUED = 2'd2
  } track_e;

  logic   [     CNT_W-1:0] used_q;
  logic                    open_q;
  track_e                  track_q;
  logic   [COEF_IDX_W-1:0] idx_q;
  logic                    written_q;
  logic   [   CHECK_W-1:0] level_q;
  logic   [     CNT_W-1:0] ahead_q;
  logic                    check_q;
  logic   [   CHECK_W-1:0] expect_q;
  logic   [           2:0] lane_q;
  logic                    wr_fire;
  logic                    head;

  assign wr_fire = wr_valid_i && wr_ready;
  assign head    = (track_q == TR_QUEUED) && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q    <= '0;
      open_q    <= 1'b1;
      track_q   <= TR_IDLE;
      idx_q     <= '0;
      written_q <= 1'b0;
      level_q   <= '0;
      ahead_q   <= '0;
      check_q   <= 1'b0;
      expect_q  <= '0;
      lane_q    <= '0;
    end else begin
      used_q <= used_q + CNT_W'(commit_i) - CNT_W'(release_i);
      open_q <= commit_i;

      unique case (track_q)
        TR_IDLE: begin
          if (open_q && track_i && !wr_fire && !commit_i && !discard_i) begin
            track_q   <= TR_OPEN;
            idx_q     <= track_idx_i;
            written_q <= 1'b0;
          end
        end
        TR_OPEN: begin
          if (discard_i) begin
            written_q <= 1'b0;
          end else if (wr_fire && wr_i.idx == idx_q) begin
            written_q <= 1'b1;
            level_q   <= wr_i.level[CHECK_W-1:0];
          end
          if (commit_i) begin
            track_q <= TR_QUEUED;
            ahead_q <= used_q - CNT_W'(release_i);
          end
        end
        default: begin
          if (release_i) begin
            if (ahead_q == '0) begin
              track_q <= TR_IDLE;
            end else begin
              ahead_q <= ahead_q - 1'b1;
            end
          end
        end
      endcase

      check_q  <= head && rd_en_i && (rd_addr_i == COEF_RD_ADDR_W'(idx_q >> 3));
      expect_q <= written_q ? level_q : '0;
      lane_q   <= idx_q[2:0];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No overflow and no stall: room exactly while a slot is free, data
  // exactly while a slot is committed
  p_room :
  assert property (@(posedge clk_i) !rst_ni || (wr_ready == (used_q < CNT_W'(COEF_SLOTS))));
  p_avail :
  assert property (@(posedge clk_i) !rst_ni || (rd_avail == (used_q != '0)));

  // Order, nothing lost or duplicated: the tracked coefficient reads back
  // from its own slot at the head, as written or as zero. The buffer never
  // looks at a level, so its low bits stand for all of them.
  p_track_place :
  assert property (@(posedge clk_i) !rst_ni || (track_q != TR_QUEUED) || (ahead_q < used_q));
  p_track_data :
  assert property (@(posedge clk_i) !rst_ni || !check_q || (rd_data[lane_q][CHECK_W-1:0] == expect_q));

endmodule
