// ============================================================================
// hv_rr_arb.sv : round-robin arbiter with one-hot grant
// ============================================================================

`include "hv_assert.svh"

module hv_rr_arb #(
  parameter  int unsigned N     = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [    N-1:0] req_i,
  input  logic             advance_i,
  output logic [    N-1:0] gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o,
  output logic             gnt_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  // Requests above the last winner first, then the rest
  assign masked = req_i & mask_q;

  always_comb begin
    pick = '0;
    if (masked != '0) begin
      pick = masked & (~masked + 1'b1);
    end else begin
      pick = req_i & (~req_i + 1'b1);
    end
  end

  assign gnt_o       = pick;
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (pick[i]) begin
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= ~((pick << 1) - 1'b1);
    end
  end

  `HV_ASSERT(a_onehot, $onehot0(gnt_o))
  `HV_ASSERT(a_grant_requested, (gnt_o & ~req_i) == '0)

endmodule
