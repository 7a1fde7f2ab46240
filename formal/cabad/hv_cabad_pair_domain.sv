// ============================================================================
// hv_cabad_pair_domain.sv : inputs the engine can present to the pair
// ============================================================================

module hv_cabad_pair_domain
  import hv_cabad_pkg::*;
(
  input  bin_op_e          op0_i,
  input  logic [8:0]       range_i,
  input  logic [8:0]       offset_i,
  input  bin_op_e    [1:0] op1_i,
  input  logic       [1:0] same_i,
  output logic             legal_o
);

  // A normalized engine, a first bin that is not a terminate bin, no
  // terminate bin second, and a shared context only between two decisions
  always_comb begin
    legal_o = ((op0_i == OP_DEC) || (op0_i == OP_BYP)) && range_i[8] && (offset_i < range_i);
    for (int p = 0; p < 2; p++) begin
      if (op1_i[p] == OP_TERM) begin
        legal_o = 1'b0;
      end
      if (same_i[p] && !((op0_i == OP_DEC) && (op1_i[p] == OP_DEC))) begin
        legal_o = 1'b0;
      end
    end
  end

endmodule
