// ============================================================================
// hv_cabad.sv : CABAC decoder, two bins a cycle by branch selection
// ============================================================================

`include "hv_assert.svh"

module hv_cabad
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic abort_i,

  // Syntax element requests
  input  logic          se_req_valid_i,
  output logic          se_req_ready_o,
  input  se_req_t       se_req_i,
  input  logic          se_req_ahead_i,
  input  logic    [1:0] se_req_prev_i,
  input  logic          se_drop_i,
  output logic          se_rsp_valid_o,
  output se_rsp_t       se_rsp_o,

  // Bit reader
  input  logic           br_valid_i,
  input  br_view_t       br_view_i,
  output logic           br_take_o,
  output logic     [5:0] br_count_o,

  // Coefficient buffer
  output logic     coef_wr_valid_o,
  input  logic     coef_wr_ready_i,
  output coef_wr_t coef_wr_o,
  output logic     coef_busy_o,

  // Save and restore
  input  logic                  save_req_i,
  output logic                  save_done_o,
  input  logic                  restore_req_i,
  output logic                  restore_done_o,
  input  logic [AXI_ADDR_W-1:0] save_base_i,
  input  logic [     CTX_W-1:0] save_ctx_i,
  input  logic [           9:0] restore_init_i,

  // Save record memory client
  output logic      sv_req_valid_o,
  input  logic      sv_req_ready_i,
  output mem_req_t  sv_req_o,
  input  logic      sv_rsp_valid_i,
  output logic      sv_rsp_ready_o,
  input  mem_rsp_t  sv_rsp_i,
  output logic      sv_wreq_valid_o,
  input  logic      sv_wreq_ready_i,
  output mem_req_t  sv_wreq_o,
  output logic      sv_wdat_valid_o,
  input  logic      sv_wdat_ready_i,
  output mem_wdat_t sv_wdat_o,
  input  logic      sv_wrsp_valid_i,
  output logic      sv_wrsp_ready_o,
  input  mem_wrsp_t sv_wrsp_i,

  output logic idle_o
);

  typedef enum logic [2:0] {
    M_RUN     = 3'd0,
    M_INIT    = 3'd1,
    M_FLUSH   = 3'd2,
    M_SAVE    = 3'd3,
    M_RESTORE = 3'd4
  } mode_e;

  mode_e                     mode_q;
  logic                      save_pend_q;
  logic                      restore_pend_q;
  logic     [NUM_GROUPS-1:0] groups_q;
  logic                      flush_sent_q;
  logic                      save_req_q;
  logic                      restore_req_q;

  logic                      next_valid;
  logic     [COEF_IDX_W-1:0] next_base;
  logic                      ahead_valid;
  elem_t                     ahead_elem;
  ctl_t                      ahead_state;
  logic     [           1:0] ahead_prev;
  elem_t                     chain_elem;
  elem_t                     now_elem;
  logic     [COEF_IDX_W-1:0] coef_base;

  // ==========================================================================
  // Request decode
  // ==========================================================================

  elem_t                     req_elem;
  ctl_t                      req_state;
  logic                      req_decode;
  logic                      req_region_needed;
  logic     [           1:0] req_region;
  logic                      req_region_ready;
  logic     [           2:0] cache_valid;
  blk_cat_e                  cache_cat;

  hv_cabad_req u_req (
    .req_i          (se_req_i),
    .cache_valid_i  (cache_valid),
    .cache_cat_i    (cache_cat),
    .elem_o         (req_elem),
    .state_o        (req_state),
    .decode_o       (req_decode),
    .region_needed_o(req_region_needed),
    .region_o       (req_region),
    .region_ready_o (req_region_ready)
  );

  // ==========================================================================
  // Units
  // ==========================================================================

  elem_t                               elem;
  ctl_t                                cur;
  ctl_t                                branch;
  bin_plan_t                           plan0;
  bin_plan_t  [ 1:0]                   plan1;
  logic       [ 1:0]                   same;
  ctx_state_t                          ctx0;
  ctx_state_t [ 1:0]                   ctx1;
  logic       [11:0][CACHE_SLOT_W-1:0] rd_slot;
  ctx_state_t [11:0]                   rd_state;

  logic                                seq_load;
  elem_t                               seq_load_elem;
  ctl_t                                seq_load_state;
  logic                                fire;
  logic                                bin0;
  logic                                bin1;
  logic                                second;
  logic       [ 4:0]                   used;
  ctx_state_t                          wr_state0;
  ctx_state_t                          wr_state1;
  logic                                ended;
  elem_t                               end_elem;
  ctl_t                                end_state;

  hv_cabad_seq u_seq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_i        (seq_load),
    .load_elem_i   (seq_load_elem),
    .load_state_i  (seq_load_state),
    .clear_i       (se_drop_i),
    .next_valid_i  (ahead_valid),
    .next_elem_i   (ahead_elem),
    .next_state_i  (ahead_state),
    .next_prev_i   (ahead_prev),
    .fire_i        (fire),
    .bin0_i        (bin0),
    .bin1_i        (bin1),
    .second_i      (second),
    .wr_state0_i   (wr_state0),
    .wr_state1_i   (wr_state1),
    .elem_o        (elem),
    .state_o       (cur),
    .branch_state_o(branch),
    .plan0_o       (plan0),
    .plan1_o       (plan1),
    .same_o        (same),
    .ctx0_o        (ctx0),
    .ctx1_o        (ctx1),
    .ended_o       (ended),
    .end_elem_o    (end_elem),
    .end_state_o   (end_state),
    .rd_slot_o     (rd_slot),
    .rd_state_i    (rd_state)
  );

  logic       engine_start;
  logic       engine_start_err;
  logic       engine_restore;
  logic [8:0] engine_range;
  logic [8:0] engine_offset;
  logic       engine_pending;
  logic [8:0] saved_range;
  logic [8:0] saved_offset;
  logic       saved_pending;

  hv_cabad_engine u_engine (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fire_i           (fire),
    .op0_i            (plan0.op),
    .ctx0_i           (ctx0),
    .op1_i            ({plan1[1].op, plan1[0].op}),
    .ctx1_i           (ctx1),
    .same_i           (same),
    .bits_i           (br_view_i.bits[31:16]),
    .bin0_o           (bin0),
    .bin1_o           (bin1),
    .second_o         (second),
    .used_o           (used),
    .wr_state0_o      (wr_state0),
    .wr_state1_o      (wr_state1),
    .start_i          (engine_start),
    .start_err_o      (engine_start_err),
    .restore_i        (engine_restore),
    .restore_range_i  (saved_range),
    .restore_offset_i (saved_offset),
    .restore_pending_i(saved_pending),
    .range_o          (engine_range),
    .offset_o         (engine_offset),
    .pending_o        (engine_pending)
  );

  // Context cache
  logic                             cache_load;
  logic                             cache_flush;
  logic                             cache_invalidate;
  logic                             cache_busy;
  logic                             wr_a;
  logic                             wr_b;
  logic       [     LANES-1:0]      cache_re;
  logic       [     LANES-1:0][6:0] cache_raddr;
  logic       [     LANES-1:0]      cache_we;
  logic       [     LANES-1:0][6:0] cache_waddr;
  ctx_state_t [     LANES-1:0]      cache_wdata;
  logic       [NUM_GROUPS-1:0]      group_set;
  ctx_state_t [     LANES-1:0]      store_rdata;

  assign wr_a = fire && (plan0.op == OP_DEC);
  assign wr_b = fire && second && (plan1[bin0].op == OP_DEC) && !same[bin0];

  hv_cabad_cache u_cache (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_slot_i    (rd_slot),
    .rd_state_o   (rd_state),
    .wr_a_i       (wr_a),
    .wr_a_slot_i  (plan0.slot),
    .wr_a_state_i (wr_state0),
    .wr_b_i       (wr_b),
    .wr_b_slot_i  (plan1[bin0].slot),
    .wr_b_state_i (wr_state1),
    .load_i       (cache_load),
    .load_region_i(req_region),
    .load_cat_i   (se_req_i.cat),
    .flush_i      (cache_flush),
    .invalidate_i (cache_invalidate),
    .busy_o       (cache_busy),
    .valid_o      (cache_valid),
    .luma_cat_o   (cache_cat),
    .st_re_o      (cache_re),
    .st_raddr_o   (cache_raddr),
    .st_rdata_i   (store_rdata),
    .st_we_o      (cache_we),
    .st_waddr_o   (cache_waddr),
    .st_wdata_o   (cache_wdata),
    .group_set_o  (group_set)
  );

  // Context initialization
  logic                         init_start;
  logic                         init_abort;
  slice_type_e                  init_slice;
  logic        [      1:0]      init_idc;
  logic        [ QP_W-1:0]      init_qp;
  logic                         init_busy;
  logic                         init_done;
  logic        [LANES-1:0]      init_we;
  logic        [LANES-1:0][6:0] init_waddr;
  ctx_state_t  [LANES-1:0]      init_wdata;

  hv_cabad_ctxinit u_ctxinit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(init_start),
    .abort_i(init_abort),
    .slice_i(init_slice),
    .idc_i  (init_idc),
    .qp_i   (init_qp),
    .busy_o (init_busy),
    .done_o (init_done),
    .we_o   (init_we),
    .waddr_o(init_waddr),
    .wdata_o(init_wdata)
  );

  // Save and restore
  logic                             save_start;
  logic                             restore_start;
  logic                             restore_drop;
  logic                             save_done;
  logic       [NUM_GROUPS-1:0]      saved_groups;
  logic       [     LANES-1:0]      save_re;
  logic       [     LANES-1:0][6:0] save_raddr;
  logic       [     LANES-1:0]      save_we;
  logic       [     LANES-1:0][6:0] save_waddr;
  ctx_state_t [     LANES-1:0]      save_wdata;

  hv_cabad_save u_save (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .save_i        (save_start),
    .restore_i     (restore_start),
    .restore_drop_i(restore_drop),
    .init_busy_i   (init_busy),
    .done_o        (save_done),
    .base_i        (save_base_i),
    .ctx_i         (save_ctx_i),
    .range_i       (engine_range),
    .offset_i      (engine_offset),
    .pending_i     (engine_pending),
    .groups_i      (groups_q),
    .engine_load_o (engine_restore),
    .range_o       (saved_range),
    .offset_o      (saved_offset),
    .pending_o     (saved_pending),
    .groups_o      (saved_groups),
    .st_re_o       (save_re),
    .st_raddr_o    (save_raddr),
    .st_rdata_i    (store_rdata),
    .st_we_o       (save_we),
    .st_waddr_o    (save_waddr),
    .st_wdata_o    (save_wdata),
    .rd_req_valid_o(sv_req_valid_o),
    .rd_req_ready_i(sv_req_ready_i),
    .rd_req_o      (sv_req_o),
    .rd_rsp_valid_i(sv_rsp_valid_i),
    .rd_rsp_ready_o(sv_rsp_ready_o),
    .rd_rsp_i      (sv_rsp_i),
    .wr_req_valid_o(sv_wreq_valid_o),
    .wr_req_ready_i(sv_wreq_ready_i),
    .wr_req_o      (sv_wreq_o),
    .wr_dat_valid_o(sv_wdat_valid_o),
    .wr_dat_ready_i(sv_wdat_ready_i),
    .wr_dat_o      (sv_wdat_o),
    .wr_rsp_valid_i(sv_wrsp_valid_i),
    .wr_rsp_ready_o(sv_wrsp_ready_o),
    .wr_rsp_i      (sv_wrsp_i)
  );

  // Context store, shared by the cache, the initialization and save
  logic       [LANES-1:0]      store_re;
  logic       [LANES-1:0][6:0] store_raddr;
  logic       [LANES-1:0]      store_we;
  logic       [LANES-1:0][6:0] store_waddr;
  ctx_state_t [LANES-1:0]      store_wdata;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      store_re[j]    = cache_re[j] || save_re[j];
      store_raddr[j] = save_re[j] ? save_raddr[j] : cache_raddr[j];
      store_we[j]    = cache_we[j] || init_we[j] || save_we[j];
      store_waddr[j] = init_we[j] ? init_waddr[j] : save_we[j] ? save_waddr[j] : cache_waddr[j];
      store_wdata[j] = init_we[j] ? init_wdata[j] : save_we[j] ? save_wdata[j] : cache_wdata[j];
    end
  end

  hv_cabad_store u_store (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (store_re),
    .raddr_i(store_raddr),
    .rdata_o(store_rdata),
    .we_i   (store_we),
    .waddr_i(store_waddr),
    .wdata_i(store_wdata)
  );

  // Levels, coefficients and results
  logic               coef_start;
  logic signed [31:0] result_value;
  logic        [ 6:0] result_count;
  logic               coef_room;
  logic               coef_held;
  logic               coef_busy;
  elem_t              result_elem;
  ctl_t               result_state;

  hv_cabad_coef u_coef (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .start_i        (coef_start),
    .start_base_i   (coef_base),
    .fire_i         (fire),
    .elem_i         (elem),
    .pre0_i         (cur),
    .pre1_i         (branch),
    .bin0_i         (bin0),
    .bin1_i         (bin1),
    .second_i       (second),
    .result_elem_i  (result_elem),
    .cur_i          (result_state),
    .value_o        (result_value),
    .num_coeff_o    (result_count),
    .room_o         (coef_room),
    .held_o         (coef_held),
    .busy_o         (coef_busy),
    .coef_wr_valid_o(coef_wr_valid_o),
    .coef_wr_ready_i(coef_wr_ready_i),
    .coef_wr_o      (coef_wr_o)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  logic    seq_idle;
  logic    seq_done;
  logic    run_idle;
  logic    accept;
  logic    accept_now;
  logic    queue_kind;
  logic    queue_ok;
  logic    queue;
  logic    chain;
  logic    handover;
  logic    end_open;
  logic    end_result;
  logic    end_answered_q;
  logic    fire_q;
  logic    result;
  logic    result_now;
  logic    unsupported;
  se_rsp_t result_rsp;
  logic    rsp_later;
  logic    rsp_valid_q;
  se_rsp_t rsp_q;

  assign seq_idle = (cur.ph == PH_IDLE);
  assign seq_done = (cur.ph == PH_DONE);
  assign run_idle = (mode_q == M_RUN) && seq_idle && !save_pend_q && !restore_pend_q && !cache_busy;

  // A residual block, an intra mode or the y component of an mvd may wait in
  // the queue while the element before it is decoded. One that arrives in
  // the answer cycle of that element starts at once.
  assign queue_kind = (se_req_i.kind == SE_RESIDUAL) || (se_req_i.kind == SE_PREV_INTRA)
                   || (se_req_i.kind == SE_MVD_Y);
  assign queue_ok   = se_req_ahead_i && queue_kind && req_region_ready && (mode_q == M_RUN)
                   && !seq_idle && (!next_valid || handover) && !save_pend_q && !restore_pend_q
                   && !cache_busy;

  always_comb begin
    se_req_ready_o = queue_ok && !abort_i;
    if (run_idle && !abort_i) begin
      if (se_req_i.kind == SE_ENGINE_INIT) begin
        se_req_ready_o = br_valid_i;
      end else if (req_decode) begin
        se_req_ready_o = !req_region_needed || req_region_ready;
      end else begin
        se_req_ready_o = 1'b1;
      end
    end
  end

  assign accept = se_req_valid_i && se_req_ready_o;
  assign accept_now = accept && seq_idle;
  assign queue = accept && !seq_idle;
  assign cache_load  = run_idle && se_req_valid_i && req_decode && req_region_needed
                    && !req_region_ready;
  assign unsupported = accept_now && !req_decode && (se_req_i.kind != SE_ENGINE_INIT)
                    && (se_req_i.kind != SE_SLICE_INIT);

  // Decoding. A residual block answers once the FIFO holds none of its
  // coefficients, and its last one may be written in the cycle of the
  // answer. The syntax decoder commits a macroblock only when coef_busy_o is
  // low.
  assign fire = (mode_q == M_RUN) && (plan0.op != OP_NONE) && br_valid_i && coef_room && !abort_i
             && (!end_open || end_result);
  assign result = (mode_q == M_RUN) && seq_done && !abort_i
               && ((elem.kind != SE_RESIDUAL) || !coef_held);

  // An element that handed over to the queued one answers from its end
  // state while the queued one decodes. The queued one does not fire until
  // that answer has left, so answers stay in order.
  assign end_open = ended && !end_answered_q;
  assign end_result = end_open && (mode_q == M_RUN) && !abort_i
                   && ((end_elem.kind != SE_RESIDUAL) || !coef_held);
  assign handover = ended && fire_q;

  assign result_elem = end_open ? end_elem : elem;
  assign result_state = end_open ? end_state : cur;

  // Most results leave in the cycle the element ends. An mvd or mb_qp_delta
  // result goes through the response register, because its value is formed
  // by adders and the syntax decoder adds to it again.
  assign result_now = (end_result && (end_elem.kind != SE_MVD_X))
                   || (result && (elem.kind != SE_MVD_X) && (elem.kind != SE_MVD_Y)
                       && (elem.kind != SE_QP_DELTA));

  assign engine_start = accept_now && (se_req_i.kind == SE_ENGINE_INIT);
  assign coef_start = (accept_now && req_decode) || chain || handover;
  assign coef_base = (handover || (chain && !queue)) ? next_base : se_req_i.coef_base;
  assign seq_load = (accept_now && req_decode) || result || restore_start || abort_i;

  always_comb begin
    seq_load_elem  = elem;
    seq_load_state = '0;
    if (accept_now) begin
      seq_load_elem  = now_elem;
      seq_load_state = req_state;
    end else if (chain) begin
      seq_load_elem  = chain_elem;
      seq_load_state = ahead_state;
    end
    if (abort_i) begin
      seq_load_state = '0;
    end
  end

  // ==========================================================================
  // Queued element
  // ==========================================================================

  // The queued element normally starts with the bins that end the element
  // before it (handover). It starts in the answer cycle of that element
  // instead when it was queued too late, or follows an error. A block takes
  // the coded_block_flag of the element before it for the neighbours it
  // marks, from the ending element or from the last result.
  assign chain = result && ahead_valid;

  hv_cabad_next u_next (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .queue_i      (queue),
    .store_i      (queue && !chain),
    .req_elem_i   (req_elem),
    .req_state_i  (req_state),
    .req_base_i   (se_req_i.coef_base),
    .req_prev_i   (se_req_prev_i),
    .take_i       ((chain && next_valid) || handover),
    .flush_i      (abort_i || se_drop_i),
    .handover_i   (handover),
    .result_i     (result || end_result),
    .result_flag_i(result_state.hist[0]),
    .end_flag_i   (cur.hist[0]),
    .valid_o      (next_valid),
    .base_o       (next_base),
    .ahead_valid_o(ahead_valid),
    .ahead_elem_o (ahead_elem),
    .ahead_state_o(ahead_state),
    .ahead_prev_o (ahead_prev),
    .chain_elem_o (chain_elem),
    .now_elem_o   (now_elem)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_answered_q <= 1'b0;
      fire_q         <= 1'b0;
    end else begin
      fire_q <= fire;
      if (fire || seq_load || se_drop_i) begin
        end_answered_q <= 1'b0;
      end else if (end_result) begin
        end_answered_q <= 1'b1;
      end
    end
  end

  // A take of zero bits is allowed, so the take does not wait for the
  // decoded bit count, which ends the longest path of the engine
  assign br_take_o = fire || engine_start;
  assign br_count_o = {1'b0, used};

  // Slice start and restore both rebuild the store from the tables
  assign init_start = (accept_now && (se_req_i.kind == SE_SLICE_INIT)) || restore_start;
  assign init_slice       = restore_start ? slice_type_e'(restore_init_i[9:8])
                                          : slice_type_e'(se_req_i.aux[9:8]);
  assign init_idc = restore_start ? restore_init_i[7:6] : se_req_i.aux[7:6];
  assign init_qp = restore_start ? restore_init_i[5:0] : se_req_i.aux[5:0];
  assign cache_invalidate = init_start;

  assign save_start = (mode_q == M_FLUSH) && flush_sent_q && !cache_busy;
  assign restore_start = (mode_q == M_RUN) && restore_pend_q && seq_idle && !cache_busy
                      && restore_req_i;

  // A request withdrawn before its done drops the restore. A stop or a
  // dropped restore also ends the context initialization at once, because
  // the job ends and its result must not wait for the 128 store words. The
  // store is then left part written, which is safe only because every slice
  // start and every restore initializes it again before the first bin.
  assign restore_drop = !restore_req_i && (restore_pend_q || (mode_q == M_RESTORE));
  assign init_abort = abort_i || restore_drop;
  assign cache_flush = (mode_q == M_FLUSH) && !flush_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q         <= M_RUN;
      save_pend_q    <= 1'b0;
      restore_pend_q <= 1'b0;
      groups_q       <= '0;
      flush_sent_q   <= 1'b0;
      save_req_q     <= 1'b0;
      restore_req_q  <= 1'b0;
    end else begin
      // A request may be held until its done pulse, so only its rising edge counts
      save_req_q    <= save_req_i;
      restore_req_q <= restore_req_i;
      if (save_req_i && !save_req_q) begin
        save_pend_q <= 1'b1;
      end
      if (restore_req_i && !restore_req_q) begin
        restore_pend_q <= 1'b1;
      end
      if (restore_drop) begin
        restore_pend_q <= 1'b0;
      end

      groups_q <= groups_q | group_set;

      unique case (mode_q)
        M_RUN: begin
          flush_sent_q <= 1'b0;
          if (restore_start) begin
            restore_pend_q <= 1'b0;
            groups_q       <= '0;
            mode_q         <= M_RESTORE;
          end else if (init_start) begin
            groups_q <= '0;
            mode_q   <= M_INIT;
          end else if (save_pend_q && abort_i) begin
            save_pend_q <= 1'b0;
          end else if (save_pend_q && seq_idle && !cache_busy) begin
            save_pend_q <= 1'b0;
            mode_q      <= M_FLUSH;
          end
        end
        M_INIT: begin
          if (init_done || abort_i) begin
            mode_q <= M_RUN;
          end
        end
        M_FLUSH: begin
          flush_sent_q <= 1'b1;
          if (save_start) begin
            mode_q <= M_SAVE;
          end
        end
        M_SAVE: begin
          if (save_done) begin
            mode_q <= M_RUN;
          end
        end
        default: begin
          if (restore_drop) begin
            groups_q <= '0;
            mode_q   <= M_RUN;
          end else if (save_done) begin
            groups_q <= saved_groups;
            mode_q   <= M_RUN;
          end
        end
      endcase
    end
  end

  // Responses
  assign rsp_later = ((result || end_result) && !result_now) || engine_start || unsupported
                  || ((mode_q == M_INIT) && init_done && !abort_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q    <= 1'b0;
      rsp_q          <= '0;
      save_done_o    <= 1'b0;
      restore_done_o <= 1'b0;
    end else begin
      rsp_valid_q    <= rsp_later;
      save_done_o    <= (mode_q == M_SAVE) && save_done;
      restore_done_o <= (mode_q == M_RESTORE) && save_done && restore_req_i;
      if (result || end_result) begin
        rsp_q <= result_rsp;
      end else if (engine_start) begin
        rsp_q <= '{value: '0, num_coeff: '0, err: engine_start_err};
      end else if (unsupported) begin
        rsp_q <= '{value: '0, num_coeff: '0, err: 1'b1};
      end else begin
        rsp_q <= '0;
      end
    end
  end

  assign result_rsp     = '{value: result_value, num_coeff: result_count, err: result_state.err};
  assign se_rsp_valid_o = rsp_valid_q || result_now;
  assign se_rsp_o       = result_now ? result_rsp : rsp_q;

  logic unused_inputs;

  assign unused_inputs = ^{br_view_i.bits[15:0], br_view_i.bit_ofs, br_view_i.more_data,
                           br_view_i.at_end, br_view_i.overrun, br_view_i.bits_left,
                           se_req_i.is_cb};

  assign coef_busy_o = coef_busy;

  assign idle_o = (mode_q == M_RUN) && seq_idle && !next_valid && !save_pend_q
               && !restore_pend_q && !cache_busy && !coef_busy;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_KNOWN(a_req_ready_known, se_req_ready_o)
  `HV_ASSERT_KNOWN(a_rsp_valid_known, se_rsp_valid_o)
  `HV_ASSERT(a_take_range, !br_take_o || (br_count_o <= 6'd16))
  `HV_ASSERT(a_take_valid, !br_take_o || br_valid_i)
  `HV_ASSERT(a_store_write_excl, $onehot0({|cache_we, |init_we, |save_we}))
  `HV_ASSERT(a_store_read_excl, $onehot0({|cache_re, |save_re}))
  `HV_ASSERT(a_fire_in_element, !fire || !seq_idle)
  `HV_ASSERT(a_rsp_one_source, !(rsp_valid_q && result_now))
  `HV_ASSERT(
    a_chain_kind,
    !chain || (elem.kind == SE_RESIDUAL) || (elem.kind == SE_PREV_INTRA) || (elem.kind == SE_MVD_X))
  `HV_ASSERT(a_end_one_result, !(end_result && result))
  `HV_COVER(c_handover, handover)
  `HV_COVER(c_end_held, end_open && !end_result)
  `HV_COVER(c_chain, chain)
  `HV_COVER(c_two_bins, fire && second)
  `HV_COVER(c_save, save_done_o)
  `HV_COVER(c_restore, restore_done_o)

endmodule
