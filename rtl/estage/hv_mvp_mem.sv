// ============================================================================
// hv_mvp_mem.sv : above-row state and co-located motion traffic
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_mem
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  stop_i,
  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] work_base_i,

  // New picture: no above record has been written yet
  input logic pic_start_i,

  // Above stream, restarted at every slice start and resume
  input  logic         hold_i,
  input  logic         start_valid_i,
  input  above_start_t start_i,
  output logic         win_valid_o,
  input  logic         win_ready_i,
  output above_win_t   win_o,

  // List 1 of the above neighbours of a window already taken
  input  logic      [MBADDR_W-1:0] l1_addr_i,
  output logic                     l1_hit_o,
  output above_l1_t                l1_o,

  // Above record writes in raster order
  input  logic                      aw_valid_i,
  output logic                      aw_ready_o,
  input  logic       [MBADDR_W-1:0] aw_addr_i,
  input  logic       [   MBX_W-1:0] aw_x_i,
  input  edge_t                     aw_data_i,
  input  list_edge_t                aw_l1_i,

  // Co-located motion writes
  input  logic                    cw_valid_i,
  output logic                    cw_ready_o,
  input  logic [  AXI_ADDR_W-1:0] cw_addr_i,
  input  logic [      SLOT_W-1:0] cw_slot_i,
  input  logic [8*AXI_DATA_W-1:0] cw_data_i,

  // Co-located motion of a macroblock: looked up, and loaded when asked for
  input  logic                        cl_load_i,
  input  logic       [  MBADDR_W-1:0] cl_mb_i,
  input  logic       [AXI_ADDR_W-1:0] cl_addr_i,
  input  logic       [    SLOT_W-1:0] cl_slot_i,
  output col_state_e                  cl_state_o,
  output col_mb_t                     cl_data_o,

  // Writer position after a restore
  input logic                set_issued_i,
  input logic [MBADDR_W-1:0] set_issued_addr_i,

  // Above-left record of the next macroblock, saved and restored
  input  logic        [MBADDR_W-1:0] resume_addr_i,
  output above_keep_t                keep_o,
  input  logic                       keep_set_i,
  input  above_keep_t                keep_i,

  // Memory client
  output logic      mv_req_valid_o,
  input  logic      mv_req_ready_i,
  output mem_req_t  mv_req_o,
  input  logic      mv_rsp_valid_i,
  output logic      mv_rsp_ready_o,
  input  mem_rsp_t  mv_rsp_i,
  output logic      mv_wreq_valid_o,
  input  logic      mv_wreq_ready_i,
  output mem_req_t  mv_wreq_o,
  output logic      mv_wdat_valid_o,
  input  logic      mv_wdat_ready_i,
  output mem_wdat_t mv_wdat_o,
  input  logic      mv_wrsp_valid_i,
  output logic      mv_wrsp_ready_o,
  input  mem_wrsp_t mv_wrsp_i,

  output logic writes_idle_o,
  output logic idle_o,
  output logic work_idle_o
);

  // The ring reads up to five macroblocks ahead of the window, which covers
  // the tail of the DRAM latency at 300 cycles a macroblock
  localparam int unsigned RING = 8;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned FWD = 4;
  localparam int unsigned PEND = 4;
  localparam int unsigned REC_BEATS = 4;
  localparam int unsigned COL_BEATS = 8;
  localparam int unsigned ADDR_S_W = MBADDR_W + 2;

  typedef logic signed [ADDR_S_W-1:0] saddr_t;

  // ==========================================================================
  // Consumer position
  // ==========================================================================

  logic         [  MBX_W:0] width_q;
  logic         [MBX_W-1:0] cur_x_q;
  logic         [MBY_W-1:0] cur_y_q;
  saddr_t                   cur_addr_q;
  logic                     running_q;
  logic                     restart_wait_q;
  saddr_t                   start_addr;
  logic                     start_go;
  above_start_t             start_now;
  logic                     start_pend_q;
  above_start_t             start_q;
  logic                     restored_q;

  // A start that comes while E restores its units waits for this unit's
  // save record. The syntax decoder is restored first, and the kept
  // above-left record must be in place before the ring reads that column.
  assign start_go  = (start_valid_i || start_pend_q) && (!hold_i || restored_q) && !stop_i;
  assign start_now = start_valid_i ? start_i : start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pend_q <= 1'b0;
      start_q      <= '0;
      restored_q   <= 1'b0;
    end else begin
      if (start_valid_i) begin
        start_q <= start_i;
      end
      start_pend_q <= (start_valid_i || start_pend_q) && !start_go && !stop_i;
      restored_q   <= hold_i && (restored_q || keep_set_i);
    end
  end

  assign start_addr = saddr_t'(MBADDR_W'(start_now.mb_y) * MBADDR_W'(start_now.width_mbs))
                    + saddr_t'(start_now.mb_x);

  // ==========================================================================
  // Read ring
  // ==========================================================================

  logic     [    RING-1:0]                           slot_valid_q;
  logic     [    RING-1:0]                           slot_busy_q;
  logic     [    RING-1:0]                           slot_drop_q;
  saddr_t   [    RING-1:0]                           slot_tag_q;
  logic     [    RING-1:0][               MBX_W-1:0] slot_x_q;
  logic     [    RING-1:0][                     1:0] slot_beat_q;
  logic     [    RING-1:0][REC_BEATS*AXI_DATA_W-1:0] slot_data_q;
  saddr_t                                            rd_next_q;
  logic     [   MBX_W-1:0]                           rd_x_q;
  logic     [    RING_W:0]                           rd_inflight_q;

  saddr_t                                            horizon;
  logic     [  RING_W-1:0]                           rd_slot;
  logic                                              rd_write_ok;
  logic                                              rd_allowed;
  logic                                              rd_fire;
  logic                                              ring_ok;
  logic                                              fwd_hit;
  logic                                              keep_hit;
  logic                                              fwd_fill;
  logic                                              req_valid_q;
  mem_req_t                                          req_q;
  logic                                              rsp_fire;
  logic     [  RING_W-1:0]                           rsp_slot;

  logic     [MBADDR_W-1:0]                           issued;
  logic     [    PEND-1:0]                           pend_valid;
  logic     [    PEND-1:0][               MBX_W-1:0] pend_x;

  localparam logic [MEM_TAG_W-1:0] COL_TAG = MEM_TAG_W'(8'h40);
  localparam int unsigned COL_ENTRIES = 4;

  // Co-located entries by macroblock address modulo 4
  col_state_e [COL_ENTRIES-1:0]                 ce_state_q;
  logic       [COL_ENTRIES-1:0][  MBADDR_W-1:0] ce_mb_q;
  logic       [COL_ENTRIES-1:0][AXI_ADDR_W-1:0] ce_addr_q;
  logic       [COL_ENTRIES-1:0][    SLOT_W-1:0] ce_slot_q;
  logic       [COL_ENTRIES-1:0][     CTX_W-1:0] ce_ctx_q;
  logic       [COL_ENTRIES-1:0][           2:0] ce_beat_q;
  logic       [COL_ENTRIES-1:0]                 ce_stale_q;
  col_mb_t    [COL_ENTRIES-1:0]                 ce_data_q;
  logic       [  NUM_SLOTS-1:0]                 col_dirty;
  logic                                         ce_issue;
  logic       [            1:0]                 ce_pick;

  // A read waits while its slot has a co-located write to answer, also in
  // the cycle in which that write is taken
  always_comb begin
    ce_issue = 1'b0;
    ce_pick  = '0;
    for (int e = COL_ENTRIES - 1; e >= 0; e--) begin
      if (ce_state_q[e] == CE_NEED && !col_dirty[ce_slot_q[e]]
          && !(cw_valid_i && cw_ready_o && cw_slot_i == ce_slot_q[e])) begin
        ce_issue = !req_valid_q && !stop_i;
        ce_pick  = 2'(e);
      end
    end
  end

  // Oldest record the current macroblock needs (its above-left)
  assign horizon = cur_addr_q - saddr_t'(width_q) - saddr_t'(1);
  assign rd_slot = rd_next_q[RING_W-1:0];

  // A pending write blocks every read of its column, because the record of
  // the row below, or of the picture before, lands at the same address. The
  // write taken in this cycle is not pending yet, so it is compared here.
  always_comb begin
    rd_write_ok = (rd_next_q >= 0) && (rd_next_q < saddr_t'(issued))
               && !(aw_valid_i && aw_ready_o && aw_x_i == rd_x_q);
    for (int p = 0; p < PEND; p++) begin
      if (pend_valid[p] && pend_x[p] == rd_x_q) begin
        rd_write_ok = 1'b0;
      end
    end
  end

  assign ring_ok    = running_q && !stop_i && !restart_wait_q && !start_go && !start_pend_q
                   && (rd_next_q >= 0)
                   && (rd_next_q - horizon < saddr_t'(RING))
                   && !slot_busy_q[rd_slot]
                   && (!slot_valid_q[rd_slot] || slot_tag_q[rd_slot] < horizon);
  assign rd_allowed = ring_ok && !fwd_hit && !keep_hit && !req_valid_q && !ce_issue && rd_write_ok;
  assign rd_fire = rd_allowed;
  assign fwd_fill = ring_ok && (fwd_hit || keep_hit);
  assign rsp_fire = mv_rsp_valid_i && !mv_rsp_i.tag[6];
  assign rsp_slot = mv_rsp_i.tag[RING_W-1:0];

  // Reads are claimed in the ring when they are latched, then held until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (ce_issue) begin
      req_valid_q <= 1'b1;
      req_q       <= '0;
      req_q.ctx   <= ce_ctx_q[ce_pick];
      req_q.win   <= WIN_FRAME;
      req_q.addr  <= ce_addr_q[ce_pick];
      req_q.len   <= AXI_LEN_W'(COL_BEATS - 1);
      req_q.swz   <= 1'b1;
      req_q.slot  <= ce_slot_q[ce_pick];
      req_q.tag   <= COL_TAG | MEM_TAG_W'(ce_pick);
    end else if (rd_fire) begin
      req_valid_q <= 1'b1;
      req_q       <= '0;
      req_q.ctx   <= ctx_i;
      req_q.win   <= WIN_WORK;
      req_q.addr  <= work_base_i + AXI_ADDR_W'(WK_ABOVE_E) + AXI_ADDR_W'({rd_x_q, 6'd0});
      req_q.len   <= AXI_LEN_W'(REC_BEATS - 1);
      req_q.tag   <= MEM_TAG_W'(rd_slot);
    end else if (mv_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign mv_req_valid_o = req_valid_q;
  assign mv_req_o       = req_q;

  assign mv_rsp_ready_o = 1'b1;

  // ==========================================================================
  // Recent above records
  // ==========================================================================

  // The last records written are kept by address modulo 4 and fill the ring
  // without a read. In a narrow picture the record above-right is written
  // just before it is needed, and its write and read would both wait on DRAM.
  logic   [FWD-1:0]                           fwd_valid_q;
  saddr_t [FWD-1:0]                           fwd_tag_q;
  logic   [FWD-1:0][REC_BEATS*AXI_DATA_W-1:0] fwd_data_q;
  logic   [    1:0]                           fwd_slot;

  assign fwd_slot = rd_next_q[1:0];

  // A hit also needs the write of this picture, so an entry left from the
  // picture before is never taken
  assign fwd_hit = fwd_valid_q[fwd_slot] && (fwd_tag_q[fwd_slot] == rd_next_q)
                && (rd_next_q < saddr_t'(issued));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= '0;
      fwd_tag_q   <= '0;
    end else if (pic_start_i || start_go) begin
      fwd_valid_q <= '0;
    end else if (aw_valid_i && aw_ready_o) begin
      fwd_valid_q[aw_addr_i[1:0]] <= 1'b1;
      fwd_tag_q[aw_addr_i[1:0]]   <= saddr_t'(aw_addr_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_valid_i && aw_ready_o) begin
      fwd_data_q[aw_addr_i[1:0]] <= (REC_BEATS * AXI_DATA_W)'({aw_l1_i, aw_data_i});
    end
  end

  // ==========================================================================
  // Above-left record over a switch
  // ==========================================================================

  // After a switch in mid-row the DRAM column of the next macroblock's
  // above-left record already holds its left neighbour's record. The ring's
  // copy is saved and fills the ring in place of that read after the restore.
  // A context switched out again before its stream restarts passes on the
  // record it was given, because the ring still belongs to the context before.
  // The syntax decoder can take the window of the macroblock it resumes at
  // before it meets the switch point. The above-left record of the last
  // window taken is therefore held as well, because the ring may have
  // dropped it by the save.
  logic                       keep_valid_q;
  saddr_t                     keep_addr_q;
  logic        [   CTX_W-1:0] keep_ctx_q;
  above_keep_t                keep_q;
  logic                       keep_mine;
  logic                       horizon_held;
  logic                       stream_own_q;
  logic        [   CTX_W-1:0] stream_ctx_q;
  logic                       taken_valid_q;
  logic        [MBADDR_W-1:0] taken_mb_q;
  above_keep_t                taken_keep_q;

  assign keep_mine = keep_valid_q && (keep_ctx_q == ctx_i);
  assign keep_hit = keep_mine && (keep_addr_q == rd_next_q);
  assign horizon_held = slot_valid_q[horizon[RING_W-1:0]] && !slot_busy_q[horizon[RING_W-1:0]]
                     && (slot_tag_q[horizon[RING_W-1:0]] == horizon);

  always_comb begin
    keep_o      = '0;
    keep_o.addr = horizon[MBADDR_W-1:0];
    if (!stream_own_q || stream_ctx_q != ctx_i) begin
      keep_o       = keep_q;
      keep_o.valid = keep_mine;
    end else if (taken_valid_q && taken_mb_q == resume_addr_i) begin
      keep_o = taken_keep_q;
    end else if (running_q && cur_y_q != '0 && cur_x_q != '0) begin
      if (horizon_held) begin
        keep_o.valid = 1'b1;
        keep_o.rec = edge_t'(slot_data_q[horizon[RING_W-1:0]][$bits(edge_t)-1:0]);
        keep_o.l1 =
          list_edge_t'(slot_data_q[horizon[RING_W-1:0]][$bits(edge_t)+:$bits(list_edge_t)]);
      end else if (keep_mine && keep_addr_q == horizon) begin
        keep_o = keep_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q <= 1'b0;
      keep_addr_q  <= '0;
      keep_ctx_q   <= '0;
      stream_own_q <= 1'b0;
      stream_ctx_q <= '0;
    end else if (keep_set_i) begin
      keep_valid_q <= keep_i.valid;
      keep_addr_q  <= saddr_t'(keep_i.addr);
      keep_ctx_q   <= ctx_i;
      stream_own_q <= 1'b0;
    end else begin
      if (pic_start_i) begin
        keep_valid_q <= 1'b0;
      end
      if (start_go) begin
        stream_own_q <= 1'b1;
        stream_ctx_q <= ctx_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_set_i) begin
      keep_q <= keep_i;
    end
  end

  // ==========================================================================
  // Window to the syntax decoder
  // ==========================================================================

  function automatic logic present(input saddr_t addr, input logic [RING-1:0] valid,
                                   input saddr_t [RING-1:0] tags, input logic [RING-1:0] busy);
    logic [RING_W-1:0] slot;
    slot = addr[RING_W-1:0];
    return valid[slot] && !busy[slot] && tags[slot] == addr;
  endfunction

  logic   need_d;
  logic   need_c;
  saddr_t addr_b;

  assign addr_b = cur_addr_q - saddr_t'(width_q);
  assign need_d = (cur_x_q != '0);
  assign need_c = ({1'b0, cur_x_q} + 1'b1 < width_q);

  always_comb begin
    win_o = '0;
    if (cur_y_q == '0) begin
      win_valid_o = running_q && !start_pend_q;
    end else begin
      win_valid_o = running_q && !start_pend_q &&
        present(addr_b, slot_valid_q, slot_tag_q, slot_busy_q) &&
        (!need_d || present(addr_b - 1, slot_valid_q, slot_tag_q, slot_busy_q)) &&
        (!need_c || present(addr_b + 1, slot_valid_q, slot_tag_q, slot_busy_q));
      win_o.b_valid = 1'b1;
      win_o.b = edge_t'(slot_data_q[addr_b[RING_W-1:0]][$bits(edge_t)-1:0]);
      win_o.d_valid = need_d;
      win_o.d = edge_t'(slot_data_q[RING_W'(addr_b[RING_W-1:0]-1'b1)][$bits(edge_t)-1:0]);
      win_o.c_valid = need_c;
      win_o.c = edge_t'(slot_data_q[RING_W'(addr_b[RING_W-1:0]+1'b1)][$bits(edge_t)-1:0]);
    end
  end

  // ==========================================================================
  // List 1 of the windows taken, by macroblock address
  // ==========================================================================

  localparam int unsigned L1_ENTRIES = 4;

  logic      [L1_ENTRIES-1:0]               l1_valid_q;
  logic      [L1_ENTRIES-1:0][MBADDR_W-1:0] l1_tag_q;
  above_l1_t [L1_ENTRIES-1:0]               l1_data_q;
  above_l1_t                                l1_win;
  logic      [           1:0]               l1_put;
  logic      [           1:0]               l1_get;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic list_edge_t l1_part(input logic [REC_BEATS*AXI_DATA_W-1:0] data);
    return list_edge_t'(data[$bits(edge_t)+:$bits(list_edge_t)]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    l1_win = '0;
    if (cur_y_q != '0) begin
      l1_win.b = l1_part(slot_data_q[addr_b[RING_W-1:0]]);
      if (need_d) begin
        l1_win.d = l1_part(slot_data_q[RING_W'(addr_b[RING_W-1:0]-1'b1)]);
      end
      if (need_c) begin
        l1_win.c = l1_part(slot_data_q[RING_W'(addr_b[RING_W-1:0]+1'b1)]);
      end
    end
  end

  // Above-left record of the last window taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_valid_q <= 1'b0;
      taken_mb_q    <= '0;
    end else if (start_go || keep_set_i || pic_start_i) begin
      taken_valid_q <= 1'b0;
    end else if (win_valid_o && win_ready_i) begin
      taken_valid_q <= 1'b1;
      taken_mb_q    <= cur_addr_q[MBADDR_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_o && win_ready_i) begin
      taken_keep_q.valid <= (cur_y_q != '0) && need_d;
      taken_keep_q.addr  <= MBADDR_W'(addr_b - saddr_t'(1));
      taken_keep_q.rec   <= win_o.d;
      taken_keep_q.l1    <= l1_win.d;
    end
  end

  assign l1_put   = cur_addr_q[1:0];
  assign l1_get   = l1_addr_i[1:0];
  assign l1_hit_o = l1_valid_q[l1_get] && l1_tag_q[l1_get] == l1_addr_i;
  assign l1_o     = l1_data_q[l1_get];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= '0;
      l1_tag_q   <= '0;
    end else if (win_valid_o && win_ready_i && !start_go) begin
      l1_valid_q[l1_put] <= 1'b1;
      l1_tag_q[l1_put]   <= cur_addr_q[MBADDR_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_o && win_ready_i && !start_go) begin
      l1_data_q[l1_put] <= l1_win;
    end
  end

  // ==========================================================================
  // Co-located entries: load, responses and lookup
  // ==========================================================================

  logic [            1:0] cl_index;
  logic                   cl_match;
  logic                   ce_rsp;
  logic [            1:0] ce_rsp_index;
  logic                   cw_fire;
  logic [COL_ENTRIES-1:0] ce_written;

  assign cl_index = cl_mb_i[1:0];
  assign cl_match     = ce_state_q[cl_index] != CE_NONE && !ce_stale_q[cl_index]
                     && ce_ctx_q[cl_index] == ctx_i && ce_mb_q[cl_index] == cl_mb_i
                     && ce_addr_q[cl_index] == cl_addr_i;
  assign cl_state_o = cl_match ? ce_state_q[cl_index] : CE_NONE;
  assign cl_data_o = ce_data_q[cl_index];
  assign ce_rsp = mv_rsp_valid_i && mv_rsp_i.tag[6];
  assign ce_rsp_index = mv_rsp_i.tag[1:0];
  assign cw_fire = cw_valid_i && cw_ready_o;

  // A co-located write of the same bytes, from a later picture of the slot
  always_comb begin
    for (int e = 0; e < COL_ENTRIES; e++) begin
      ce_written[e] = cw_fire && ce_addr_q[e] == cw_addr_i;
    end
  end

  // An entry in flight is never taken over, so its data stays its own. A
  // write of its bytes drops a loaded entry and marks a read in flight as
  // stale, and a stale read ends without data, because an entry is only
  // valid for the picture that wrote the slot before the read. A stop marks
  // every read in flight stale in the same way and drops the reads not yet
  // issued, because the stopped job takes no more co-located motion.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_state_q <= {COL_ENTRIES{CE_NONE}};
      ce_stale_q <= '0;
      ce_mb_q    <= '0;
      ce_addr_q  <= '0;
      ce_slot_q  <= '0;
      ce_ctx_q   <= '0;
      ce_beat_q  <= '0;
    end else begin
      for (int e = 0; e < COL_ENTRIES; e++) begin
        if (ce_written[e] && ce_state_q[e] == CE_READY) begin
          ce_state_q[e] <= CE_NONE;
        end
        if ((ce_written[e] || stop_i) && ce_state_q[e] == CE_FLIGHT) begin
          ce_stale_q[e] <= 1'b1;
        end
        if (stop_i && ce_state_q[e] == CE_NEED) begin
          ce_state_q[e] <= CE_NONE;
        end
      end
      if (cl_load_i && !cl_match && ce_state_q[cl_index] != CE_FLIGHT
          && !(ce_issue && ce_pick == cl_index)) begin
        ce_state_q[cl_index] <= CE_NEED;
        ce_mb_q[cl_index]    <= cl_mb_i;
        ce_addr_q[cl_index]  <= cl_addr_i;
        ce_slot_q[cl_index]  <= cl_slot_i;
        ce_ctx_q[cl_index]   <= ctx_i;
      end
      if (ce_issue) begin
        ce_state_q[ce_pick] <= CE_FLIGHT;
        ce_stale_q[ce_pick] <= ce_written[ce_pick];
        ce_beat_q[ce_pick]  <= '0;
      end
      if (ce_rsp) begin
        ce_beat_q[ce_rsp_index] <= ce_beat_q[ce_rsp_index] + 1'b1;
        if (mv_rsp_i.last) begin
          ce_state_q[ce_rsp_index] <= (ce_stale_q[ce_rsp_index] || ce_written[ce_rsp_index] || stop_i)
                                    ? CE_NONE : CE_READY;
          ce_stale_q[ce_rsp_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ce_rsp && !ce_stale_q[ce_rsp_index] && !stop_i) begin
      ce_data_q[ce_rsp_index][ce_beat_q[ce_rsp_index]*AXI_DATA_W+:AXI_DATA_W] <= mv_rsp_i.data;
    end
  end

  logic ce_busy;
  logic ce_stale_ok;

  always_comb begin
    ce_busy     = 1'b0;
    ce_stale_ok = 1'b1;
    for (int e = 0; e < COL_ENTRIES; e++) begin
      if (ce_state_q[e] == CE_NEED || ce_state_q[e] == CE_FLIGHT) begin
        ce_busy = 1'b1;
      end
      if (ce_stale_q[e] && ce_state_q[e] != CE_FLIGHT) begin
        ce_stale_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stream and ring control
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q        <= '0;
      cur_x_q        <= '0;
      cur_y_q        <= '0;
      cur_addr_q     <= '0;
      running_q      <= 1'b0;
      restart_wait_q <= 1'b0;
      slot_valid_q   <= '0;
      slot_busy_q    <= '0;
      slot_drop_q    <= '0;
      slot_tag_q     <= '0;
      slot_x_q       <= '0;
      slot_beat_q    <= '0;
      rd_next_q      <= '0;
      rd_x_q         <= '0;
      rd_inflight_q  <= '0;
    end else begin
      // Reads in flight at a stop are counted back and their beats dropped
      if (stop_i) begin
        running_q    <= 1'b0;
        slot_valid_q <= '0;
        slot_drop_q  <= slot_drop_q | slot_busy_q;
      end else if (start_go) begin
        width_q        <= start_now.width_mbs;
        cur_x_q        <= start_now.mb_x;
        cur_y_q        <= start_now.mb_y;
        cur_addr_q     <= start_addr;
        running_q      <= 1'b1;
        restart_wait_q <= 1'b1;
        slot_valid_q   <= '0;
        if (start_now.mb_y == '0) begin
          rd_next_q <= '0;
          rd_x_q    <= '0;
        end else if (start_now.mb_x != '0) begin
          rd_next_q <= start_addr - saddr_t'(start_now.width_mbs) - saddr_t'(1);
          rd_x_q    <= start_now.mb_x - 1'b1;
        end else begin
          rd_next_q <= start_addr - saddr_t'(start_now.width_mbs);
          rd_x_q    <= '0;
        end
      end else begin
        // Reads from before a restart drain before new ones go out
        if (restart_wait_q && rd_inflight_q == '0) begin
          restart_wait_q <= 1'b0;
        end

        if (win_valid_o && win_ready_i) begin
          cur_addr_q <= cur_addr_q + 1'b1;
          if ({1'b0, cur_x_q} + 1'b1 == width_q) begin
            cur_x_q <= '0;
            cur_y_q <= cur_y_q + 1'b1;
          end else begin
            cur_x_q <= cur_x_q + 1'b1;
          end
        end

        if (rd_fire || fwd_fill) begin
          slot_valid_q[rd_slot] <= 1'b1;
          slot_busy_q[rd_slot]  <= rd_fire;
          slot_tag_q[rd_slot]   <= rd_next_q;
          slot_x_q[rd_slot]     <= rd_x_q;
          slot_beat_q[rd_slot]  <= '0;
          rd_next_q             <= rd_next_q + 1'b1;
          rd_x_q                <= ({1'b0, rd_x_q} + 1'b1 == width_q) ? '0 : rd_x_q + 1'b1;
        end
      end

      if (rsp_fire) begin
        slot_beat_q[rsp_slot] <= slot_beat_q[rsp_slot] + 1'b1;
        if (mv_rsp_i.last) begin
          slot_busy_q[rsp_slot] <= 1'b0;
          slot_drop_q[rsp_slot] <= 1'b0;
        end
      end

      case ({
        rd_fire, rsp_fire && mv_rsp_i.last
      })
        2'b10:   rd_inflight_q <= rd_inflight_q + 1'b1;
        2'b01:   rd_inflight_q <= rd_inflight_q - 1'b1;
        default: rd_inflight_q <= rd_inflight_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire && !slot_drop_q[rsp_slot] && !stop_i) begin
      slot_data_q[rsp_slot][slot_beat_q[rsp_slot]*AXI_DATA_W+:AXI_DATA_W] <= mv_rsp_i.data;
    end
    if (fwd_fill) begin
      slot_data_q[rd_slot] <= keep_hit ? (REC_BEATS*AXI_DATA_W)'({keep_q.l1, keep_q.rec})
                                       : fwd_data_q[fwd_slot];
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  logic             queue_idle;
  logic [MBX_W-1:0] ab_x;
  logic             ab_hold;

  // An above record is not issued while a read of its column is out, so the
  // read returns the record it was issued for
  always_comb begin
    ab_hold = 1'b0;
    for (int s = 0; s < RING; s++) begin
      if (slot_busy_q[s] && slot_x_q[s] == ab_x) begin
        ab_hold = 1'b1;
      end
    end
  end

  hv_mvp_wr #(
    .PEND     (PEND),
    .REC_BEATS(REC_BEATS),
    .COL_BEATS(COL_BEATS)
  ) u_wr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_i            (ctx_i),
    .work_base_i      (work_base_i),
    .pic_start_i      (pic_start_i),
    .aw_valid_i       (aw_valid_i),
    .aw_ready_o       (aw_ready_o),
    .aw_addr_i        (aw_addr_i),
    .aw_x_i           (aw_x_i),
    .aw_data_i        (aw_data_i),
    .aw_l1_i          (aw_l1_i),
    .ab_x_o           (ab_x),
    .ab_hold_i        (ab_hold),
    .cw_valid_i       (cw_valid_i),
    .cw_ready_o       (cw_ready_o),
    .cw_addr_i        (cw_addr_i),
    .cw_slot_i        (cw_slot_i),
    .cw_data_i        (cw_data_i),
    .set_issued_i     (set_issued_i),
    .set_issued_addr_i(set_issued_addr_i),
    .issued_o         (issued),
    .pend_valid_o     (pend_valid),
    .pend_x_o         (pend_x),
    .mv_wreq_valid_o  (mv_wreq_valid_o),
    .mv_wreq_ready_i  (mv_wreq_ready_i),
    .mv_wreq_o        (mv_wreq_o),
    .mv_wdat_valid_o  (mv_wdat_valid_o),
    .mv_wdat_ready_i  (mv_wdat_ready_i),
    .mv_wdat_o        (mv_wdat_o),
    .mv_wrsp_valid_i  (mv_wrsp_valid_i),
    .mv_wrsp_ready_o  (mv_wrsp_ready_o),
    .mv_wrsp_i        (mv_wrsp_i),
    .col_dirty_o      (col_dirty),
    .idle_o           (writes_idle_o),
    .queue_idle_o     (queue_idle)
  );

  assign idle_o      = writes_idle_o && (rd_inflight_q == '0) && !ce_busy;
  assign work_idle_o = queue_idle && (rd_inflight_q == '0) && !ce_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  assign unused_rsp = ^{mv_rsp_i.err, mv_rsp_i.tag[7], mv_rsp_i.tag[5:RING_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  `HV_ASSERT_HANDSHAKE(a_rd_req, mv_req_valid_o, mv_req_ready_i, mv_req_o)
  `HV_ASSERT(a_rsp_busy, !rsp_fire || slot_busy_q[rsp_slot])
  `HV_ASSERT(a_fill_slot, !(fwd_fill && rsp_fire) || rsp_slot != rd_slot)
  `HV_ASSERT(a_rec_fits, $bits(edge_t) + $bits(list_edge_t) <= REC_BEATS * AXI_DATA_W)
  `HV_ASSERT(a_col_rsp, !ce_rsp || ce_state_q[ce_rsp_index] == CE_FLIGHT)
  `HV_ASSERT(a_col_stale, ce_stale_ok)
  `HV_ASSERT(a_inflight_max, rd_inflight_q <= (RING_W + 1)'(RING))
  `HV_ASSERT(a_start_once, !(start_valid_i && start_pend_q))
  `HV_ASSERT(a_stop_no_read, !(stop_i && (ce_issue || rd_fire || fwd_fill || cl_load_i)))
  `HV_ASSERT(a_read_after_write, !(rd_fire && aw_valid_i && aw_ready_o && aw_x_i == rd_x_q))
  `HV_ASSERT(a_write_after_read, !(mv_wreq_valid_o && !mv_wreq_o.tag[7] && ab_hold))
  `HV_ASSERT(a_drop_busy, (slot_drop_q & ~slot_busy_q) == '0)
  `HV_ASSERT(a_drop_ring, (rsp_fire && (stop_i || slot_drop_q[rsp_slot])) |=> !slot_valid_q[$past
                          (rsp_slot)])
  `HV_ASSERT(a_drop_col, (ce_rsp && (stop_i || ce_stale_q[ce_rsp_index])) |=> ce_state_q[$past
                         (ce_rsp_index)] != CE_READY)

endmodule
