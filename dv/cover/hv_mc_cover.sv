// ============================================================================
// hv_mc_cover.sv : motion compensation cover points
// ============================================================================

module hv_mc_cover
  import hv_pkg::*;
#(
  parameter int unsigned BANKS = 64,
  parameter int unsigned WAYS  = 2,
  parameter int unsigned TAG_W = 15,
  parameter int unsigned COORD = 16,
  parameter int unsigned COLS  = 4,
  parameter int unsigned ROWS  = 11
) (
  input logic clk_i,
  input logic rst_ni,

  // Windows leaving the front
  input logic                    win_take_i,
  input logic                    win_kind_window_i,
  input logic signed [COORD-1:0] lc_base_i,
  input logic signed [COORD-1:0] lr_base_i,
  input logic        [ COLS-1:0] col_in_i,
  input logic        [ ROWS-1:0] row_in_i,
  input logic        [  MBX_W:0] width_mbs_i,
  input logic        [MBY_W-1:0] height_mbs_i,

  // Tag select stage
  input logic                                  beat_done_i,
  input logic                                  sel_noop_i,
  input logic [BANKS-1:0]                      sel_touch_i,
  input logic [BANKS-1:0]                      sel_hit_i,
  input logic [BANKS-1:0]                      sel_way_i,
  input logic [BANKS-1:0][WAYS-1:0][TAG_W-1:0] sel_tags_i,

  // Drains against fills in flight
  input logic [NUM_CTX-1:0] drain_i,
  input logic [NUM_CTX-1:0] fill_busy_i
);

  localparam int unsigned LINE_W = TAG_W - CTX_W - SLOT_W;

  // ==========================================================================
  // Window corners
  // ==========================================================================

  logic signed [COORD-1:0] last_col;
  logic signed [COORD-1:0] last_row;
  logic signed [COORD-1:0] max_col;
  logic signed [COORD-1:0] max_row;
  logic                    left;
  logic                    right;
  logic                    above;
  logic                    below;

  assign last_col = lc_base_i + COORD'($countones(col_in_i)) - COORD'(1);
  assign last_row = lr_base_i + COORD'($countones(row_in_i)) - COORD'(1);
  assign max_col  = COORD'({width_mbs_i, 1'b0}) - COORD'(1);
  assign max_row  = COORD'({height_mbs_i, 3'd0}) - COORD'(1);

  // The whole window lies beyond the edge
  assign left     = last_col < 0;
  assign right    = lc_base_i > max_col;
  assign above    = last_row < 0;
  assign below    = lr_base_i > max_row;

  // ==========================================================================
  // Aliasing lines
  // ==========================================================================

  // Two contexts alias when their slots differ by their context numbers, so
  // that both lines share one set and one invalidation key
  function automatic logic alias_of(input logic [TAG_W-1:0] a, input logic [TAG_W-1:0] b);
    logic [ CTX_W-1:0] ctx_a;
    logic [ CTX_W-1:0] ctx_b;
    logic [SLOT_W-1:0] slot_a;
    logic [SLOT_W-1:0] slot_b;
    ctx_a  = a[TAG_W-1-:CTX_W];
    ctx_b  = b[TAG_W-1-:CTX_W];
    slot_a = a[LINE_W+:SLOT_W];
    slot_b = b[LINE_W+:SLOT_W];
    return (ctx_a != ctx_b) && ((slot_a ^ SLOT_W'(ctx_a)) == (slot_b ^ SLOT_W'(ctx_b))) &&
      (a[LINE_W-1:0] == b[LINE_W-1:0]);
  endfunction

  logic alias_hit;

  always_comb begin
    alias_hit = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (beat_done_i && !sel_noop_i && sel_touch_i[b] && sel_hit_i[b] && alias_of(
          sel_tags_i[b][sel_way_i[b]], sel_tags_i[b][!sel_way_i[b]]
        )) begin
        alias_hit = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_mc_corner_above_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    win_take_i && win_kind_window_i && above && left);
  cp_mc_corner_above_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    win_take_i && win_kind_window_i && above && right);
  cp_mc_corner_below_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    win_take_i && win_kind_window_i && below && left);
  cp_mc_corner_below_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    win_take_i && win_kind_window_i && below && right);
  cp_mc_alias_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alias_hit);
  cp_mc_drain_fills :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (drain_i & fill_busy_i) != '0);

endmodule

bind hv_mc hv_mc_cover #(
  .BANKS(hv_mc_pkg::MC_BANKS),
  .WAYS (hv_mc_pkg::MC_WAYS),
  .TAG_W($bits(hv_mc_pkg::mc_tag_t)),
  .COORD(hv_mc_pkg::COORD_W),
  .COLS (hv_mc_pkg::WIN_COLS),
  .ROWS (hv_mc_pkg::WIN_ROWS)
) u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .win_take_i       (win_valid && win_ready),
  .win_kind_window_i(win.kind == hv_mc_pkg::WK_WINDOW),
  .lc_base_i        (win.lc_base),
  .lr_base_i        (win.lr_base),
  .col_in_i         (win.col_in),
  .row_in_i         (win.row_in),
  .width_mbs_i      (win.width_mbs),
  .height_mbs_i     (win.height_mbs),
  .beat_done_i      (u_cache.u_tags.beat_done),
  .sel_noop_i       (u_cache.u_tags.sel_noop),
  .sel_touch_i      (u_cache.u_tags.sel_touch),
  .sel_hit_i        (u_cache.u_tags.sel_hit_q),
  .sel_way_i        (u_cache.u_tags.sel_way_q),
  .sel_tags_i       (u_cache.u_tags.sel_tags_q),
  .drain_i          (drain_i),
  .fill_busy_i      (u_cache.fill_busy)
);
