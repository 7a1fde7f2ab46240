// ============================================================================
// hv_mvp_ahead.sv : co-located motion read ahead in a B slice
// ============================================================================

module hv_mvp_ahead
  import hv_pkg::*;
#(
  parameter int unsigned AHEAD = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // Macroblock taken, its slice and the co-located picture
  input logic                  take_i,
  input logic                  b_slice_i,
  input logic [  MBADDR_W-1:0] mb_i,
  input logic                  col_valid_i,
  input logic [    SLOT_W-1:0] col_slot_i,
  input logic [AXI_ADDR_W-1:0] frame_base_i,
  input logic [    PAGE_W-1:0] slot_stride_i,
  input logic [  MBADDR_W-1:0] pic_mbs_i,

  // A load of the macroblock's own co-located motion goes first
  input  logic                  busy_i,
  output logic                  load_o,
  output logic [  MBADDR_W-1:0] load_mb_o,
  output logic [AXI_ADDR_W-1:0] load_addr_o
);

  logic                  run_q;
  logic                  base_ok_q;
  logic [           1:0] left_q;
  logic [  MBADDR_W-1:0] mb_q;
  logic [AXI_ADDR_W-1:0] base_q;

  assign load_o      = run_q && base_ok_q && !busy_i && mb_q < pic_mbs_i;
  assign load_mb_o   = mb_q;
  assign load_addr_o = base_q + AXI_ADDR_W'({mb_q, 7'd0});

  // The base waits a cycle for the lists of a new slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      base_ok_q <= 1'b0;
      left_q    <= '0;
      mb_q      <= '0;
      base_q    <= '0;
    end else if (take_i) begin
      run_q     <= b_slice_i;
      base_ok_q <= 1'b0;
      left_q    <= 2'(AHEAD);
      mb_q      <= mb_i + 1'b1;
    end else if (run_q && !base_ok_q) begin
      base_ok_q <= 1'b1;
      run_q <= col_valid_i;
      base_q    <= frame_base_i
                 + (AXI_ADDR_W'(col_slot_i) * AXI_ADDR_W'(slot_stride_i) << PAGE_SHIFT)
                 + AXI_ADDR_W'(pic_mbs_i) * 384;
    end else if (run_q && !busy_i) begin
      mb_q   <= mb_q + 1'b1;
      left_q <= left_q - 1'b1;
      run_q  <= (left_q != 2'd1);
    end
  end

endmodule
