// ============================================================================
// hv_mc_tags_formal.sv : formal harness of the reference cache lookup
// ============================================================================

module hv_mc_tags_formal
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter  int unsigned SETS  = MC_SETS,
  localparam int unsigned SET_W = $clog2(SETS)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [NUM_CTX-1:0] drain_i,
  input logic [NUM_CTX-1:0] clear_i,

  input logic                win_valid_i,
  input logic [         1:0] win_kind_i,
  input logic [   CTX_W-1:0] win_ctx_i,
  input logic                win_slot_i,
  input logic                win_far_i,
  input logic [WIN_COLS-1:0] win_col_new_i,
  input logic [         2:0] win_rows_i,

  input logic miss_ready_i,
  input logic fill_step_i,
  input logic wq_ready_i,
  input logic head_pop_i
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int unsigned GEN_W = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned QUEUE = 2;
  localparam int unsigned ENTRY = 4;

  // Line of the reference: the window that last took the way by a miss
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic             slot;
    logic             late;
    logic [GEN_W-1:0] gen;
  } line_t;

  // Queued window as the harness keeps it
  typedef struct packed {
    mc_queue_t        entry;
    logic [GEN_W-1:0] gen;
  } queued_t;

  mc_win_t                                                          win;
  logic                                                             win_ready;
  logic                                                             win_take;
  logic                                                             wq_valid;
  logic                                                             wq_take;
  mc_queue_t                                                        wq;
  logic                                                             miss_valid;
  logic                                                             miss_ready;
  logic                                                             miss_take;
  mc_miss_t                                                         miss;
  logic      [  NUM_CTX-1:0]                                        busy;

  logic      [MC_MARK_W-1:0]                                        pushed_q;
  logic      [MC_MARK_W-1:0]                                        done_q;
  logic      [MC_MARK_W-1:0]                                        head_gap;
  logic                                                             fill_idle;

  queued_t   [    QUEUE-1:0]                                        queue_q;
  logic      [          1:0]                                        queue_used_q;
  logic                                                             head_valid;
  logic                                                             head_pop;

  logic      [  NUM_CTX-1:0][    SLOTS-1:0][GEN_W-1:0]              gen_q;
  logic      [    ENTRY-1:0][    GEN_W-1:0]                         entry_gen_q;
  logic      [          2:0]                                        entry_used_q;
  logic      [  NUM_CTX-1:0]                                        clear_q;

  line_t     [ WIN_COLS-1:0][BEAT_ROWS-1:0][ SETS-1:0][MC_WAYS-1:0] line_q;
  line_t     [ WIN_COLS-1:0][BEAT_ROWS-1:0][ SETS-1:0][MC_WAYS-1:0] line_d;

  // ==========================================================================
  // Unit
  // ==========================================================================

  hv_mc_cache_tags #(
    .SETS(SETS)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .drain_i         (drain_i),
    .clear_i         (clear_i),
    .busy_o          (busy),
    .win_valid_i     (win_valid_i),
    .win_ready_o     (win_ready),
    .win_i           (win),
    .wq_valid_o      (wq_valid),
    .wq_ready_i      (wq_ready_i && (queue_used_q != 2'(QUEUE))),
    .wq_o            (wq),
    .miss_valid_o    (miss_valid),
    .miss_ready_i    (miss_ready),
    .miss_o          (miss),
    .fill_idle_i     (fill_idle),
    .fill_done_i     (done_q),
    .head_valid_i    (head_valid),
    .head_ctx_i      (queue_q[0].entry.win.ctx),
    .head_slot_i     (queue_q[0].entry.win.slot),
    .head_way_early_i(queue_q[0].entry.way_early),
    .head_way_late_i (queue_q[0].entry.way_late),
    .head_pop_i      (head_pop),
    .head_lines_i    ('0),
    .head_touch_o    (),
    .head_addr_o     ()
  );

  assign win_take   = win_valid_i && win_ready;
  assign wq_take    = wq_valid && wq_ready_i && (queue_used_q != 2'(QUEUE));
  assign miss_take  = miss_valid && miss_ready;

  // Fewer miss beats in flight than half the mark range, as the fill table
  // keeps them in the design
  assign miss_ready = miss_ready_i && (MC_MARK_W'(pushed_q - done_q) < MC_MARK_W'(3));

  // ==========================================================================
  // Reset in the first cycle and the inputs of the unit
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (win_kind_i != 2'd3);
  end

  // Windows of two contexts and two slots at the first line columns of
  // either set. A window takes line rows 0 and 1 in its early beat and row
  // 8, in the bank of row 0, in its late beat, so that every window meets
  // the lines of every other one.
  always_comb begin
    win            = '0;
    win.kind       = mc_win_kind_e'(win_kind_i);
    win.ctx        = win_ctx_i;
    win.slot       = SLOT_W'(win_slot_i);
    win.col_new    = win_col_new_i;
    win.row_new[0] = win_rows_i[0];
    win.row_new[1] = win_rows_i[1];
    win.row_new[8] = win_rows_i[2];
    win.two_beats  = win_rows_i[2];
    for (int c = 0; c < WIN_COLS; c++) begin
      win.lcol[c] = LCOL_W'({win_far_i, 3'(c)});
    end
    for (int r = 0; r < WIN_ROWS; r++) begin
      win.lrow[r] = LROW_W'(r);
    end
  end

  // A context is cleared only when it drains and nothing of it is left in
  // the lookup, the queue or the fills, as hv_mc clears it
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic queued;
      queued = 1'b0;
      for (int q = 0; q < QUEUE; q++) begin
        if (2'(q) < queue_used_q && queue_q[q].entry.win.ctx == CTX_W'(c)) begin
          queued = 1'b1;
        end
      end
      if (clear_i[c]) begin
        assume (drain_i[c] && !busy[c] && !queued && fill_idle);
      end
    end
  end

  // ==========================================================================
  // Fills and window queue
  // ==========================================================================

  // Miss beats finish in order, one a cycle at most, as the issuer counts
  // them
  assign fill_idle = (done_q == pushed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      done_q   <= '0;
    end else begin
      pushed_q <= pushed_q + MC_MARK_W'(miss_take);
      if (fill_step_i && !fill_idle) begin
        done_q <= done_q + MC_MARK_W'(1);
      end
    end
  end

  // The head is read once every miss beat up to its mark is back
  assign head_valid = (queue_used_q != '0);
  assign head_gap   = queue_q[0].entry.mark - done_q;
  assign head_pop   = head_pop_i && head_valid && ((head_gap == '0) || head_gap[MC_MARK_W-1]);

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
      queue_q[(queue_used_q==2'd2||(queue_used_q==2'd1&&!head_pop))?1 : 0] <= '{
        entry: wq,
        gen: entry_gen_q[0]
      };
    end
  end

  // ==========================================================================
  // Picture generations
  // ==========================================================================

  // An invalidation starts a new picture of its slot and a cleared context
  // a new tenant. Every window takes the generation of its slot when it
  // enters, and the entries leave in order when the windows are queued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q        <= '0;
      entry_used_q <= '0;
      clear_q      <= '0;
    end else begin
      clear_q <= clear_i;
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if ((win_take && win.kind == WK_INVALIDATE && win_ctx_i == CTX_W'(c) &&
               win_slot_i == s[0]) || (clear_i[c] && !clear_q[c])) begin
            gen_q[c][s] <= gen_q[c][s] + GEN_W'(1);
          end
        end
      end
      entry_used_q <= entry_used_q + 3'(win_take && win.kind != WK_INVALIDATE) - 3'(wq_take);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [ENTRY-1:0][GEN_W-1:0] entries;
    logic [      2:0]            used;
    entries = entry_gen_q;
    used    = entry_used_q;
    if (wq_take) begin
      for (int e = 0; e < ENTRY - 1; e++) begin
        entries[e] = entries[e+1];
      end
      used = used - 3'd1;
    end
    if (win_take && win.kind != WK_INVALIDATE) begin
      entries[used[1:0]] = gen_q[win_ctx_i][win_slot_i];
    end
    entry_gen_q <= entries;
  end

  // ==========================================================================
  // Reference lines
  // ==========================================================================

  // Window line (c, r) sits in bank {r[2:0], c[2:0]} at every position that
  // the harness allows, and the late rows 8 to 10 share the banks of rows 0
  // to 2, so lines are kept by column and row of the beat.
  always_comb begin
    line_d = line_q;
    if (miss_take) begin
      for (int c = 0; c < WIN_COLS; c++) begin
        for (int r = 0; r < BEAT_ROWS; r++) begin
          if (miss.miss[c][r]) begin
            line_d[c][r][SET_W'(set_index(
              SET_W, miss.ctx, miss.slot, miss.lcol[c], miss.lrow[r]
            ))][miss.way[c][r]] =
            '{
              valid: 1'b1,
              ctx: miss.ctx,
              slot: miss.slot[0],
              late: miss.lrow[r][3],
              gen: entry_gen_q[0]
            };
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
  // Lines of a queued window
  // ==========================================================================

  logic line_ctx_ok;
  logic line_tag_ok;
  logic victim_free;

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
        if (wq.win.col_new[c] && wq.win.row_new[r]) begin
          if (!line.valid || line.ctx != wq.win.ctx) begin
            line_ctx_ok = 1'b0;
          end
          if (!line.valid || line.ctx != wq.win.ctx || line.slot != wq.win.slot[0] ||
              line.late != late || line.gen != entry_gen_q[0]) begin
            line_tag_ok = 1'b0;
          end
        end
      end
    end
  end

  // A miss never takes a way that a queued window reads. Every line of the
  // harness at column c and row r falls in the bank of (c, r mod 8).
  always_comb begin
    victim_free = 1'b1;
    for (int q = 0; q < QUEUE; q++) begin
      for (int c = 0; c < WIN_COLS; c++) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          logic      late;
          logic      way;
          mc_queue_t held;
          held = queue_q[q].entry;
          late = (r >= BEAT_ROWS);
          way  = late ? held.way_late[8*(r%8)+c] : held.way_early[8*(r%8)+c];
          if (2'(q) < queue_used_q && !held.noop && held.win.col_new[c] && held.win.row_new[r] &&
              miss_take && miss.miss[c][r%8] && miss.way[c][r%8] == way &&
              set_index(
              SET_W, miss.ctx, miss.slot, miss.lcol[c], miss.lrow[r%8]
            ) == set_index(
              SET_W, held.win.ctx, held.win.slot, held.win.lcol[c], held.win.lrow[r]
            )) begin
            victim_free = 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A hit never crosses contexts: every line of a queued window was last
  // filled for the window's own context, and for its own slot, position
  // and picture, so a swept line is never hit again
  p_hit_ctx :
  assert property (@(posedge clk_i) !rst_ni || !(wq_take && !wq.noop) || line_ctx_ok);
  p_hit_line :
  assert property (@(posedge clk_i) !rst_ni || !(wq_take && !wq.noop) || line_tag_ok);
  p_victim_free :
  assert property (@(posedge clk_i) !rst_ni || victim_free);

endmodule
