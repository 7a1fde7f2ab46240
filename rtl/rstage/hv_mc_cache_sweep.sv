// ============================================================================
// hv_mc_cache_sweep.sv : reference cache sweep of slots and contexts
// ============================================================================

`include "hv_assert.svh"

module hv_mc_cache_sweep
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter  int unsigned SETS  = MC_SETS,
  localparam int unsigned SET_W = $clog2(SETS)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [NUM_CTX-1:0] clear_i,
  output logic [NUM_CTX-1:0] clear_pend_o,

  // Invalidation in the way select and the state of the lookup
  input logic                 inv_valid_i,
  input logic [    CTX_W-1:0] inv_ctx_i,
  input logic [   SLOT_W-1:0] inv_slot_i,
  input logic                 lookup_busy_i,
  input logic                 compare_dirty_i,
  input logic [MC_MARK_W-1:0] miss_mark_i,
  input logic [MC_MARK_W-1:0] fill_done_i,

  // Tag RAM ports of the sweep
  output logic                      on_o,
  output logic                      read_o,
  output logic          [SET_W-1:0] read_set_o,
  output logic                      write_o,
  output logic          [SET_W-1:0] write_set_o,
  output mc_sweep_key_t             key_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic          [  NUM_CTX-1:0] clear_q;
  logic          [  NUM_CTX-1:0] clear_pend_q;
  logic                          on_q;
  logic                          left_q;
  logic                          write_q;
  logic          [    SET_W-1:0] set_q;
  logic          [    SET_W-1:0] wset_q;
  mc_sweep_key_t                 key_q;
  logic          [MC_MARK_W-1:0] mark_q;
  logic                          filled_q;
  logic          [MC_MARK_W-1:0] gap;
  logic                          wait_fill;
  logic                          read;
  logic                          done;
  logic                          inv_start;
  logic                          drain_start;

  // ==========================================================================
  // Start and wait
  // ==========================================================================

  // A drained context loses its lines once, when its clear rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= clear_i;
    end
  end

  // An invalidation sweep first waits for the miss beats pushed before it.
  // The wait ends once, because the fill count runs on past the mark.
  assign gap         = mark_q - fill_done_i;
  assign wait_fill   = on_q && !key_q.drain && !filled_q && (gap != '0) && !gap[MC_MARK_W-1];
  assign read        = left_q && !wait_fill && !lookup_busy_i;
  assign done        = write_q && (wset_q == SET_W'(SETS - 1));
  assign inv_start   = inv_valid_i && !on_q;

  // A compare that read its word during the last sweep still needs the key
  // of that sweep in its first cycle
  assign drain_start = (clear_pend_q != '0) && !on_q && !inv_start && !compare_dirty_i;

  // ==========================================================================
  // Sweep state
  // ==========================================================================

  // The tag RAM is not reset, so a sweep of every line runs after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pend_q <= '0;
      on_q         <= 1'b1;
      left_q       <= 1'b1;
      write_q      <= 1'b0;
      set_q        <= '0;
      wset_q       <= '0;
      key_q        <= '{all: 1'b1, default: '0};
      mark_q       <= '0;
      filled_q     <= 1'b1;
    end else begin
      clear_pend_q <= (drain_start ? '0 : clear_pend_q) | (clear_i & ~clear_q);
      if (inv_start || drain_start) begin
        on_q <= 1'b1;
        left_q <= 1'b1;
        set_q <= '0;
        key_q <= '{
          all: 1'b0,
          drain: drain_start,
          ctx: inv_ctx_i,
          slot: inv_slot_i,
          mask: clear_pend_q
        };
        mark_q <= miss_mark_i;
        filled_q <= 1'b0;
      end else begin
        if (on_q && !wait_fill) begin
          filled_q <= 1'b1;
        end
        if (read) begin
          set_q <= set_q + SET_W'(1);
          if (set_q == SET_W'(SETS - 1)) begin
            left_q <= 1'b0;
          end
        end
        if (done) begin
          on_q <= 1'b0;
        end
      end
      write_q <= read;
      if (read) begin
        wset_q <= set_q;
      end
    end
  end

  assign clear_pend_o = clear_pend_q;
  assign on_o         = on_q;
  assign read_o       = read;
  assign read_set_o   = set_q;
  assign write_o      = write_q;
  assign write_set_o  = wset_q;
  assign key_o        = key_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_one_sweep, !((inv_start || drain_start) && on_q))
  `HV_ASSERT(a_read_idle, !(read && (lookup_busy_i || !on_q)))
  `HV_ASSERT(a_write_in_sweep, !write_q || on_q)
  `HV_ASSERT_KNOWN(a_on_known, on_q)
  `HV_COVER(c_invalidate_wait, wait_fill)
  `HV_COVER(c_drain_sweep, drain_start)

endmodule
