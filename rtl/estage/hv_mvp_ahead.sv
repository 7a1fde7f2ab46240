// ============================================================================
// hv_mvp_ahead.sv : co-located motion read ahead in a B slice
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_ahead
  import hv_pkg::*;
#(
  parameter int unsigned AHEAD = 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Macroblock taken, its slice and the co-located picture
  input logic                  take_i,
  input logic                  b_slice_i,
  input logic [  MBADDR_W-1:0] mb_i,
  input logic                  col_valid_i,
  input logic [    SLOT_W-1:0] col_slot_i,
  input logic [AXI_ADDR_W-1:0] frame_base_i,
  input logic [    PAGE_W-1:0] slot_stride_i,
  input logic [  MBADDR_W-1:0] pic_mbs_i,

  // Lists of a later B slice staged, with its first macroblock
  input logic                next_valid_i,
  input logic [MBADDR_W-1:0] next_mb_i,
  input logic [  SLOT_W-1:0] next_slot_i,
  input logic [     MBX_W:0] next_width_i,
  input logic [   MBY_W-1:0] next_height_i,

  // A load of the macroblock's own co-located motion goes first
  input  logic                  busy_i,
  output logic                  load_o,
  output logic [  MBADDR_W-1:0] load_mb_o,
  output logic [AXI_ADDR_W-1:0] load_addr_o,
  output logic [    SLOT_W-1:0] load_slot_o
);

  // ==========================================================================
  // Macroblocks after the one taken
  // ==========================================================================

  logic                  run_q;
  logic                  base_ok_q;
  logic [           1:0] left_q;
  logic [  MBADDR_W-1:0] mb_q;
  logic [AXI_ADDR_W-1:0] base_q;
  logic                  run_load;

  assign run_load = run_q && base_ok_q && !busy_i && !stop_i && mb_q < pic_mbs_i;

  // The base waits a cycle for the lists of a new slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      base_ok_q <= 1'b0;
      left_q    <= '0;
      mb_q      <= '0;
      base_q    <= '0;
    end else if (stop_i) begin
      run_q <= 1'b0;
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

  // ==========================================================================
  // First macroblock of a later slice
  // ==========================================================================

  // The lists of a slice arrive before the front end has written its slice
  // parameters, so the first co-located read of the slice goes out while
  // the front end and the syntax decoder start the slice.
  typedef enum logic [1:0] {
    NX_IDLE,
    NX_SIZE,
    NX_BASE,
    NX_LOAD
  } next_state_e;

  next_state_e                  next_q;
  logic        [  MBADDR_W-1:0] next_mb_q;
  logic        [    SLOT_W-1:0] next_slot_q;
  logic        [       MBX_W:0] next_width_q;
  logic        [     MBY_W-1:0] next_height_q;
  logic        [  MBADDR_W-1:0] next_mbs_q;
  logic        [AXI_ADDR_W-1:0] next_base_q;
  logic        [AXI_ADDR_W-1:0] next_ofs_q;
  logic                         next_load;

  assign next_load = (next_q == NX_LOAD) && !busy_i && !run_load && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q        <= NX_IDLE;
      next_mb_q     <= '0;
      next_slot_q   <= '0;
      next_width_q  <= '0;
      next_height_q <= '0;
      next_mbs_q    <= '0;
      next_base_q   <= '0;
      next_ofs_q    <= '0;
    end else if (stop_i) begin
      // A staged slice met by a stop belongs to the stopped job
      next_q <= NX_IDLE;
    end else if (next_valid_i) begin
      next_q        <= NX_SIZE;
      next_mb_q     <= next_mb_i;
      next_slot_q   <= next_slot_i;
      next_width_q  <= next_width_i;
      next_height_q <= next_height_i;
    end else begin
      unique case (next_q)
        NX_SIZE: begin
          next_mbs_q <= MBADDR_W'(next_width_q) * MBADDR_W'(next_height_q);
          next_q     <= NX_BASE;
        end
        NX_BASE: begin
          next_base_q <= frame_base_i
                       + (AXI_ADDR_W'(next_slot_q) * AXI_ADDR_W'(slot_stride_i) << PAGE_SHIFT);
          next_ofs_q <= AXI_ADDR_W'(next_mbs_q) * 384 + AXI_ADDR_W'({next_mb_q, 7'd0});
          next_q <= NX_LOAD;
        end
        NX_LOAD: begin
          if (next_load) begin
            next_q <= NX_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Load
  // ==========================================================================

  assign load_o      = run_load || next_load;
  assign load_mb_o   = run_load ? mb_q : next_mb_q;
  assign load_addr_o = run_load ? base_q + AXI_ADDR_W'({mb_q, 7'd0}) : next_base_q + next_ofs_q;
  assign load_slot_o = run_load ? col_slot_i : next_slot_q;

  `HV_ASSERT(a_one_load, !(run_load && next_load))
  `HV_ASSERT(a_stop_no_load, !(stop_i && load_o))

endmodule
