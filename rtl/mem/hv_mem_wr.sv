// ============================================================================
// hv_mem_wr.sv : write queue, data buffers, write issue and responses
// ============================================================================

`include "hv_assert.svh"

module hv_mem_wr
  import hv_pkg::*;
  import hv_mem_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  glb_cfg_t glb_cfg_i,
  output logic     win_re_o,
  output wt_addr_t win_raddr_o,
  input  win_cfg_t win_rdata_i,

  // Work-window reads not yet answered, and the read that enters the table
  // in this cycle
  input logic       [TRK_DEPTH-1:0] trk_valid_i,
  input trk_range_t [TRK_DEPTH-1:0] trk_i,
  input logic       [TRK_DEPTH-1:0] trk_free_i,
  input logic                       trk_add_i,
  input logic       [    TRK_W-1:0] trk_add_idx_i,
  input trk_range_t                 trk_add_range_i,

  // Write clients
  input  logic      [NUM_WR_CLIENTS-1:0] wreq_valid_i,
  output logic      [NUM_WR_CLIENTS-1:0] wreq_ready_o,
  input  mem_req_t  [NUM_WR_CLIENTS-1:0] wreq_i,
  output logic      [NUM_WR_CLIENTS-1:0] wrsp_valid_o,
  input  logic      [NUM_WR_CLIENTS-1:0] wrsp_ready_i,
  output mem_wrsp_t [NUM_WR_CLIENTS-1:0] wrsp_o,

  // Write data buffers
  output logic                                           open_o,
  input  logic      [NUM_WR_CLIENTS-1:0]                 dat_valid_i,
  output logic      [NUM_WR_CLIENTS-1:0]                 dat_pop_o,
  input  mem_wdat_t [NUM_WR_CLIENTS-1:0]                 dat_i,
  input  logic      [NUM_WR_CLIENTS-1:0][WDAT_CNT_W-1:0] dat_count_i,

  // AXI4 write address, data and response
  output logic [  AXI_ID_W-1:0] m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,

  // Completions and errors
  output logic [NUM_WR_CLIENTS-1:0]            done_o,
  output logic [NUM_WR_CLIENTS-1:0][CTX_W-1:0] done_ctx_o,
  output logic                                 viol_o,
  output logic [         CTX_W-1:0]            viol_ctx_o,
  output logic                                 axi_err_o,
  output logic [         CTX_W-1:0]            axi_err_ctx_o
);

  typedef struct packed {
    logic [WR_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_t;

  localparam int unsigned CNT_W = WDAT_CNT_W + 1;
  localparam int unsigned WQ_PTR_W = $clog2(WRQ_DEPTH);

  // Checked requests and completion rings
  logic                                                           chk_valid;
  logic                                                           chk_ready;
  chk_req_t                                                       chk;
  logic      [      WR_CLI_W-1:0]                                 chk_client;
  logic                                                           push;
  logic      [      PIECES_W-1:0]                                 chk_pieces;

  logic      [NUM_WR_CLIENTS-1:0][WCOMP_DEPTH-1:0]                comp_valid_q;
  logic      [NUM_WR_CLIENTS-1:0][WCOMP_DEPTH-1:0][MEM_TAG_W-1:0] comp_tag_q;
  logic      [NUM_WR_CLIENTS-1:0][WCOMP_DEPTH-1:0][    CTX_W-1:0] comp_ctx_q;
  logic      [NUM_WR_CLIENTS-1:0][WCOMP_DEPTH-1:0][ PIECES_W-1:0] comp_left_q;
  logic      [NUM_WR_CLIENTS-1:0][WCOMP_DEPTH-1:0]                comp_err_q;
  logic      [NUM_WR_CLIENTS-1:0][    WCOMP_W-1:0]                comp_head_q;
  logic      [NUM_WR_CLIENTS-1:0][    WCOMP_W-1:0]                comp_tail_q;

  // Write queue and issue stage
  logic                                                           wq_valid;
  logic                                                           wq_take;
  wr_entry_t                                                      wq_head;
  logic                                                           cur_valid_q;
  wr_entry_t                                                      cur_q;
  logic      [   REQ_BEATS_W-1:0]                                 cur_left_q;
  logic      [      BEAT_SHIFT:0]                                 room;
  logic      [      BEAT_SHIFT:0]                                 piece_beats;
  logic                                                           drop;
  logic                                                           step;
  logic                                                           finish;
  logic      [    AXI_ADDR_W-1:0]                                 swz_cur;
  logic      [    AXI_ADDR_W-1:0]                                 aw_addr;
  logic                                                           overlap_held;

  // Beats of the data buffers claimed by issued bursts
  logic      [NUM_WR_CLIENTS-1:0][ WDAT_CNT_W-1:0]                claimed_q;
  logic      [NUM_WR_CLIENTS-1:0]                                 claim;

  // Write data order
  logic                                                           ord_in_ready;
  wr_order_t                                                      ord_in;
  logic                                                           ord_valid;
  wr_order_t                                                      ord;
  logic                                                           ord_beat;
  logic                                                           ord_last;
  logic      [    BEAT_SHIFT-1:0]                                 beat_q;
  logic                                                           w_in_ready;
  w_t                                                             w_out;
  logic                                                           drop_done;

  // ID pool and channels
  logic      [    MAX_WR_OUT-1:0]                                 id_free_q;
  wr_id_t    [    MAX_WR_OUT-1:0]                                 id_tab_q;
  logic      [    MAX_WR_OUT-1:0]                                 id_pick;
  logic      [       WR_ID_W-1:0]                                 id_new;
  logic                                                           id_avail;
  logic      [    MAX_WR_OUT-1:0]                                 id_alloc;
  logic      [    MAX_WR_OUT-1:0]                                 id_release;
  logic                                                           aw_in_ready;
  aw_t                                                            aw_out;
  logic                                                           bready_q;
  logic                                                           b_valid_q;
  logic      [       WR_ID_W-1:0]                                 b_id_q;
  logic                                                           b_err_q;
  wr_id_t                                                         b_entry;

  // ==========================================================================
  // Arbitration and window check
  // ==========================================================================

  hv_mem_chk #(
    .N(NUM_WR_CLIENTS)
  ) u_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .glb_cfg_i   (glb_cfg_i),
    .win_re_o    (win_re_o),
    .win_raddr_o (win_raddr_o),
    .win_rdata_i (win_rdata_i),
    .req_valid_i (wreq_valid_i & {NUM_WR_CLIENTS{bready_q}}),
    .req_ready_o (wreq_ready_o),
    .req_i       (wreq_i),
    .out_valid_o (chk_valid),
    .out_ready_i (chk_ready),
    .out_o       (chk),
    .out_client_o(chk_client)
  );

  // ==========================================================================
  // Completion rings: one entry per request, answered in request order
  // ==========================================================================

  logic wq_in_ready;

  assign chk_pieces = PIECES_W'(((REQ_BEATS_W + 1)'(chk.addr[BLOCK_SHIFT-1:BEAT_SHIFT])
                                 + (REQ_BEATS_W + 1)'(chk.len)) >> BEAT_SHIFT) + 1'b1;
  assign chk_ready = wq_in_ready && !comp_valid_q[chk_client][comp_tail_q[chk_client]];
  assign push = chk_valid && chk_ready;
  assign viol_o = push && !chk.ok;
  assign viol_ctx_o = chk.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_valid_q <= '0;
      comp_tag_q   <= '0;
      comp_ctx_q   <= '0;
      comp_left_q  <= '0;
      comp_err_q   <= '0;
      comp_head_q  <= '0;
      comp_tail_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_WR_CLIENTS; c++) begin
        for (int unsigned s = 0; s < WCOMP_DEPTH; s++) begin
          logic b_hit;
          logic d_hit;
          b_hit = b_valid_q && (b_entry.client == WR_CLI_W'(c)) && (b_entry.comp == WCOMP_W'(s));
          d_hit = drop_done && (ord.client == WR_CLI_W'(c)) && (ord.comp == WCOMP_W'(s));
          comp_left_q[c][s] <= comp_left_q[c][s] - PIECES_W'(b_hit) - PIECES_W'(d_hit);
          if ((b_hit && b_err_q) || d_hit) begin
            comp_err_q[c][s] <= 1'b1;
          end
        end
        if (push && (chk_client == WR_CLI_W'(c))) begin
          comp_valid_q[c][comp_tail_q[c]] <= 1'b1;
          comp_tag_q[c][comp_tail_q[c]]   <= chk.tag;
          comp_ctx_q[c][comp_tail_q[c]]   <= chk.ctx;
          comp_left_q[c][comp_tail_q[c]]  <= chk_pieces;
          comp_err_q[c][comp_tail_q[c]]   <= 1'b0;
          comp_tail_q[c]                  <= comp_tail_q[c] + 1'b1;
        end
        if (wrsp_valid_o[c] && wrsp_ready_i[c]) begin
          comp_valid_q[c][comp_head_q[c]] <= 1'b0;
          comp_head_q[c]                  <= comp_head_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_rsp
    assign wrsp_valid_o[c]   = comp_valid_q[c][comp_head_q[c]]
                            && (comp_left_q[c][comp_head_q[c]] == '0);
    assign wrsp_o[c].tag = comp_tag_q[c][comp_head_q[c]];
    assign wrsp_o[c].err = comp_err_q[c][comp_head_q[c]];
    assign done_o[c] = wrsp_valid_o[c] && wrsp_ready_i[c];
    assign done_ctx_o[c] = comp_ctx_q[c][comp_head_q[c]];
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================

  logic              wq_push;
  logic [WQ_PTR_W:0] wq_count;

  assign wq_push = chk_valid && !comp_valid_q[chk_client][comp_tail_q[chk_client]] && wq_in_ready;

  hv_fifo #(
    .T    (wr_entry_t),
    .DEPTH(WRQ_DEPTH)
  ) u_wq (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(1'b0),
    .in_valid_i(chk_valid && !comp_valid_q[chk_client][comp_tail_q[chk_client]]),
    .in_ready_o(wq_in_ready),
    .in_data_i(
    '{
      client: chk_client,
      ctx: chk.ctx,
      pattern: chk.pattern,
      addr: chk.addr,
      len: chk.len,
      ok: chk.ok,
      comp: comp_tail_q[chk_client]
    }
    ),
    .out_valid_o(wq_valid),
    .out_ready_i(wq_take),
    .out_data_o(wq_head),
    .count_o(wq_count)
  );

  // ==========================================================================
  // Write after read: a write waits for earlier reads of its bytes
  // ==========================================================================

  // The AXI port does not order a read against a later write of the same
  // bytes, so a write waits until every overlapping work-window read that
  // the unit took before it or in the same cycle has its data back. The
  // compare runs when the write enters the queue, and the waits are kept
  // per queue slot beside the queue, cleared as the reads return.
  //
  // Both check pipelines take two cycles, so a read taken in the cycle of
  // the write enters the table in the cycle of the compare and is matched
  // on its way in. The late free strobe can still name that entry for its
  // previous read, so it must not clear the new wait.
  logic       [TRK_DEPTH-1:0]                hazard;
  trk_range_t                                chk_range;
  logic                                      add_hit;
  logic       [TRK_DEPTH-1:0]                hazard_add;
  logic       [TRK_DEPTH-1:0]                hazard_all;
  logic       [WRQ_DEPTH-1:0][TRK_DEPTH-1:0] wait_q;
  logic       [ WQ_PTR_W-1:0]                wq_wr_ptr_q;
  logic       [ WQ_PTR_W-1:0]                wq_rd_ptr_q;
  logic       [TRK_DEPTH-1:0]                cur_wait_q;
  logic                                      held;

  function automatic logic trk_hit(input trk_range_t read, input trk_range_t write);
    return (read.ctx == write.ctx) && ({1'b0, read.lo} < write.hi) && ({1'b0, write.lo} < read.hi);
  endfunction

  assign chk_range = '{
      ctx: chk.ctx,
      lo: chk.addr[AXI_ADDR_W-1:BEAT_SHIFT],
      hi: chk.end_addr[AXI_ADDR_W:BEAT_SHIFT]
    };

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_hazard
    assign hazard[e] = trk_valid_i[e] && trk_hit(trk_i[e], chk_range);
  end

  assign add_hit    = trk_add_i && trk_hit(trk_add_range_i, chk_range);
  assign hazard_add = add_hit ? (TRK_DEPTH'(1) << trk_add_idx_i) : '0;
  assign hazard_all = (hazard & ~trk_free_i) | hazard_add;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      wq_wr_ptr_q <= '0;
      wq_rd_ptr_q <= '0;
      cur_wait_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < WRQ_DEPTH; i++) begin
        wait_q[i] <= wait_q[i] & ~trk_free_i;
      end
      if (wq_push) begin
        wait_q[wq_wr_ptr_q] <= chk.ok ? hazard_all : '0;
        wq_wr_ptr_q         <= wq_wr_ptr_q + 1'b1;
      end
      if (wq_take) begin
        cur_wait_q  <= wait_q[wq_rd_ptr_q] & ~trk_free_i;
        wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      end else begin
        cur_wait_q <= cur_wait_q & ~trk_free_i;
      end
    end
  end

  assign held   = (cur_wait_q != '0);

  // ==========================================================================
  // Data buffers: a burst is issued only with all its beats held
  // ==========================================================================

  // The write data ports open with the B channel, in the cycle after reset
  assign open_o = bready_q;

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_dat
    assign claim[c]     = step && (cur_q.client == WR_CLI_W'(c));
    assign dat_pop_o[c] = ord_beat && (ord.client == WR_CLI_W'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claimed_q[c] <= '0;
      end else begin
        claimed_q[c] <= claimed_q[c] + (claim[c] ? WDAT_CNT_W'(piece_beats) : '0)
                      - WDAT_CNT_W'(dat_pop_o[c]);
      end
    end

    `HV_ASSERT(a_claim_held, claimed_q[c] <= dat_count_i[c])
    `HV_ASSERT(a_pop_held, !dat_pop_o[c] || dat_valid_i[c])
  end

  // ==========================================================================
  // Issue stage: one burst a cycle, sent or dropped
  // ==========================================================================

  assign room        = (BEAT_SHIFT + 1)'(PIECE_BEATS)
                     - (BEAT_SHIFT + 1)'(cur_q.addr[BLOCK_SHIFT-1:BEAT_SHIFT]);
  assign piece_beats = (cur_left_q < REQ_BEATS_W'(room)) ? (BEAT_SHIFT + 1)'(cur_left_q) : room;
  // Only a burst outside its windows is dropped. A write of a context that
  // is drained or halted has been taken from its client, so it completes.
  assign drop = !cur_q.ok;

  assign step = cur_valid_q
             && (CNT_W'(dat_count_i[cur_q.client]) - CNT_W'(claimed_q[cur_q.client])
                 >= CNT_W'(piece_beats))
             && ord_in_ready
             && (drop || (id_avail && aw_in_ready && !held && !overlap_held));

  assign finish = step && (cur_left_q == REQ_BEATS_W'(piece_beats));
  assign wq_take = wq_valid && (!cur_valid_q || finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      cur_left_q  <= '0;
    end else if (wq_take) begin
      cur_valid_q <= 1'b1;
      cur_q       <= wq_head;
      cur_left_q  <= REQ_BEATS_W'(wq_head.len) + 1'b1;
    end else if (step) begin
      cur_valid_q <= !finish;
      cur_q.addr  <= cur_q.addr + (AXI_ADDR_W'(piece_beats) << BEAT_SHIFT);
      cur_left_q  <= cur_left_q - REQ_BEATS_W'(piece_beats);
    end
  end

  assign swz_cur = swizzle(cur_q.pattern, glb_cfg_i.dram_map.bank_lo);
  assign aw_addr = cur_q.addr ^ swz_cur;

  assign ord_in = '{
      client: cur_q.client,
      comp: cur_q.comp,
      beats_m1: BEAT_SHIFT'(piece_beats - 1'b1),
      drop: drop
    };

  hv_fifo #(
    .T    (wr_order_t),
    .DEPTH(WORD_DEPTH)
  ) u_ord (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (step),
    .in_ready_o (ord_in_ready),
    .in_data_i  (ord_in),
    .out_valid_o(ord_valid),
    .out_ready_i(ord_valid && ord_beat && ord_last),
    .out_data_o (ord),
    .count_o    ()
  );

  // ==========================================================================
  // Write after write: a burst waits for earlier bursts of its bytes
  // ==========================================================================

  // Bursts of different IDs may land in either order, so a burst is issued
  // only when no burst of its bytes is still without its B response. The
  // match of the next burst against the span table is registered a cycle
  // ahead, and the burst issued in that cycle is added by a direct compare.
  logic     [SPAN_BLOCK_W-1:0] next_block_q;
  logic                        next_queued;
  logic     [  AXI_ADDR_W-1:0] head_addr;
  logic     [   REQ_BEATS_W:0] head_end;
  logic     [ REQ_BEATS_W-1:0] rest;
  wr_span_t                    cur_span;
  wr_span_t                    piece_span;
  wr_span_t                    queue_span;
  wr_span_t                    next_span;
  wr_span_t [  MAX_WR_OUT-1:0] span_q;
  logic     [  MAX_WR_OUT-1:0] span_hit;
  logic                        issue_hit;
  logic     [  MAX_WR_OUT-1:0] next_hit;
  logic     [  MAX_WR_OUT-1:0] cur_hit_q;

  // Burst at the head of the issue stage
  assign cur_span.block = aw_addr[AXI_ADDR_W-1:BLOCK_SHIFT];
  assign cur_span.lo = aw_addr[BLOCK_SHIFT-1:BEAT_SHIFT];
  assign cur_span.hi = (BEAT_SHIFT + 1)'(aw_addr[BLOCK_SHIFT-1:BEAT_SHIFT]) + piece_beats;

  // Following piece of the request, which starts a block
  assign rest = cur_left_q - REQ_BEATS_W'(room);
  assign piece_span.block = next_block_q ^ swz_cur[AXI_ADDR_W-1:BLOCK_SHIFT];
  assign piece_span.lo = '0;
  assign piece_span.hi    = (rest >= REQ_BEATS_W'(PIECE_BEATS)) ? (BEAT_SHIFT + 1)'(PIECE_BEATS)
                                                                : (BEAT_SHIFT + 1)'(rest);

  // First piece of the request at the queue head
  assign head_addr = wq_head.addr ^ swizzle(wq_head.pattern, glb_cfg_i.dram_map.bank_lo);
  assign head_end         = (REQ_BEATS_W + 1)'(head_addr[BLOCK_SHIFT-1:BEAT_SHIFT])
                          + (REQ_BEATS_W + 1)'(wq_head.len) + 1'b1;
  assign queue_span.block = head_addr[AXI_ADDR_W-1:BLOCK_SHIFT];
  assign queue_span.lo = head_addr[BLOCK_SHIFT-1:BEAT_SHIFT];
  assign queue_span.hi    = (head_end >= (REQ_BEATS_W + 1)'(PIECE_BEATS))
                          ? (BEAT_SHIFT + 1)'(PIECE_BEATS) : (BEAT_SHIFT + 1)'(head_end);

  assign next_queued = !cur_valid_q || (cur_left_q <= REQ_BEATS_W'(room));
  assign next_span = next_queued ? queue_span : piece_span;

  // Unanswered bursts that the next burst overlaps
  for (genvar i = 0; i < MAX_WR_OUT; i++) begin : g_span
    assign span_hit[i] = spans_overlap(next_span, span_q[i]);
  end

  assign issue_hit    = spans_overlap(next_span, cur_span);
  assign next_hit     = (span_hit & ~id_free_q & ~id_release) | (issue_hit ? id_alloc : '0);
  assign overlap_held = (cur_hit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q       <= '0;
      cur_hit_q    <= '0;
      next_block_q <= '0;
    end else begin
      if (step && !drop) begin
        span_q[id_new] <= cur_span;
      end

      if (wq_take || (step && !finish)) begin
        cur_hit_q <= next_hit;
      end else if (step) begin
        cur_hit_q <= '0;
      end else begin
        cur_hit_q <= cur_hit_q & ~id_release;
      end

      if (wq_take) begin
        next_block_q <= wq_head.addr[AXI_ADDR_W-1:BLOCK_SHIFT] + 1'b1;
      end else if (step) begin
        next_block_q <= next_block_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // ID pool and AW channel
  // ==========================================================================

  assign id_pick  = id_free_q & (~id_free_q + 1'b1);
  assign id_avail = (id_free_q != '0);

  always_comb begin
    id_new = '0;
    for (int unsigned i = 0; i < MAX_WR_OUT; i++) begin
      if (id_pick[i]) begin
        id_new = WR_ID_W'(i);
      end
    end
  end

  assign id_alloc   = (step && !drop) ? id_pick : '0;
  assign id_release = b_valid_q ? (MAX_WR_OUT'(1) << b_id_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q <= '1;
      id_tab_q  <= '0;
    end else begin
      id_free_q <= (id_free_q & ~id_alloc) | id_release;
      if (step && !drop) begin
        id_tab_q[id_new] <= '{client: cur_q.client, ctx: cur_q.ctx, comp: cur_q.comp};
      end
    end
  end

  hv_fifo #(
    .T    (aw_t),
    .DEPTH(2)
  ) u_aw (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (step && !drop),
    .in_ready_o (aw_in_ready),
    .in_data_i  ('{id: id_new, addr: aw_addr, len: AXI_LEN_W'(piece_beats - 1'b1)}),
    .out_valid_o(m_axi_awvalid_o),
    .out_ready_i(m_axi_awready_i),
    .out_data_o (aw_out),
    .count_o    ()
  );

  assign m_axi_awid_o   = AXI_ID_W'(aw_out.id);
  assign m_axi_awaddr_o = aw_out.addr;
  assign m_axi_awlen_o  = aw_out.len;

  // ==========================================================================
  // W channel: beats in AW order, dropped bursts drained at one beat a cycle
  // ==========================================================================

  assign ord_beat       = ord_valid && (ord.drop || w_in_ready);
  assign ord_last       = (beat_q == ord.beats_m1);
  assign drop_done      = ord_beat && ord_last && ord.drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (ord_beat) begin
      beat_q <= ord_last ? '0 : beat_q + 1'b1;
    end
  end

  hv_fifo #(
    .T    (w_t),
    .DEPTH(2)
  ) u_w (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ord_beat && !ord.drop),
    .in_ready_o (w_in_ready),
    .in_data_i  ('{data: dat_i[ord.client].data, strb: dat_i[ord.client].strb, last: ord_last}),
    .out_valid_o(m_axi_wvalid_o),
    .out_ready_i(m_axi_wready_i),
    .out_data_o (w_out),
    .count_o    ()
  );

  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = w_out.strb;
  assign m_axi_wlast_o = w_out.last;

  // ==========================================================================
  // B channel: never held off
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_err_q   <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      if (m_axi_bvalid_i && bready_q) begin
        b_id_q  <= WR_ID_W'(m_axi_bid_i);
        b_err_q <= m_axi_bresp_i[1];
      end
    end
  end

  assign m_axi_bready_o = bready_q;
  assign b_entry        = id_tab_q[b_id_q];
  assign axi_err_o      = b_valid_q && b_err_q;
  assign axi_err_ctx_o  = b_entry.ctx;

  // Bursts in flight, counted apart from the pool
  logic [WR_ID_W:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (WR_ID_W + 1)'(step && !drop) - (WR_ID_W + 1)'(b_valid_q);
    end
  end

  logic unused_wr;
  assign unused_wr = ^{m_axi_bresp_i[0], chk.ref_fetch, chk.work, cur_q.len, wq_count,
                       head_addr[BEAT_SHIFT-1:0]};

  // ==========================================================================
  // Checks
  // ==========================================================================

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_chk
    `HV_ASSERT_HANDSHAKE(a_wrsp, wrsp_valid_o[c], wrsp_ready_i[c], wrsp_o[c])
  end
  `HV_ASSERT(a_b_id_busy, !b_valid_q || !id_free_q[b_id_q])
  `HV_ASSERT(a_b_id_range, !(m_axi_bvalid_i && bready_q) || ((m_axi_bid_i >> WR_ID_W) == '0))
  `HV_ASSERT(a_alloc_free, (id_alloc & ~id_free_q) == '0)
  `HV_ASSERT(a_outstanding, $countones(~id_free_q) == int'(inflight_q))
  `HV_ASSERT(a_outstanding_max, int'(inflight_q) <= MAX_WR_OUT)
  `HV_ASSERT(a_wait_slot, (wq_wr_ptr_q - wq_rd_ptr_q) == wq_count[WQ_PTR_W-1:0])
  `HV_COVER(c_write_held, cur_valid_q && held)
  `HV_COVER(c_write_held_same_cycle, wq_push && chk.ok && add_hit)
  for (genvar i = 0; i < WRQ_DEPTH; i++) begin : g_wait_chk
    `HV_ASSERT(a_wait_tracked, (wait_q[i] & ~(trk_valid_i | trk_free_i)) == '0)
  end
  `HV_ASSERT(a_cur_wait_tracked, (cur_wait_q & ~(trk_valid_i | trk_free_i)) == '0)
  `HV_COVER(c_write_overlap_held, cur_valid_q && !drop && overlap_held)
  `HV_ASSERT(a_hit_busy, (cur_hit_q & id_free_q) == '0)
  `HV_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_o, m_axi_awready_i, aw_out)
  `HV_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, w_out)
  `HV_ASSERT_KNOWN(a_aw_valid_known, m_axi_awvalid_o)
  `HV_ASSERT_KNOWN(a_w_valid_known, m_axi_wvalid_o)

`ifndef SYNTHESIS
  // Bursts on the AXI port without their B response, kept apart from the
  // span table
  logic     [MAX_WR_OUT-1:0] port_open_q;
  wr_span_t [MAX_WR_OUT-1:0] port_span_q;
  wr_span_t                  port_span;
  logic     [MAX_WR_OUT-1:0] port_clash;
  logic     [MAX_WR_OUT-1:0] table_clash;

  assign port_span.block = m_axi_awaddr_o[AXI_ADDR_W-1:BLOCK_SHIFT];
  assign port_span.lo = m_axi_awaddr_o[BLOCK_SHIFT-1:BEAT_SHIFT];
  assign port_span.hi    = (BEAT_SHIFT + 1)'(m_axi_awaddr_o[BLOCK_SHIFT-1:BEAT_SHIFT])
                         + (BEAT_SHIFT + 1)'(m_axi_awlen_o) + 1'b1;

  for (genvar i = 0; i < MAX_WR_OUT; i++) begin : g_port_clash
    assign port_clash[i]  = port_open_q[i] && spans_overlap(port_span, port_span_q[i]);
    assign table_clash[i] = !id_free_q[i] && spans_overlap(cur_span, span_q[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= '0;
      port_span_q <= '0;
    end else begin
      if (m_axi_bvalid_i && bready_q) begin
        port_open_q[WR_ID_W'(m_axi_bid_i)] <= 1'b0;
      end
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        port_open_q[aw_out.id] <= 1'b1;
        port_span_q[aw_out.id] <= port_span;
      end
    end
  end

  `HV_ASSERT(a_no_overlap_issue, !(m_axi_awvalid_o && m_axi_awready_i) || (port_clash == '0))
  `HV_ASSERT(a_issue_clear, !(step && !drop) || (table_clash == '0))
`endif

endmodule
