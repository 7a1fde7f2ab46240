// ============================================================================
// hv_mem_rd.sv : read queues, read issue and response routing
// ============================================================================

`include "hv_assert.svh"

module hv_mem_rd
  import hv_pkg::*;
  import hv_mem_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  glb_cfg_t               glb_cfg_i,
  output logic                   win_re_o,
  output wt_addr_t               win_raddr_o,
  input  win_cfg_t               win_rdata_i,
  input  logic     [NUM_CTX-1:0] stop_i,

  // Read clients
  input  logic     [NUM_RD_CLIENTS-1:0] req_valid_i,
  output logic     [NUM_RD_CLIENTS-1:0] req_ready_o,
  input  mem_req_t [NUM_RD_CLIENTS-1:0] req_i,

  // Response buffers: beat space, descriptors and read data
  output logic      [NUM_RD_CLIENTS-1:0]                 rob_res_o,
  output logic      [      BEAT_SHIFT:0]                 rob_beats_o,
  input  logic      [NUM_RD_CLIENTS-1:0][   ROB_PTR_W:0] rob_free_i,
  input  logic      [NUM_RD_CLIENTS-1:0][ ROB_PTR_W-1:0] rob_base_i,
  output logic      [NUM_RD_CLIENTS-1:0]                 rob_desc_valid_o,
  input  logic      [NUM_RD_CLIENTS-1:0]                 rob_desc_ready_i,
  input  logic      [NUM_RD_CLIENTS-1:0][DESC_CNT_W-1:0] rob_desc_free_i,
  output rob_desc_t                                      rob_desc_o,
  output logic      [NUM_RD_CLIENTS-1:0]                 rob_wr_o,
  output logic      [     ROB_PTR_W-1:0]                 rob_wr_ptr_o,
  output logic      [    AXI_DATA_W-1:0]                 rob_wr_data_o,
  output logic                                           rob_wr_err_o,

  // AXI4 read address and data
  output logic [  AXI_ID_W-1:0] m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,

  // Work-window reads not yet answered by the AXI port, and the read that
  // enters the table in this cycle
  output logic       [TRK_DEPTH-1:0] trk_valid_o,
  output trk_range_t [TRK_DEPTH-1:0] trk_o,
  output logic       [TRK_DEPTH-1:0] trk_free_o,
  output logic                       trk_add_o,
  output logic       [    TRK_W-1:0] trk_add_idx_o,
  output trk_range_t                 trk_add_range_o,

  // Errors
  output logic             viol_o,
  output logic [CTX_W-1:0] viol_ctx_o,
  output logic             axi_err_o,
  output logic [CTX_W-1:0] axi_err_ctx_o
);

  typedef struct packed {
    logic [RD_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } ar_t;

  // Requests admitted only with queue space behind the check pipeline
  logic      [     NUM_RD_CLIENTS-1:0]                 admit;
  logic      [               REFQ_W:0]                 ref_free;
  logic      [$clog2(RDQ_DEPTH+1)-1:0]                 plain_count;
  logic                                                plain_room;
  logic                                                ref_room;

  // Checked requests
  logic                                                chk_valid;
  logic                                                chk_ready;
  chk_req_t                                            chk;
  logic      [           RD_CLI_W-1:0]                 chk_client;

  // Plain queue and reference queue
  logic                                                plain_in_ready;
  logic                                                plain_valid;
  logic                                                plain_take;
  rd_entry_t                                           plain;
  logic                                                ref_in_ready;
  logic                                                ref_valid;
  logic                                                ref_take;
  rd_entry_t                                           ref_entry;
  logic      [            MERGE_W-1:0]                 ref_nsub;
  rd_sub_t   [          MERGE_MAX-1:0]                 ref_sub;
  logic                                                prefer_ref_q;

  // Issue stage
  logic                                                cur_valid_q;
  rd_entry_t                                           cur_q;
  logic      [            MERGE_W-1:0]                 cur_nsub_q;
  rd_sub_t   [          MERGE_MAX-1:0]                 cur_sub_q;
  logic      [            MERGE_W-1:0]                 cur_next_q;
  logic                                                cur_desc_q;
  logic      [        REQ_BEATS_W-1:0]                 cur_left_q;
  logic                                                cur_synth_q;
  logic                                                cur_free;
  logic                                                load;
  logic                                                load_ref;

  logic                                                need_piece;
  logic      [           BEAT_SHIFT:0]                 room;
  logic      [           BEAT_SHIFT:0]                 piece_beats;
  logic                                                step;
  logic                                                desc_more;
  logic                                                piece_more;
  logic                                                finish;

  // Response buffer space after this cycle
  logic      [     NUM_RD_CLIENTS-1:0][   ROB_PTR_W:0] free_next;
  logic      [     NUM_RD_CLIENTS-1:0][DESC_CNT_W-1:0] desc_next;
  logic                                                plain_start;
  logic                                                ref_start;
  rob_desc_t                                           desc;

  // ID pool
  logic      [         MAX_RD_OUT-1:0]                 id_free_q;
  rd_id_t    [         MAX_RD_OUT-1:0]                 id_tab_q;
  logic      [         MAX_RD_OUT-1:0]                 id_pick;
  logic      [            RD_ID_W-1:0]                 id_new;
  logic                                                id_avail;
  logic      [         MAX_RD_OUT-1:0]                 id_alloc;
  logic      [         MAX_RD_OUT-1:0]                 id_release;

  // AR and R
  logic                                                ar_in_ready;
  ar_t                                                 ar_in;
  ar_t                                                 ar_out;
  logic                                                rready_q;
  logic                                                r_valid_q;
  logic      [            RD_ID_W-1:0]                 r_id_q;
  logic      [         AXI_DATA_W-1:0]                 r_data_q;
  logic                                                r_err_q;
  logic                                                r_last_q;
  rd_id_t                                              r_entry;

  // Tracked work-window reads
  logic      [          TRK_DEPTH-1:0]                 trk_valid_q;
  logic      [          TRK_DEPTH-1:0][  PIECES_W-1:0] trk_left_q;
  logic      [          TRK_CNT_W-1:0]                 trk_used_q;
  logic      [          TRK_DEPTH-1:0]                 trk_free_q;
  logic                                                trk_room;
  logic      [          TRK_DEPTH-1:0]                 trk_pick;
  logic      [              TRK_W-1:0]                 trk_new;
  logic                                                trk_alloc;
  logic      [           PIECES_W-1:0]                 trk_pieces;
  logic                                                trk_back;
  logic                                                trk_back_free;
  logic                                                trk_synth_free;
  logic      [          TRK_DEPTH-1:0]                 trk_free;

  // ==========================================================================
  // Arbitration and window check
  // ==========================================================================

  // A request enters the check pipeline only when its queue has room for it
  // and for the two requests ahead of it, so the pipeline never stalls and
  // a full reference queue cannot hold up plain reads.
  assign plain_room = (int'(plain_count) + CHK_STAGES < RDQ_DEPTH);
  assign ref_room   = (int'(ref_free) > CHK_STAGES);
  assign trk_room   = (int'(trk_used_q) + CHK_STAGES < TRK_DEPTH);

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_admit
    assign admit[c] = req_valid_i[c] && rready_q
                   && (req_i[c].ref_fetch ? ref_room
                                          : (plain_room && (trk_room || (req_i[c].win != WIN_WORK))));
  end

  hv_mem_chk #(
    .N(NUM_RD_CLIENTS)
  ) u_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .glb_cfg_i   (glb_cfg_i),
    .win_re_o    (win_re_o),
    .win_raddr_o (win_raddr_o),
    .win_rdata_i (win_rdata_i),
    .req_valid_i (admit),
    .req_ready_o (req_ready_o),
    .req_i       (req_i),
    .out_valid_o (chk_valid),
    .out_ready_i (chk_ready),
    .out_o       (chk),
    .out_client_o(chk_client)
  );

  assign chk_ready  = chk.ref_fetch ? ref_in_ready : plain_in_ready;
  assign viol_o     = chk_valid && chk_ready && !chk.ok;
  assign viol_ctx_o = chk.ctx;

  // ==========================================================================
  // Queues
  // ==========================================================================

  hv_fifo #(
    .T    (rd_entry_t),
    .DEPTH(RDQ_DEPTH)
  ) u_plain (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(1'b0),
    .in_valid_i(chk_valid && !chk.ref_fetch),
    .in_ready_o(plain_in_ready),
    .in_data_i(
    '{
      client: chk_client,
      ctx: chk.ctx,
      pattern: chk.pattern,
      addr: chk.addr,
      len: chk.len,
      ok: chk.ok,
      tag: chk.tag,
      tracked: chk.work && chk.ok,
      trk: trk_new
    }
    ),
    .out_valid_o(plain_valid),
    .out_ready_i(plain_take),
    .out_data_o(plain),
    .count_o(plain_count)
  );

  hv_mem_refq u_refq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .glb_cfg_i  (glb_cfg_i),
    .in_valid_i (chk_valid && chk.ref_fetch),
    .in_ready_o (ref_in_ready),
    .in_i       (chk),
    .in_client_i(chk_client),
    .out_valid_o(ref_valid),
    .out_ready_i(ref_take),
    .out_o      (ref_entry),
    .out_nsub_o (ref_nsub),
    .out_sub_o  (ref_sub),
    .free_o     (ref_free)
  );

  // An entry starts only when its client can take all of its descriptors
  // and its first burst. A client that is slow to take its responses then
  // holds up the other queue only for its own multi-burst reads.
  function automatic logic can_start(
    input logic [RD_CLI_W-1:0] client, input logic [BEAT_SHIFT-1:0] block_beat,
    input logic [AXI_LEN_W-1:0] len, input logic [MERGE_W-1:0] nsub, input logic synth,
    input logic [NUM_RD_CLIENTS-1:0][ROB_PTR_W:0] free,
    input logic [NUM_RD_CLIENTS-1:0][DESC_CNT_W-1:0] desc_free);
    logic [REQ_BEATS_W:0] first;
    first = (REQ_BEATS_W + 1)'(PIECE_BEATS) - (REQ_BEATS_W + 1)'(block_beat);
    if ((REQ_BEATS_W + 1)'(len) + 1'b1 < first) begin
      first = (REQ_BEATS_W + 1)'(len) + 1'b1;
    end
    return (desc_free[client] > DESC_CNT_W'(nsub))
        && (synth || ((REQ_BEATS_W + 1)'(free[client]) >= first));
  endfunction

  // Space left after the step of the entry that finishes this cycle
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_next
    assign free_next[c] = rob_free_i[c] - (rob_res_o[c] ? (ROB_PTR_W + 1)'(piece_beats) : '0);
    assign desc_next[c] = rob_desc_free_i[c] - DESC_CNT_W'(rob_desc_valid_o[c]);
  end

  assign plain_start = plain_valid && can_start(
    plain.client,
    plain.addr[BLOCK_SHIFT-1:BEAT_SHIFT],
    plain.len,
    '0,
    !plain.ok || stop_i[plain.ctx],
    free_next,
    desc_next
  );
  assign ref_start = ref_valid && can_start(
    ref_entry.client,
    ref_entry.addr[BLOCK_SHIFT-1:BEAT_SHIFT],
    ref_entry.len,
    ref_nsub,
    !ref_entry.ok || stop_i[ref_entry.ctx],
    free_next,
    desc_next
  );

  // Alternate between the queues when both can start
  assign load_ref = ref_start && (!plain_start || prefer_ref_q);
  assign load = cur_free && (plain_start || ref_start);
  assign plain_take = load && !load_ref;
  assign ref_take = load && load_ref;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_ref_q <= 1'b0;
    end else if (load && plain_start && ref_start) begin
      prefer_ref_q <= !load_ref;
    end
  end

  // ==========================================================================
  // Issue stage: descriptors in order, bursts cut at 256-byte boundaries
  // ==========================================================================

  assign room        = (BEAT_SHIFT + 1)'(PIECE_BEATS)
                     - (BEAT_SHIFT + 1)'(cur_q.addr[BLOCK_SHIFT-1:BEAT_SHIFT]);
  assign piece_beats = (cur_left_q < REQ_BEATS_W'(room)) ? (BEAT_SHIFT + 1)'(cur_left_q) : room;
  assign need_piece = !cur_synth_q && (cur_left_q != '0);

  assign step = cur_valid_q
             && (!cur_desc_q || rob_desc_ready_i[cur_q.client])
             && (!need_piece || ((rob_free_i[cur_q.client] >= (ROB_PTR_W + 1)'(piece_beats))
                                 && id_avail && ar_in_ready));

  assign desc_more = cur_desc_q && (cur_next_q != cur_nsub_q);
  assign piece_more = need_piece && (cur_left_q != REQ_BEATS_W'(piece_beats));
  assign finish = step && !desc_more && !piece_more;
  assign cur_free = !cur_valid_q || finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      cur_nsub_q  <= '0;
      cur_sub_q   <= '0;
      cur_next_q  <= '0;
      cur_desc_q  <= 1'b0;
      cur_left_q  <= '0;
      cur_synth_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
      cur_next_q  <= '0;
      cur_desc_q  <= 1'b1;
      if (load_ref) begin
        cur_q       <= ref_entry;
        cur_nsub_q  <= ref_nsub;
        cur_sub_q   <= ref_sub;
        cur_left_q  <= REQ_BEATS_W'(ref_entry.len) + 1'b1;
        cur_synth_q <= !ref_entry.ok || stop_i[ref_entry.ctx];
      end else begin
        cur_q        <= plain;
        cur_nsub_q   <= '0;
        cur_sub_q    <= '0;
        cur_sub_q[0] <= '{tag: plain.tag, len: plain.len};
        cur_left_q   <= REQ_BEATS_W'(plain.len) + 1'b1;
        cur_synth_q  <= !plain.ok || stop_i[plain.ctx];
      end
    end else if (step) begin
      cur_valid_q <= !finish;
      if (cur_desc_q) begin
        cur_next_q <= cur_next_q + 1'b1;
        cur_desc_q <= desc_more;
      end
      if (need_piece) begin
        cur_q.addr <= cur_q.addr + (AXI_ADDR_W'(piece_beats) << BEAT_SHIFT);
        cur_left_q <= cur_left_q - REQ_BEATS_W'(piece_beats);
      end
    end
  end

  // The synthetic decision is taken once per entry, so a request whose
  // first burst went out gets all of its bursts even if a drain starts.
  always_comb begin
    desc       = '0;
    desc.ctx   = cur_q.ctx;
    desc.tag   = cur_sub_q[cur_next_q].tag;
    desc.len   = cur_sub_q[cur_next_q].len;
    desc.synth = cur_synth_q;
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_issue
    assign rob_desc_valid_o[c] = step && cur_desc_q && (cur_q.client == RD_CLI_W'(c));
    assign rob_res_o[c]        = step && need_piece && (cur_q.client == RD_CLI_W'(c));
  end

  assign rob_desc_o  = desc;
  assign rob_beats_o = piece_beats;

  // ==========================================================================
  // ID pool: one burst per ID
  // ==========================================================================

  assign id_pick     = id_free_q & (~id_free_q + 1'b1);
  assign id_avail    = (id_free_q != '0);

  always_comb begin
    id_new = '0;
    for (int unsigned i = 0; i < MAX_RD_OUT; i++) begin
      if (id_pick[i]) begin
        id_new = RD_ID_W'(i);
      end
    end
  end

  assign id_alloc   = (step && need_piece) ? id_pick : '0;
  assign id_release = (r_valid_q && r_last_q) ? (MAX_RD_OUT'(1) << r_id_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q <= '1;
      id_tab_q  <= '0;
    end else begin
      id_free_q <= (id_free_q & ~id_alloc) | id_release;
      if (r_valid_q) begin
        id_tab_q[r_id_q].ptr <= r_entry.ptr + 1'b1;
      end
      if (step && need_piece) begin
        id_tab_q[id_new] <= '{
          client: cur_q.client,
          ctx: cur_q.ctx,
          ptr: rob_base_i[cur_q.client],
          tracked: cur_q.tracked,
          trk: cur_q.trk
        };
      end
    end
  end

  // ==========================================================================
  // AR channel
  // ==========================================================================

  assign ar_in = '{
      id: id_new,
      addr: cur_q.addr ^ swizzle(cur_q.pattern, glb_cfg_i.dram_map.bank_lo),
      len: AXI_LEN_W'(piece_beats - 1'b1)
    };

  hv_fifo #(
    .T    (ar_t),
    .DEPTH(2)
  ) u_ar (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (step && need_piece),
    .in_ready_o (ar_in_ready),
    .in_data_i  (ar_in),
    .out_valid_o(m_axi_arvalid_o),
    .out_ready_i(m_axi_arready_i),
    .out_data_o (ar_out),
    .count_o    ()
  );

  assign m_axi_arid_o   = AXI_ID_W'(ar_out.id);
  assign m_axi_araddr_o = ar_out.addr;
  assign m_axi_arlen_o  = ar_out.len;

  // ==========================================================================
  // R channel: space is reserved, so it is never held off
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid_i && rready_q;
      if (m_axi_rvalid_i && rready_q) begin
        r_id_q   <= RD_ID_W'(m_axi_rid_i);
        r_data_q <= m_axi_rdata_i;
        r_err_q  <= m_axi_rresp_i[1];
        r_last_q <= m_axi_rlast_i;
      end
    end
  end

  assign m_axi_rready_o = rready_q;
  assign r_entry        = id_tab_q[r_id_q];
  assign axi_err_o      = r_valid_q && r_err_q;
  assign axi_err_ctx_o  = r_entry.ctx;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rob
    assign rob_wr_o[c] = r_valid_q && (r_entry.client == RD_CLI_W'(c));
  end

  assign rob_wr_ptr_o  = r_entry.ptr;
  assign rob_wr_data_o = r_data_q;
  assign rob_wr_err_o  = r_err_q;

  // ==========================================================================
  // Work-window reads, held until their data is back
  // ==========================================================================

  trk_range_t [TRK_DEPTH-1:0] trk_q;
  trk_range_t                 trk_range;

  // A write of the same bytes taken in the same cycle or later waits for
  // these in hv_mem_wr.
  // Each entry counts the bursts of its read still to be answered, and a
  // read answered without a burst is freed when the issue stage loads it.
  assign trk_alloc = chk_valid && chk_ready && !chk.ref_fetch && chk.work && chk.ok;
  assign trk_pick = ~trk_valid_q & (trk_valid_q + 1'b1);
  assign trk_pieces = PIECES_W'(((REQ_BEATS_W + 1)'(chk.addr[BLOCK_SHIFT-1:BEAT_SHIFT])
                                 + (REQ_BEATS_W + 1)'(chk.len)) >> BEAT_SHIFT) + 1'b1;
  assign trk_range = '{
      ctx: chk.ctx,
      lo: chk.addr[AXI_ADDR_W-1:BEAT_SHIFT],
      hi: chk.end_addr[AXI_ADDR_W:BEAT_SHIFT]
    };

  always_comb begin
    trk_new = '0;
    for (int unsigned e = 0; e < TRK_DEPTH; e++) begin
      if (trk_pick[e]) begin
        trk_new = TRK_W'(e);
      end
    end
  end

  assign trk_back       = r_valid_q && r_last_q && r_entry.tracked;
  assign trk_back_free  = trk_back && (trk_left_q[r_entry.trk] == PIECES_W'(1));
  assign trk_synth_free = load && !load_ref && plain.tracked && stop_i[plain.ctx];

  always_comb begin
    trk_free = '0;
    if (trk_back_free) begin
      trk_free[r_entry.trk] = 1'b1;
    end
    if (trk_synth_free) begin
      trk_free[plain.trk] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= '0;
      trk_q       <= '0;
      trk_left_q  <= '0;
      trk_used_q  <= '0;
      trk_free_q  <= '0;
    end else begin
      trk_valid_q <= trk_valid_q & ~trk_free;
      if (trk_back) begin
        trk_left_q[r_entry.trk] <= trk_left_q[r_entry.trk] - 1'b1;
      end
      if (trk_alloc) begin
        trk_valid_q[trk_new] <= 1'b1;
        trk_q[trk_new]       <= trk_range;
        trk_left_q[trk_new]  <= trk_pieces;
      end
      trk_used_q <= trk_used_q + TRK_CNT_W'(trk_alloc) - TRK_CNT_W'(trk_back_free)
                  - TRK_CNT_W'(trk_synth_free);
      trk_free_q <= trk_free;
    end
  end

  // The free strobe is a cycle late, which only lengthens a wait by a
  // cycle, because a freed entry is taken again at the earliest in the
  // cycle after it is freed
  assign trk_valid_o     = trk_valid_q;
  assign trk_o           = trk_q;
  assign trk_free_o      = trk_free_q;
  assign trk_add_o       = trk_alloc;
  assign trk_add_idx_o   = trk_new;
  assign trk_add_range_o = trk_range;

  // Bursts in flight, counted apart from the pool
  logic [RD_ID_W:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (RD_ID_W + 1)'(step && need_piece)
                  - (RD_ID_W + 1)'(r_valid_q && r_last_q);
    end
  end

  logic unused_rd;
  assign unused_rd = ^{m_axi_rresp_i[0], cur_q.len, cur_q.ok, cur_q.tag};

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_chk_never_stalls, !chk_valid || chk_ready)
  `HV_ASSERT(a_r_id_busy, !r_valid_q || !id_free_q[r_id_q])
  `HV_ASSERT(a_r_id_range, !(m_axi_rvalid_i && rready_q) || ((m_axi_rid_i >> RD_ID_W) == '0))
  `HV_ASSERT(a_alloc_free, (id_alloc & ~id_free_q) == '0)
  `HV_ASSERT(a_no_alloc_release_clash, (id_alloc & id_release) == '0)
  `HV_ASSERT(
    a_piece_block,
    !(step && need_piece) || ((cur_q.addr[BLOCK_SHIFT-1:BEAT_SHIFT] + piece_beats) <= (BEAT_SHIFT + 1)'(PIECE_BEATS)))
  `HV_ASSERT(a_outstanding, $countones(~id_free_q) == int'(inflight_q))
  `HV_ASSERT(a_outstanding_max, int'(inflight_q) <= MAX_RD_OUT)
  `HV_ASSERT(a_trk_room, !trk_alloc || (trk_pick != '0))
  `HV_ASSERT(a_trk_used, $countones(trk_valid_q) == int'(trk_used_q))
  `HV_ASSERT(a_trk_back, !trk_back || (trk_valid_q[r_entry.trk] && (trk_left_q[r_entry.trk] != '0)))
  `HV_ASSERT(a_trk_synth, !trk_synth_free || trk_valid_q[plain.trk])
  `HV_COVER(c_trk_full, !trk_room)
  `HV_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i, ar_out)
  `HV_ASSERT_KNOWN(a_ar_valid_known, m_axi_arvalid_o)
  `HV_ASSERT_KNOWN(a_r_ready_known, m_axi_rready_o)

endmodule
