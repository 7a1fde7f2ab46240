// ============================================================================
// hv_dbf_bg.sv : background write-out and NV12 capture of a parked macroblock
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_bg
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NUM_CTX-1:0] drain_i,

  // Launch at the shift: which writes follow, and their macroblocks
  input logic                           launch_i,
  input logic                           flush_i,
  input logic                           late_i,
  input logic                           row_end_i,
  input logic     [CTX_W-1:0]           ctx_i,
  input logic                           left_written_i,
  input logic     [MBX_W-1:0]           left_x_i,
  input logic     [MBY_W-1:0]           left_y_i,
  input logic     [      2:0][QP_W-1:0] left_qp_i,
  input dbf_geo_t                       left_geo_i,
  input logic     [MBX_W-1:0]           cur_x_i,
  input logic     [MBY_W-1:0]           cur_y_i,
  input logic     [      2:0][QP_W-1:0] cur_qp_i,
  input dbf_geo_t                       cur_geo_i,

  // Writer commands
  input  logic                   wb_idle_i,
  input  logic     [NUM_CTX-1:0] wr_busy_i,
  output logic                   start_o,
  output wb_mode_e               mode_o,
  output logic     [  CTX_W-1:0] ctx_o,
  output dbf_geo_t               geo_o,
  output logic     [  MBX_W-1:0] x_o,
  output logic     [  MBY_W-1:0] y_o,
  output logic     [      127:0] meta_o,
  output logic                   parked_o,

  // Above-row columns not yet written
  // NV12 capture and emission after each write-out
  input  logic             nv_enable_i,
  input  logic [CTX_W-1:0] nv_ctx_i,
  input  logic             nv_idle_i,
  input  logic             nv_conflict_i,
  input  logic             nv_early_due_i,
  input  logic             nv_late_due_i,
  output logic             nv_active_o,
  output logic             nv_hold_o,
  output logic             nv_cap_start_o,
  output logic             nv_emit_start_o,
  output logic             nv_late_o,
  output logic             nv_full_o,
  output logic [MBX_W-1:0] nv_x_o,
  output logic [MBY_W-1:0] nv_y_o,

  output dbf_col_t             flush_col_o,
  output dbf_col_t             row_col_o,
  output logic                 busy_o,
  output logic     [CTX_W-1:0] busy_ctx_o,
  output logic                 live_o
);

  typedef enum logic [2:0] {
    BG_IDLE,
    BG_FLUSH,
    BG_LATE,
    BG_ROW,
    BG_DRAIN,
    BG_NV_CAP,
    BG_NV_POST
  } bg_state_e;

  bg_state_e                       state_q;
  logic                            flush_q;
  logic                            late_q;
  logic                            row_q;
  logic                            parked_q;
  logic                            rewrite_q;
  logic      [CTX_W-1:0]           ctx_q;
  logic      [MBX_W-1:0]           left_x_q;
  logic      [MBY_W-1:0]           left_y_q;
  logic      [      2:0][QP_W-1:0] left_qp_q;
  dbf_geo_t                        left_geo_q;
  logic      [MBX_W-1:0]           cur_x_q;
  logic      [MBY_W-1:0]           cur_y_q;
  logic      [      2:0][QP_W-1:0] cur_qp_q;
  dbf_geo_t                        cur_geo_q;
  bg_state_e                       after_flush;
  bg_state_e                       after_late;
  bg_state_e                       nv_next_q;
  logic                            nv_on_q;
  logic                            nv_late_q;
  logic                            nv_full_q;
  logic      [MBX_W-1:0]           nv_x_q;
  logic      [MBY_W-1:0]           nv_y_q;
  logic                            nv_skip;
  logic                            nv_due;

  // ==========================================================================
  // Job order: parked left macroblock, late lines above, row-end flush
  // ==========================================================================

  // Each write-out is followed by the NV12 capture of the same lines, which
  // runs beside the writer. An emission and the next write-out share the
  // write client, so each waits for the other to finish.
  assign after_late  = row_q ? BG_ROW : BG_DRAIN;
  assign after_flush = late_q ? BG_LATE : after_late;
  assign nv_skip     = !nv_on_q || drain_i[nv_ctx_i];
  assign nv_due      = nv_late_q ? nv_late_due_i : nv_early_due_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= BG_IDLE;
      flush_q    <= 1'b0;
      late_q     <= 1'b0;
      row_q      <= 1'b0;
      parked_q   <= 1'b0;
      rewrite_q  <= 1'b0;
      ctx_q      <= '0;
      left_x_q   <= '0;
      left_y_q   <= '0;
      left_qp_q  <= '0;
      left_geo_q <= '0;
      cur_x_q    <= '0;
      cur_y_q    <= '0;
      cur_qp_q   <= '0;
      cur_geo_q  <= '0;
      nv_next_q  <= BG_IDLE;
      nv_on_q    <= 1'b0;
      nv_late_q  <= 1'b0;
      nv_full_q  <= 1'b0;
      nv_x_q     <= '0;
      nv_y_q     <= '0;
    end else begin
      unique case (state_q)
        BG_IDLE: begin
          if (launch_i) begin
            flush_q    <= flush_i;
            late_q     <= late_i;
            row_q      <= row_end_i;
            rewrite_q  <= flush_i && left_written_i;
            ctx_q      <= ctx_i;
            left_x_q   <= left_x_i;
            left_y_q   <= left_y_i;
            left_qp_q  <= left_qp_i;
            left_geo_q <= left_geo_i;
            cur_x_q    <= cur_x_i;
            cur_y_q    <= cur_y_i;
            cur_qp_q   <= cur_qp_i;
            cur_geo_q  <= cur_geo_i;
            nv_on_q    <= nv_enable_i;
            if (flush_i) begin
              state_q <= BG_FLUSH;
            end else if (late_i) begin
              state_q <= BG_LATE;
            end else if (row_end_i) begin
              state_q <= BG_ROW;
            end
          end
        end
        BG_FLUSH: begin
          if (start_o) begin
            parked_q  <= 1'b1;
            nv_next_q <= after_flush;
            nv_late_q <= 1'b0;
            nv_full_q <= (left_y_q == left_geo_q.height - 1'b1);
            nv_x_q    <= left_x_q;
            nv_y_q    <= left_y_q;
            state_q   <= nv_on_q ? BG_NV_CAP : after_flush;
          end
        end
        BG_LATE: begin
          if (start_o) begin
            parked_q  <= 1'b1;
            nv_next_q <= after_late;
            nv_late_q <= 1'b1;
            nv_full_q <= 1'b0;
            nv_x_q    <= cur_x_q;
            nv_y_q    <= cur_y_q - 1'b1;
            state_q   <= nv_on_q ? BG_NV_CAP : after_late;
          end
        end
        BG_ROW: begin
          if (start_o) begin
            parked_q  <= 1'b0;
            nv_next_q <= BG_DRAIN;
            nv_late_q <= 1'b0;
            nv_full_q <= (cur_y_q == cur_geo_q.height - 1'b1);
            nv_x_q    <= cur_x_q;
            nv_y_q    <= cur_y_q;
            state_q   <= nv_on_q ? BG_NV_CAP : BG_DRAIN;
          end
        end
        // A strip that the capture does not continue goes out first
        BG_NV_CAP: begin
          if (nv_skip) begin
            state_q <= nv_next_q;
          end else if (nv_cap_start_o) begin
            state_q <= BG_NV_POST;
          end
        end
        BG_NV_POST: begin
          if (nv_skip || (nv_idle_i && !nv_due)) begin
            state_q <= nv_next_q;
          end
        end
        default: begin
          if (wb_idle_i && nv_idle_i) begin
            flush_q  <= 1'b0;
            late_q   <= 1'b0;
            row_q    <= 1'b0;
            parked_q <= 1'b0;
            state_q  <= BG_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Writer command of the current job
  // ==========================================================================

  // A left macroblock already written at its slice end is written again
  // only when every write of its context is answered. Bursts with other
  // AXI IDs land in any order, so the older copy could otherwise land last.
  always_comb begin
    start_o = wb_idle_i && nv_idle_i
           && ((state_q == BG_FLUSH) || (state_q == BG_LATE) || (state_q == BG_ROW))
           && !((state_q == BG_FLUSH) && rewrite_q && wr_busy_i[ctx_q]);
    mode_o = WM_FLUSH_EARLY;
    ctx_o = ctx_q;
    geo_o = left_geo_q;
    x_o = left_x_q;
    y_o = left_y_q;
    meta_o = '0;
    meta_o[QP_W-1:0] = left_qp_q[0];
    meta_o[8+:QP_W] = left_qp_q[1];
    meta_o[16+:QP_W] = left_qp_q[2];
    unique case (state_q)
      BG_FLUSH: begin
        mode_o = (left_y_q == left_geo_q.height - 1'b1) ? WM_FLUSH_FULL : WM_FLUSH_EARLY;
      end
      BG_LATE: begin
        mode_o = WM_LATE;
        geo_o  = cur_geo_q;
        x_o    = cur_x_q;
        y_o    = cur_y_q - 1'b1;
      end
      BG_ROW: begin
        mode_o           = (cur_y_q == cur_geo_q.height - 1'b1) ? WM_FLUSH_FULL : WM_FLUSH_EARLY;
        geo_o            = cur_geo_q;
        x_o              = cur_x_q;
        y_o              = cur_y_q;
        meta_o[QP_W-1:0] = cur_qp_q[0];
        meta_o[8+:QP_W]  = cur_qp_q[1];
        meta_o[16+:QP_W] = cur_qp_q[2];
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // NV12 strobes
  // ==========================================================================

  assign nv_active_o = (state_q == BG_NV_CAP) || (state_q == BG_NV_POST);
  assign nv_hold_o = (state_q != BG_IDLE) && nv_on_q;
  assign nv_cap_start_o = (state_q == BG_NV_CAP) && !nv_skip && nv_idle_i && !nv_conflict_i;
  assign nv_emit_start_o = !nv_skip && nv_idle_i && wb_idle_i
                        && (((state_q == BG_NV_CAP) && nv_conflict_i)
                            || ((state_q == BG_NV_POST) && nv_due));
  assign nv_late_o = nv_late_q;
  assign nv_full_o = nv_full_q;
  assign nv_x_o = nv_x_q;
  assign nv_y_o = nv_y_q;

  // The parked selection holds while the writer and the capture read
  assign parked_o = (state_q == BG_FLUSH) || (state_q == BG_LATE) || parked_q;

  // ==========================================================================
  // Columns whose above-row beats are still to be written
  // ==========================================================================

  assign flush_col_o = '{valid: (state_q != BG_IDLE) && flush_q, ctx: ctx_q, col: left_x_q};
  assign row_col_o = '{valid: (state_q != BG_IDLE) && row_q, ctx: ctx_q, col: cur_x_q};
  assign busy_o = (state_q != BG_IDLE);
  assign busy_ctx_o = ctx_q;

  // The row-end macroblock is written and captured from the left half of
  // the store, not from a parked copy, so that half must not change until
  // the write-out has ended
  assign live_o = (state_q != BG_IDLE) && row_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_launch_idle, !launch_i || (state_q == BG_IDLE))

endmodule
