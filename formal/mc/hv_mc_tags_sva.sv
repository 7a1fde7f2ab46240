// ============================================================================
// hv_mc_tags_sva.sv : concurrent twins of the reference cache proof
// ============================================================================

module hv_mc_tags_sva
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter  int unsigned SETS  = MC_SETS,
  localparam int unsigned SET_W = $clog2(SETS)
) (
  input logic      clk_i,
  input logic      rst_ni,
  input logic      wq_valid_o,
  input logic      wq_ready_i,
  input mc_queue_t wq_o,
  input logic      miss_valid_o,
  input logic      miss_ready_i,
  input mc_miss_t  miss_o
);

  typedef struct packed {
    logic    valid;
    mc_tag_t tag;
  } line_t;

  // ==========================================================================
  // Line contents: the tag of the last miss that filled each way
  // ==========================================================================

  line_t line_q[MC_BANKS][SETS][MC_WAYS];
  logic  fill;

  function automatic mc_tag_t tag_of(input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot,
                                     input logic [LCOL_W-1:0] col, input logic [LROW_W-1:0] row);
    mc_tag_t tag;
    tag.ctx  = ctx;
    tag.slot = slot;
    tag.col  = TCOL_W'(col >> 3);
    tag.row  = TROW_W'(row >> 3);
    return tag;
  endfunction

  function automatic logic [SET_W-1:0] set_of(
    input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot, input logic [LCOL_W-1:0] col,
    input logic [LROW_W-1:0] row);
    return SET_W'(set_index(SET_W, ctx, slot, col, row));
  endfunction

  assign fill = miss_valid_o && miss_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < MC_BANKS; b++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < MC_WAYS; w++) begin
            line_q[b][s][w] <= '0;
          end
        end
      end
    end else if (fill) begin
      for (int c = 0; c < WIN_COLS; c++) begin
        for (int r = 0; r < BEAT_ROWS; r++) begin
          if (miss_o.miss[c][r]) begin
            line_q[bank_of(miss_o.lcol[c], miss_o.lrow[r])][
              set_of(miss_o.ctx, miss_o.slot, miss_o.lcol[c], miss_o.lrow[r])][miss_o.way[c][r]] <=
              {1'b1, tag_of(miss_o.ctx, miss_o.slot, miss_o.lcol[c], miss_o.lrow[r])};
          end
        end
      end
    end
  end

  // ==========================================================================
  // Lines locked by a looked-up window, with this cycle's fills
  // ==========================================================================

  logic line_ctx_ok;
  logic line_tag_ok;

  always_comb begin
    line_ctx_ok = 1'b1;
    line_tag_ok = 1'b1;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        logic                  late;
        logic  [MC_BANK_W-1:0] bank;
        logic  [    SET_W-1:0] set;
        logic                  way;
        line_t                 line;
        late = (r >= BEAT_ROWS);
        bank = bank_of(wq_o.win.lcol[c], wq_o.win.lrow[r]);
        set  = set_of(wq_o.win.ctx, wq_o.win.slot, wq_o.win.lcol[c], wq_o.win.lrow[r]);
        way  = late ? wq_o.way_late[bank] : wq_o.way_early[bank];
        line = line_q[bank][set][way];
        if (fill) begin
          for (int mc = 0; mc < WIN_COLS; mc++) begin
            for (int mr = 0; mr < BEAT_ROWS; mr++) begin
              if (miss_o.miss[mc][mr] && bank_of(
                  miss_o.lcol[mc], miss_o.lrow[mr]
                ) == bank && set_of(
                  miss_o.ctx, miss_o.slot, miss_o.lcol[mc], miss_o.lrow[mr]
                ) == set && miss_o.way[mc][mr] == way) begin
                line = {1'b1, tag_of(miss_o.ctx, miss_o.slot, miss_o.lcol[mc], miss_o.lrow[mr])};
              end
            end
          end
        end
        if (wq_o.win.col_new[c] && wq_o.win.row_new[r]
            && (late ? wq_o.lock_late : wq_o.lock_early)) begin
          if (!line.valid || (line.tag.ctx != wq_o.win.ctx)) begin
            line_ctx_ok = 1'b0;
          end
          if (!line.valid || (line.tag != tag_of(
              wq_o.win.ctx, wq_o.win.slot, wq_o.win.lcol[c], wq_o.win.lrow[r]
            ))) begin
            line_tag_ok = 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A hit never crosses contexts
  a_hit_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wq_valid_o && wq_ready_i && !wq_o.noop) |-> line_ctx_ok);
  a_hit_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wq_valid_o && wq_ready_i && !wq_o.noop) |-> line_tag_ok);

endmodule

bind hv_mc_cache_tags hv_mc_tags_sva #(
  .SETS(SETS)
) u_tags_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .wq_valid_o  (wq_valid_o),
  .wq_ready_i  (wq_ready_i),
  .wq_o        (wq_o),
  .miss_valid_o(miss_valid_o),
  .miss_ready_i(miss_ready_i),
  .miss_o      (miss_o)
);
