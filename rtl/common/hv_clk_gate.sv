// ============================================================================
// hv_clk_gate.sv : clock-gate wrapper
// ============================================================================

module hv_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

`ifdef HV_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (en_i),
    .SE  (test_en_i),
    .GCLK(clk_o)
  );

`else

  // Latch-based model of the integrated clock gate
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;

`endif

endmodule
