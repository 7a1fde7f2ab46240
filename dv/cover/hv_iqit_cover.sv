// ============================================================================
// hv_iqit_cover.sv : dequantization and transform cover points
// ============================================================================

module hv_iqit_cover (
  input logic clk_i,
  input logic rst_ni,

  input logic job_take_i
);

  logic [1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 2'd3) begin
      since_reset_q <= since_reset_q + 2'd1;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_iqit_job_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_take_i && (since_reset_q < 2'd2));

endmodule

bind hv_iqit hv_iqit_cover u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .job_take_i(job_valid_i && job_ready_o)
);
