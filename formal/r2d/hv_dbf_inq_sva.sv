// ============================================================================
// hv_dbf_inq_sva.sv : concurrent twins of the R-to-D buffer proof
// ============================================================================

module hv_dbf_inq_sva
  import hv_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  hdr_valid_i,
  input logic                  hdr_ready_o,
  input rd_hdr_t               hdr_i,
  input logic                  hq_pop_i,
  input logic                  hq_valid_o,
  input rd_hdr_t               head_o,
  input logic                  next_valid_o,
  input rd_hdr_t               next_hdr_o,
  input logic    [NUM_CTX-1:0] queued_o
);

  // ==========================================================================
  // Header queue model
  // ==========================================================================

  rd_hdr_t               records_q[$];
  int                    used;
  logic    [NUM_CTX-1:0] queued;

  assign used = records_q.size();

  always_comb begin
    queued = '0;
    for (int r = 0; r < records_q.size(); r++) begin
      queued[records_q[r].hdr.ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q.delete();
    end else begin
      if (hq_pop_i && used != 0) begin
        void'(records_q.pop_front());
      end
      if (hdr_valid_i && hdr_ready_o) begin
        records_q.push_back(hdr_i);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No overflow and no stall
  a_full_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used == R2D_DEPTH) |-> !hdr_ready_o);
  a_room_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used < R2D_DEPTH) |-> hdr_ready_o);
  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used != 0) |-> hq_valid_o);
  a_empty_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used == 0) |-> !hq_valid_o);

  // Order, nothing lost or duplicated
  a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used != 0) |-> (head_o == records_q[0]));
  a_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (used == 2) |-> (next_valid_o && (next_hdr_o == records_q[1])));

  // Each context is reported queued exactly while it has a record inside
  a_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> (queued_o == queued));

endmodule

bind hv_dbf_inq hv_dbf_inq_sva u_inq_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .hdr_valid_i (hdr_valid_i),
  .hdr_ready_o (hdr_ready_o),
  .hdr_i       (hdr_i),
  .hq_pop_i    (hq_pop_i),
  .hq_valid_o  (hq_valid_o),
  .head_o      (head_o),
  .next_valid_o(next_valid_o),
  .next_hdr_o  (next_hdr_o),
  .queued_o    (queued_o)
);
