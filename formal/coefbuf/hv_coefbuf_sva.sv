// ============================================================================
// hv_coefbuf_sva.sv : concurrent twins of the hv_coefbuf proof
// ============================================================================

module hv_coefbuf_sva
  import hv_pkg::*;
(
  input logic                                          clk_i,
  input logic                                          rst_ni,
  input logic                                          wr_ready_o,
  input logic                                          wr_valid_i,
  input coef_wr_t                                      wr_i,
  input logic                                          commit_i,
  input logic                                          discard_i,
  input logic                                          rd_avail_o,
  input logic                                          rd_en_i,
  input logic        [COEF_RD_ADDR_W-1:0]              rd_addr_i,
  input logic signed [ COEF_RD_LANES-1:0][LEVEL_W-1:0] rd_data_o,
  input logic                                          release_i
);

  // ==========================================================================
  // Slot model
  // ==========================================================================

  logic signed [      LEVEL_W-1:0]              level_q     [COEF_SLOTS][COEF_PER_MB];
  logic                                         written_q   [COEF_SLOTS][COEF_PER_MB];
  int                                           wr_slot_q;
  int                                           rd_slot_q;
  int                                           used_q;
  logic signed [COEF_RD_LANES-1:0][LEVEL_W-1:0] expect_data;

  always_comb begin
    for (int lane = 0; lane < COEF_RD_LANES; lane++) begin
      int idx;
      idx               = COEF_RD_LANES * int'(rd_addr_i) + lane;
      expect_data[lane] = '0;
      if (idx < COEF_PER_MB && written_q[rd_slot_q][idx]) begin
        expect_data[lane] = level_q[rd_slot_q][idx];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= 0;
      rd_slot_q <= 0;
      used_q    <= 0;
      for (int s = 0; s < COEF_SLOTS; s++) begin
        for (int i = 0; i < COEF_PER_MB; i++) begin
          written_q[s][i] <= 1'b0;
        end
      end
    end else begin
      // No open slot while every slot is committed
      if (used_q < COEF_SLOTS) begin
        if (discard_i) begin
          for (int i = 0; i < COEF_PER_MB; i++) begin
            written_q[wr_slot_q][i] <= 1'b0;
          end
        end else if (wr_valid_i) begin
          written_q[wr_slot_q][wr_i.idx] <= 1'b1;
          level_q[wr_slot_q][wr_i.idx]   <= wr_i.level;
        end
      end
      if (release_i) begin
        for (int i = 0; i < COEF_PER_MB; i++) begin
          written_q[rd_slot_q][i] <= 1'b0;
        end
        rd_slot_q <= (rd_slot_q + 1) % COEF_SLOTS;
      end
      if (commit_i) begin
        wr_slot_q <= (wr_slot_q + 1) % COEF_SLOTS;
      end
      used_q <= used_q + int'(commit_i) - int'(release_i);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No overflow and no stall
  a_full_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q == COEF_SLOTS) |-> !wr_ready_o);
  a_room_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q < COEF_SLOTS) |-> wr_ready_o);
  a_data_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q != 0) |-> rd_avail_o);
  a_empty_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q == 0) |-> !rd_avail_o);

  // Order, nothing lost or duplicated: a read returns the head slot as
  // written, zeros where nothing was written
  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_en_i && rd_avail_o) |=> (rd_data_o == $past(
    expect_data
  )));

endmodule

bind hv_coefbuf hv_coefbuf_sva u_coefbuf_sva (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .wr_ready_o(wr_ready_o),
  .wr_valid_i(wr_valid_i),
  .wr_i      (wr_i),
  .commit_i  (commit_i),
  .discard_i (discard_i),
  .rd_avail_o(rd_avail_o),
  .rd_en_i   (rd_en_i),
  .rd_addr_i (rd_addr_i),
  .rd_data_o (rd_data_o),
  .release_i (release_i)
);
