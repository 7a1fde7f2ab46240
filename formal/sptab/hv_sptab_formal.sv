// ============================================================================
// hv_sptab_formal.sv : formal harness of hv_sptab allocation
// ============================================================================

module hv_sptab_formal
  import hv_pkg::*;
#(
  parameter int unsigned HOLD = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                     alloc_req_i,
  input logic [1:0]               free_valid_i,
  input logic [1:0][SP_TAG_W-1:0] free_tag_i
);

  localparam int unsigned AGE_W = $clog2(HOLD + 2);

  logic                  alloc_gnt;
  logic [  SP_TAG_W-1:0] alloc_tag;
  logic [SP_ENTRIES-1:0] busy;

  hv_sptab #(
    .NUM_RD  (1),
    .NUM_FREE(2)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_req_i  (alloc_req_i),
    .alloc_gnt_o  (alloc_gnt),
    .alloc_tag_o  (alloc_tag),
    .free_valid_i (free_valid_i),
    .free_tag_i   (free_tag_i),
    .wr_valid_i   (1'b0),
    .wr_i         ('0),
    .rd_valid_i   (1'b0),
    .rd_ready_o   (),
    .rd_i         ('0),
    .rdata_valid_o(),
    .rdata_o      (),
    .rdata_row_o  (),
    .busy_o       (busy)
  );

  // ==========================================================================
  // Holders: each entry is freed once, at most HOLD cycles after its grant
  // ==========================================================================

  logic                             first_q = 1'b1;
  logic [SP_ENTRIES-1:0]            owned_q;
  logic [SP_ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [SP_ENTRIES-1:0]            freed;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    freed = '0;
    for (int f = 0; f < 2; f++) begin
      if (free_valid_i[f]) begin
        freed[free_tag_i[f]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      for (int f = 0; f < 2; f++) begin
        assume (!free_valid_i[f] || owned_q[free_tag_i[f]]);
      end
      assume (!(free_valid_i[0] && free_valid_i[1] && (free_tag_i[0] == free_tag_i[1])));
      for (int e = 0; e < SP_ENTRIES; e++) begin
        assume (!owned_q[e] || (age_q[e] < AGE_W'(HOLD)) || freed[e]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      age_q   <= '0;
    end else begin
      for (int e = 0; e < SP_ENTRIES; e++) begin
        if (freed[e]) begin
          owned_q[e] <= 1'b0;
        end else if (owned_q[e]) begin
          age_q[e] <= age_q[e] + 1'b1;
        end
      end
      if (alloc_gnt) begin
        owned_q[alloc_tag] <= 1'b1;
        age_q[alloc_tag]   <= '0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Exclusive ownership: a grant names a free entry, and the busy flags
  // follow the holders, so nothing leaks or is freed twice
  p_grant_free :
  assert property (@(posedge clk_i) !rst_ni || !alloc_gnt || !owned_q[alloc_tag]);
  p_busy :
  assert property (@(posedge clk_i) !rst_ni || (busy == owned_q));

  // Progress: a request is granted in its cycle while an entry is free
  p_grant :
  assert property (@(posedge clk_i) !rst_ni || !alloc_req_i || (owned_q == '1) || alloc_gnt);

  // Every allocated entry is free again within HOLD + 1 cycles of its grant
  for (genvar e = 0; e < SP_ENTRIES; e++) begin : g_entry
    p_freed :
    assert property (@(posedge clk_i) !rst_ni || !busy[e] || (age_q[e] <= AGE_W'(HOLD)));
  end

endmodule
