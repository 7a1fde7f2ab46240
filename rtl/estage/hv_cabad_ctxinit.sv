// ============================================================================
// hv_cabad_ctxinit.sv : context initialization, eight contexts a cycle
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_ctxinit
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                   start_i,
  input  logic                   abort_i,
  input  slice_type_e            slice_i,
  input  logic        [     1:0] idc_i,
  input  logic        [QP_W-1:0] qp_i,
  output logic                   busy_o,
  output logic                   done_o,

  output logic       [LANES-1:0]      we_o,
  output logic       [LANES-1:0][6:0] waddr_o,
  output ctx_state_t [LANES-1:0]      wdata_o
);

  logic            run_q;
  logic [     6:0] word_q;
  logic [     1:0] model_q;
  logic [QP_W-1:0] qp_q;
  logic            out_valid_q;
  logic [     6:0] out_word_q;
  logic [   127:0] mn_q;
  logic [   127:0] mn;
  logic [QP_W-1:0] qp_clip;

  assign qp_clip = (qp_i > QP_W'(51)) ? QP_W'(51) : qp_i;

  hv_cabad_init_tab u_tab (
    .model_i(model_q),
    .word_i (word_q),
    .mn_o   (mn)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= 1'b0;
      word_q      <= '0;
      model_q     <= '0;
      qp_q        <= '0;
      out_valid_q <= 1'b0;
      out_word_q  <= '0;
      mn_q        <= '0;
    end else begin
      out_valid_q <= run_q && !abort_i;
      out_word_q  <= word_q;
      mn_q        <= mn;
      if (abort_i) begin
        run_q <= 1'b0;
      end else if (start_i) begin
        run_q   <= 1'b1;
        word_q  <= '0;
        model_q <= (slice_i == SLICE_I) ? 2'd0 : 2'd1 + idc_i;
        qp_q    <= qp_clip;
      end else if (run_q) begin
        word_q <= word_q + 7'd1;
        if (word_q == 7'(STORE_WORDS - 1)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  assign busy_o = run_q || out_valid_q;
  assign done_o = out_valid_q && (out_word_q == 7'(STORE_WORDS - 1));

  // preCtxState of clause 9.3.1.1 for each lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic signed [ 7:0] m;
    logic signed [ 7:0] n;
    logic signed [14:0] product;
    logic signed [10:0] pre;
    logic        [ 6:0] clipped;

    assign m = mn_q[16*l+8+:8];
    assign n = mn_q[16*l+:8];
    assign product = m * $signed({1'b0, qp_q});
    assign pre = 11'(product >>> 4) + 11'(n);
    assign clipped = (pre < 11'sd1) ? 7'd1 : (pre > 11'sd126) ? 7'd126 : 7'(pre);

    assign we_o[l] = out_valid_q;
    assign waddr_o[l] = out_word_q;
    assign wdata_o[l] = (clipped <= 7'd63) ?
      '{mps: 1'b0, pstate: 6'(7'd63 - clipped)}
      : '{mps: 1'b1, pstate: 6'(clipped - 7'd64)};
  end

  `HV_ASSERT(a_start_idle, !start_i || !busy_o)
  `HV_ASSERT(a_abort_quiet, abort_i |=> !busy_o)

endmodule
