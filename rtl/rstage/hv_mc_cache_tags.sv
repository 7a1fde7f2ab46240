// ============================================================================
// hv_mc_cache_tags.sv : reference cache tag lookup and way select
// ============================================================================

`include "hv_assert.svh"

module hv_mc_cache_tags
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter  int unsigned SETS   = MC_SETS,
  localparam int unsigned ADDR_W = $clog2(SETS) + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [NUM_CTX-1:0] drain_i,
  input  logic [NUM_CTX-1:0] clear_i,
  output logic [NUM_CTX-1:0] busy_o,

  // Windows from the front
  input  logic    win_valid_i,
  output logic    win_ready_o,
  input  mc_win_t win_i,

  // Looked-up windows into the window queue
  output logic      wq_valid_o,
  input  logic      wq_ready_i,
  output mc_queue_t wq_o,

  // Misses to the fill issuer
  output logic                     miss_valid_o,
  input  logic                     miss_ready_i,
  output mc_miss_t                 miss_o,
  input  logic                     fill_idle_i,
  input  logic     [MC_MARK_W-1:0] fill_done_i,

  // Head of the window queue and its current block
  input  logic                                     head_valid_i,
  input  logic          [   CTX_W-1:0]             head_ctx_i,
  input  logic          [  SLOT_W-1:0]             head_slot_i,
  input  logic          [MC_BANKS-1:0]             head_way_early_i,
  input  logic          [MC_BANKS-1:0]             head_way_late_i,
  input  logic                                     head_pop_i,
  input  mc_blk_lines_t                            head_lines_i,
  output logic          [MC_BANKS-1:0]             head_touch_o,
  output logic          [MC_BANKS-1:0][ADDR_W-1:0] head_addr_o
);

  // ==========================================================================
  // Types and declarations
  // ==========================================================================

  // Line of a window that falls in one bank
  typedef struct packed {
    logic       touch;
    logic [1:0] col;
    logic [3:0] row;
  } bank_line_t;

  // Line of a block that falls in one bank
  typedef struct packed {
    logic       touch;
    logic       late;
    logic       col;
    logic [2:0] row;
  } block_line_t;

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned QCNT_W = $clog2(WQ_DEPTH + 1);

  // Read stage
  logic                                         lk_valid_q;
  logic                                         lk_late_q;
  mc_win_t                                      lk_q;
  logic                                         lk_advance;
  logic                                         lk_last;
  logic                                         entry_block;

  // Compare stage
  logic                                         cmp_valid_q;
  logic                                         cmp_late_q;
  logic                                         cmp_fresh_q;
  logic                                         cmp_dirty_q;
  mc_win_t                                      cmp_q;
  logic                                         cmp_advance;
  logic          [ MC_BANKS-1:0]                cmp_hit;
  logic          [ MC_BANKS-1:0]                cmp_hit_way;
  mc_tag_set_t   [ MC_BANKS-1:0]                cmp_tags;
  mc_tag_set_t   [ MC_BANKS-1:0]                cmp_tags_q;

  // Select stage
  logic                                         sel_valid_q;
  logic                                         sel_late_q;
  mc_win_t                                      sel_q;
  logic          [ MC_BANKS-1:0]                sel_hit_q;
  logic          [ MC_BANKS-1:0]                sel_way_q;
  mc_tag_set_t   [ MC_BANKS-1:0]                sel_tags_q;
  logic          [ MC_BANKS-1:0]                sel_touch;
  logic          [ MC_BANKS-1:0]                victim_way;
  logic          [ MC_BANKS-1:0]                victim_ok;
  logic          [ MC_BANKS-1:0]                way_now;
  logic          [ MC_BANKS-1:0]                tag_write;
  logic          [ MC_BANKS-1:0][    SET_W-1:0] sel_set;
  mc_tag_set_t   [ MC_BANKS-1:0]                write_tags;
  logic                                         sel_last;
  logic                                         sel_done;
  logic                                         beat_done;
  logic                                         sel_noop;
  logic                                         sel_inv;
  logic                                         sel_fits;
  logic                                         sel_any_miss;
  logic          [ WIN_COLS-1:0][BEAT_ROWS-1:0] sel_miss;
  logic          [ WIN_COLS-1:0][BEAT_ROWS-1:0] sel_way;
  logic          [BEAT_ROWS-1:0][   LROW_W-1:0] sel_rows;

  // Early beat of the window in the select, which the late beat must not
  // take as a victim
  logic                                         early_noop_q;
  logic          [ MC_BANKS-1:0]                early_touch_q;
  logic          [ MC_BANKS-1:0]                early_way_q;
  logic          [ MC_BANKS-1:0][    SET_W-1:0] early_set_q;

  // Window sequence numbers and miss beat marks
  logic          [ MC_SEQ_W-1:0]                tail_seq_q;
  logic          [ MC_SEQ_W-1:0]                head_seq_q;
  logic          [   QCNT_W-1:0]                queued_q;
  logic          [MC_MARK_W-1:0]                miss_mark_q;
  logic                                         wq_push;
  logic                                         miss_push;

  // Tag writes of the last cycle, which the RAM read of that cycle missed
  logic          [ MC_BANKS-1:0]                wr_bank_q;
  logic          [ MC_BANKS-1:0][    SET_W-1:0] wr_set_q;
  mc_tag_set_t   [ MC_BANKS-1:0]                wr_tags_q;

  // Sweep of the sets for a slot invalidation or drained contexts
  logic          [  NUM_CTX-1:0]                clear_pend;
  logic                                         sweep_on;
  logic                                         sweep_read;
  logic          [    SET_W-1:0]                sweep_set;
  logic                                         sweep_write;
  logic          [    SET_W-1:0]                sweep_wset;
  mc_sweep_key_t                                sweep_key;
  logic                                         entry_swept;
  logic          [ MC_BANKS-1:0]                inv_locked;
  logic          [ MC_BANKS-1:0]                sweep_fwd;
  logic          [ MC_BANKS-1:0]                cmp_swept;

  if (SETS < MC_SETS) begin : g_sets_check
    $error("hv_mc_cache_tags: the tag needs at least MC_SETS sets");
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [SET_W-1:0] set_of(
    input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot, input logic [LCOL_W-1:0] col,
    input logic [LROW_W-1:0] row);
    return SET_W'(set_index(SET_W, ctx, slot, col, row));
  endfunction

  // Line column bits that the set index holds are left out of the tag
  function automatic mc_tag_t tag_of(input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot,
                                     input logic [LCOL_W-1:0] col, input logic [LROW_W-1:0] row);
    mc_tag_t                      tag;
    logic    [TLINE_W+LCOL_W-1:0] col_high;
    col_high = (TLINE_W + LCOL_W)'(col) >> (SET_W + 2);
    tag.ctx  = ctx;
    tag.slot = slot;
    tag.line = TLINE_W'(col_high << (LROW_W - 4)) | TLINE_W'(row >> 4);
    return tag;
  endfunction

  // A line is held while a queued window touched it last
  function automatic logic queue_holds(input logic [MC_SEQ_W-1:0] seq,
                                       input logic [MC_SEQ_W-1:0] head,
                                       input logic [QCNT_W-1:0] queued);
    logic [MC_SEQ_W-1:0] offset;
    offset = seq - head;
    return (offset < MC_SEQ_W'(queued));
  endfunction

  // A beat of a window has at most one line in any bank. The early beat
  // takes window rows 0 to 7 and the late beat rows 8 to 10.
  function automatic bank_line_t line_in_bank(input mc_win_t win, input logic late,
                                              input logic [MC_BANK_W-1:0] bank);
    bank_line_t line;
    logic       col_found;
    logic       row_found;
    col_found = 1'b0;
    row_found = 1'b0;
    line      = '0;
    for (int c = 0; c < WIN_COLS; c++) begin
      if (win.col_new[c] && win.lcol[c][2:0] == bank[2:0]) begin
        col_found = 1'b1;
        line.col  = 2'(c);
      end
    end
    for (int r = 0; r < WIN_ROWS; r++) begin
      if (win.row_new[r] && ((r >= BEAT_ROWS) == late) && win.lrow[r][2:0] == bank[5:3]) begin
        row_found = 1'b1;
        line.row  = 4'(r);
      end
    end
    line.touch = col_found && row_found;
    return line;
  endfunction

  // Block lines are distinct in their banks, and a clamped repeat names the
  // same line as its neighbour
  function automatic block_line_t block_in_bank(input mc_blk_lines_t bl,
                                                input logic [MC_BANK_W-1:0] bank);
    block_line_t line;
    logic        col_found;
    logic        row_found;
    col_found = 1'b0;
    row_found = 1'b0;
    line      = '0;
    for (int c = 0; c < BLK_COLS; c++) begin
      if (bl.lcol[c][2:0] == bank[2:0]) begin
        col_found = 1'b1;
        line.col  = c[0];
      end
    end
    for (int r = 0; r < BLK_ROWS; r++) begin
      if (bl.lrow[r][2:0] == bank[5:3]) begin
        row_found = 1'b1;
        line.late = line.late || bl.row_late[r];
        line.row  = 3'(r);
      end
    end
    line.touch = col_found && row_found;
    return line;
  endfunction

  // ==========================================================================
  // Read stage
  // ==========================================================================

  // Records of other slots and contexts go on during a sweep. No record
  // enters behind an invalidation that has not reached the select, and no
  // record of the swept slot or of a drained context enters before its
  // sweep ends.
  assign entry_swept = sweep_on && sweep_hits(sweep_key, 1'b1, win_i.ctx, win_i.slot);
  assign entry_block = clear_pend[win_i.ctx] || entry_swept ||
                       (lk_valid_q && lk_q.kind == WK_INVALIDATE) ||
                       (cmp_valid_q && cmp_q.kind == WK_INVALIDATE) ||
                       (sel_valid_q && sel_q.kind == WK_INVALIDATE);

  // The tag RAM of every bank is read here. The stage holds a window for
  // its early and late beat.
  assign lk_advance = lk_valid_q && (!cmp_valid_q || cmp_advance);
  assign lk_last = lk_late_q || (lk_q.kind != WK_WINDOW) || !lk_q.two_beats;
  assign win_ready_o = (!lk_valid_q || (lk_advance && lk_last)) && !entry_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_late_q  <= 1'b0;
    end else if (win_ready_o) begin
      lk_valid_q <= win_valid_i;
      lk_late_q  <= 1'b0;
    end else if (lk_advance) begin
      lk_valid_q <= !lk_last;
      lk_late_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i && win_ready_o) begin
      lk_q <= win_i;
    end
  end

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  assign cmp_advance = cmp_valid_q && (!sel_valid_q || sel_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_late_q  <= 1'b0;
      cmp_fresh_q <= 1'b0;
      cmp_dirty_q <= 1'b0;
    end else begin
      cmp_fresh_q <= lk_advance;
      cmp_dirty_q <= lk_advance && sweep_on;
      if (lk_advance) begin
        cmp_valid_q <= 1'b1;
        cmp_late_q  <= lk_late_q;
      end else if (cmp_advance) begin
        cmp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_advance) begin
      cmp_q <= lk_q;
    end
  end

  // A beat that waits here keeps its forwarded tags in a register, because
  // the RAM output is only current in the cycle after the read
  always_ff @(posedge clk_i) begin
    if (cmp_valid_q) begin
      cmp_tags_q <= cmp_tags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_late_q  <= 1'b0;
    end else if (!sel_valid_q || sel_done) begin
      sel_valid_q <= cmp_advance;
      sel_late_q  <= cmp_late_q;
    end
  end

  // A word that waits in the select during a sweep loses the swept lines,
  // so that its write does not bring them back
  always_ff @(posedge clk_i) begin
    if (cmp_advance) begin
      sel_q      <= cmp_q;
      sel_hit_q  <= cmp_hit;
      sel_way_q  <= cmp_hit_way;
      sel_tags_q <= cmp_tags;
    end else if (sel_valid_q && sweep_on) begin
      for (int b = 0; b < MC_BANKS; b++) begin
        sel_tags_q[b] <= sweep_clean(sweep_key, sel_tags_q[b]);
      end
    end
  end

  // ==========================================================================
  // Way select and victim
  // ==========================================================================

  assign sel_inv  = (sel_q.kind == WK_INVALIDATE);
  assign sel_noop = (sel_q.kind == WK_NOOP) || drain_i[sel_q.ctx];
  assign sel_last = sel_late_q || (sel_q.kind != WK_WINDOW) || !sel_q.two_beats;

  always_comb begin
    sel_fits     = 1'b1;
    sel_any_miss = 1'b0;
    for (int b = 0; b < MC_BANKS; b++) begin
      if (sel_touch[b] && !sel_hit_q[b]) begin
        sel_any_miss = 1'b1;
        if (!victim_ok[b]) begin
          sel_fits = 1'b0;
        end
      end
    end
  end

  // Rows of the beat for the fill issuer, the late beat padded with its
  // last row
  always_comb begin
    int                   index;
    logic [MC_BANK_W-1:0] bank;
    for (int r = 0; r < BEAT_ROWS; r++) begin
      index = sel_late_q ? BEAT_ROWS + r : r;
      if (index >= WIN_ROWS) begin
        index = WIN_ROWS - 1;
      end
      sel_rows[r] = sel_q.lrow[index];
      for (int c = 0; c < WIN_COLS; c++) begin
        bank = bank_of(sel_q.lcol[c], sel_q.lrow[index]);
        sel_way[c][r] = way_now[bank];
        sel_miss[c][r] = sel_q.col_new[c] && sel_q.row_new[index] &&
                         ((sel_late_q ? BEAT_ROWS + r : r) < WIN_ROWS) && !sel_hit_q[bank];
      end
    end
  end

  // The invalidation notes its sweep and leaves, one sweep at a time. A
  // beat waits in the cycle of a sweep write, which owns the write port.
  always_comb begin
    sel_done = 1'b0;
    if (sel_valid_q) begin
      if (sel_inv) begin
        sel_done = !sweep_on;
      end else if (sel_noop) begin
        sel_done = !sel_last || wq_ready_i;
      end else begin
        sel_done = (!sel_last || wq_ready_i) && sel_fits && (!sel_any_miss || miss_ready_i) &&
                   !sweep_write;
      end
    end
  end

  assign beat_done  = sel_valid_q && !sel_inv && sel_done;
  assign wq_valid_o = beat_done && sel_last;
  assign wq_push    = wq_valid_o && wq_ready_i;
  assign miss_push  = miss_valid_o && miss_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_noop_q  <= 1'b0;
      early_touch_q <= '0;
      early_way_q   <= '0;
    end else if (beat_done && !sel_last) begin
      early_noop_q  <= sel_noop;
      early_touch_q <= sel_noop ? '0 : sel_touch;
      early_way_q   <= way_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_done && !sel_last) begin
      early_set_q <= sel_set;
    end
  end

  // Both beats of a window carry the sequence number of the window, and
  // the queued windows hold the numbers from the head up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_seq_q  <= '0;
      head_seq_q  <= '0;
      queued_q    <= '0;
      miss_mark_q <= '0;
    end else begin
      if (wq_push) begin
        tail_seq_q <= tail_seq_q + MC_SEQ_W'(1);
      end
      if (head_pop_i) begin
        head_seq_q <= head_seq_q + MC_SEQ_W'(1);
      end
      queued_q <= queued_q + QCNT_W'(wq_push) - QCNT_W'(head_pop_i);
      if (miss_push) begin
        miss_mark_q <= miss_mark_q + MC_MARK_W'(1);
      end
    end
  end

  always_comb begin
    wq_o.win  = sel_q;
    wq_o.mark = miss_mark_q + MC_MARK_W'(miss_push);
    if (sel_late_q) begin
      wq_o.noop      = sel_noop || early_noop_q;
      wq_o.way_early = early_way_q;
      wq_o.way_late  = way_now;
    end else begin
      wq_o.noop      = sel_noop;
      wq_o.way_early = way_now;
      wq_o.way_late  = '0;
    end
  end

  assign miss_valid_o       = beat_done && !sel_noop && sel_any_miss;
  assign miss_o.ctx         = sel_q.ctx;
  assign miss_o.slot        = sel_q.slot;
  assign miss_o.luma_base   = sel_q.luma_base;
  assign miss_o.chroma_base = sel_q.chroma_base;
  assign miss_o.width_mbs   = sel_q.width_mbs;
  assign miss_o.lcol        = sel_q.lcol;
  assign miss_o.lrow        = sel_rows;
  assign miss_o.miss        = sel_miss;
  assign miss_o.way         = sel_way;

  // ==========================================================================
  // Sweep
  // ==========================================================================

  hv_mc_cache_sweep #(
    .SETS(SETS)
  ) u_sweep (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .clear_pend_o   (clear_pend),
    .inv_valid_i    (sel_valid_q && sel_inv),
    .inv_ctx_i      (sel_q.ctx),
    .inv_slot_i     (sel_q.slot),
    .lookup_busy_i  (lk_valid_q || cmp_valid_q),
    .compare_dirty_i(cmp_valid_q && cmp_dirty_q),
    .miss_mark_i    (miss_mark_q),
    .fill_done_i    (fill_done_i),
    .on_o           (sweep_on),
    .read_o         (sweep_read),
    .read_set_o     (sweep_set),
    .write_o        (sweep_write),
    .write_set_o    (sweep_wset),
    .key_o          (sweep_key)
  );

  // ==========================================================================
  // Banks: tag RAM, compare and victim
  // ==========================================================================

  for (genvar b = 0; b < MC_BANKS; b++) begin : g_bank
    bank_line_t                 lk_line;
    bank_line_t                 cmp_line;
    bank_line_t                 sel_line;
    block_line_t                head_line;
    logic        [   SET_W-1:0] lk_set;
    logic        [   SET_W-1:0] cmp_set;
    logic        [   SET_W-1:0] head_set;
    mc_tag_t                    cmp_tag;
    mc_tag_t                    sel_tag;
    mc_tag_set_t                tag_rdata;
    mc_tag_set_t                stored;
    mc_tag_set_t                swept_read;
    logic                       hit_swept;
    mc_tag_set_t                swept;
    mc_tag_set_t                ram_wdata;
    logic        [ MC_WAYS-1:0] match;
    logic        [ MC_WAYS-1:0] free;
    logic        [MC_SEQ_W-1:0] seq_gap;
    logic                       older;
    logic        [ MC_WAYS-1:0] locked_cleared;

    // Tag RAM, shared by the lookup and the sweep
    assign lk_line = line_in_bank(lk_q, lk_late_q, MC_BANK_W'(b));
    assign lk_set  = set_of(lk_q.ctx, lk_q.slot, lk_q.lcol[lk_line.col], lk_q.lrow[lk_line.row]);

    hv_ram_1r1w #(
      .WIDTH($bits(mc_tag_set_t)),
      .DEPTH(SETS)
    ) u_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (tag_write[b] || sweep_write),
      .waddr_i(sweep_write ? sweep_wset : sel_set[b]),
      .wdata_i(ram_wdata),
      .re_i   (sweep_read || (lk_advance && lk_line.touch)),
      .raddr_i(sweep_read ? sweep_set : lk_set),
      .rdata_o(tag_rdata)
    );

    assign ram_wdata = sweep_write ? swept : write_tags[b];

    // The sweep clears the valid bit of matching lines and keeps their
    // sequence numbers. Its word takes the select write of the read cycle,
    // which the RAM read missed.
    always_comb begin
      swept_read   = tag_rdata;
      sweep_fwd[b] = 1'b0;
      if (wr_bank_q[b] && wr_set_q[b] == sweep_wset) begin
        swept_read   = wr_tags_q[b];
        sweep_fwd[b] = sweep_write;
      end
      swept          = sweep_clean(sweep_key, swept_read);
      locked_cleared = '0;
      for (int w = 0; w < MC_WAYS; w++) begin
        if (sweep_hits(
            sweep_key, swept_read[w].valid, swept_read[w].tag.ctx, swept_read[w].tag.slot
          )) begin
          locked_cleared[w] = queue_holds(swept_read[w].seq, head_seq_q, queued_q);
        end
      end
    end

    assign inv_locked[b] = sweep_write && !sweep_key.drain && (locked_cleared != '0);

    // Compare with the writes that the RAM read has not seen
    assign cmp_line = line_in_bank(cmp_q, cmp_late_q, MC_BANK_W'(b));
    assign cmp_set = set_of(
      cmp_q.ctx, cmp_q.slot, cmp_q.lcol[cmp_line.col], cmp_q.lrow[cmp_line.row]
    );
    assign cmp_tag = tag_of(
      cmp_q.ctx, cmp_q.slot, cmp_q.lcol[cmp_line.col], cmp_q.lrow[cmp_line.row]
    );

    always_comb begin
      stored = cmp_fresh_q ? tag_rdata : cmp_tags_q[b];
      if (wr_bank_q[b] && wr_set_q[b] == cmp_set) begin
        stored = wr_tags_q[b];
      end
      if (tag_write[b] && sel_set[b] == cmp_set) begin
        stored = write_tags[b];
      end
      cmp_swept[b] = 1'b0;
      if (sweep_on || cmp_dirty_q) begin
        cmp_swept[b] = cmp_valid_q && (sweep_clean(sweep_key, stored) != stored);
        stored       = sweep_clean(sweep_key, stored);
      end
    end

    for (genvar w = 0; w < MC_WAYS; w++) begin : g_way
      assign match[w] = stored[w].valid && (stored[w].tag == cmp_tag);
    end

    assign cmp_tags[b] = stored;
    assign cmp_hit[b] = cmp_line.touch && (match != '0);
    assign cmp_hit_way[b] = match[1];

    // Victim: an invalid way first, then the way touched longer ago, and
    // never a way that a queued window or the early beat holds
    assign sel_line = line_in_bank(sel_q, sel_late_q, MC_BANK_W'(b));
    assign sel_set[b] = set_of(
      sel_q.ctx, sel_q.slot, sel_q.lcol[sel_line.col], sel_q.lrow[sel_line.row]
    );
    assign sel_tag = tag_of(
      sel_q.ctx, sel_q.slot, sel_q.lcol[sel_line.col], sel_q.lrow[sel_line.row]
    );
    assign sel_touch[b] = sel_line.touch;

    for (genvar w = 0; w < MC_WAYS; w++) begin : g_free
      assign free[w] = !queue_holds(
        sel_tags_q[b][w].seq, head_seq_q, queued_q
      ) &&
        !(sel_late_q && early_touch_q[b] && early_set_q[b] == sel_set[b] && early_way_q[b] == w[0]);
    end

    assign seq_gap = sel_tags_q[b][1].seq - sel_tags_q[b][0].seq;
    assign older   = seq_gap[MC_SEQ_W-1];

    always_comb begin
      victim_ok[b] = 1'b1;
      if (!sel_line.touch) begin
        victim_way[b] = 1'b0;
      end else if (free[0] && !sel_tags_q[b][0].valid) begin
        victim_way[b] = 1'b0;
      end else if (free[1] && !sel_tags_q[b][1].valid) begin
        victim_way[b] = 1'b1;
      end else if (free[older]) begin
        victim_way[b] = older;
      end else if (free[!older]) begin
        victim_way[b] = !older;
      end else begin
        victim_way[b] = 1'b0;
        victim_ok[b]  = 1'b0;
      end
    end

    assign way_now[b]   = sel_hit_q[b] ? sel_way_q[b] : victim_way[b];

    // Every beat writes the word of its set: the tag of a miss and the
    // sequence number of the window
    assign tag_write[b] = beat_done && !sel_noop && sel_line.touch;

    always_comb begin
      write_tags[b]                   = sel_tags_q[b];
      write_tags[b][way_now[b]].valid = 1'b1;
      write_tags[b][way_now[b]].seq   = tail_seq_q;
      write_tags[b][way_now[b]].tag   = sel_tag;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_bank_q[b] <= 1'b0;
      end else begin
        wr_bank_q[b] <= tag_write[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (tag_write[b]) begin
        wr_set_q[b]  <= sel_set[b];
        wr_tags_q[b] <= write_tags[b];
      end
    end

    // Line of the head block in this bank
    assign head_line = block_in_bank(head_lines_i, MC_BANK_W'(b));
    assign head_set = set_of(
      head_ctx_i, head_slot_i, head_lines_i.lcol[head_line.col], head_lines_i.lrow[head_line.row]
    );
    assign head_touch_o[b] = head_line.touch;
    assign head_addr_o[b] = {head_set, head_line.late ? head_way_late_i[b] : head_way_early_i[b]};

    // A registered hit still names its line when the beat is selected
    `HV_ASSERT(a_hit_current,
               !(sel_valid_q && !sel_inv && !sel_noop && sel_hit_q[b]) ||
               (sel_tags_q[b][sel_way_q[b]].valid &&
                sel_tags_q[b][sel_way_q[b]].tag == sel_tag))

    // The sweep takes each RAM port only when the lookup leaves it free
    `HV_ASSERT(a_sweep_read_port, !(sweep_read && lk_advance))
    `HV_ASSERT(a_sweep_write_port, !(sweep_write && tag_write[b]))

    // No beat hits a line of the running sweep
    assign hit_swept = sweep_hits(
      sweep_key,
      sel_tags_q[b][sel_way_q[b]].valid,
      sel_tags_q[b][sel_way_q[b]].tag.ctx,
      sel_tags_q[b][sel_way_q[b]].tag.slot
    );

    `HV_ASSERT(a_no_swept_hit,
               !(sel_valid_q && !sel_inv && !sel_noop && sel_hit_q[b] && sweep_on && hit_swept))
  end

  // ==========================================================================
  // Busy and assertions
  // ==========================================================================

  always_comb begin
    busy_o = '0;
    if (lk_valid_q) begin
      busy_o[lk_q.ctx] = 1'b1;
    end
    if (cmp_valid_q) begin
      busy_o[cmp_q.ctx] = 1'b1;
    end
    if (sel_valid_q) begin
      busy_o[sel_q.ctx] = 1'b1;
    end
  end

  `HV_ASSERT(a_oldest_fits,
             !(sel_valid_q && !sel_inv && !sel_noop && !head_valid_i && fill_idle_i && !sel_fits))
  `HV_ASSERT(a_queue_count, queued_q <= QCNT_W'(WQ_DEPTH))
  `HV_ASSERT(a_queue_empty, (queued_q == '0) == (head_seq_q == tail_seq_q))
  `HV_ASSERT(a_no_pop_empty, !head_pop_i || head_valid_i)
  `HV_ASSERT_KNOWN(a_lk_valid_known, lk_valid_q)
  `HV_ASSERT_KNOWN(a_cmp_valid_known, cmp_valid_q)
  `HV_ASSERT_KNOWN(a_sel_valid_known, sel_valid_q)
  `HV_COVER(c_lookup_stall, sel_valid_q && !sel_inv && !sel_noop && !sel_fits)
  `HV_COVER(c_two_beats, beat_done && sel_late_q)
  `HV_COVER(c_lookup_beside_sweep, beat_done && sweep_on)
  `HV_COVER(c_sweep_forward, sweep_fwd != '0)
  `HV_COVER(c_compare_swept, cmp_swept != '0)
  `HV_COVER(c_invalidate_locked, inv_locked != '0)
  `HV_COVER(c_compare_forward, cmp_valid_q && (tag_write & wr_bank_q) != '0)

endmodule
