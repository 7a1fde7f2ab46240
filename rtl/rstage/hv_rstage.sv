// ============================================================================
// hv_rstage.sv : reconstruction stage
// ============================================================================

`include "hv_assert.svh"

module hv_rstage
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Context configuration and drain
  input  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_i,
  input  logic     [NUM_CTX-1:0] drain_i,
  output logic     [NUM_CTX-1:0] busy_o,

  // Records from E
  input  logic    mb_valid_i,
  output logic    mb_ready_o,
  input  mb_rec_t mb_i,

  // Coefficient buffer read side
  input  logic                                          coef_rd_avail_i,
  output logic                                          coef_rd_en_o,
  output logic        [COEF_RD_ADDR_W-1:0]              coef_rd_addr_o,
  input  logic signed [ COEF_RD_LANES-1:0][LEVEL_W-1:0] coef_rd_data_i,
  output logic                                          coef_release_o,

  // Slice parameter table
  output logic          sp_rd_valid_o,
  input  logic          sp_rd_ready_i,
  output sp_rd_t        sp_rd_o,
  input  logic          sp_rdata_valid_i,
  input  logic   [31:0] sp_rdata_i,

  // Second slice parameter table port, for motion compensation
  output logic          mc_sp_rd_valid_o,
  input  logic          mc_sp_rd_ready_i,
  output sp_rd_t        mc_sp_rd_o,
  input  logic          mc_sp_rdata_valid_i,
  input  logic   [31:0] mc_sp_rdata_i,

  // Memory read client RD_MC
  output logic     mc_req_valid_o,
  input  logic     mc_req_ready_i,
  output mem_req_t mc_req_o,
  input  logic     mc_rsp_valid_i,
  output logic     mc_rsp_ready_o,
  input  mem_rsp_t mc_rsp_i,

  // Memory read client RD_INTRA
  output logic     intra_req_valid_o,
  input  logic     intra_req_ready_i,
  output mem_req_t intra_req_o,
  input  logic     intra_rsp_valid_i,
  output logic     intra_rsp_ready_o,
  input  mem_rsp_t intra_rsp_i,

  // Memory write client WR_INTRA
  output logic      intra_wreq_valid_o,
  input  logic      intra_wreq_ready_i,
  output mem_req_t  intra_wreq_o,
  output logic      intra_wdat_valid_o,
  input  logic      intra_wdat_ready_i,
  output mem_wdat_t intra_wdat_o,
  input  logic      intra_wrsp_valid_i,
  output logic      intra_wrsp_ready_o,
  input  mem_wrsp_t intra_wrsp_i,

  // Header and pixels to D
  output logic    hdr_valid_o,
  input  logic    hdr_ready_i,
  output rd_hdr_t hdr_o,
  output logic    pix_valid_o,
  input  logic    pix_ready_i,
  output rd_pix_t pix_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef struct packed {
    rec_hdr_t         hdr;
    mb_class_e        mbc;
    logic [15:0][3:0] intra_mode;
    logic [1:0]       i16_mode;
    logic [1:0]       chroma_mode;
    nb_avail_t        nb_avail;
    logic             t8x8;
    logic [QP_W-1:0]  qp_y;
    logic [QP_W-1:0]  qp_cb;
    logic [QP_W-1:0]  qp_cr;
    dbf_ctl_t         dbf;
    logic             conceal_fill;
    logic             noop;
    logic             mc_beats;
  } entry_t;

  typedef enum logic [3:0] {
    HD_IDLE,
    HD_DROP,
    HD_RESTORE_REQ,
    HD_RESTORE_WAIT,
    HD_WAIT,
    HD_RECON,
    HD_WSTART,
    HD_HDR,
    HD_BEATS,
    HD_WRITE,
    HD_MARKER,
    HD_POP
  } head_state_e;

  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic             save;
    logic [MBX_W-1:0] col;
  } pending_t;

  localparam logic [MEM_TAG_W-1:0] RESTORE_TAG = 8'h80;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic        [  RQ_DEPTH-1:0]                 rq_valid_q;
  entry_t      [  RQ_DEPTH-1:0]                 rq_q;
  logic        [  RQ_DEPTH-1:0]                 iq_done_q;
  logic        [  RQ_DEPTH-1:0]                 iq_noop_q;
  logic        [  RQ_DEPTH-1:0]                 rd_done_q;
  logic        [  RQ_DEPTH-1:0][           2:0] rd_beat_q;
  above_t      [  RQ_DEPTH-1:0]                 above_q;
  logic        [  RQ_IDX_W-1:0]                 head_q;
  logic        [  RQ_IDX_W-1:0]                 tail_q;
  logic        [  RQ_IDX_W-1:0]                 iq_ptr_q;
  logic        [  RQ_IDX_W-1:0]                 rd_ptr_q;
  logic                                         run_q;
  logic                                         rq_full;
  logic                                         rq_push;
  logic                                         rq_pop;
  entry_t                                       push_entry;
  entry_t                                       head;
  logic                                         needs_mc;
  logic                                         mc_pred_mb;
  logic                                         mc_offered_q;

  logic                                         mc_req_valid;
  logic                                         mc_req_ready;
  logic                                         mc_pred_valid;
  logic                                         mc_pred_ready;
  logic        [AXI_DATA_W-1:0]                 mc_pred_pix;

  logic                                         iq_job_valid;
  logic                                         iq_job_ready;
  iq_job_t                                      iq_job;
  logic                                         iq_done;
  logic                                         iq_busy_q;
  logic        [  RQ_IDX_W-1:0]                 iq_idx_q;
  logic                                         res_busy_q;
  logic                                         sp_flush;
  logic        [           1:0]                 res_valid;
  res_col_t    [           1:0]                 res;

  head_state_e                                  hd_state_q;
  logic                                         marker_saves;
  logic        [     CTX_W-1:0]                 holder_q;
  logic        [   NUM_CTX-1:0]                 saved_q;
  logic        [         255:0]                 restore_q;
  logic        [           1:0]                 restore_beat_q;
  logic                                         restore_load;
  logic        [PIX_BEAT_W-1:0]                 beat_q;
  logic        [PIX_BEAT_W-1:0]                 skip_beat_q;
  logic                                         head_draining;
  logic                                         skip_pred;
  logic                                         intra_pred_ready;

  logic                                         intra_job_valid;
  logic                                         intra_job_ready;
  intra_job_t                                   intra_job;
  logic                                         intra_done;
  left_t                                        intra_left;
  logic        [           1:0][AXI_DATA_W-1:0] intra_bottom;
  logic        [AXI_DATA_W-1:0]                 intra_pix;

  logic        [     CTX_W-1:0]                 rd_ctx;
  logic        [     MBX_W-1:0]                 rd_x;
  logic        [     MBY_W-1:0]                 rd_y;
  logic                                         rd_candidate;
  logic                                         rd_needed;
  logic                                         rd_blocked;
  logic                                         rd_issue;
  logic                                         restore_issue;
  logic                                         req_valid_q;
  mem_req_t                                     req_q;
  mem_req_t                                     req_next;
  logic        [AXI_ADDR_W-1:0]                 rd_base;
  logic        [AXI_ADDR_W-1:0]                 head_base;

  pending_t    [  WQ_DEPTH-1:0]                 pend_q;
  logic        [  WQ_IDX_W-1:0]                 pend_free_idx;
  logic                                         pend_free;
  logic                                         wr_start;
  logic                                         wr_active_q;
  logic                                         wr_req_done_q;
  logic                                         wr_dat_done_q;
  logic                                         pend_same;
  logic        [           1:0]                 wr_beat_q;
  logic        [           1:0]                 wr_last_beat_q;
  logic        [           2:0][AXI_DATA_W-1:0] wr_data_q;
  mem_req_t                                     wr_req_q;
  logic        [     CTX_W-1:0]                 wr_ctx_q;

  // ==========================================================================
  // Record queue
  // ==========================================================================

  function automatic logic [AXI_ADDR_W-1:0] work_base(input logic [PAGE_W-1:0] base);
    return {base, PAGE_SHIFT'(0)};
  endfunction

  // Inter and copy-concealed macroblocks go to hv_mc with the record, and
  // its 24 prediction beats come back in the pixel beat order. The first
  // macroblock of a picture goes too, intra or not, because hv_mc drops the
  // cached lines of the slot that the picture overwrites.
  // A request already offered stays offered when its context starts to
  // drain, as the handshake requires, and hv_mc turns it into a no-op.
  assign mc_pred_mb = mc_predicted(mb_i.mbc, mb_i.conceal_fill);
  assign needs_mc = (mb_i.hdr.kind == REC_MB) && (mc_offered_q || !drain_i[mb_i.hdr.ctx]) &&
                    (mc_pred_mb || mb_i.hdr.first_in_pic);

  assign rq_full = rq_valid_q[tail_q];
  // Ready outputs stay low in reset and for its first cycle, so no port takes
  // a transfer while the logic behind it is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      mc_offered_q <= 1'b0;
    end else begin
      run_q        <= 1'b1;
      mc_offered_q <= mc_req_valid && !mc_req_ready;
    end
  end

  assign mb_ready_o   = run_q && !rq_full && (!needs_mc || mc_req_ready);
  assign rq_push      = mb_valid_i && mb_ready_o;

  assign mc_req_valid = mb_valid_i && run_q && !rq_full && needs_mc;

  // ==========================================================================
  // Motion compensation
  // ==========================================================================

  logic [NUM_CTX-1:0] mc_busy;

  hv_mc u_mc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .drain_i         (drain_i),
    .busy_o          (mc_busy),
    .req_valid_i     (mc_req_valid),
    .req_ready_o     (mc_req_ready),
    .req_i           (mb_i),
    .sp_rd_valid_o   (mc_sp_rd_valid_o),
    .sp_rd_ready_i   (mc_sp_rd_ready_i),
    .sp_rd_o         (mc_sp_rd_o),
    .sp_rdata_valid_i(mc_sp_rdata_valid_i),
    .sp_rdata_i      (mc_sp_rdata_i),
    .mc_req_valid_o  (mc_req_valid_o),
    .mc_req_ready_i  (mc_req_ready_i),
    .mc_req_o        (mc_req_o),
    .mc_rsp_valid_i  (mc_rsp_valid_i),
    .mc_rsp_ready_o  (mc_rsp_ready_o),
    .mc_rsp_i        (mc_rsp_i),
    .pred_valid_o    (mc_pred_valid),
    .pred_ready_i    (mc_pred_ready),
    .pred_pix_o      (mc_pred_pix)
  );

  always_comb begin
    push_entry              = '0;
    push_entry.hdr          = mb_i.hdr;
    push_entry.mbc          = mb_i.mbc;
    push_entry.intra_mode   = mb_i.intra_mode;
    push_entry.i16_mode     = mb_i.i16_mode;
    push_entry.chroma_mode  = mb_i.chroma_mode;
    push_entry.nb_avail     = mb_i.nb_avail;
    push_entry.t8x8         = mb_i.t8x8;
    push_entry.qp_y         = mb_i.qp_y;
    push_entry.qp_cb        = mb_i.qp_cb;
    push_entry.qp_cr        = mb_i.qp_cr;
    push_entry.dbf          = mb_i.dbf;
    push_entry.conceal_fill = mb_i.conceal_fill;
    push_entry.noop         = drain_i[mb_i.hdr.ctx];
    push_entry.mc_beats     = needs_mc && mc_pred_mb;
  end

  assign head = rq_q[head_q];

  always_ff @(posedge clk_i) begin
    if (rq_push) begin
      rq_q[tail_q] <= push_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
    end else begin
      if (rq_push) begin
        rq_valid_q[tail_q] <= 1'b1;
        tail_q             <= tail_q + 1'b1;
      end
      if (rq_pop) begin
        rq_valid_q[head_q] <= 1'b0;
        head_q             <= head_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Inverse transform scheduling
  // ==========================================================================

  // One residual store, so the transform of a macroblock waits until the
  // previous one has been reconstructed.
  assign iq_job_valid = rq_valid_q[iq_ptr_q] && !iq_done_q[iq_ptr_q] && !iq_busy_q && !res_busy_q;
  always_comb begin
    iq_job        = '0;
    iq_job.noop   = rq_q[iq_ptr_q].noop || drain_i[rq_q[iq_ptr_q].hdr.ctx];
    iq_job.mbc    = rq_q[iq_ptr_q].mbc;
    iq_job.t8x8   = rq_q[iq_ptr_q].t8x8;
    iq_job.qp_y   = rq_q[iq_ptr_q].qp_y;
    iq_job.qp_cb  = rq_q[iq_ptr_q].qp_cb;
    iq_job.qp_cr  = rq_q[iq_ptr_q].qp_cr;
    iq_job.sp_tag = rq_q[iq_ptr_q].hdr.sp_tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_ptr_q   <= '0;
      iq_busy_q  <= 1'b0;
      iq_idx_q   <= '0;
      iq_done_q  <= '0;
      iq_noop_q  <= '0;
      res_busy_q <= 1'b0;
    end else begin
      if (rq_push) begin
        iq_done_q[tail_q] <= (mb_i.hdr.kind != REC_MB);
        iq_noop_q[tail_q] <= 1'b0;
      end
      if (rq_valid_q[iq_ptr_q] && iq_done_q[iq_ptr_q] && !iq_busy_q) begin
        iq_ptr_q <= iq_ptr_q + 1'b1;
      end else if (iq_job_valid && iq_job_ready) begin
        iq_busy_q           <= 1'b1;
        iq_idx_q            <= iq_ptr_q;
        iq_noop_q[iq_ptr_q] <= iq_job.noop;
        res_busy_q          <= !iq_job.noop;
        iq_ptr_q            <= iq_ptr_q + 1'b1;
      end
      if (iq_done) begin
        iq_busy_q           <= 1'b0;
        iq_done_q[iq_idx_q] <= 1'b1;
      end
      if (intra_done || (hd_state_q == HD_DROP && rq_pop && !iq_noop_q[head_q])) begin
        res_busy_q <= 1'b0;
      end
    end
  end

  hv_iqit u_iqit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_valid_i     (iq_job_valid),
    .job_ready_o     (iq_job_ready),
    .job_i           (iq_job),
    .done_o          (iq_done),
    .sp_flush_i      (sp_flush),
    .sp_rd_valid_o   (sp_rd_valid_o),
    .sp_rd_ready_i   (sp_rd_ready_i),
    .sp_rd_o         (sp_rd_o),
    .sp_rdata_valid_i(sp_rdata_valid_i),
    .sp_rdata_i      (sp_rdata_i),
    .coef_rd_avail_i (coef_rd_avail_i),
    .coef_rd_en_o    (coef_rd_en_o),
    .coef_rd_addr_o  (coef_rd_addr_o),
    .coef_rd_data_i  (coef_rd_data_i),
    .coef_release_o  (coef_release_o),
    .res_valid_o     (res_valid),
    .res_o           (res)
  );

  // ==========================================================================
  // Above-row reads, ahead of reconstruction
  // ==========================================================================

  // Every macroblock below the first row reads its own column, because its
  // bottom-right above sample is the corner of the next macroblock. It reads
  // the next column too when the above-right macroblock is available.
  assign rd_ctx = rq_q[rd_ptr_q].hdr.ctx;
  assign rd_x   = rq_q[rd_ptr_q].hdr.mb_x;
  assign rd_y   = rq_q[rd_ptr_q].hdr.mb_y;

  always_comb begin
    logic [RQ_IDX_W-1:0] age;
    rd_candidate = rq_valid_q[rd_ptr_q] && !rd_done_q[rd_ptr_q] && (rd_beat_q[rd_ptr_q] == '0);
    rd_needed    = (rq_q[rd_ptr_q].hdr.kind == REC_MB) && !rq_q[rd_ptr_q].noop &&
                   !drain_i[rd_ctx] && (rd_y != '0);
    rd_blocked = 1'b0;
    age = rd_ptr_q - head_q;
    for (int i = 0; i < int'(RQ_DEPTH); i++) begin
      logic [RQ_IDX_W-1:0] rel;
      rel = RQ_IDX_W'(i) - head_q;
      if (rq_valid_q[i] && rel < age && rq_q[i].hdr.kind == REC_MB &&
          rq_q[i].hdr.ctx == rd_ctx && rq_q[i].hdr.mb_y != rd_y) begin
        rd_blocked = 1'b1;
      end
    end
    for (int i = 0; i < int'(WQ_DEPTH); i++) begin
      if (pend_q[i].valid && !pend_q[i].save && pend_q[i].ctx == rd_ctx &&
          (pend_q[i].col == rd_x || pend_q[i].col == rd_x + 1'b1)) begin
        rd_blocked = 1'b1;
      end
    end
    rd_base = work_base(ctx_cfg_i[rd_ctx].win[WIN_WORK].base);
  end

  // A request is held in a register until it is taken, so a drain or a
  // restore that turns up meanwhile cannot change it
  assign restore_issue = (hd_state_q == HD_RESTORE_REQ) && !pend_save_hit(
    head.hdr.ctx
  ) && !req_valid_q;
  assign rd_issue = rd_candidate && rd_needed && !rd_blocked && !restore_issue && !req_valid_q;
  assign head_base = work_base(ctx_cfg_i[head.hdr.ctx].win[WIN_WORK].base);

  function automatic logic pend_save_hit(input logic [CTX_W-1:0] ctx);
    for (int i = 0; i < int'(WQ_DEPTH); i++) begin
      if (pend_q[i].valid && pend_q[i].save && pend_q[i].ctx == ctx) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    req_next     = '0;
    req_next.win = WIN_WORK;
    if (restore_issue) begin
      req_next.ctx  = head.hdr.ctx;
      req_next.addr = head_base + AXI_ADDR_W'(WK_SAVE_R);
      req_next.len  = AXI_LEN_W'(SAVE_BEATS - 1);
      req_next.tag  = RESTORE_TAG;
    end else begin
      req_next.ctx = rd_ctx;
      req_next.addr = rd_base + AXI_ADDR_W'(WK_ABOVE_R) +
                      AXI_ADDR_W'(WK_ABOVE_R_MB) * AXI_ADDR_W'(rd_x);
      req_next.len  = rq_q[rd_ptr_q].nb_avail.c ? AXI_LEN_W'(ABOVE_READ_BEATS - 1) :
                                                  AXI_LEN_W'(ABOVE_BEATS - 1);
      req_next.tag = MEM_TAG_W'(rd_ptr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (restore_issue || rd_issue) begin
      req_valid_q <= 1'b1;
      req_q       <= req_next;
    end else if (intra_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign intra_req_valid_o = req_valid_q;
  assign intra_req_o       = req_q;

  assign intra_rsp_ready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q  <= '0;
      rd_done_q <= '0;
      rd_beat_q <= '0;
    end else begin
      if (rq_push) begin
        rd_done_q[tail_q] <= 1'b0;
        rd_beat_q[tail_q] <= '0;
      end
      if (rd_candidate && !rd_needed) begin
        rd_done_q[rd_ptr_q] <= 1'b1;
        rd_ptr_q            <= rd_ptr_q + 1'b1;
      end else if (rd_issue) begin
        rd_beat_q[rd_ptr_q] <= 3'd1;
        rd_ptr_q            <= rd_ptr_q + 1'b1;
      end
      if (intra_rsp_valid_i && intra_rsp_ready_o && intra_rsp_i.tag != RESTORE_TAG) begin
        if (intra_rsp_i.last) begin
          rd_done_q[intra_rsp_i.tag[RQ_IDX_W-1:0]] <= 1'b1;
        end else begin
          rd_beat_q[intra_rsp_i.tag[RQ_IDX_W-1:0]] <= rd_beat_q[intra_rsp_i.tag[RQ_IDX_W-1:0]] + 1'b1;
        end
      end
    end
  end

  // Response beats: 1 luma row, 2 chroma rows, 3 and 4 unused, 5 above right
  always_ff @(posedge clk_i) begin
    if (intra_rsp_valid_i && intra_rsp_ready_o && intra_rsp_i.tag != RESTORE_TAG) begin
      logic [RQ_IDX_W-1:0] idx;
      idx = intra_rsp_i.tag[RQ_IDX_W-1:0];
      case (rd_beat_q[idx])
        3'd1:    above_q[idx].luma <= intra_rsp_i.data;
        3'd2: begin
          above_q[idx].cb <= intra_rsp_i.data[63:0];
          above_q[idx].cr <= intra_rsp_i.data[127:64];
        end
        3'd5:    above_q[idx].luma_right <= intra_rsp_i.data[63:0];
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Head: restore, reconstruction, output
  // ==========================================================================

  always_comb begin
    intra_job              = '0;
    intra_job.mbc          = head.mbc;
    intra_job.intra_mode   = head.intra_mode;
    intra_job.i16_mode     = head.i16_mode;
    intra_job.chroma_mode  = head.chroma_mode;
    intra_job.nb_avail     = head.nb_avail;
    intra_job.conceal_fill = head.conceal_fill;
    intra_job.above        = above_q[head_q];
  end

  assign intra_job_valid = (hd_state_q == HD_WAIT) && iq_done_q[head_q] && rd_done_q[head_q];
  assign head_draining = drain_i[head.hdr.ctx];
  assign restore_load    = (hd_state_q == HD_RESTORE_WAIT) && intra_rsp_valid_i &&
                           intra_rsp_i.tag == RESTORE_TAG && intra_rsp_i.last && !head_draining;

  // A switch marker saves the left state only when it belongs to the marker's
  // context, so a second switch without a macroblock keeps the first save.
  assign marker_saves = (head.hdr.kind == REC_SWITCH) && !head.noop && !drain_i[head.hdr.ctx] &&
                        (holder_q == head.hdr.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_state_q     <= HD_IDLE;
      holder_q       <= '0;
      saved_q        <= '0;
      restore_beat_q <= '0;
      beat_q         <= '0;
    end else begin
      case (hd_state_q)
        HD_IDLE: begin
          beat_q <= '0;
          if (rq_valid_q[head_q]) begin
            if (head.hdr.kind != REC_MB) begin
              hd_state_q <= marker_saves ? HD_WSTART : HD_MARKER;
            end else if (head.noop || drain_i[head.hdr.ctx]) begin
              hd_state_q <= HD_DROP;
            end else if (holder_q != head.hdr.ctx && saved_q[head.hdr.ctx]) begin
              hd_state_q <= HD_RESTORE_REQ;
            end else begin
              hd_state_q <= HD_WAIT;
            end
          end
        end
        HD_DROP: begin
          if (rq_pop) begin
            hd_state_q <= HD_IDLE;
          end
        end
        HD_RESTORE_REQ: begin
          restore_beat_q <= '0;
          if (restore_issue) begin
            hd_state_q <= HD_RESTORE_WAIT;
          end else if (head_draining) begin
            hd_state_q <= HD_DROP;
          end
        end
        HD_RESTORE_WAIT: begin
          if (intra_rsp_valid_i && intra_rsp_i.tag == RESTORE_TAG) begin
            restore_beat_q <= restore_beat_q + 1'b1;
            if (intra_rsp_i.last) begin
              hd_state_q <= head_draining ? HD_DROP : HD_WAIT;
            end
          end
        end
        HD_WAIT: begin
          if (intra_job_valid && intra_job_ready) begin
            holder_q              <= head.hdr.ctx;
            saved_q[head.hdr.ctx] <= 1'b0;
            hd_state_q            <= HD_RECON;
          end else if (head_draining && !intra_job_valid) begin
            hd_state_q <= HD_DROP;
          end
        end
        HD_RECON: begin
          if (intra_done) begin
            hd_state_q <= head_draining ? HD_POP : HD_WSTART;
          end
        end
        HD_WSTART: begin
          if (head_draining) begin
            hd_state_q <= (head.hdr.kind == REC_MB) ? HD_POP : HD_MARKER;
          end else if (wr_start) begin
            if (head.hdr.kind == REC_MB) begin
              hd_state_q <= HD_HDR;
            end else begin
              saved_q[head.hdr.ctx] <= 1'b1;
              hd_state_q            <= HD_MARKER;
            end
          end
        end
        HD_HDR: begin
          if (hdr_ready_i) begin
            hd_state_q <= HD_BEATS;
          end
        end
        HD_BEATS: begin
          if (pix_ready_i) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == PIX_BEAT_W'(PIX_BEATS - 1)) begin
              beat_q     <= '0;
              hd_state_q <= HD_WRITE;
            end
          end
        end
        HD_MARKER: begin
          if (hdr_ready_i) begin
            hd_state_q <= HD_WRITE;
          end
        end
        HD_WRITE: begin
          if (!wr_active_q) begin
            hd_state_q <= HD_POP;
          end
        end
        default: begin
          hd_state_q <= HD_IDLE;
        end
      endcase

      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (drain_i[c]) begin
          saved_q[c] <= 1'b0;
        end
      end
    end
  end

  // A dropped record that went to hv_mc still has its 24 prediction beats
  // coming, so they are taken and thrown away here to keep the next
  // record's beats in step.
  assign skip_pred = (hd_state_q == HD_DROP) && head.mc_beats && mc_pred_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_beat_q <= '0;
    end else if (rq_pop) begin
      skip_beat_q <= '0;
    end else if (skip_pred && (skip_beat_q != PIX_BEAT_W'(PIX_BEATS))) begin
      skip_beat_q <= skip_beat_q + 1'b1;
    end
  end

  assign mc_pred_ready = intra_pred_ready || (skip_pred && (skip_beat_q != PIX_BEAT_W'(PIX_BEATS)));

  always_ff @(posedge clk_i) begin
    if (hd_state_q == HD_RESTORE_WAIT && intra_rsp_valid_i && intra_rsp_i.tag == RESTORE_TAG) begin
      if (restore_beat_q == 2'd0) begin
        restore_q[127:0] <= intra_rsp_i.data;
      end
      if (restore_beat_q == 2'd1) begin
        restore_q[255:128] <= intra_rsp_i.data;
      end
    end
  end

  assign rq_pop = (hd_state_q == HD_POP) ||
                  (hd_state_q == HD_DROP && iq_done_q[head_q] && rd_done_q[head_q] &&
                   (!head.mc_beats || (skip_beat_q == PIX_BEAT_W'(PIX_BEATS))));
  assign sp_flush = (hd_state_q == HD_MARKER) && hdr_ready_i;

  hv_intra u_intra (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .res_valid_i  (res_valid),
    .res_i        (res),
    .job_valid_i  (intra_job_valid),
    .job_ready_o  (intra_job_ready),
    .job_i        (intra_job),
    .done_o       (intra_done),
    .inter_valid_i(mc_pred_valid),
    .inter_ready_o(intra_pred_ready),
    .inter_pix_i  (mc_pred_pix),
    .bottom_o     (intra_bottom),
    .left_o       (intra_left),
    .left_load_i  (restore_load),
    .left_i       ({intra_rsp_i.data[23:0], restore_q[255:0]}),
    .pix_beat_i   (beat_q),
    .pix_data_o   (intra_pix)
  );

  // ==========================================================================
  // Output to D
  // ==========================================================================

  assign hdr_valid_o = (hd_state_q == HD_HDR) || (hd_state_q == HD_MARKER);

  always_comb begin
    hdr_o         = '0;
    hdr_o.hdr     = head.hdr;
    hdr_o.intra   = (head.hdr.kind == REC_MB) && is_intra(head.mbc);
    hdr_o.pcm     = (head.hdr.kind == REC_MB) && (head.mbc == MBC_IPCM);
    hdr_o.conceal = (head.hdr.kind == REC_MB) && (head.mbc == MBC_CONCEAL);
    hdr_o.t8x8    = head.t8x8;
    hdr_o.qp_y    = head.qp_y;
    hdr_o.qp_cb   = head.qp_cb;
    hdr_o.qp_cr   = head.qp_cr;
    hdr_o.dbf     = head.dbf;
  end

  assign pix_valid_o = (hd_state_q == HD_BEATS);
  assign pix_o.data  = intra_pix;
  assign pix_o.last  = (beat_q == PIX_BEAT_W'(PIX_BEATS - 1));

  // ==========================================================================
  // Writes: above row after each macroblock, left state at a switch
  // ==========================================================================

  // A write takes a pending entry before its header leaves, so every write in
  // flight is visible to the reads. A second write to the same place waits
  // for the first one's response, because AXI does not order them.
  always_comb begin
    pend_free     = 1'b0;
    pend_free_idx = '0;
    pend_same     = 1'b0;
    for (int i = int'(WQ_DEPTH) - 1; i >= 0; i--) begin
      if (!pend_q[i].valid) begin
        pend_free     = 1'b1;
        pend_free_idx = WQ_IDX_W'(i);
      end
      if (pend_q[i].valid && pend_q[i].ctx == head.hdr.ctx &&
          pend_q[i].save == (head.hdr.kind != REC_MB) &&
          (pend_q[i].save || pend_q[i].col == head.hdr.mb_x)) begin
        pend_same = 1'b1;
      end
    end
  end

  assign wr_start = (hd_state_q == HD_WSTART) && pend_free && !pend_same && !wr_active_q && !head_draining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q         <= '0;
      wr_active_q    <= 1'b0;
      wr_req_done_q  <= 1'b0;
      wr_dat_done_q  <= 1'b0;
      wr_beat_q      <= '0;
      wr_last_beat_q <= '0;
      wr_req_q       <= '0;
      wr_ctx_q       <= '0;
    end else begin
      if (wr_start) begin
        pend_q[pend_free_idx].valid <= 1'b1;
        pend_q[pend_free_idx].ctx   <= head.hdr.ctx;
        pend_q[pend_free_idx].save  <= (head.hdr.kind != REC_MB);
        pend_q[pend_free_idx].col   <= head.hdr.mb_x;
        wr_active_q                 <= 1'b1;
        wr_req_done_q               <= 1'b0;
        wr_dat_done_q               <= 1'b0;
        wr_beat_q                   <= '0;
        wr_ctx_q                    <= head.hdr.ctx;
        wr_req_q                    <= '0;
        wr_req_q.ctx                <= head.hdr.ctx;
        wr_req_q.win                <= WIN_WORK;
        wr_req_q.tag                <= MEM_TAG_W'(pend_free_idx);
        if (head.hdr.kind != REC_MB) begin
          wr_req_q.addr  <= head_base + AXI_ADDR_W'(WK_SAVE_R);
          wr_req_q.len   <= AXI_LEN_W'(SAVE_BEATS - 1);
          wr_last_beat_q <= 2'(SAVE_BEATS - 1);
        end else begin
          wr_req_q.addr  <= head_base + AXI_ADDR_W'(WK_ABOVE_R) +
                            AXI_ADDR_W'(WK_ABOVE_R_MB) * AXI_ADDR_W'(head.hdr.mb_x);
          wr_req_q.len <= AXI_LEN_W'(ABOVE_BEATS - 1);
          wr_last_beat_q <= 2'(ABOVE_BEATS - 1);
        end
      end else if (wr_active_q) begin
        logic req_done;
        logic dat_done;
        req_done = wr_req_done_q || (intra_wreq_valid_o && intra_wreq_ready_i);
        dat_done = wr_dat_done_q || (intra_wdat_valid_o && intra_wdat_ready_i && intra_wdat_o.last);
        wr_req_done_q <= req_done;
        wr_dat_done_q <= dat_done;
        if (intra_wdat_valid_o && intra_wdat_ready_i) begin
          wr_beat_q <= wr_beat_q + 1'b1;
        end
        if (req_done && dat_done) begin
          wr_active_q <= 1'b0;
        end
      end
      if (intra_wrsp_valid_i && intra_wrsp_ready_o) begin
        pend_q[intra_wrsp_i.tag[WQ_IDX_W-1:0]].valid <= 1'b0;
      end
    end
  end

  // Write data is captured at the start, the stores stay unchanged until the
  // record leaves the head anyway
  always_ff @(posedge clk_i) begin
    if (wr_start) begin
      if (head.hdr.kind != REC_MB) begin
        wr_data_q[0] <= intra_left[127:0];
        wr_data_q[1] <= intra_left[255:128];
        wr_data_q[2] <= AXI_DATA_W'(intra_left[279:256]);
      end else begin
        wr_data_q[0] <= intra_bottom[0];
        wr_data_q[1] <= intra_bottom[1];
        wr_data_q[2] <= '0;
      end
    end
  end

  assign intra_wreq_valid_o = wr_active_q && !wr_req_done_q;
  assign intra_wreq_o       = wr_req_q;
  assign intra_wdat_valid_o = wr_active_q && !wr_dat_done_q;
  assign intra_wdat_o.data  = wr_data_q[wr_beat_q];
  assign intra_wdat_o.strb  = '1;
  assign intra_wdat_o.last  = (wr_beat_q == wr_last_beat_q);
  assign intra_wrsp_ready_o = run_q;

  // ==========================================================================
  // Busy per context
  // ==========================================================================

  always_comb begin
    busy_o = mc_busy;
    for (int i = 0; i < int'(RQ_DEPTH); i++) begin
      if (rq_valid_q[i]) begin
        busy_o[rq_q[i].hdr.ctx] = 1'b1;
      end
    end
    for (int i = 0; i < int'(WQ_DEPTH); i++) begin
      if (pend_q[i].valid) begin
        busy_o[pend_q[i].ctx] = 1'b1;
      end
    end
    if (wr_active_q) begin
      busy_o[wr_ctx_q] = 1'b1;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_mc, mc_req_valid, mc_req_ready, mb_i)
  `HV_COVER(c_read_error, intra_rsp_valid_i && intra_rsp_i.err)
  `HV_COVER(c_write_error, intra_wrsp_valid_i && intra_wrsp_i.err)
  `HV_ASSERT_HANDSHAKE(a_mb, mb_valid_i, mb_ready_o, mb_i)
  `HV_ASSERT_HANDSHAKE(a_hdr, hdr_valid_o, hdr_ready_i, hdr_o)
  `HV_ASSERT_HANDSHAKE(a_pix, pix_valid_o, pix_ready_i, pix_o)
  `HV_ASSERT_HANDSHAKE(a_rd_req, intra_req_valid_o, intra_req_ready_i, intra_req_o)
  `HV_ASSERT_HANDSHAKE(a_wr_req, intra_wreq_valid_o, intra_wreq_ready_i, intra_wreq_o)
  `HV_ASSERT_HANDSHAKE(a_wr_dat, intra_wdat_valid_o, intra_wdat_ready_i, intra_wdat_o)
  `HV_ASSERT(
    a_rsp_tag,
    !intra_rsp_valid_i || intra_rsp_i.tag == RESTORE_TAG || (int'(intra_rsp_i.tag) < RQ_DEPTH && rq_valid_q[intra_rsp_i.tag[RQ_IDX_W-1:0]]))
  `HV_ASSERT(a_wrsp_tag, !intra_wrsp_valid_i || pend_q[intra_wrsp_i.tag[WQ_IDX_W-1:0]].valid)
  `HV_ASSERT(a_pop_valid, !rq_pop || rq_valid_q[head_q])
  `HV_ASSERT(a_iq_in_order, !(iq_job_valid && iq_job_ready) || rq_valid_q[iq_ptr_q])
  `HV_ASSERT_KNOWN(a_busy_known, busy_o)

endmodule
