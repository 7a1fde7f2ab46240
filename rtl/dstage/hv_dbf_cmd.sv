// ============================================================================
// hv_dbf_cmd.sv : writer commands and NV12 strobes of the sequencer
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_cmd
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input dbf_state_e               state_i,
  input logic       [NUM_CTX-1:0] drain_i,

  // Macroblock at the head and the held left macroblock
  input logic      [CTX_W-1:0]           ctx_i,
  input logic      [MBX_W-1:0]           mb_x_i,
  input logic      [MBY_W-1:0]           mb_y_i,
  input logic      [      2:0][QP_W-1:0] cur_qp_i,
  input dbf_geo_t                        geo_i,
  input logic                            last_col_i,
  input dbf_held_t                       held_i,

  // NV12 copy
  input  logic             nv_enable_i,
  input  logic [CTX_W-1:0] nv_ctx_i,
  input  logic             nv_late_i,
  input  logic             nv_full_i,
  input  logic [MBX_W-1:0] nv_x_i,
  input  logic [MBY_W-1:0] nv_y_i,
  input  logic             nv_idle_i,
  input  logic             nv_conflict_i,
  input  logic             nv_early_due_i,
  input  logic             nv_late_due_i,
  input  logic             nv_early_open_i,
  input  logic             nv_late_open_i,
  output logic             nv_cap_start_o,
  output logic             nv_emit_start_o,
  output logic             nv_emit_late_o,
  output logic             nv_drop_o,
  output logic             nv_cap_late_o,
  output logic             nv_cap_full_o,
  output logic [MBX_W-1:0] nv_cap_x_o,
  output logic [MBY_W-1:0] nv_cap_y_o,

  // Tile writer command
  input  logic                   wb_idle_i,
  input  logic     [NUM_CTX-1:0] wr_busy_i,
  output logic                   wb_start_o,
  output logic                   wb_start_main_o,
  output wb_mode_e               wb_mode_o,
  output logic     [  CTX_W-1:0] wb_ctx_o,
  output dbf_geo_t               wb_geo_o,
  output logic     [  MBX_W-1:0] wb_x_o,
  output logic     [  MBY_W-1:0] wb_y_o,
  output logic     [      127:0] wb_meta_o,

  // Background write-out
  output logic                 bg_launch_o,
  output logic                 bg_parked_o,
  output logic                 bg_busy_o,
  output logic                 bg_hold_o,
  output logic     [CTX_W-1:0] bg_busy_ctx_o,
  output logic                 bg_live_o,
  output dbf_col_t             bg_flush_col_o,
  output dbf_col_t             bg_row_col_o
);

  logic                 bg_start;
  wb_mode_e             bg_wb_mode;
  logic     [CTX_W-1:0] bg_wb_ctx;
  dbf_geo_t             bg_wb_geo;
  logic     [MBX_W-1:0] bg_wb_x;
  logic     [MBY_W-1:0] bg_wb_y;
  logic     [    127:0] bg_wb_meta;
  logic                 bg_nv_active;
  logic                 bg_nv_cap_start;
  logic                 bg_nv_emit_start;
  logic                 bg_nv_late;
  logic                 bg_nv_full;
  logic     [MBX_W-1:0] bg_nv_x;
  logic     [MBY_W-1:0] bg_nv_y;

  // ==========================================================================
  // NV12 capture, emission and flush
  // ==========================================================================

  always_comb begin
    nv_cap_start_o  = 1'b0;
    nv_emit_start_o = 1'b0;
    nv_emit_late_o  = nv_late_i;
    nv_drop_o       = 1'b0;
    unique case (state_i)
      ST_NV_CAP: begin
        nv_emit_start_o = nv_enable_i && nv_idle_i && nv_conflict_i;
        nv_cap_start_o  = nv_enable_i && nv_idle_i && !nv_conflict_i;
      end
      ST_NV_POST: begin
        nv_emit_start_o = nv_idle_i && (nv_late_i ? nv_late_due_i : nv_early_due_i);
      end
      ST_NV_FLUSH: begin
        nv_emit_start_o = nv_idle_i && (nv_early_open_i || nv_late_open_i);
        nv_emit_late_o  = !nv_early_open_i;
      end
      ST_IDLE: begin
        nv_drop_o = drain_i[nv_ctx_i] && nv_idle_i;
      end
      default: begin
      end
    endcase
    nv_cap_late_o = nv_late_i;
    nv_cap_full_o = nv_full_i;
    nv_cap_x_o    = nv_x_i;
    nv_cap_y_o    = nv_y_i;
    if (bg_nv_active) begin
      nv_cap_start_o  = bg_nv_cap_start;
      nv_emit_start_o = bg_nv_emit_start;
      nv_emit_late_o  = bg_nv_late;
      nv_cap_late_o   = bg_nv_late;
      nv_cap_full_o   = bg_nv_full;
      nv_cap_x_o      = bg_nv_x;
      nv_cap_y_o      = bg_nv_y;
    end
  end

  // ==========================================================================
  // Writer commands
  // ==========================================================================

  // The pending macroblock or the late lines above; the background
  // write-out of a parked macroblock goes first
  always_comb begin
    wb_start_main_o     = 1'b0;
    wb_mode_o           = WM_FLUSH_EARLY;
    wb_ctx_o            = held_i.ctx;
    wb_geo_o            = held_i.geo;
    wb_x_o              = held_i.x;
    wb_y_o              = held_i.y;
    wb_meta_o           = '0;
    wb_meta_o[QP_W-1:0] = held_i.qp_y;
    wb_meta_o[8+:QP_W]  = held_i.qp_cb;
    wb_meta_o[16+:QP_W] = held_i.qp_cr;
    if (state_i == ST_SAVE) begin
      wb_meta_o            = '0;
      wb_meta_o[MBX_W-1:0] = held_i.x;
      wb_meta_o[8+:MBY_W]  = held_i.y;
      wb_meta_o[16+:QP_W]  = held_i.qp_y;
      wb_meta_o[24+:QP_W]  = held_i.qp_cb;
      wb_meta_o[32+:QP_W]  = held_i.qp_cr;
    end
    unique case (state_i)
      ST_FLUSH_OTHER, ST_END_FLUSH: begin
        wb_start_main_o = wb_idle_i && held_i.valid && !bg_busy_o && !drain_i[held_i.ctx]
                       && !(held_i.written && wr_busy_i[held_i.ctx]);
        wb_mode_o = (held_i.y == held_i.geo.height - 1'b1) ? WM_FLUSH_FULL : WM_FLUSH_EARLY;
      end
      ST_SAVE: begin
        wb_start_main_o = wb_idle_i && held_i.valid && !bg_busy_o && !drain_i[held_i.ctx];
        wb_mode_o       = WM_SAVE;
      end
      default: begin
      end
    endcase
    wb_start_o = wb_start_main_o;
    if (bg_busy_o) begin
      wb_start_o = bg_start;
      wb_mode_o  = bg_wb_mode;
      wb_ctx_o   = bg_wb_ctx;
      wb_geo_o   = bg_wb_geo;
      wb_x_o     = bg_wb_x;
      wb_y_o     = bg_wb_y;
      wb_meta_o  = bg_wb_meta;
    end
  end

  // ==========================================================================
  // Background write-out
  // ==========================================================================

  // The left macroblock and the lines above are parked at the shift, then
  // written and captured for the NV12 copy while the next macroblock is
  // loaded and filtered
  assign bg_launch_o = (state_i == ST_SHIFT);

  hv_dbf_bg u_bg (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .drain_i        (drain_i),
    .launch_i       (bg_launch_o),
    .flush_i        (held_i.valid),
    .late_i         (mb_y_i != '0),
    .row_end_i      (last_col_i),
    .ctx_i          (ctx_i),
    .left_written_i (held_i.written),
    .left_x_i       (held_i.x),
    .left_y_i       (held_i.y),
    .left_qp_i      ({held_i.qp_cr, held_i.qp_cb, held_i.qp_y}),
    .left_geo_i     (held_i.geo),
    .cur_x_i        (mb_x_i),
    .cur_y_i        (mb_y_i),
    .cur_qp_i       (cur_qp_i),
    .cur_geo_i      (geo_i),
    .wb_idle_i      (wb_idle_i),
    .wr_busy_i      (wr_busy_i),
    .start_o        (bg_start),
    .mode_o         (bg_wb_mode),
    .ctx_o          (bg_wb_ctx),
    .geo_o          (bg_wb_geo),
    .x_o            (bg_wb_x),
    .y_o            (bg_wb_y),
    .meta_o         (bg_wb_meta),
    .parked_o       (bg_parked_o),
    .nv_enable_i    (nv_enable_i),
    .nv_ctx_i       (nv_ctx_i),
    .nv_idle_i      (nv_idle_i),
    .nv_conflict_i  (nv_conflict_i),
    .nv_early_due_i (nv_early_due_i),
    .nv_late_due_i  (nv_late_due_i),
    .nv_active_o    (bg_nv_active),
    .nv_hold_o      (bg_hold_o),
    .nv_cap_start_o (bg_nv_cap_start),
    .nv_emit_start_o(bg_nv_emit_start),
    .nv_late_o      (bg_nv_late),
    .nv_full_o      (bg_nv_full),
    .nv_x_o         (bg_nv_x),
    .nv_y_o         (bg_nv_y),
    .flush_col_o    (bg_flush_col_o),
    .row_col_o      (bg_row_col_o),
    .busy_o         (bg_busy_o),
    .busy_ctx_o     (bg_busy_ctx_o),
    .live_o         (bg_live_o)
  );

endmodule
