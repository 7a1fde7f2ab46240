// ============================================================================
// hv_mc_tags_formal.sv : formal harness of the reference cache lookup
// ============================================================================

module hv_mc_tags_formal
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter  int unsigned SETS   = 2,
  localparam int unsigned SET_W  = $clog2(SETS),
  localparam int unsigned ADDR_W = SET_W + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic         [ NUM_CTX-1:0] drain_i,
  input logic         [ NUM_CTX-1:0] clear_i,
  input logic                        win_valid_i,
  input mc_win_kind_e                win_kind_i,
  input logic         [   CTX_W-1:0] win_ctx_i,
  input logic                        win_slot_i,
  input logic                        win_far_i,
  input logic         [WIN_COLS-1:0] win_col_new_i,
  input logic         [WIN_ROWS-1:0] win_row_new_i,
  input logic                        win_two_beats_i,
  input logic                        miss_ready_i,
  input logic                        fill_idle_i,

  input logic [MC_BANKS-1:0]             luma_we_i,
  input logic [MC_BANKS-1:0][ADDR_W-1:0] luma_waddr_i,
  input logic [MC_BANKS-1:0]             chroma_we_i,
  input logic [MC_BANKS-1:0][ADDR_W-1:0] chroma_waddr_i,

  input logic          wq_ready_i,
  input logic          head_pop_i,
  input mc_blk_lines_t head_lines_i
);

  mc_win_t         win;
  logic            win_ready;
  logic            wq_valid;
  mc_queue_t       wq;
  logic            miss_valid;
  mc_miss_t        miss;

  // ==========================================================================
  // Window queue: the head unlocks its lines when it is popped
  // ==========================================================================

  mc_queue_t       queue_q      [2];
  logic      [1:0] queue_used_q;
  logic            wq_take;
  logic            head_valid;
  logic            head_pop;

  assign head_valid = (queue_used_q != '0);
  assign head_pop   = head_pop_i && head_valid;
  assign wq_take    = wq_valid && wq_ready_i && (queue_used_q != 2'd2);

  hv_mc_cache_tags #(
    .SETS(SETS)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .drain_i       (drain_i),
    .clear_i       (clear_i),
    .busy_o        (),
    .win_valid_i   (win_valid_i),
    .win_ready_o   (win_ready),
    .win_i         (win),
    .wq_valid_o    (wq_valid),
    .wq_ready_i    (wq_ready_i && (queue_used_q != 2'd2)),
    .wq_o          (wq),
    .miss_valid_o  (miss_valid),
    .miss_ready_i  (miss_ready_i),
    .miss_o        (miss),
    .fill_idle_i   (fill_idle_i),
    .luma_we_i     (luma_we_i),
    .luma_waddr_i  (luma_waddr_i),
    .chroma_we_i   (chroma_we_i),
    .chroma_waddr_i(chroma_waddr_i),
    .head_valid_i  (head_valid),
    .head_i        (queue_q[0]),
    .head_pop_i    (head_pop),
    .head_lines_i  (head_lines_i),
    .head_pending_o(),
    .head_touch_o  (),
    .head_addr_o   ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_used_q <= '0;
    end else begin
      queue_used_q <= queue_used_q + 2'(wq_take) - 2'(head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      queue_q[0] <= queue_q[1];
    end
    if (wq_take) begin
      queue_q[(queue_used_q==2'd2||(queue_used_q==2'd1&&!head_pop))?1 : 0] <= wq;
    end
  end

  // ==========================================================================
  // Reset in the first cycle and small windows
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Windows of two contexts and two slots at the first four line columns
  // of either set and the first eleven line rows, so that every window
  // meets the lines of every other one. Fixed positions keep the model
  // small; the sets still differ by context, slot and column.
  always_comb begin
    win           = '0;
    win.kind      = win_kind_i;
    win.ctx       = win_ctx_i;
    win.slot      = SLOT_W'(win_slot_i);
    win.col_new   = win_col_new_i;
    win.row_new   = win_row_new_i;
    win.two_beats = win_two_beats_i;
    for (int c = 0; c < WIN_COLS; c++) begin
      win.lcol[c] = LCOL_W'({win_far_i, 3'(c)});
    end
    for (int r = 0; r < WIN_ROWS; r++) begin
      win.lrow[r] = LROW_W'(r);
    end
  end

  // ==========================================================================
  // Line contents: the tag of the last miss that filled each way
  // ==========================================================================

  // Window line (c, r) sits in bank {r[2:0], c[2:0]} at every position the
  // harness allows, and the late beat's rows 8 to 10 share the banks of rows
  // 0 to 2, so lines are kept by column and row of the beat.
  typedef struct packed {
    logic    valid;
    mc_tag_t tag;
  } line_t;

  line_t [WIN_COLS-1:0][BEAT_ROWS-1:0][SETS-1:0][MC_WAYS-1:0] line_q;
  line_t [WIN_COLS-1:0][BEAT_ROWS-1:0][SETS-1:0][MC_WAYS-1:0] line_d;

  function automatic mc_tag_t tag_of(input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot,
                                     input logic [LCOL_W-1:0] col, input logic [LROW_W-1:0] row);
    mc_tag_t tag;
    tag.ctx  = ctx;
    tag.slot = slot;
    tag.col  = TCOL_W'(col >> 3);
    tag.row  = TROW_W'(row >> 3);
    return tag;
  endfunction

  always_comb begin
    line_d = line_q;
    if (miss_valid && miss_ready_i) begin
      for (int c = 0; c < WIN_COLS; c++) begin
        for (int r = 0; r < BEAT_ROWS; r++) begin
          if (miss.miss[c][r]) begin
            line_d[c][r][SET_W'(set_index(SET_W, miss.ctx, miss.slot, miss.lcol[c], miss.lrow[r]))][
              miss.way[c][r]] = {1'b1, tag_of(miss.ctx, miss.slot, miss.lcol[c], miss.lrow[r])};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= line_d;
    end
  end

  // ==========================================================================
  // Lines of a looked-up window
  // ==========================================================================

  logic wq_out;
  logic line_ctx_ok;
  logic line_tag_ok;

  assign wq_out = wq_valid && wq_ready_i && (queue_used_q != 2'd2) && !wq.noop;

  always_comb begin
    line_ctx_ok = 1'b1;
    line_tag_ok = 1'b1;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        logic              late;
        logic  [SET_W-1:0] set;
        logic              way;
        line_t             line;
        late = (r >= BEAT_ROWS);
        set  = SET_W'(set_index(SET_W, wq.win.ctx, wq.win.slot, wq.win.lcol[c], wq.win.lrow[r]));
        way  = late ? wq.way_late[8*(r%8)+c] : wq.way_early[8*(r%8)+c];
        line = line_d[c][r%8][set][way];
        if (wq.win.col_new[c] && wq.win.row_new[r] && (late ? wq.lock_late : wq.lock_early)) begin
          if (!line.valid || (line.tag.ctx != wq.win.ctx)) begin
            line_ctx_ok = 1'b0;
          end
          if (!line.valid || (line.tag != tag_of(
              wq.win.ctx, wq.win.slot, wq.win.lcol[c], wq.win.lrow[r]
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

  // A hit never crosses contexts: every line that a window locks was last
  // filled for the window's own context, and for its own slot and position
  p_hit_ctx :
  assert property (@(posedge clk_i) !rst_ni || !wq_out || line_ctx_ok);
  p_hit_line :
  assert property (@(posedge clk_i) !rst_ni || !wq_out || line_tag_ok);

endmodule
