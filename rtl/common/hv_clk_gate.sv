// ============================================================================
// hv_clk_gate.sv : clock-gate wrapper
// ============================================================================

module hv_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

  // Latch-based model; a technology build maps this to an ICG cell
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;

endmodule
