// ============================================================================
// hv_mc_cache.sv : context-tagged reference cache with lookahead fills
// ============================================================================

`include "hv_assert.svh"

module hv_mc_cache
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter int unsigned CREDITS = 8
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  input  logic [NUM_CTX-1:0]                     drain_i,
  input  logic [NUM_CTX-1:0]                     clear_i,
  output logic [NUM_CTX-1:0]                     busy_o,

  // Windows from the front
  input  logic                                   win_valid_i,
  output logic                                   win_ready_o,
  input  mc_win_t                                win_i,

  // Memory read client RD_MC
  output logic                                   mem_req_valid_o,
  input  logic                                   mem_req_ready_i,
  output mem_req_t                               mem_req_o,
  input  logic                                   mem_rsp_valid_i,
  output logic                                   mem_rsp_ready_o,
  input  mem_rsp_t                               mem_rsp_i,

  // Window samples to interpolation, one credit per window
  output logic                                   smp_valid_o,
  output logic [WIN_LUMA-1:0][WIN_LUMA-1:0][7:0]  smp_luma_o,
  output logic [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cb_o,
  output logic [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cr_o,
  output logic [1:0]                             smp_frac_x_o,
  output logic [1:0]                             smp_frac_y_o,
  output logic [2:0]                             smp_cfrac_x_o,
  output logic [2:0]                             smp_cfrac_y_o,
  output mc_side_t                               smp_side_o,
  input  logic [1:0]                             credit_i
);

  // ==========================================================================
  // Types and declarations
  // ==========================================================================

  typedef struct packed {
    mc_win_t                               win;
    logic                                  noop;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0]     way;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0]     primary;
  } wq_entry_t;

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned CNT_W    = 5;

  // Tag store
  mc_tag_t [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0]            tag_q;
  logic    [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0]            valid_q;
  logic    [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0]            pend_luma_q;
  logic    [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0]            pend_chroma_q;
  logic    [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0][MC_LOCK_W-1:0] lock_q;
  logic    [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0][MC_LOCK_W-1:0] lock_next;
  logic    [MC_BANKS-1:0][MC_SETS-1:0]                         lru_q;

  // Lookup register
  logic                                  lk_valid_q;
  mc_win_t                               lk_q;
  logic                                  lk_done;
  logic                                  lk_noop;
  logic                                  lk_inv;
  logic                                  lk_fits;
  logic                                  lk_any_miss;
  logic [WIN_COLS-1:0][WIN_ROWS-1:0]     lk_primary;
  logic [WIN_COLS-1:0][WIN_ROWS-1:0]     lk_way;
  logic [WIN_COLS-1:0][WIN_ROWS-1:0]     lk_miss;
  logic [WIN_COLS-1:0][WIN_ROWS-1:0][MC_BANK_W-1:0] lk_bank;
  logic [WIN_COLS-1:0][WIN_ROWS-1:0][MC_SET_W-1:0]  lk_set;
  mc_tag_t [WIN_COLS-1:0][WIN_ROWS-1:0]  lk_tag;

  // Window queue
  logic                                  wq_push;
  logic                                  wq_in_ready;
  wq_entry_t                             wq_in;
  logic                                  wq_out_valid;
  logic                                  wq_pop;
  wq_entry_t                             wq_out;
  logic                                  head_ready;

  // Misses and fills
  logic                                  miss_push;
  logic                                  miss_in_ready;
  mc_miss_t                              miss_in;
  logic                                  miss_valid;
  logic                                  miss_pop;
  mc_miss_t                              miss_out;
  logic [2:0]                            issue_step_q;
  logic                                  fill_free_any;
  logic [FILL_IDX_W-1:0]                 fill_free_idx;
  logic [FILL_ENTRIES-1:0]               fill_busy_q;
  mc_fill_t [FILL_ENTRIES-1:0]           fill_q;
  logic [FILL_ENTRIES-1:0][2:0]          fill_beat_q;
  logic                                  issue_now;
  logic                                  step_has_rows;
  mc_fill_t                              step_fill;
  mem_req_t                              step_req;
  logic                                  req_valid_q;
  mem_req_t                              req_q;

  // Per-context counts of windows and misses inside
  logic [NUM_CTX-1:0][CNT_W-1:0]         ctx_cnt_q;

  // Interpolation read
  logic [CREDIT_W-1:0]                   credit_q;
  logic                                  rd_issue;
  logic                                  rd_valid_q;
  wq_entry_t                             rd_q;
  logic [MC_BANKS-1:0]                   ram_re;
  logic [MC_BANKS-1:0][MC_RAM_ADDR_W-1:0] ram_raddr;
  logic [MC_BANKS-1:0][127:0]            luma_rdata;
  logic [MC_BANKS-1:0][63:0]             chroma_rdata;

  // Fill writes
  logic [MC_BANKS-1:0]                   luma_we;
  logic [MC_BANKS-1:0]                   chroma_we;
  logic [MC_BANKS-1:0][MC_RAM_ADDR_W-1:0] luma_waddr;
  logic [MC_BANKS-1:0][MC_RAM_ADDR_W-1:0] chroma_waddr;
  logic [MC_BANKS-1:0][63:0]             chroma_wdata;

  // ==========================================================================
  // Lookup and lock
  // ==========================================================================

  assign win_ready_o = !lk_valid_q || lk_done;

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

  assign lk_inv  = (lk_q.kind == WK_INVALIDATE);
  assign lk_noop = (lk_q.kind == WK_NOOP) || drain_i[lk_q.ctx];

  always_comb begin
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        lk_bank[c][r]     = bank_of(lk_q.lcol[c], lk_q.lrow[r]);
        lk_set[c][r]      = set_of(lk_q.lcol[c], lk_q.lrow[r]);
        lk_tag[c][r].ctx  = lk_q.ctx;
        lk_tag[c][r].slot = lk_q.slot;
        lk_tag[c][r].col  = lk_q.lcol[c][LCOL_W-1:4];
        lk_tag[c][r].row  = lk_q.lrow[r][LROW_W-1:4];
      end
    end
  end

  always_comb begin
    logic [MC_BANK_W-1:0] bank;
    logic [MC_SET_W-1:0]  set;
    mc_tag_t              tag;
    logic                 found;
    logic                 victim_found;
    logic                 victim;
    logic [MC_WAYS-1:0]   free;

    lk_fits     = 1'b1;
    lk_any_miss = 1'b0;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        lk_primary[c][r] = lk_q.col_new[c] && lk_q.row_new[r];
        bank = lk_bank[c][r];
        set  = lk_set[c][r];
        tag  = lk_tag[c][r];

        // Tag compare
        found = 1'b0;
        lk_way[c][r] = 1'b0;
        for (int w = 0; w < MC_WAYS; w++) begin
          if (valid_q[bank][set][w] && tag_q[bank][set][w] == tag) begin
            found = 1'b1;
            lk_way[c][r] = w[0];
          end
        end

        // A victim is never locked or waiting for a fill, valid or not
        for (int w = 0; w < MC_WAYS; w++) begin
          free[w] = (lock_q[bank][set][w] == '0) &&
                    !pend_luma_q[bank][set][w] && !pend_chroma_q[bank][set][w];
        end
        victim_found = 1'b1;
        if (free[0] && !valid_q[bank][set][0]) begin
          victim = 1'b0;
        end else if (free[1] && !valid_q[bank][set][1]) begin
          victim = 1'b1;
        end else if (free[!lru_q[bank][set]]) begin
          victim = !lru_q[bank][set];
        end else if (free[lru_q[bank][set]]) begin
          victim = lru_q[bank][set];
        end else begin
          victim = 1'b0;
          victim_found = 1'b0;
        end

        lk_miss[c][r] = lk_primary[c][r] && !found;
        if (lk_primary[c][r] && !found) begin
          lk_way[c][r] = victim;
          lk_any_miss  = 1'b1;
          if (!victim_found) begin
            lk_fits = 1'b0;
          end
        end
      end
    end
  end

  // The invalidation waits for every earlier fill, issued or not
  always_comb begin
    lk_done = 1'b0;
    if (lk_valid_q) begin
      if (lk_inv) begin
        lk_done = !miss_valid && !req_valid_q && (fill_busy_q == '0);
      end else if (lk_noop) begin
        lk_done = wq_in_ready;
      end else begin
        lk_done = wq_in_ready && lk_fits && (!lk_any_miss || miss_in_ready);
      end
    end
  end

  assign wq_push         = lk_valid_q && !lk_inv && lk_done;
  assign wq_in.win       = lk_q;
  assign wq_in.noop      = lk_noop;
  assign wq_in.way       = lk_way;
  assign wq_in.primary   = lk_primary;

  assign miss_push            = lk_valid_q && !lk_inv && !lk_noop && lk_done && lk_any_miss;
  assign miss_in.ctx          = lk_q.ctx;
  assign miss_in.slot         = lk_q.slot;
  assign miss_in.luma_base    = lk_q.luma_base;
  assign miss_in.chroma_base  = lk_q.chroma_base;
  assign miss_in.width_mbs    = lk_q.width_mbs;
  assign miss_in.lcol         = lk_q.lcol;
  assign miss_in.lrow         = lk_q.lrow;
  assign miss_in.miss         = lk_miss;
  assign miss_in.way          = lk_way;

  hv_fifo #(
    .T     (wq_entry_t),
    .DEPTH (WQ_DEPTH)
  ) u_window_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (wq_push),
    .in_ready_o  (wq_in_ready),
    .in_data_i   (wq_in),
    .out_valid_o (wq_out_valid),
    .out_ready_i (wq_pop),
    .out_data_o  (wq_out),
    .count_o     ()
  );

  hv_fifo #(
    .T     (mc_miss_t),
    .DEPTH (4)
  ) u_miss_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (miss_push),
    .in_ready_o  (miss_in_ready),
    .in_data_i   (miss_in),
    .out_valid_o (miss_valid),
    .out_ready_i (miss_pop),
    .out_data_o  (miss_out),
    .count_o     ()
  );

  // ==========================================================================
  // Fill issue: one burst per line column, macroblock row and plane
  // ==========================================================================

  // Step s: plane s[0], line column s[1], macroblock row segment s[2]
  always_comb begin
    logic                  chroma;
    logic                  ci;
    logic                  segment;
    logic [LROW_W-4:0]     seg_row;
    logic [WIN_ROWS-1:0]   rows;
    logic [LROW_W-1:0]     first;
    logic [2:0]            last;
    logic [MBADDR_W:0]     mb_index;
    logic [LCOL_W-1:0]     lcol;
    logic [AXI_ADDR_W-1:0] offset;

    chroma  = issue_step_q[0];
    ci      = issue_step_q[1];
    segment = issue_step_q[2];
    seg_row = segment ? miss_out.lrow[WIN_ROWS-1][LROW_W-1:3] :
                        miss_out.lrow[0][LROW_W-1:3];
    lcol    = miss_out.lcol[ci];

    for (int r = 0; r < WIN_ROWS; r++) begin
      rows[r] = miss_out.miss[ci][r] && (miss_out.lrow[r][LROW_W-1:3] == seg_row);
    end
    if (segment && (miss_out.lrow[0][LROW_W-1:3] == seg_row)) begin
      rows = '0;
    end
    step_has_rows = (rows != '0);

    first = '0;
    last  = '0;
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

    step_req           = '0;
    step_req.ctx       = miss_out.ctx;
    step_req.win       = WIN_FRAME;
    step_req.addr      = (chroma ? miss_out.chroma_base : miss_out.luma_base) + offset;
    step_req.len       = chroma ? AXI_LEN_W'(last[2:1] - first[2:1]) :
                                  AXI_LEN_W'(last - first[2:0]);
    step_req.swz       = 1'b1;
    step_req.slot      = miss_out.slot;
    step_req.ref_fetch = 1'b1;
    step_req.tag       = MEM_TAG_W'(fill_free_idx);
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
  assign issue_now = miss_valid && step_has_rows && fill_free_any &&
                     (!req_valid_q || mem_req_ready_i);
  assign miss_pop  = miss_valid && (issue_step_q == 3'd7) && (!step_has_rows || issue_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_step_q <= '0;
      req_valid_q  <= 1'b0;
      req_q        <= '0;
    end else begin
      if (miss_valid && (!step_has_rows || issue_now)) begin
        issue_step_q <= issue_step_q + 3'd1;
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
    mc_fill_t             entry;
    logic [2:0]           beat;
    logic [LROW_W-1:0]    row;
    logic [MC_BANK_W-1:0] bank;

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
          luma_waddr[bank] = {set_of(entry.lcol, row), entry.way[row[2:0]]};
        end
      end else begin
        for (int half = 0; half < 2; half++) begin
          row = entry.row0 + LROW_W'({beat, 1'b0}) + LROW_W'(half);
          if (entry.mask[row[2:0]]) begin
            bank               = bank_of(entry.lcol, row);
            chroma_we[bank]    = 1'b1;
            chroma_waddr[bank] = {set_of(entry.lcol, row), entry.way[row[2:0]]};
            chroma_wdata[bank] = mem_rsp_i.data[64*half +: 64];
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
  // Tag store updates
  // ==========================================================================

  // Lock at lookup, unlock at interpolation read
  always_comb begin
    logic [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0] inc;
    logic [MC_BANKS-1:0][MC_SETS-1:0][MC_WAYS-1:0] dec;
    inc = '0;
    dec = '0;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (wq_push && !lk_noop && lk_primary[c][r]) begin
          inc[bank_of(lk_q.lcol[c], lk_q.lrow[r])]
             [set_of(lk_q.lcol[c], lk_q.lrow[r])][lk_way[c][r]] = 1'b1;
        end
        if (rd_issue && !wq_out.noop && wq_out.primary[c][r]) begin
          dec[bank_of(wq_out.win.lcol[c], wq_out.win.lrow[r])]
             [set_of(wq_out.win.lcol[c], wq_out.win.lrow[r])][wq_out.way[c][r]] = 1'b1;
        end
      end
    end
    for (int b = 0; b < MC_BANKS; b++) begin
      for (int s = 0; s < MC_SETS; s++) begin
        for (int w = 0; w < MC_WAYS; w++) begin
          lock_next[b][s][w] = lock_q[b][s][w] + MC_LOCK_W'(inc[b][s][w]) -
                               MC_LOCK_W'(dec[b][s][w]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < MC_BANKS; b++) begin
        tag_q[b] <= '0;
      end
      valid_q       <= '0;
      pend_luma_q   <= '0;
      pend_chroma_q <= '0;
      lock_q        <= '0;
      lru_q         <= '0;
    end else begin
      lock_q <= lock_next;

      // Allocate at lookup
      for (int c = 0; c < WIN_COLS; c++) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          if (wq_push && !lk_noop && lk_primary[c][r]) begin
            lru_q[lk_bank[c][r]][lk_set[c][r]] <= lk_way[c][r];
            if (lk_miss[c][r]) begin
              valid_q[lk_bank[c][r]][lk_set[c][r]][lk_way[c][r]]       <= 1'b1;
              pend_luma_q[lk_bank[c][r]][lk_set[c][r]][lk_way[c][r]]   <= 1'b1;
              pend_chroma_q[lk_bank[c][r]][lk_set[c][r]][lk_way[c][r]] <= 1'b1;
              tag_q[lk_bank[c][r]][lk_set[c][r]][lk_way[c][r]]         <= lk_tag[c][r];
            end
          end
        end
      end

      // Fill writes clear the pending flags
      for (int b = 0; b < MC_BANKS; b++) begin
        if (luma_we[b]) begin
          pend_luma_q[b][luma_waddr[b][MC_RAM_ADDR_W-1:1]][luma_waddr[b][0]] <= 1'b0;
        end
        if (chroma_we[b]) begin
          pend_chroma_q[b][chroma_waddr[b][MC_RAM_ADDR_W-1:1]][chroma_waddr[b][0]] <= 1'b0;
        end
      end

      // Slot invalidation and drained contexts; locks and pending fills stay
      for (int b = 0; b < MC_BANKS; b++) begin
        for (int s = 0; s < MC_SETS; s++) begin
          for (int w = 0; w < MC_WAYS; w++) begin
            if (lk_valid_q && lk_inv && lk_done &&
                tag_q[b][s][w].ctx == lk_q.ctx && tag_q[b][s][w].slot == lk_q.slot) begin
              valid_q[b][s][w] <= 1'b0;
            end
            if (clear_i[tag_q[b][s][w].ctx]) begin
              valid_q[b][s][w] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Interpolation read
  // ==========================================================================

  always_comb begin
    head_ready = 1'b1;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        logic [MC_BANK_W-1:0] bank;
        logic [MC_SET_W-1:0]  set;
        bank = bank_of(wq_out.win.lcol[c], wq_out.win.lrow[r]);
        set  = set_of(wq_out.win.lcol[c], wq_out.win.lrow[r]);
        if (!wq_out.noop && wq_out.primary[c][r] &&
            (pend_luma_q[bank][set][wq_out.way[c][r]] ||
             pend_chroma_q[bank][set][wq_out.way[c][r]])) begin
          head_ready = 1'b0;
        end
      end
    end
  end

  assign rd_issue = wq_out_valid && (credit_q != '0) &&
                    (head_ready || drain_i[wq_out.win.ctx]);
  assign wq_pop   = rd_issue;

  always_comb begin
    ram_re    = '0;
    ram_raddr = '0;
    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        logic [MC_BANK_W-1:0] bank;
        bank = bank_of(wq_out.win.lcol[c], wq_out.win.lrow[r]);
        if (rd_issue && !wq_out.noop && wq_out.primary[c][r]) begin
          ram_re[bank]    = 1'b1;
          ram_raddr[bank] = {set_of(wq_out.win.lcol[c], wq_out.win.lrow[r]), wq_out.way[c][r]};
        end
      end
    end
  end

  for (genvar b = 0; b < MC_BANKS; b++) begin : g_bank
    hv_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (MC_RAM_DEPTH)
    ) u_luma (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (luma_we[b]),
      .waddr_i (luma_waddr[b]),
      .wdata_i (mem_rsp_i.data),
      .re_i    (ram_re[b]),
      .raddr_i (ram_raddr[b]),
      .rdata_o (luma_rdata[b])
    );

    hv_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (MC_RAM_DEPTH)
    ) u_chroma (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (chroma_we[b]),
      .waddr_i (chroma_waddr[b]),
      .wdata_i (chroma_wdata[b]),
      .re_i    (ram_re[b]),
      .raddr_i (ram_raddr[b]),
      .rdata_o (chroma_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      credit_q   <= CREDIT_W'(CREDITS);
    end else begin
      rd_valid_q <= rd_issue;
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

  always_comb begin
    logic [WIN_COLS-1:0][WIN_ROWS-1:0][127:0] luma_line;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0][63:0]  chroma_line;
    logic [127:0]                              line;
    logic [63:0]                               cline;

    for (int c = 0; c < WIN_COLS; c++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        luma_line[c][r]   = luma_rdata[bank_of(rd_q.win.lcol[c], rd_q.win.lrow[r])];
        chroma_line[c][r] = chroma_rdata[bank_of(rd_q.win.lcol[c], rd_q.win.lrow[r])];
      end
    end

    for (int j = 0; j < WIN_LUMA; j++) begin
      for (int k = 0; k < WIN_LUMA; k++) begin
        line = luma_line[rd_q.win.luma_ci[k]][rd_q.win.luma_ri[j]];
        smp_luma_o[j][k] = rd_q.noop ? 8'd0 :
                           line[8*{rd_q.win.luma_sub[j], rd_q.win.luma_off[k]} +: 8];
      end
    end

    for (int j = 0; j < WIN_CHROMA; j++) begin
      for (int k = 0; k < WIN_CHROMA; k++) begin
        cline = chroma_line[rd_q.win.chroma_ci[k]][rd_q.win.chroma_ri[j]];
        smp_cb_o[j][k] = rd_q.noop ? 8'd0 : cline[16*rd_q.win.chroma_off[k] +: 8];
        smp_cr_o[j][k] = rd_q.noop ? 8'd0 : cline[16*rd_q.win.chroma_off[k] + 8 +: 8];
      end
    end
  end

  assign smp_valid_o          = rd_valid_q;
  assign smp_frac_x_o         = rd_q.win.frac_x;
  assign smp_frac_y_o         = rd_q.win.frac_y;
  assign smp_cfrac_x_o        = rd_q.win.cfrac_x;
  assign smp_cfrac_y_o        = rd_q.win.cfrac_y;
  assign smp_side_o.noop      = rd_q.noop;
  assign smp_side_o.blk       = rd_q.win.blk;
  assign smp_side_o.bi_first  = rd_q.win.bi_first;
  assign smp_side_o.bi_second = rd_q.win.bi_second;
  assign smp_side_o.last      = rd_q.win.last;
  assign smp_side_o.wp        = rd_q.win.wp;
  assign smp_side_o.ctx       = rd_q.win.ctx;

  // ==========================================================================
  // Busy
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_cnt_q[c] <= ctx_cnt_q[c] +
                        CNT_W'(wq_push && lk_q.ctx == CTX_W'(c)) +
                        CNT_W'(miss_push && lk_q.ctx == CTX_W'(c)) -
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
    if (rd_valid_q) begin
      busy_o[rd_q.win.ctx] = 1'b1;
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
  `HV_ASSERT(a_rsp_to_busy_fill,
             !mem_rsp_valid_i || fill_busy_q[mem_rsp_i.tag[FILL_IDX_W-1:0]])
  `HV_ASSERT(a_credit_range, credit_q <= CREDIT_W'(CREDITS))
  `HV_ASSERT(a_oldest_fits, !(lk_valid_q && !lk_inv && !lk_noop && !wq_out_valid &&
                              fill_busy_q == '0 && !miss_valid && !lk_fits))
  `HV_ASSERT_KNOWN(a_lk_valid_known, lk_valid_q)
  `HV_COVER(c_lookup_stall, lk_valid_q && !lk_inv && !lk_noop && !lk_fits)
  `HV_COVER(c_invalidate_wait, lk_valid_q && lk_inv && !lk_done)

endmodule
