// ============================================================================
// hv_mc_cache.sv : context-tagged reference cache with lookahead fills
// ============================================================================

`include "hv_assert.svh"

module hv_mc_cache
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter int unsigned CREDITS = 8,
  parameter int unsigned SETS    = MC_SETS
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

  // Memory read client RD_MC
  output logic     mem_req_valid_o,
  input  logic     mem_req_ready_i,
  output mem_req_t mem_req_o,
  input  logic     mem_rsp_valid_i,
  output logic     mem_rsp_ready_o,
  input  mem_rsp_t mem_rsp_i,

  // Window samples to interpolation, one credit per window
  output logic                                           smp_valid_o,
  output logic     [  WIN_LUMA-1:0][  WIN_LUMA-1:0][7:0] smp_luma_o,
  output logic     [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cb_o,
  output logic     [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cr_o,
  output logic     [           1:0]                      smp_frac_x_o,
  output logic     [           1:0]                      smp_frac_y_o,
  output logic     [           2:0]                      smp_cfrac_x_o,
  output logic     [           2:0]                      smp_cfrac_y_o,
  output mc_side_t                                       smp_side_o,
  input  logic     [           1:0]                      credit_i
);

  // ==========================================================================
  // Types and declarations
  // ==========================================================================

  typedef struct packed {
    mc_win_t                           win;
    logic                              noop;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0] way;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0] primary;
  } wq_entry_t;

  // Line of a window that falls in one bank
  typedef struct packed {
    logic       touch;
    logic       col;
    logic [2:0] row;
  } bank_line_t;

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned DEPTH = SETS * MC_WAYS;
  localparam int unsigned ADDR_W = SET_W + 1;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned CNT_W = 5;

  // Tag store, each bank reading only its own slice
  mc_tag_t   [    MC_BANKS-1:0][    SETS-1:0][MC_WAYS-1:0]                tag_q;
  logic      [    MC_BANKS-1:0][    SETS-1:0][MC_WAYS-1:0]                valid_q;
  logic      [    MC_BANKS-1:0][    SETS-1:0][MC_WAYS-1:0]                pend_luma_q;
  logic      [    MC_BANKS-1:0][    SETS-1:0][MC_WAYS-1:0]                pend_chroma_q;
  logic      [    MC_BANKS-1:0][    SETS-1:0][MC_WAYS-1:0][MC_LOCK_W-1:0] lock_q;
  logic      [    MC_BANKS-1:0][    SETS-1:0]                             lru_q;

  // Compare stage
  logic                                                                   lk_valid_q;
  mc_win_t                                                                lk_q;
  logic                                                                   lk_advance;
  logic                                                                   tag_write;
  logic      [    MC_BANKS-1:0]                                           lk_hit;
  logic      [    MC_BANKS-1:0]                                           lk_hit_way;

  // Select stage
  logic                                                                   sel_valid_q;
  mc_win_t                                                                sel_q;
  logic      [    MC_BANKS-1:0]                                           cmp_hit_q;
  logic      [    MC_BANKS-1:0]                                           cmp_way_q;
  logic      [    MC_BANKS-1:0]                                           victim_way;
  logic      [    MC_BANKS-1:0]                                           victim_ok;
  logic      [    MC_BANKS-1:0]                                           inv_locked;
  logic                                                                   sel_done;
  logic                                                                   sel_noop;
  logic                                                                   sel_inv;
  logic                                                                   sel_fits;
  logic                                                                   sel_any_miss;
  logic                                                                   inv_done;
  logic      [    WIN_COLS-1:0][WIN_ROWS-1:0]                             sel_primary;
  logic      [    WIN_COLS-1:0][WIN_ROWS-1:0]                             sel_way;
  logic      [    WIN_COLS-1:0][WIN_ROWS-1:0]                             sel_miss;

  // Window queue
  logic                                                                   wq_push;
  logic                                                                   wq_in_ready;
  wq_entry_t                                                              wq_in;
  logic                                                                   wq_out_valid;
  logic                                                                   wq_pop;
  wq_entry_t                                                              wq_out;
  logic                                                                   head_ready;
  logic      [    MC_BANKS-1:0]                                           head_pending;

  // Misses and fills
  logic                                                                   miss_push;
  logic                                                                   miss_in_ready;
  mc_miss_t                                                               miss_in;
  logic                                                                   miss_valid;
  logic                                                                   miss_pop;
  mc_miss_t                                                               miss_out;
  logic      [             2:0]                                           issue_step_q;
  logic                                                                   fill_free_any;
  logic      [  FILL_IDX_W-1:0]                                           fill_free_idx;
  logic      [FILL_ENTRIES-1:0]                                           fill_busy_q;
  mc_fill_t  [FILL_ENTRIES-1:0]                                           fill_q;
  logic      [FILL_ENTRIES-1:0][         2:0]                             fill_beat_q;
  logic                                                                   issue_now;
  logic      [             7:0]                                           step_pending;
  logic      [             2:0]                                           cur_step;
  logic                                                                   step_more;
  mc_fill_t                                                               step_fill;
  mem_req_t                                                               step_req;
  logic                                                                   req_valid_q;
  mem_req_t                                                               req_q;

  // Per-context counts of windows and misses inside
  logic      [     NUM_CTX-1:0][   CNT_W-1:0]                             ctx_cnt_q;

  // Interpolation read and gather
  logic      [    CREDIT_W-1:0]                                           credit_q;
  logic                                                                   rd_issue;
  logic                                                                   rd_valid_q;
  wq_entry_t                                                              rd_q;
  logic                                                                   ga_valid_q;
  wq_entry_t                                                              ga_q;
  logic      [    WIN_COLS-1:0][WIN_ROWS-1:0][      127:0]                ga_luma_q;
  logic      [    WIN_COLS-1:0][WIN_ROWS-1:0][       63:0]                ga_chroma_q;
  logic      [    MC_BANKS-1:0]                                           ram_re;
  logic      [    MC_BANKS-1:0][  ADDR_W-1:0]                             ram_raddr;
  logic      [    MC_BANKS-1:0][       127:0]                             luma_rdata;
  logic      [    MC_BANKS-1:0][        63:0]                             chroma_rdata;

  // Fill writes
  logic      [    MC_BANKS-1:0]                                           luma_we;
  logic      [    MC_BANKS-1:0]                                           chroma_we;
  logic      [    MC_BANKS-1:0][  ADDR_W-1:0]                             luma_waddr;
  logic      [    MC_BANKS-1:0][  ADDR_W-1:0]                             chroma_waddr;
  logic      [    MC_BANKS-1:0][        63:0]                             chroma_wdata;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Set bits alternate between line column and line row above the bank
  // bits. Context and slot are folded in, column positions first, so that
  // the references of a small picture spread over every set.
  function automatic logic [SET_W-1:0] set_of(
    input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot, input logic [LCOL_W-1:0] col,
    input logic [LROW_W-1:0] row);
    logic [SLOT_W-1:0] key;
    logic [ SET_W-1:0] set;
    int                index;
    key = slot ^ SLOT_W'(ctx);
    for (int i = 0; i < SET_W; i++) begin
      index  = (i % 2 == 0) ? i / 2 : (SET_W + 1) / 2 + i / 2;
      set[i] = ((i % 2 == 0) ? col[3+i/2] : row[3+i/2]) ^ ((index < SLOT_W) ? key[index] : 1'b0);
    end
    return set;
  endfunction

  function automatic mc_tag_t tag_of(input logic [CTX_W-1:0] ctx, input logic [SLOT_W-1:0] slot,
                                     input logic [LCOL_W-1:0] col, input logic [LROW_W-1:0] row);
    mc_tag_t tag;
    tag.ctx  = ctx;
    tag.slot = slot;
    tag.col  = TCOL_W'(col >> 3);
    tag.row  = TROW_W'(row >> 3);
    return tag;
  endfunction

  // A window has at most one primary line in any bank
  function automatic bank_line_t line_in_bank(
    input logic [WIN_COLS-1:0][LCOL_W-1:0] lcol, input logic [WIN_ROWS-1:0][LROW_W-1:0] lrow,
    input logic [WIN_COLS-1:0] col_new, input logic [WIN_ROWS-1:0] row_new,
    input logic [MC_BANK_W-1:0] bank);
    bank_line_t line;
    logic       col_found;
    logic       row_found;
    col_found = 1'b0;
    row_found = 1'b0;
    line      = '0;
    for (int c = 0; c < WIN_COLS; c++) begin
      if (col_new[c] && lcol[c][2:0] == bank[2:0]) begin
        col_found = 1'b1;
        line.col  = c[0];
      end
    end
    for (int r = 0; r < WIN_ROWS; r++) begin
      if (row_new[r] && lrow[r][2:0] == bank[5:3]) begin
        row_found = 1'b1;
        line.row  = r[2:0];
      end
    end
    line.touch = col_found && row_found;
    return line;
  endfunction

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  // The compare result is registered before the way select. A window moves
  // on only in a cycle without a tag write, because a tag written by the
  // window ahead would leave its registered result stale.
  assign tag_write   = (wq_push && !sel_noop && sel_any_miss) || inv_done;
  assign lk_advance  = lk_valid_q && (!sel_valid_q || sel_done) && !tag_write;
  assign win_ready_o = !lk_valid_q || lk_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
    end else if (win_ready_o) begin
      lk_valid_q <= win_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i && win_ready_o) begin
      lk_q <= win_i;
    end
  end

  for (genvar b = 0; b < MC_BANKS; b++) begin : g_compare
    bank_line_t               line;
    logic       [  SET_W-1:0] set;
    mc_tag_t                  tag;
    logic       [MC_WAYS-1:0] match;

    assign line = line_in_bank(lk_q.lcol, lk_q.lrow, lk_q.col_new, lk_q.row_new, MC_BANK_W'(b));
    assign set  = set_of(lk_q.ctx, lk_q.slot, lk_q.lcol[line.col], lk_q.lrow[line.row]);
    assign tag  = tag_of(lk_q.ctx, lk_q.slot, lk_q.lcol[line.col], lk_q.lrow[line.row]);

    for (genvar w = 0; w < MC_WAYS; w++) begin : g_way
      assign match[w] = valid_q[b][set][w] && (tag_q[b][set][w] == tag);
    end

    assign lk_hit[b]     = line.touch && (match != '0);
    assign lk_hit_way[b] = match[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
    end else if (!sel_valid_q || sel_done) begin
      sel_valid_q <= lk_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_advance) begin
      sel_q     <= lk_q;
      cmp_hit_q <= lk_hit;
      cmp_way_q <= lk_hit_way;
    end
  end

  // ==========================================================================
  // Way select, victim and lock
  // ==========================================================================

  assign sel_inv  = (sel_q.kind == WK_INVALIDATE);
  assign sel_noop = (sel_q.kind == WK_NOOP) || drain_i[sel_q.ctx];

  // Victims are chosen inside each bank from its live state
  for (genvar b = 0; b < MC_BANKS; b++) begin : g_victim
    bank_line_t               line;
    logic       [  SET_W-1:0] set;
    logic       [MC_WAYS-1:0] free;
    logic                     lru;

    assign line = line_in_bank(sel_q.lcol, sel_q.lrow, sel_q.col_new, sel_q.row_new, MC_BANK_W'(b));
    assign set = set_of(sel_q.ctx, sel_q.slot, sel_q.lcol[line.col], sel_q.lrow[line.row]);
    assign lru = lru_q[b][set];

    // A victim is never locked or waiting for a fill, valid or not
    for (genvar w = 0; w < MC_WAYS; w++) begin : g_way
      assign free[w] = (lock_q[b][set][w] == '0) &&
                       !pend_luma_q[b][set][w] && !pend_chroma_q[b][set][w];
    end

    // A bank outside the window needs no victim
    always_comb begin
      victim_ok[b] = 1'b1;
      if (!line.touch) begin
        victim_way[b] = 1'b0;
      end else if (free[0] && !valid_q[b][set][0]) begin
        victim_way[b] = 1'b0;
      end else if (free[1] && !valid_q[b][set][1]) begin
        victim_way[b] = 1'b1;
      end else if (free[!lru]) begin
        victim_way[b] = !lru;
      end else if (free[lru]) begin
        victim_way[b] = lru;
      end else begin
        victim_way[b] = 1'b0;
        victim_ok[b]  = 1'b0;
      end
    end
  end

  always_comb begin
    logic [MC_BANK_W-1:0] bank;

    sel_fits     = 1'b1;
    sel_any_miss = 1'b0;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        bank              = bank_of(sel_q.lcol[c], sel_q.lrow[r]);
        sel_primary[c][r] = sel_q.col_new[c] && sel_q.row_new[r];
        sel_way[c][r]     = cmp_hit_q[bank] ? cmp_way_q[bank] : victim_way[bank];
        sel_miss[c][r]    = sel_primary[c][r] && !cmp_hit_q[bank];
        if (sel_miss[c][r]) begin
          sel_any_miss = 1'b1;
          if (!victim_ok[bank]) begin
            sel_fits = 1'b0;
          end
        end
      end
    end
  end

  // The invalidation waits for every earlier fill, issued or not
  always_comb begin
    sel_done = 1'b0;
    if (sel_valid_q) begin
      if (sel_inv) begin
        sel_done = !miss_valid && !req_valid_q && (fill_busy_q == '0);
      end else if (sel_noop) begin
        sel_done = wq_in_ready;
      end else begin
        sel_done = wq_in_ready && sel_fits && (!sel_any_miss || miss_in_ready);
      end
    end
  end

  assign inv_done            = sel_valid_q && sel_inv && sel_done;
  assign wq_push             = sel_valid_q && !sel_inv && sel_done;
  assign wq_in.win           = sel_q;
  assign wq_in.noop          = sel_noop;
  assign wq_in.way           = sel_way;
  assign wq_in.primary       = sel_primary;

  assign miss_push           = sel_valid_q && !sel_inv && !sel_noop && sel_done && sel_any_miss;
  assign miss_in.ctx         = sel_q.ctx;
  assign miss_in.slot        = sel_q.slot;
  assign miss_in.luma_base   = sel_q.luma_base;
  assign miss_in.chroma_base = sel_q.chroma_base;
  assign miss_in.width_mbs   = sel_q.width_mbs;
  assign miss_in.lcol        = sel_q.lcol;
  assign miss_in.lrow        = sel_q.lrow;
  assign miss_in.miss        = sel_miss;
  assign miss_in.way         = sel_way;

  hv_fifo #(
    .T    (wq_entry_t),
    .DEPTH(WQ_DEPTH)
  ) u_window_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (wq_push),
    .in_ready_o (wq_in_ready),
    .in_data_i  (wq_in),
    .out_valid_o(wq_out_valid),
    .out_ready_i(wq_pop),
    .out_data_o (wq_out),
    .count_o    ()
  );

  hv_fifo #(
    .T    (mc_miss_t),
    .DEPTH(4)
  ) u_miss_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (miss_push),
    .in_ready_o (miss_in_ready),
    .in_data_i  (miss_in),
    .out_valid_o(miss_valid),
    .out_ready_i(miss_pop),
    .out_data_o (miss_out),
    .count_o    ()
  );

  // ==========================================================================
  // Fill issue: one burst per line column, macroblock row and plane
  // ==========================================================================

  // Step s: plane s[0], line column s[1], macroblock row segment s[2].
  // Steps without rows are skipped, so a window costs one cycle per burst.
  function automatic logic [WIN_ROWS-1:0] step_rows(input logic [WIN_ROWS-1:0][LROW_W-1:0] lrow,
                                                    input logic [WIN_COLS-1:0][WIN_ROWS-1:0] miss,
                                                    input logic col, input logic segment);
    logic [  LROW_W-4:0] seg_row;
    logic [WIN_ROWS-1:0] rows;
    seg_row = segment ? lrow[WIN_ROWS-1][LROW_W-1:3] : lrow[0][LROW_W-1:3];
    for (int r = 0; r < WIN_ROWS; r++) begin
      rows[r] = miss[col][r] && (lrow[r][LROW_W-1:3] == seg_row);
    end
    if (segment && (lrow[0][LROW_W-1:3] == seg_row)) begin
      rows = '0;
    end
    return rows;
  endfunction

  always_comb begin
    logic [7:0] later;
    for (int step = 0; step < 8; step++) begin
      step_pending[step] = (step_rows(miss_out.lrow, miss_out.miss, step[1], step[2]) != '0) &&
        (3'(step) >= issue_step_q);
    end
    cur_step = '0;
    for (int step = 7; step >= 0; step--) begin
      if (step_pending[step]) begin
        cur_step = 3'(step);
      end
    end
    later = '0;
    for (int step = 0; step < 8; step++) begin
      later[step] = step_pending[step] && (3'(step) > cur_step);
    end
    step_more = (later != '0);
  end

  always_comb begin
    logic                  chroma;
    logic                  ci;
    logic                  segment;
    logic [    LROW_W-4:0] seg_row;
    logic [  WIN_ROWS-1:0] rows;
    logic [    LROW_W-1:0] first;
    logic [           2:0] last;
    logic [    MBADDR_W:0] mb_index;
    logic [    LCOL_W-1:0] lcol;
    logic [AXI_ADDR_W-1:0] offset;

    chroma  = cur_step[0];
    ci      = cur_step[1];
    segment = cur_step[2];
    seg_row = segment ? miss_out.lrow[WIN_ROWS-1][LROW_W-1:3] : miss_out.lrow[0][LROW_W-1:3];
    lcol    = miss_out.lcol[ci];
    rows    = step_rows(miss_out.lrow, miss_out.miss, ci, segment);

    first   = '0;
    last    = '0;
    for (int r = WIN_ROWS - 1; r >= 0; r--) begin
      if (rows[r]) begin
        first = miss_out.lrow[r];
      end
    end
    for (int r = 0; r < WIN_ROWS; r++) begin
      if (rows[r]) begin
        last = miss_out.lrow[r][2:0];
      end
    end

    step_fill        = '0;
    step_fill.ctx    = miss_out.ctx;
    step_fill.slot   = miss_out.slot;
    step_fill.chroma = chroma;
    step_fill.lcol   = lcol;
    step_fill.row0   = chroma ? {first[LROW_W-1:1], 1'b0} : first;
    for (int r = 0; r < WIN_ROWS; r++) begin
      if (rows[r]) begin
        step_fill.mask[miss_out.lrow[r][2:0]] = 1'b1;
        step_fill.way[miss_out.lrow[r][2:0]]  = miss_out.way[ci][r];
      end
    end

    mb_index = (MBADDR_W+1)'(seg_row) * (MBADDR_W+1)'(miss_out.width_mbs) +
               (MBADDR_W+1)'(lcol[LCOL_W-1:1]);
    if (chroma) begin
      offset = (AXI_ADDR_W'(mb_index) << 7) + AXI_ADDR_W'({lcol[0], first[2:1], 4'd0});
    end else begin
      offset = (AXI_ADDR_W'(mb_index) << 8) + AXI_ADDR_W'({lcol[0], first[2:0], 4'd0});
    end

    step_req = '0;
    step_req.ctx = miss_out.ctx;
    step_req.win = WIN_FRAME;
    step_req.addr = (chroma ? miss_out.chroma_base : miss_out.luma_base) + offset;
    step_req.len = chroma ? AXI_LEN_W'(last[2:1] - first[2:1]) : AXI_LEN_W'(last - first[2:0]);
    step_req.swz = 1'b1;
    step_req.slot = miss_out.slot;
    step_req.ref_fetch = 1'b1;
    step_req.tag = MEM_TAG_W'(fill_free_idx);
  end

  always_comb begin
    fill_free_any = 1'b0;
    fill_free_idx = '0;
    for (int e = FILL_ENTRIES - 1; e >= 0; e--) begin
      if (!fill_busy_q[e]) begin
        fill_free_any = 1'b1;
        fill_free_idx = FILL_IDX_W'(e);
      end
    end
  end

  // Requests leave from a register, so a waiting request never changes
  assign issue_now = miss_valid && (step_pending != '0) && fill_free_any &&
                     (!req_valid_q || mem_req_ready_i);
  assign miss_pop = miss_valid && ((step_pending == '0) || (issue_now && !step_more));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_step_q <= '0;
      req_valid_q  <= 1'b0;
      req_q        <= '0;
    end else begin
      if (miss_pop) begin
        issue_step_q <= '0;
      end else if (issue_now) begin
        issue_step_q <= cur_step + 3'd1;
      end
      if (issue_now) begin
        req_valid_q <= 1'b1;
        req_q       <= step_req;
      end else if (mem_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign mem_req_valid_o = req_valid_q;
  assign mem_req_o       = req_q;

  // ==========================================================================
  // Fill return
  // ==========================================================================

  assign mem_rsp_ready_o = 1'b1;

  always_comb begin
    mc_fill_t                 entry;
    logic     [          2:0] beat;
    logic     [   LROW_W-1:0] row;
    logic     [MC_BANK_W-1:0] bank;

    row          = '0;
    bank         = '0;
    luma_we      = '0;
    chroma_we    = '0;
    luma_waddr   = '0;
    chroma_waddr = '0;
    chroma_wdata = '0;
    entry        = fill_q[mem_rsp_i.tag[FILL_IDX_W-1:0]];
    beat         = fill_beat_q[mem_rsp_i.tag[FILL_IDX_W-1:0]];
    if (mem_rsp_valid_i) begin
      if (!entry.chroma) begin
        row = entry.row0 + LROW_W'(beat);
        if (entry.mask[row[2:0]]) begin
          bank             = bank_of(entry.lcol, row);
          luma_we[bank]    = 1'b1;
          luma_waddr[bank] = {set_of(entry.ctx, entry.slot, entry.lcol, row), entry.way[row[2:0]]};
        end
      end else begin
        for (int half = 0; half < 2; half++) begin
          row = entry.row0 + LROW_W'({beat, 1'b0}) + LROW_W'(half);
          if (entry.mask[row[2:0]]) begin
            bank = bank_of(entry.lcol, row);
            chroma_we[bank] = 1'b1;
            chroma_waddr[bank] = {
              set_of(entry.ctx, entry.slot, entry.lcol, row), entry.way[row[2:0]]
            };
            chroma_wdata[bank] = mem_rsp_i.data[64*half+:64];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q <= '0;
      fill_q      <= '0;
      fill_beat_q <= '0;
    end else begin
      if (mem_rsp_valid_i) begin
        fill_beat_q[mem_rsp_i.tag[FILL_IDX_W-1:0]] <=
          fill_beat_q[mem_rsp_i.tag[FILL_IDX_W-1:0]] + 3'd1;
        if (mem_rsp_i.last) begin
          fill_busy_q[mem_rsp_i.tag[FILL_IDX_W-1:0]] <= 1'b0;
        end
      end
      if (issue_now) begin
        fill_busy_q[fill_free_idx] <= 1'b1;
        fill_q[fill_free_idx]      <= step_fill;
        fill_beat_q[fill_free_idx] <= '0;
      end
    end
  end

  // ==========================================================================
  // Tag store updates, bank by bank
  // ==========================================================================

  for (genvar b = 0; b < MC_BANKS; b++) begin : g_store
    bank_line_t                          sel_line;
    bank_line_t                          head_line;
    logic       [SET_W-1:0]              sel_set;
    logic       [SET_W-1:0]              head_set;
    logic                                sel_way_b;
    logic                                head_way_b;
    logic                                lock_inc;
    logic                                lock_dec;
    logic                                allocate;
    logic       [ SETS-1:0][MC_WAYS-1:0] inv_match;

    assign sel_line = line_in_bank(
      sel_q.lcol, sel_q.lrow, sel_q.col_new, sel_q.row_new, MC_BANK_W'(b)
    );
    assign sel_set = set_of(
      sel_q.ctx, sel_q.slot, sel_q.lcol[sel_line.col], sel_q.lrow[sel_line.row]
    );
    assign sel_way_b = cmp_hit_q[b] ? cmp_way_q[b] : victim_way[b];
    assign lock_inc = wq_push && !sel_noop && sel_line.touch;
    assign allocate = lock_inc && !cmp_hit_q[b];

    assign head_line = line_in_bank(
      wq_out.win.lcol, wq_out.win.lrow, wq_out.win.col_new, wq_out.win.row_new, MC_BANK_W'(b)
    );
    assign head_set = set_of(
      wq_out.win.ctx,
      wq_out.win.slot,
      wq_out.win.lcol[head_line.col],
      wq_out.win.lrow[head_line.row]
    );
    assign head_way_b = wq_out.way[head_line.col][head_line.row];
    assign lock_dec = rd_issue && !wq_out.noop && head_line.touch;

    assign head_pending[b] = !wq_out.noop && head_line.touch &&
                             (pend_luma_q[b][head_set][head_way_b] ||
                              pend_chroma_q[b][head_set][head_way_b]);
    assign ram_re[b] = lock_dec;
    assign ram_raddr[b] = {head_set, head_way_b};

    for (genvar t = 0; t < SETS; t++) begin : g_set
      for (genvar w = 0; w < MC_WAYS; w++) begin : g_way
        assign inv_match[t][w] = valid_q[b][t][w] && (tag_q[b][t][w].ctx == sel_q.ctx) &&
                                 (tag_q[b][t][w].slot == sel_q.slot);
      end
    end

    always_comb begin
      inv_locked[b] = 1'b0;
      for (int t = 0; t < SETS; t++) begin
        for (int w = 0; w < MC_WAYS; w++) begin
          if (inv_match[t][w] && lock_q[b][t][w] != '0) begin
            inv_locked[b] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q[b]         <= '0;
        valid_q[b]       <= '0;
        pend_luma_q[b]   <= '0;
        pend_chroma_q[b] <= '0;
        lock_q[b]        <= '0;
        lru_q[b]         <= '0;
      end else begin
        // Lock at lookup, unlock at interpolation read
        for (int t = 0; t < SETS; t++) begin
          for (int w = 0; w < MC_WAYS; w++) begin
            lock_q[b][t][w] <= lock_q[b][t][w] +
              MC_LOCK_W'(lock_inc && sel_set == SET_W'(t) && sel_way_b == w[0]) -
              MC_LOCK_W'(lock_dec && head_set == SET_W'(t) && head_way_b == w[0]);
          end
        end

        // Allocate at lookup
        if (lock_inc) begin
          lru_q[b][sel_set] <= sel_way_b;
        end
        if (allocate) begin
          valid_q[b][sel_set][sel_way_b] <= 1'b1;
          pend_luma_q[b][sel_set][sel_way_b] <= 1'b1;
          pend_chroma_q[b][sel_set][sel_way_b] <= 1'b1;
          tag_q[b][sel_set][sel_way_b] <= tag_of(
            sel_q.ctx, sel_q.slot, sel_q.lcol[sel_line.col], sel_q.lrow[sel_line.row]
          );
        end

        // Fill writes clear the pending flags
        if (luma_we[b]) begin
          pend_luma_q[b][luma_waddr[b][ADDR_W-1:1]][luma_waddr[b][0]] <= 1'b0;
        end
        if (chroma_we[b]) begin
          pend_chroma_q[b][chroma_waddr[b][ADDR_W-1:1]][chroma_waddr[b][0]] <= 1'b0;
        end

        // Slot invalidation and drained contexts; locks and pending fills stay
        for (int t = 0; t < SETS; t++) begin
          for (int w = 0; w < MC_WAYS; w++) begin
            if (inv_done && inv_match[t][w]) begin
              valid_q[b][t][w] <= 1'b0;
            end
            if (clear_i[tag_q[b][t][w].ctx]) begin
              valid_q[b][t][w] <= 1'b0;
            end
          end
        end
      end
    end

    // A registered hit still names its line when the window is selected
    `HV_ASSERT(a_hit_current,
               !(sel_valid_q && !sel_inv && !sel_noop && cmp_hit_q[b]) ||
                              (valid_q[b][sel_set][cmp_way_q[b]] &&
                               tag_q[b][sel_set][cmp_way_q[b]] ==
                               tag_of(
               sel_q.ctx, sel_q.slot, sel_q.lcol[sel_line.col], sel_q.lrow[sel_line.row])))
  end

  // ==========================================================================
  // Interpolation read
  // ==========================================================================

  assign head_ready = (head_pending == '0);
  assign rd_issue   = wq_out_valid && (credit_q != '0) && (head_ready || drain_i[wq_out.win.ctx]);
  assign wq_pop     = rd_issue;

  for (genvar b = 0; b < MC_BANKS; b++) begin : g_bank
    hv_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(DEPTH)
    ) u_luma (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (luma_we[b]),
      .waddr_i(luma_waddr[b]),
      .wdata_i(mem_rsp_i.data),
      .re_i   (ram_re[b]),
      .raddr_i(ram_raddr[b]),
      .rdata_o(luma_rdata[b])
    );

    hv_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(DEPTH)
    ) u_chroma (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (chroma_we[b]),
      .waddr_i(chroma_waddr[b]),
      .wdata_i(chroma_wdata[b]),
      .re_i   (ram_re[b]),
      .raddr_i(ram_raddr[b]),
      .rdata_o(chroma_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      ga_valid_q <= 1'b0;
      credit_q   <= CREDIT_W'(CREDITS);
    end else begin
      rd_valid_q <= rd_issue;
      ga_valid_q <= rd_valid_q;
      credit_q   <= credit_q - CREDIT_W'(rd_issue) + CREDIT_W'(credit_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_q      <= wq_out;
      rd_q.noop <= wq_out.noop || drain_i[wq_out.win.ctx];
    end
  end

  // ==========================================================================
  // Sample gather
  // ==========================================================================

  // Lines are taken from their banks into a register, and samples are picked
  // from the lines a cycle later, so no path crosses the banks and the
  // sample multiplexers together
  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      ga_q <= rd_q;
      for (int c = 0; c < WIN_COLS; c++) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          ga_luma_q[c][r]   <= luma_rdata[bank_of(rd_q.win.lcol[c], rd_q.win.lrow[r])];
          ga_chroma_q[c][r] <= chroma_rdata[bank_of(rd_q.win.lcol[c], rd_q.win.lrow[r])];
        end
      end
    end
  end

  always_comb begin
    logic [127:0] line;
    logic [ 63:0] cline;

    for (int j = 0; j < WIN_LUMA; j++) begin
      for (int k = 0; k < WIN_LUMA; k++) begin
        line = ga_luma_q[ga_q.win.luma_ci[k]][ga_q.win.luma_ri[j]];
        smp_luma_o[j][k] = ga_q.noop ? 8'd0 :
                           line[8*{ga_q.win.luma_sub[j], ga_q.win.luma_off[k]} +: 8];
      end
    end

    for (int j = 0; j < WIN_CHROMA; j++) begin
      for (int k = 0; k < WIN_CHROMA; k++) begin
        cline          = ga_chroma_q[ga_q.win.chroma_ci[k]][ga_q.win.chroma_ri[j]];
        smp_cb_o[j][k] = ga_q.noop ? 8'd0 : cline[16*ga_q.win.chroma_off[k]+:8];
        smp_cr_o[j][k] = ga_q.noop ? 8'd0 : cline[16*ga_q.win.chroma_off[k]+8+:8];
      end
    end
  end

  assign smp_valid_o          = ga_valid_q;
  assign smp_frac_x_o         = ga_q.win.frac_x;
  assign smp_frac_y_o         = ga_q.win.frac_y;
  assign smp_cfrac_x_o        = ga_q.win.cfrac_x;
  assign smp_cfrac_y_o        = ga_q.win.cfrac_y;
  assign smp_side_o.noop      = ga_q.noop;
  assign smp_side_o.blk       = ga_q.win.blk;
  assign smp_side_o.bi_first  = ga_q.win.bi_first;
  assign smp_side_o.bi_second = ga_q.win.bi_second;
  assign smp_side_o.last      = ga_q.win.last;
  assign smp_side_o.wp        = ga_q.win.wp;
  assign smp_side_o.ctx       = ga_q.win.ctx;

  // ==========================================================================
  // Busy
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_cnt_q[c] <= ctx_cnt_q[c] +
                        CNT_W'(wq_push && sel_q.ctx == CTX_W'(c)) +
                        CNT_W'(miss_push && sel_q.ctx == CTX_W'(c)) -
                        CNT_W'(wq_pop && wq_out.win.ctx == CTX_W'(c)) -
                        CNT_W'(miss_pop && miss_out.ctx == CTX_W'(c));
      end
    end
  end

  always_comb begin
    busy_o = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      busy_o[c] = (ctx_cnt_q[c] != '0);
    end
    if (lk_valid_q) begin
      busy_o[lk_q.ctx] = 1'b1;
    end
    if (sel_valid_q) begin
      busy_o[sel_q.ctx] = 1'b1;
    end
    if (rd_valid_q) begin
      busy_o[rd_q.win.ctx] = 1'b1;
    end
    if (ga_valid_q) begin
      busy_o[ga_q.win.ctx] = 1'b1;
    end
    for (int e = 0; e < FILL_ENTRIES; e++) begin
      if (fill_busy_q[e]) begin
        busy_o[fill_q[e].ctx] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_mem_req, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `HV_ASSERT(a_rsp_to_busy_fill, !mem_rsp_valid_i || fill_busy_q[mem_rsp_i.tag[FILL_IDX_W-1:0]])
  `HV_ASSERT(a_credit_range, credit_q <= CREDIT_W'(CREDITS))
  `HV_ASSERT(
    a_oldest_fits,
    !(sel_valid_q && !sel_inv && !sel_noop && !wq_out_valid && fill_busy_q == '0 && !miss_valid && !sel_fits))
  `HV_ASSERT_KNOWN(a_lk_valid_known, lk_valid_q)
  `HV_ASSERT_KNOWN(a_sel_valid_known, sel_valid_q)
  `HV_COVER(c_lookup_stall, sel_valid_q && !sel_inv && !sel_noop && !sel_fits)
  `HV_COVER(c_invalidate_wait, sel_valid_q && sel_inv && !sel_done)
  `HV_COVER(c_invalidate_locked, inv_done && inv_locked != '0)
  `HV_COVER(c_compare_held, lk_valid_q && (!sel_valid_q || sel_done) && tag_write)

endmodule
