// ============================================================================
// hv_cabad_store.sv : 1,024-entry context store in eight banks
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_store
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic       [LANES-1:0]      re_i,
  input  logic       [LANES-1:0][6:0] raddr_i,
  output ctx_state_t [LANES-1:0]      rdata_o,
  input  logic       [LANES-1:0]      we_i,
  input  logic       [LANES-1:0][6:0] waddr_i,
  input  ctx_state_t [LANES-1:0]      wdata_i
);

  // Bank j holds the contexts whose index is j modulo 8
  for (genvar j = 0; j < LANES; j++) begin : g_bank
    hv_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(STORE_WORDS)
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_i[j]),
      .waddr_i(waddr_i[j]),
      .wdata_i(wdata_i[j]),
      .re_i   (re_i[j]),
      .raddr_i(raddr_i[j]),
      .rdata_o(rdata_o[j])
    );

    `HV_ASSERT(a_no_same_word, !(we_i[j] && re_i[j] && (waddr_i[j] == raddr_i[j])))
  end

endmodule
