// ============================================================================
// hv_sptab_sva.sv : concurrent twins of the hv_sptab proof
// ============================================================================

module hv_sptab_sva
  import hv_pkg::*;
#(
  parameter int unsigned NUM_FREE = 2
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                alloc_req_i,
  input logic                                alloc_gnt_o,
  input logic [  SP_TAG_W-1:0]               alloc_tag_o,
  input logic [  NUM_FREE-1:0]               free_valid_i,
  input logic [  NUM_FREE-1:0][SP_TAG_W-1:0] free_tag_i,
  input logic [SP_ENTRIES-1:0]               busy_o
);

  // Exclusive ownership: a grant names a free entry and holds it
  a_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_gnt_o |-> !busy_o[alloc_tag_o]);
  a_grant_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_gnt_o |=> busy_o[$past(
    alloc_tag_o
  )]);

  // Progress: a request is granted in its cycle while an entry is free
  a_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_req_i && (busy_o != '1)) |-> alloc_gnt_o);

  // A freed entry is free in the next cycle
  for (genvar f = 0; f < NUM_FREE; f++) begin : g_free
    a_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i[f] |=> !busy_o[$past(
      free_tag_i[f]
    )]);
  end

endmodule

bind hv_sptab hv_sptab_sva #(
  .NUM_FREE(NUM_FREE)
) u_sptab_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .alloc_req_i (alloc_req_i),
  .alloc_gnt_o (alloc_gnt_o),
  .alloc_tag_o (alloc_tag_o),
  .free_valid_i(free_valid_i),
  .free_tag_i  (free_tag_i),
  .busy_o      (busy_o)
);
