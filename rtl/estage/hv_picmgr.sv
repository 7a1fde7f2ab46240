// ============================================================================
// hv_picmgr.sv : picture manager
// ============================================================================

`include "hv_assert.svh"

module hv_picmgr
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_i,
  input glb_cfg_t               glb_cfg_i,
  input logic     [NUM_CTX-1:0] drain_i,

  // Requests of the front end
  input  logic     pm_valid_i,
  output logic     pm_ready_o,
  input  pm_req_t  pm_i,
  input  logic     cmd_valid_i,
  output logic     cmd_ready_o,
  input  ref_cmd_t cmd_i,
  output logic     pm_rsp_valid_o,
  output pm_rsp_t  pm_rsp_o,

  // Reference lists
  output logic       ref_valid_o,
  output ref_entry_t ref_o,

  // Output records
  output logic                 out_valid_o,
  input  logic                 out_ready_i,
  output out_rec_t             out_o,
  output logic     [CTX_W-1:0] out_ctx_o,

  // Frame slots
  input  logic                              slot_rel_valid_i,
  input  logic [  CTX_W-1:0]                slot_rel_ctx_i,
  input  logic [ SLOT_W-1:0]                slot_rel_slot_i,
  output logic [NUM_CTX-1:0]                slot_free_o,
  output logic [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held_o,

  // RD_PICMGR and WR_PICMGR
  output logic      wk_req_valid_o,
  input  logic      wk_req_ready_i,
  output mem_req_t  wk_req_o,
  input  logic      wk_rsp_valid_i,
  output logic      wk_rsp_ready_o,
  input  mem_rsp_t  wk_rsp_i,
  output logic      wk_wreq_valid_o,
  input  logic      wk_wreq_ready_i,
  output mem_req_t  wk_wreq_o,
  output logic      wk_wdat_valid_o,
  input  logic      wk_wdat_ready_i,
  output mem_wdat_t wk_wdat_o,
  input  logic      wk_wrsp_valid_i,
  output logic      wk_wrsp_ready_o,
  input  mem_wrsp_t wk_wrsp_i,

  output logic [NUM_CTX-1:0] busy_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  typedef enum logic [5:0] {
    M_IDLE,
    M_LOAD_REQ,
    M_LOAD_DATA,
    M_DISPATCH,
    M_ACT,
    M_DPB_SIZE,
    M_GAP,
    M_GAP_SLIDE,
    M_GAP_STORE,
    M_POC,
    M_FIND_RECENT,
    M_ALLOC,
    M_LIST_START,
    M_LIST,
    M_CMD,
    M_CMD_WAIT,
    M_EMIT,
    M_RECENT,
    M_MARK,
    M_MMCO,
    M_SLIDE,
    M_OVERFLOW,
    M_FINISH,
    M_FLUSH,
    M_STORE_PREP,
    M_BUMP,
    M_INSERT,
    M_EOS,
    M_OUT,
    M_STORE_REQ,
    M_STORE_DATA,
    M_STORE_RSP,
    M_RSP
  } pm_state_e;

  localparam int unsigned IMG_BEATS = DPB_ENTRIES + PIC_BEATS;
  localparam logic [15:0] STATE_MARK = 16'h4450;

  pm_state_e                                  state_q;
  pm_state_e                                  after_scan_q;
  pm_state_e                                  after_out_q;
  pm_req_t                                    req_q;
  dpb_ent_t                                   ent_q           [DPB_ENTRIES];
  pm_state_t                                  st_q;
  ref_cmd_t                                   mmco_q          [   MAX_MMCO];
  logic        [                        15:0] mark_q;
  logic                                       loaded_q;
  logic        [                   CTX_W-1:0] loaded_ctx_q;
  logic        [                         4:0] beat_q;
  logic                                       wbusy_q;
  logic        [                   ERR_W-1:0] errors_q;
  logic                                       fail_q;
  logic                                       mmco5_q;

  // Scan engine
  scan_mode_e                                 scan_mode_q;
  logic        [                   ENT_W-1:0] scan_idx_q;
  logic                                       scan_active_q;
  logic                                       best_valid_q;
  logic        [                   ENT_W-1:0] best_q;
  logic signed [                        32:0] best_key_q;
  logic signed [                        32:0] scan_key;
  logic                                       scan_better;
  dpb_ent_t                                   emit_ent;

  // Lists
  logic                                       list_clear;
  logic                                       list_append;
  logic                                       list_finish;
  logic                                       list_mod;
  logic                                       list_mod_err;
  logic                                       list_busy;
  logic        [                         5:0] list_len;
  logic                                       list_rd_valid;
  logic        [                   ENT_W-1:0] list_rd_ent;
  logic        [                         3:0] long_idx        [    DPB_MAX];
  logic        [                 DPB_MAX-1:0] picked_q;
  logic                                       emit_list_q;
  logic        [                         1:0] group_q;
  logic        [                         5:0] group0_q;
  logic        [                         5:0] group1_q;
  logic        [                         5:0] cur_count;
  logic                                       is_b;
  scan_mode_e                                 group_mode      [          3];
  logic        [                         5:0] emit_idx_q;

  // Picture start
  logic                                       limits_done;
  logic                                       limits_fail;
  logic        [                         4:0] limits_dpb_size;
  logic        [                        12:0] crop_x;
  logic        [                        12:0] crop_y;
  logic        [                        12:0] crop_w;
  logic        [                        12:0] crop_h;
  logic        [                        15:0] gap_fn_q;
  logic        [                         5:0] gap_left_q;
  logic                                       poc_enter;
  logic                                       poc_started_q;
  logic                                       poc_done;
  logic signed [                        31:0] poc_msb;
  logic        [                        31:0] poc_offset;
  logic signed [                        31:0] poc_top;
  logic signed [                        31:0] poc_bottom;
  logic                                       poc_req_valid;
  mem_req_t                                   poc_req;
  logic        [                         4:0] mmco_idx_q;
  logic                                       scanned_q;
  out_rec_t                                   out_q;
  logic        [              AXI_DATA_W-1:0] tail_q          [  PIC_BEATS];
  logic                                       unpack_q;
  logic        [            3*AXI_DATA_W-1:0] tail_state;
  pm_state_t                                  tail_st;
  logic        [(PIC_BEATS-3)*AXI_DATA_W-1:0] tail_mmco;

  ctx_cfg_t                                   cfg;
  sps_rec_t                                   sps;
  pm_slice_t                                  sl;
  logic        [              AXI_ADDR_W-1:0] work_base;
  logic        [                        16:0] max_frame_num;
  logic                                       pic_end;
  logic        [                        15:0] cur_frame_num;
  logic        [                 DPB_MAX-1:0] is_short;
  logic        [                 DPB_MAX-1:0] is_long;
  logic        [                 DPB_MAX-1:0] is_waiting;
  logic        [                         4:0] num_short;
  logic        [                         4:0] num_long;
  logic        [                         4:0] fullness;
  logic        [                         4:0] max_refs;
  logic                                       free_ent_valid;
  logic        [                   ENT_W-1:0] free_ent;
  logic signed [                        16:0] pic_num         [    DPB_MAX];
  logic        [                   ENT_W-1:0] first_long;

  // Per-context slot state
  logic                                       use_valid;
  logic        [               NUM_SLOTS-1:0] use_mask;
  logic        [               NUM_SLOTS-1:0] table_used;

  assign tail_state    = {tail_q[2], tail_q[1], tail_q[0]};
  assign tail_st       = pm_state_t'(tail_state[16+:$bits(pm_state_t)]);
  assign tail_mmco     = {tail_q[7], tail_q[6], tail_q[5], tail_q[4], tail_q[3]};
  assign cfg           = ctx_cfg_i[req_q.slice.ctx];
  assign sl            = req_q.slice;
  assign sps           = req_q.slice.sps;
  assign work_base     = {cfg.win[WIN_WORK].base, 12'h000};

  // The picture end takes the picture's own frame_num and SPS values from the
  // state, because the request after a resume of the front end carries the
  // header registers of whatever context was parsed last
  assign pic_end       = (req_q.kind == PM_PIC_END);
  assign cur_frame_num = pic_end ? ent_q[CUR_ENT].frame_num : sl.frame_num;
  assign max_frame_num = 17'd1 << (pic_end ? st_q.cur_log2_max_frame_num : sps.log2_max_frame_num);

  // ==========================================================================
  // Table views
  // ==========================================================================

  logic     [DPB_MAX-1:0] mm_short_hit;
  ref_cmd_t               mm;

  assign mm = mmco_q[mmco_idx_q[3:0]];

  logic [DPB_MAX-1:0] mm_unmark;
  logic [DPB_MAX-1:0] mm_make_long;
  logic [        3:0] mm_new_long_idx;
  logic               mm_cur_long;
  logic               mm_limit_valid;
  logic [        3:0] mm_max_long_idx;
  logic               mm_no_long_valid;
  logic               mm_no_long;
  logic               mm_clear_all;
  logic               mm_err;

  hv_picmgr_mmco u_mmco (
    .mm_i           (mm),
    .short_hit_i    (mm_short_hit),
    .is_long_i      (is_long),
    .long_idx_i     (long_idx),
    .unmark_o       (mm_unmark),
    .make_long_o    (mm_make_long),
    .new_long_idx_o (mm_new_long_idx),
    .cur_long_o     (mm_cur_long),
    .limit_valid_o  (mm_limit_valid),
    .max_long_idx_o (mm_max_long_idx),
    .no_long_valid_o(mm_no_long_valid),
    .no_long_o      (mm_no_long),
    .clear_all_o    (mm_clear_all),
    .err_o          (mm_err)
  );

  hv_picmgr_view u_view (
    .ent_i           (ent_q),
    .cur_frame_num_i (cur_frame_num),
    .max_frame_num_i (max_frame_num),
    .is_short_o      (is_short),
    .is_long_o       (is_long),
    .is_waiting_o    (is_waiting),
    .pic_num_o       (pic_num),
    .long_idx_o      (long_idx),
    .num_short_o     (num_short),
    .num_long_o      (num_long),
    .fullness_o      (fullness),
    .first_long_o    (first_long),
    .free_ent_valid_o(free_ent_valid),
    .free_ent_o      (free_ent),
    .table_used_o    (table_used),
    .scan_mode_i     (scan_mode_q),
    .scan_idx_i      (scan_idx_q),
    .picked_i        (picked_q),
    .best_valid_i    (best_valid_q),
    .best_key_i      (best_key_q),
    .scan_key_o      (scan_key),
    .scan_better_o   (scan_better),
    .mm_frame_num_i  (cur_frame_num),
    .mm_arg_i        (mm.arg1),
    .mm_short_hit_o  (mm_short_hit)
  );

  always_comb begin
    if (pic_end) begin
      max_refs = st_q.cur_max_refs;
    end else begin
      max_refs = (sps.max_num_ref_frames == '0) ? 5'd1 : sps.max_num_ref_frames;
    end
  end

  // ==========================================================================
  // Reference list modification
  // ==========================================================================

  assign list_clear = (state_q == M_LIST_START);
  assign list_append = (state_q == M_LIST) && !scan_active_q && best_valid_q;
  assign list_finish = (state_q == M_LIST) && !scan_active_q && !best_valid_q
                    && !(group_q != 2'd2 && !(group_q == 2'd1 && !is_b));
  assign list_mod    = (state_q == M_CMD) && cmd_valid_i
                    && cmd_i.kind == (emit_list_q ? RCMD_RPLM_L1 : RCMD_RPLM_L0);

  hv_picmgr_list u_list (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (list_clear),
    .append_i       (list_append),
    .append_ent_i   (best_q),
    .len_o          (list_len),
    .finish_i       (list_finish),
    .swap_i         (emit_list_q && (group0_q == '0 || group1_q == '0)),
    .count_i        (cur_count),
    .frame_num_i    (sl.frame_num),
    .max_frame_num_i(max_frame_num),
    .mod_i          (list_mod),
    .mod_op_i       (cmd_i.op),
    .mod_arg_i      (cmd_i.arg1),
    .mod_err_o      (list_mod_err),
    .mod_busy_o     (list_busy),
    .is_short_i     (is_short),
    .is_long_i      (is_long),
    .pic_num_i      (pic_num),
    .long_idx_i     (long_idx),
    .rd_idx_i       (emit_idx_q[4:0]),
    .rd_valid_o     (list_rd_valid),
    .rd_ent_o       (list_rd_ent)
  );

  // ==========================================================================
  // Picture limits
  // ==========================================================================

  hv_picmgr_limits u_limits (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (state_q == M_ACT),
    .sps_i       (sps),
    .slot_count_i(sl.slot_count),
    .cfg_i       (cfg),
    .done_o      (limits_done),
    .fail_o      (limits_fail),
    .dpb_size_o  (limits_dpb_size),
    .crop_x_o    (crop_x),
    .crop_y_o    (crop_y),
    .crop_w_o    (crop_w),
    .crop_h_o    (crop_h)
  );

  // ==========================================================================
  // Output record of an entry
  // ==========================================================================

  function automatic out_rec_t make_out(input logic [ENT_W-1:0] index);
    out_rec_t r;
    r         = '0;
    r.slot    = ent_q[index].slot;
    r.poc     = ent_q[index].poc;
    r.crop_x  = st_q.crop_x;
    r.crop_y  = st_q.crop_y;
    r.crop_w  = st_q.crop_w;
    r.crop_h  = st_q.crop_h;
    r.tag     = ent_q[index].tag;
    r.damaged = ent_q[index].damaged;
    return r;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [IMG_BEATS*AXI_DATA_W-1:0] image;
  logic                            slot_found;
  logic [              SLOT_W-1:0] slot_pick;

  hv_picmgr_slot u_slot (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_cfg_i       (ctx_cfg_i),
    .glb_cfg_i       (glb_cfg_i),
    .rel_valid_i     (slot_rel_valid_i),
    .rel_ctx_i       (slot_rel_ctx_i),
    .rel_slot_i      (slot_rel_slot_i),
    .hold_valid_i    (out_valid_o && out_ready_i),
    .hold_ctx_i      (sl.ctx),
    .hold_slot_i     (out_q.slot),
    .use_valid_i     (use_valid),
    .use_ctx_i       (sl.ctx),
    .use_mask_i      (use_mask),
    .ctx_i           (sl.ctx),
    .table_used_i    (table_used),
    .last_ref_valid_i(st_q.last_ref_valid),
    .last_ref_slot_i (st_q.last_ref_slot),
    .found_o         (slot_found),
    .pick_o          (slot_pick),
    .slot_free_o     (slot_free_o),
    .slot_held_o     (slot_held_o)
  );

  // The slots in use follow the table at every store and allocation
  assign use_valid = (state_q == M_STORE_REQ) || (state_q == M_ALLOC && slot_found);
  always_comb begin
    use_mask = table_used;
    if (state_q == M_ALLOC) begin
      use_mask[slot_pick] = 1'b1;
    end
  end

  // Work-window image: entries, then state, then the marking commands
  always_comb begin
    image = '0;
    for (int e = 0; e < DPB_ENTRIES; e++) begin
      image[AXI_DATA_W*e+:$bits(dpb_ent_t)] = ent_q[e];
    end
    image[AXI_DATA_W*DPB_ENTRIES+:16]                   = STATE_MARK;
    image[AXI_DATA_W*DPB_ENTRIES+16+:$bits(pm_state_t)] = st_q;
    for (int m = 0; m < MAX_MMCO; m++) begin
      image[AXI_DATA_W*(DPB_ENTRIES+3)+$bits(ref_cmd_t)*m+:$bits(ref_cmd_t)] = mmco_q[m];
    end
  end

  // ==========================================================================
  // Picture order count
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poc_started_q <= 1'b0;
    end else begin
      poc_started_q <= (state_q == M_POC);
    end
  end

  assign poc_enter = (state_q == M_POC) && !poc_started_q;

  hv_picmgr_poc u_poc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (poc_enter),
    .sl_i            (sl),
    .prev_msb_i      (st_q.prev_msb),
    .prev_lsb_i      (st_q.prev_lsb),
    .prev_frame_num_i(st_q.prev_frame_num),
    .prev_offset_i   (st_q.prev_offset),
    .done_o          (poc_done),
    .msb_o           (poc_msb),
    .offset_o        (poc_offset),
    .top_o           (poc_top),
    .bottom_o        (poc_bottom),
    .work_base_i     (work_base),
    .req_valid_o     (poc_req_valid),
    .req_ready_i     (wk_req_ready_i && state_q == M_POC),
    .req_o           (poc_req),
    .rsp_valid_i     (wk_rsp_valid_i && state_q == M_POC),
    .rsp_i           (wk_rsp_i)
  );

  assign wk_req_valid_o = (state_q == M_LOAD_REQ) || (state_q == M_POC && poc_req_valid);
  always_comb begin
    wk_req_o      = '0;
    wk_req_o.ctx  = sl.ctx;
    wk_req_o.win  = WIN_WORK;
    wk_req_o.len  = AXI_LEN_W'(IMG_BEATS - 1);
    wk_req_o.addr = work_base + AXI_ADDR_W'(WK_DPB);
    if (state_q == M_POC) begin
      wk_req_o = poc_req;
    end
  end
  assign wk_rsp_ready_o  = (state_q == M_LOAD_DATA) || (state_q == M_POC);

  assign wk_wreq_valid_o = (state_q == M_STORE_REQ);
  always_comb begin
    wk_wreq_o      = '0;
    wk_wreq_o.ctx  = sl.ctx;
    wk_wreq_o.win  = WIN_WORK;
    wk_wreq_o.len  = AXI_LEN_W'(IMG_BEATS - 1);
    wk_wreq_o.addr = work_base + AXI_ADDR_W'(WK_DPB);
  end
  assign wk_wdat_valid_o = (state_q == M_STORE_DATA);
  always_comb begin
    wk_wdat_o      = '0;
    wk_wdat_o.data = image[AXI_DATA_W*beat_q+:AXI_DATA_W];
    wk_wdat_o.strb = '1;
    wk_wdat_o.last = (beat_q == 5'(IMG_BEATS - 1));
  end
  assign wk_wrsp_ready_o = 1'b1;

  assign pm_ready_o      = (state_q == M_IDLE) && !wbusy_q;
  assign cmd_ready_o     = (state_q == M_CMD) && !(!emit_list_q && cmd_i.kind == RCMD_RPLM_L1);
  assign is_b            = (sl.slice_type == SLICE_B);
  assign cur_count       = emit_list_q ? sl.num_ref_l1 : sl.num_ref_l0;

  always_comb begin
    group_mode[0] = SCAN_SHORT;
    group_mode[1] = SCAN_LONG;
    group_mode[2] = SCAN_LONG;
    if (is_b) begin
      group_mode[0] = emit_list_q ? SCAN_AFTER : SCAN_BEFORE;
      group_mode[1] = emit_list_q ? SCAN_BEFORE : SCAN_AFTER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= M_IDLE;
      after_scan_q  <= M_IDLE;
      after_out_q   <= M_IDLE;
      req_q         <= '0;
      st_q          <= '0;
      mark_q        <= '0;
      loaded_q      <= 1'b0;
      loaded_ctx_q  <= '0;
      beat_q        <= '0;
      wbusy_q       <= 1'b0;
      errors_q      <= '0;
      fail_q        <= 1'b0;
      mmco5_q       <= 1'b0;
      scan_mode_q   <= SCAN_BUMP;
      scan_idx_q    <= '0;
      scan_active_q <= 1'b0;
      best_valid_q  <= 1'b0;
      best_q        <= '0;
      best_key_q    <= '0;
      picked_q      <= '0;
      emit_list_q   <= 1'b0;
      group_q       <= '0;
      group0_q      <= '0;
      group1_q      <= '0;
      emit_idx_q    <= '0;
      gap_fn_q      <= '0;
      gap_left_q    <= '0;

      mmco_idx_q    <= '0;
      scanned_q     <= 1'b0;
      out_q         <= '0;
      unpack_q      <= 1'b0;
      for (int e = 0; e < DPB_ENTRIES; e++) begin
        ent_q[e] <= '0;
      end
      for (int m = 0; m < MAX_MMCO; m++) begin
        mmco_q[m] <= '0;
      end
      for (int t = 0; t < PIC_BEATS; t++) begin
        tail_q[t] <= '0;
      end
    end else begin
      unpack_q <= 1'b0;

      if (drain_i[loaded_ctx_q]) begin
        loaded_q <= 1'b0;
      end

      if (list_mod_err) begin
        errors_q[ERR_REF_IDX] <= 1'b1;
      end

      // Write responses of the last store
      if (wk_wrsp_valid_i && wbusy_q) begin
        wbusy_q <= 1'b0;
      end

      // Scan step
      if (scan_active_q) begin
        if (scan_better) begin
          best_valid_q <= 1'b1;
          best_q       <= scan_idx_q;
          best_key_q   <= scan_key;
        end
        scan_idx_q <= scan_idx_q + 1'b1;
        if (scan_idx_q == ENT_W'(DPB_MAX - 1)) begin
          scan_active_q <= 1'b0;
          state_q       <= after_scan_q;
        end
      end

      unique case (state_q)
        M_IDLE: begin
          if (pm_valid_i && pm_ready_o) begin
            req_q    <= pm_i;
            errors_q <= '0;
            fail_q   <= 1'b0;
            if (loaded_q && loaded_ctx_q == pm_i.slice.ctx && !drain_i[pm_i.slice.ctx]) begin
              state_q <= M_DISPATCH;
            end else begin
              state_q <= M_LOAD_REQ;
            end
          end
        end

        // ====================================================================
        // State image load
        // ====================================================================

        M_LOAD_REQ: begin
          beat_q <= '0;
          if (wk_req_ready_i) begin
            state_q <= M_LOAD_DATA;
          end
        end
        M_LOAD_DATA: begin
          if (wk_rsp_valid_i) begin
            beat_q <= beat_q + 5'd1;
            if (beat_q < 5'(DPB_ENTRIES)) begin
              ent_q[beat_q] <= dpb_ent_t'(wk_rsp_i.data[$bits(dpb_ent_t)-1:0]);
            end else begin
              tail_q[3'(beat_q-5'(DPB_ENTRIES))] <= wk_rsp_i.data;
            end
            if (wk_rsp_i.last) begin
              unpack_q     <= 1'b1;
              loaded_q     <= 1'b1;
              loaded_ctx_q <= sl.ctx;
              state_q      <= M_DISPATCH;
            end
          end
        end

        M_DISPATCH: begin
          if (unpack_q) begin
            mark_q <= tail_state[15:0];
            st_q   <= tail_st;
            for (int m = 0; m < MAX_MMCO; m++) begin
              mmco_q[m] <= ref_cmd_t'(tail_mmco[$bits(ref_cmd_t)*m+:$bits(ref_cmd_t)]);
            end
          end
          // A context whose image was never written starts empty
          if (unpack_q ? (tail_state[15:0] != STATE_MARK || !tail_st.valid)
                       : (mark_q != STATE_MARK || !st_q.valid)) begin
            st_q         <= '0;
            st_q.valid   <= 1'b1;
            st_q.no_long <= 1'b1;
            mark_q       <= STATE_MARK;
            for (int e = 0; e < DPB_ENTRIES; e++) begin
              ent_q[e] <= '0;
            end
          end
          unique case (req_q.kind)
            PM_SLICE:   state_q <= req_q.first ? M_ACT : M_LIST_START;
            PM_PIC_END: state_q <= M_MARK;
            default:    state_q <= M_EOS;
          endcase
          emit_list_q <= 1'b0;
        end

        // ====================================================================
        // Picture start: limits, frame_num gap, POC, slot
        // ====================================================================

        M_ACT: begin
          state_q <= M_DPB_SIZE;
        end
        M_DPB_SIZE: begin
          if (limits_done) begin
            st_q.dpb_size <= limits_dpb_size;
            if (limits_fail) begin
              errors_q[ERR_SPS_LIMIT] <= 1'b1;
              fail_q                  <= 1'b1;
              state_q                 <= M_RSP;
            end else begin
              st_q.cur_poc_type           <= sps.poc_type;
              st_q.cur_log2_max_frame_num <= sps.log2_max_frame_num;
              st_q.cur_max_refs           <= max_refs;
              st_q.crop_x                 <= crop_x;
              st_q.crop_y                 <= crop_y;
              st_q.crop_w                 <= crop_w;
              st_q.crop_h                 <= crop_h;
              gap_fn_q                    <= st_q.prev_ref_frame_num;
              gap_left_q                  <= '0;
              if (!sl.idr && sl.frame_num != st_q.prev_ref_frame_num
                  && 17'(sl.frame_num) != ((17'(st_q.prev_ref_frame_num) + 17'd1) & (max_frame_num - 17'd1))) begin
                state_q <= M_GAP;
              end else begin
                state_q <= M_POC;
              end
            end
          end
        end

        // Non-existing frames, the last GAP_MAX of the gap only
        M_GAP: begin
          logic [16:0] missing;
          missing = ((17'(sl.frame_num) - 17'(st_q.prev_ref_frame_num) - 17'd1) & (max_frame_num - 17'd1));
          if (gap_left_q == '0) begin
            if (missing > 17'(GAP_MAX)) begin
              gap_left_q <= 6'(GAP_MAX);
              gap_fn_q   <= 16'((17'(sl.frame_num) - 17'(GAP_MAX)) & (max_frame_num - 17'd1));
            end else begin
              gap_left_q <= 6'(missing);
              gap_fn_q   <= 16'((17'(st_q.prev_ref_frame_num) + 17'd1) & (max_frame_num - 17'd1));
            end
            state_q <= M_GAP_SLIDE;
          end
        end
        M_GAP_SLIDE: begin
          // Sliding window for the inserted frame, then its storage
          ent_q[CUR_ENT]             <= '0;
          ent_q[CUR_ENT].valid       <= 1'b1;
          ent_q[CUR_ENT].frame_num   <= gap_fn_q;
          ent_q[CUR_ENT].marking     <= MARK_SHORT;
          ent_q[CUR_ENT].nonexisting <= 1'b1;
          ent_q[CUR_ENT].tag         <= sl.tag;
          best_valid_q               <= 1'b0;
          state_q                    <= M_GAP_STORE;
          if (num_short + num_long >= max_refs && num_short != '0) begin
            scan_mode_q   <= SCAN_SLIDE;
            scan_idx_q    <= '0;
            scan_active_q <= 1'b1;
            after_scan_q  <= M_GAP_STORE;
          end
        end
        M_GAP_STORE: begin
          if (!scan_active_q) begin
            if (best_valid_q) begin
              ent_q[best_q].marking <= MARK_UNUSED;
            end
            state_q <= M_STORE_PREP;
          end
        end

        // The picture order count unit runs while the state waits here
        M_POC: begin
          if (poc_done) begin
            st_q.cur_offset <= poc_offset;
            st_q.cur_top    <= poc_top;
            st_q.cur_bottom <= poc_bottom;
            if (sps.poc_type == 2'd0) begin
              st_q.cur_msb <= poc_msb;
            end
            scan_mode_q   <= SCAN_RECENT;
            scan_idx_q    <= '0;
            best_valid_q  <= 1'b0;
            scan_active_q <= 1'b1;
            after_scan_q  <= M_FIND_RECENT;
            state_q       <= M_FIND_RECENT;
          end
        end

        // Concealment source of the picture's slices
        M_FIND_RECENT: begin
          if (!scan_active_q) begin
            st_q.recent_valid <= best_valid_q;
            st_q.recent_slot  <= ent_q[best_q].slot;
            best_valid_q      <= 1'b0;
            state_q           <= M_ALLOC;
          end
        end

        M_ALLOC: begin
          if (!slot_found) begin
            errors_q[ERR_DPB_OVERFLOW] <= 1'b1;
            fail_q                     <= 1'b1;
            state_q                    <= M_RSP;
          end else begin
            ent_q[CUR_ENT] <= '0;
            ent_q[CUR_ENT].valid <= 1'b1;
            ent_q[CUR_ENT].has_slot <= 1'b1;
            ent_q[CUR_ENT].slot <= slot_pick;
            ent_q[CUR_ENT].frame_num <= sl.frame_num;
            ent_q[CUR_ENT].poc <= (st_q.cur_top < st_q.cur_bottom) ? st_q.cur_top : st_q.cur_bottom;
            ent_q[CUR_ENT].tag <= sl.tag;
            if (sl.nal_ref_idc != 2'd0) begin
              st_q.last_ref_valid <= 1'b1;
              st_q.last_ref_slot  <= slot_pick;
            end
            st_q.pic_open          <= 1'b1;
            st_q.cur_idr           <= sl.idr;
            st_q.cur_ref_idc       <= sl.nal_ref_idc;
            st_q.cur_long_term_ref <= sl.long_term_ref;
            st_q.cur_no_output     <= sl.no_output_prior;
            st_q.cur_adaptive      <= sl.adaptive_marking;
            st_q.cur_poc_lsb       <= sl.poc_lsb;
            st_q.mmco_count        <= '0;
            emit_list_q            <= 1'b0;
            state_q                <= M_LIST_START;
          end
        end

        // ====================================================================
        // List initialization: P lists by PicNum, B lists by POC on either
        // side of the current picture, long-term frames last
        // ====================================================================

        M_LIST_START: begin
          picked_q      <= '0;
          group_q       <= '0;
          group0_q      <= '0;
          group1_q      <= '0;
          scan_mode_q   <= group_mode[0];
          scan_idx_q    <= '0;
          best_valid_q  <= 1'b0;
          scan_active_q <= 1'b1;
          after_scan_q  <= M_LIST;
          state_q       <= M_LIST;
        end
        M_LIST: begin
          if (!scan_active_q) begin
            if (best_valid_q) begin
              picked_q[best_q[3:0]] <= 1'b1;
              if (group_q == 2'd0) begin
                group0_q <= group0_q + 6'd1;
              end else if (group_q == 2'd1) begin
                group1_q <= group1_q + 6'd1;
              end
              scan_idx_q    <= '0;
              best_valid_q  <= 1'b0;
              scan_active_q <= 1'b1;
              after_scan_q  <= M_LIST;
            end else if (group_q != 2'd2 && !(group_q == 2'd1 && !is_b)) begin
              group_q       <= group_q + 2'd1;
              scan_mode_q   <= group_mode[group_q+2'd1];
              scan_idx_q    <= '0;
              best_valid_q  <= 1'b0;
              scan_active_q <= 1'b1;
              after_scan_q  <= M_LIST;
            end else begin
              state_q <= M_CMD;
            end
          end
        end

        M_CMD: begin
          if (!cmd_valid_i || (!emit_list_q && cmd_i.kind == RCMD_RPLM_L1)) begin
            state_q <= M_CMD_WAIT;
          end else if (cmd_i.kind == RCMD_MMCO) begin
            if (req_q.first) begin
              if (st_q.mmco_count == 5'(MAX_MMCO)) begin
                errors_q[ERR_HEADER] <= 1'b1;
              end else begin
                mmco_q[st_q.mmco_count[3:0]] <= cmd_i;
                st_q.mmco_count              <= st_q.mmco_count + 5'd1;
              end
            end
          end
        end

        // The list unit finishes its modifications before emission
        M_CMD_WAIT: begin
          if (!list_busy) begin
            emit_idx_q <= '0;
            state_q    <= M_EMIT;
          end
        end

        M_EMIT: begin
          emit_idx_q <= emit_idx_q + 6'd1;
          if (emit_idx_q + 6'd1 >= cur_count || cur_count == '0) begin
            emit_idx_q <= '0;
            if (!emit_list_q && is_b) begin
              emit_list_q <= 1'b1;
              state_q     <= M_LIST_START;
            end else begin
              state_q <= M_RECENT;
            end
          end
        end

        M_RECENT: begin
          state_q <= req_q.first ? M_STORE_REQ : M_RSP;
          beat_q  <= '0;
        end

        // ====================================================================
        // Picture end: marking
        // ====================================================================

        M_MARK: begin
          mmco5_q    <= 1'b0;
          mmco_idx_q <= '0;
          if (!st_q.pic_open) begin
            state_q <= M_EOS;
          end else if (st_q.cur_ref_idc == 2'd0) begin
            state_q <= M_FINISH;
          end else if (st_q.cur_idr) begin
            for (int e = 0; e < DPB_MAX; e++) begin
              ent_q[e].marking <= MARK_UNUSED;
            end
            ent_q[CUR_ENT].marking  <= st_q.cur_long_term_ref ? MARK_LONG : MARK_SHORT;
            ent_q[CUR_ENT].long_idx <= '0;
            st_q.no_long            <= !st_q.cur_long_term_ref;
            st_q.max_long_idx       <= '0;
            st_q.prev_ref_frame_num <= '0;
            state_q                 <= M_FINISH;
          end else if (st_q.cur_adaptive) begin
            state_q <= M_MMCO;
          end else begin
            state_q <= M_SLIDE;
            if (num_short + num_long >= max_refs && num_short != '0) begin
              scan_mode_q   <= SCAN_SLIDE;
              scan_idx_q    <= '0;
              best_valid_q  <= 1'b0;
              scan_active_q <= 1'b1;
              after_scan_q  <= M_SLIDE;
            end else begin
              best_valid_q <= 1'b0;
            end
          end
        end
        M_SLIDE: begin
          if (!scan_active_q) begin
            if (best_valid_q) begin
              ent_q[best_q].marking <= MARK_UNUSED;
              best_valid_q          <= 1'b0;
            end
            if (ent_q[CUR_ENT].marking != MARK_LONG) begin
              ent_q[CUR_ENT].marking <= MARK_SHORT;
            end
            st_q.prev_ref_frame_num <= mmco5_q ? 16'd0 : cur_frame_num;
            state_q                 <= M_OVERFLOW;
          end
        end
        M_MMCO: begin
          if (mmco_idx_q == st_q.mmco_count) begin
            best_valid_q <= 1'b0;
            state_q      <= M_SLIDE;
          end else begin
            mmco_idx_q <= mmco_idx_q + 5'd1;
            for (int e = 0; e < DPB_MAX; e++) begin
              if (mm_make_long[e]) begin
                ent_q[e].marking  <= MARK_LONG;
                ent_q[e].long_idx <= mm_new_long_idx;
              end else if (mm_unmark[e]) begin
                ent_q[e].marking <= MARK_UNUSED;
              end
            end
            if (mm_cur_long) begin
              ent_q[CUR_ENT].marking  <= MARK_LONG;
              ent_q[CUR_ENT].long_idx <= mm.arg1[3:0];
            end
            if (mm_limit_valid) begin
              st_q.max_long_idx <= mm_max_long_idx;
            end
            if (mm_no_long_valid) begin
              st_q.no_long <= mm_no_long;
            end
            if (mm_clear_all) begin
              mmco5_q <= 1'b1;
            end
            if (mm_err) begin
              errors_q[ERR_HEADER] <= 1'b1;
            end
          end
        end

        // References beyond the limit lose their oldest short-term frames
        M_OVERFLOW: begin
          if (!scan_active_q) begin
            if (best_valid_q) begin
              ent_q[best_q].marking      <= MARK_UNUSED;
              best_valid_q               <= 1'b0;
              errors_q[ERR_DPB_OVERFLOW] <= 1'b1;
            end else if (num_short + num_long + 5'd1 > max_refs && num_short != '0) begin
              scan_mode_q   <= SCAN_SLIDE;
              scan_idx_q    <= '0;
              scan_active_q <= 1'b1;
              after_scan_q  <= M_OVERFLOW;
            end else begin
              state_q <= M_FINISH;
            end
          end
        end

        M_FINISH: begin
          logic signed [31:0] low;
          low = (st_q.cur_top < st_q.cur_bottom) ? st_q.cur_top : st_q.cur_bottom;
          if (mmco5_q) begin
            st_q.cur_top             <= st_q.cur_top - low;
            st_q.cur_bottom          <= st_q.cur_bottom - low;
            ent_q[CUR_ENT].poc       <= '0;
            ent_q[CUR_ENT].frame_num <= '0;
          end
          ent_q[CUR_ENT].output_needed <= 1'b1;
          ent_q[CUR_ENT].damaged       <= req_q.damaged;
          if (st_q.cur_poc_type == 2'd0) begin
            if (st_q.cur_ref_idc != 2'd0) begin
              st_q.prev_msb <= mmco5_q ? 32'sd0 : st_q.cur_msb;
              st_q.prev_lsb <= mmco5_q ? 16'(st_q.cur_top - low) : st_q.cur_poc_lsb;
            end
          end else begin
            st_q.prev_offset    <= mmco5_q ? 32'd0 : st_q.cur_offset;
            st_q.prev_frame_num <= mmco5_q ? 16'd0 : cur_frame_num;
          end
          if (st_q.cur_ref_idc != 2'd0 && !st_q.cur_idr && !mmco5_q) begin
            st_q.prev_ref_frame_num <= cur_frame_num;
          end
          st_q.pic_open <= 1'b0;
          state_q       <= M_FLUSH;
        end

        // IDR and MMCO 5 empty the DPB, with or without output
        M_FLUSH: begin
          if (!(st_q.cur_idr || mmco5_q)) begin
            state_q     <= M_STORE_PREP;
            after_out_q <= M_INSERT;
          end else if (st_q.cur_idr && st_q.cur_no_output) begin
            for (int e = 0; e < DPB_MAX; e++) begin
              ent_q[e].valid <= 1'b0;
            end
            state_q     <= M_STORE_PREP;
            after_out_q <= M_INSERT;
          end else if (!scan_active_q) begin
            if (best_valid_q) begin
              out_q                       <= make_out(best_q);
              ent_q[best_q].output_needed <= 1'b0;
              best_valid_q                <= 1'b0;
              after_out_q                 <= M_FLUSH;
              state_q                     <= M_OUT;
            end else if (is_waiting != '0) begin
              scan_mode_q   <= SCAN_BUMP;
              scan_idx_q    <= '0;
              scan_active_q <= 1'b1;
              after_scan_q  <= M_FLUSH;
            end else begin
              for (int e = 0; e < DPB_MAX; e++) begin
                ent_q[e].valid <= 1'b0;
              end
              state_q     <= M_STORE_PREP;
              after_out_q <= M_INSERT;
            end
          end
        end

        // Storage of the entry 16 picture: unused frames leave, then bumping
        M_STORE_PREP: begin
          for (int e = 0; e < DPB_MAX; e++) begin
            if (ent_q[e].valid && !ent_q[e].output_needed && ent_q[e].marking == MARK_UNUSED) begin
              ent_q[e].valid <= 1'b0;
            end
          end
          scanned_q    <= 1'b0;
          best_valid_q <= 1'b0;
          state_q      <= M_BUMP;
        end

        // While the DPB is full: a non-reference picture below every waiting
        // POC goes out at once, otherwise the smallest waiting POC is bumped
        M_BUMP: begin
          if (!scan_active_q) begin
            if (!scanned_q) begin
              if (fullness >= st_q.dpb_size && fullness != '0) begin
                scan_mode_q   <= SCAN_BUMP;
                scan_idx_q    <= '0;
                best_valid_q  <= 1'b0;
                scan_active_q <= 1'b1;
                after_scan_q  <= M_BUMP;
                scanned_q     <= 1'b1;
              end else begin
                state_q <= M_INSERT;
              end
            end else begin
              scanned_q    <= 1'b0;
              best_valid_q <= 1'b0;
              if (ent_q[CUR_ENT].valid && ent_q[CUR_ENT].marking == MARK_UNUSED
                  && ent_q[CUR_ENT].output_needed
                  && (!best_valid_q || 33'(ent_q[CUR_ENT].poc) < best_key_q)) begin
                out_q          <= make_out(ENT_W'(CUR_ENT));
                ent_q[CUR_ENT] <= '0;
                after_out_q    <= M_INSERT;
                state_q        <= M_OUT;
              end else if (best_valid_q) begin
                out_q                       <= make_out(best_q);
                ent_q[best_q].output_needed <= 1'b0;
                ent_q[best_q].valid         <= ent_q[best_q].marking != MARK_UNUSED;
                after_out_q                 <= M_BUMP;
                state_q                     <= M_OUT;
              end else begin
                // Every frame is a reference: the oldest short-term one goes
                errors_q[ERR_DPB_OVERFLOW] <= 1'b1;
                if (num_short == '0) begin
                  ent_q[first_long].valid <= 1'b0;
                end else begin
                  scan_mode_q   <= SCAN_SLIDE;
                  scan_idx_q    <= '0;
                  scan_active_q <= 1'b1;
                  after_scan_q  <= M_INSERT;
                  state_q       <= M_INSERT;
                end
              end
            end
          end
        end
        M_INSERT: begin
          if (!scan_active_q) begin
            if (best_valid_q && scan_mode_q == SCAN_SLIDE) begin
              ent_q[best_q].valid <= 1'b0;
              best_valid_q        <= 1'b0;
              state_q             <= M_BUMP;
            end else begin
              if (ent_q[CUR_ENT].valid && free_ent_valid) begin
                for (int e = 0; e < DPB_MAX; e++) begin
                  if (ent_q[e].valid && ent_q[e].age != '1) begin
                    ent_q[e].age <= ent_q[e].age + 1'b1;
                  end
                end
                ent_q[free_ent]     <= ent_q[CUR_ENT];
                ent_q[free_ent].age <= '0;
              end
              ent_q[CUR_ENT] <= '0;
              state_q        <= (gap_left_q != '0) ? M_GAP_STORE : M_EOS;
              if (gap_left_q != '0) begin
                gap_left_q              <= gap_left_q - 6'd1;
                gap_fn_q                <= 16'((17'(gap_fn_q) + 17'd1) & (max_frame_num - 17'd1));
                state_q                 <= (gap_left_q == 6'd1) ? M_POC : M_GAP_SLIDE;
                st_q.prev_ref_frame_num <= gap_fn_q;
              end
            end
          end
        end

        // End of stream: everything waiting goes out
        M_EOS: begin
          if (!(req_q.eos && req_q.kind != PM_SLICE)) begin
            beat_q  <= '0;
            state_q <= M_STORE_REQ;
          end else if (!scan_active_q) begin
            if (best_valid_q) begin
              out_q                       <= make_out(best_q);
              ent_q[best_q].output_needed <= 1'b0;
              ent_q[best_q].valid         <= ent_q[best_q].marking != MARK_UNUSED;
              best_valid_q                <= 1'b0;
              after_out_q                 <= M_EOS;
              state_q                     <= M_OUT;
            end else if (is_waiting != '0) begin
              scan_mode_q   <= SCAN_BUMP;
              scan_idx_q    <= '0;
              scan_active_q <= 1'b1;
              after_scan_q  <= M_EOS;
            end else begin
              req_q.eos <= 1'b0;
            end
          end
        end

        M_OUT: begin
          if (out_ready_i) begin
            state_q <= after_out_q;
          end
        end

        // ====================================================================
        // State image store
        // ====================================================================

        M_STORE_REQ: begin
          beat_q <= '0;
          if (wk_wreq_ready_i) begin
            state_q <= M_STORE_DATA;
          end
        end
        M_STORE_DATA: begin
          if (wk_wdat_ready_i) begin
            beat_q <= beat_q + 5'd1;
            if (beat_q == 5'(IMG_BEATS - 1)) begin
              wbusy_q <= 1'b1;
              state_q <= M_RSP;
            end
          end
        end

        M_RSP: begin
          state_q <= M_IDLE;
        end

        default: begin
          state_q <= M_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pm_rsp_valid_o = (state_q == M_RSP);
  always_comb begin
    pm_rsp_o             = '0;
    pm_rsp_o.errors      = errors_q;
    pm_rsp_o.fail_job    = fail_q;
    pm_rsp_o.new_picture = req_q.first;
    pm_rsp_o.cur_slot    = ent_q[CUR_ENT].slot;
    pm_rsp_o.cur_poc     = ent_q[CUR_ENT].poc;
    pm_rsp_o.num_ref_l0  = sl.num_ref_l0;
    pm_rsp_o.num_ref_l1  = sl.num_ref_l1;
  end

  assign emit_ent = ent_q[list_rd_ent];

  always_comb begin
    ref_valid_o = ((state_q == M_EMIT) && cur_count != '0) || (state_q == M_RECENT);
    ref_o       = '0;
    ref_o.list  = emit_list_q;
    ref_o.idx   = REFIDX_W'(emit_idx_q);
    if (state_q == M_RECENT) begin
      ref_o.recent = 1'b1;
      ref_o.list   = 1'b0;
      ref_o.idx    = '0;
      ref_o.valid  = st_q.recent_valid;
      ref_o.slot   = st_q.recent_slot;
    end else if (list_rd_valid && !emit_ent.nonexisting) begin
      ref_o.valid     = 1'b1;
      ref_o.long_term = (emit_ent.marking == MARK_LONG);
      ref_o.slot      = emit_ent.slot;
      ref_o.poc       = emit_ent.poc;
    end
  end

  assign out_valid_o = (state_q == M_OUT);
  assign out_o       = out_q;
  assign out_ctx_o   = sl.ctx;


  logic unused_picmgr;
  assign unused_picmgr = ^{glb_cfg_i, wk_rsp_i, wk_wrsp_i, tail_state, cfg, sps, sl, mm,
                          emit_ent, list_len};
  assign busy_o = (state_q != M_IDLE || wbusy_q) ? (NUM_CTX'(1) << sl.ctx) : '0;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_o)
  `HV_ASSERT_HANDSHAKE(a_wk_req, wk_req_valid_o, wk_req_ready_i, wk_req_o)
  `HV_ASSERT_HANDSHAKE(a_wk_wreq, wk_wreq_valid_o, wk_wreq_ready_i, wk_wreq_o)
  `HV_ASSERT_HANDSHAKE(a_wk_wdat, wk_wdat_valid_o, wk_wdat_ready_i, wk_wdat_o)
  `HV_ASSERT(a_image_fits, $bits(pm_state_t) + 16 <= 3 * AXI_DATA_W)
  `HV_ASSERT(a_mmco_fits, $bits(ref_cmd_t) * MAX_MMCO <= (PIC_BEATS - 3) * AXI_DATA_W)
  `HV_ASSERT(a_scan_range, !scan_active_q || scan_idx_q < ENT_W'(DPB_MAX))
  `HV_ASSERT(a_fullness, fullness <= 5'(DPB_MAX))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
