// ============================================================================
// hv_estage_ctl.sv : E-stage sequencer, save port and job counters
// ============================================================================

`include "hv_assert.svh"

module hv_estage_ctl
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Grant, job and job result
  input  logic                  grant_valid_i,
  output logic                  grant_ready_o,
  input  logic      [CTX_W-1:0] grant_ctx_i,
  input  logic                  grant_resume_i,
  input  logic                  job_ready_i,
  output logic                  job_valid_o,
  input  logic                  job_end_valid_i,
  output logic                  job_end_ready_o,
  input  bsfe_end_t             job_end_i,
  output logic                  job_done_valid_o,
  input  logic                  job_done_ready_i,
  output job_done_t             job_done_o,
  input  logic                  stop_i,
  input  logic                  drain_i,

  // Switch points
  input  logic     bsfe_sp_valid_i,
  input  sp_req_t  bsfe_sp_i,
  input  logic     mbsyn_sp_valid_i,
  input  sp_kind_e mbsyn_sp_kind_i,
  output logic     sp_valid_o,
  output sp_req_t  sp_o,
  input  logic     sp_ack_i,
  input  logic     sp_yield_i,
  output logic     switched_o,

  // Context held and its state
  input  logic [AXI_ADDR_W-1:0] work_base_i,
  output logic [     CTX_W-1:0] ctx_o,
  output logic                  run_o,
  output logic                  restoring_o,
  output logic                  ending_o,
  output logic                  held_o,
  output logic                  busy_o,
  input  logic [  SP_TAG_W-1:0] cur_tag_i,
  output logic                  resume_tag_valid_o,
  output logic [  SP_TAG_W-1:0] resume_tag_o,

  // Slice parameter table, shared with the front end
  input  logic                  bsfe_alloc_req_i,
  input  logic                  bsfe_wr_valid_i,
  input  sp_wr_t                bsfe_wr_i,
  output logic                  spt_alloc_req_o,
  input  logic                  spt_alloc_gnt_i,
  input  logic   [SP_TAG_W-1:0] spt_alloc_tag_i,
  output logic                  spt_wr_valid_o,
  output sp_wr_t                spt_wr_o,
  output logic                  spt_rd_valid_o,
  input  logic                  spt_rd_ready_i,
  output sp_rd_t                spt_rd_o,
  input  logic                  spt_rdata_valid_i,
  input  logic   [SP_ROW_W-1:0] spt_rdata_i,

  // Save and restore of the units, the job counters held here
  output logic      [UNITS-1:0] save_req_o,
  // The entry image and job counter lanes are replaced inside
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic      [UNITS-1:0] save_done_i,
  output logic      [UNITS-1:0] restore_req_o,
  input  logic      [UNITS-1:0] restore_done_i,
  input  logic      [UNITS-1:0] u_req_valid_i,
  input  mem_req_t  [UNITS-1:0] u_req_i,
  input  logic      [UNITS-1:0] u_rsp_ready_i,
  input  logic      [UNITS-1:0] u_wreq_valid_i,
  input  mem_req_t  [UNITS-1:0] u_wreq_i,
  input  logic      [UNITS-1:0] u_wdat_valid_i,
  input  mem_wdat_t [UNITS-1:0] u_wdat_i,
  input  logic      [UNITS-1:0] u_wrsp_ready_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic      [UNITS-1:0] unit_req_ready_o,
  output logic      [UNITS-1:0] unit_rsp_valid_o,
  output logic      [UNITS-1:0] unit_wreq_ready_o,
  output logic      [UNITS-1:0] unit_wdat_ready_o,
  output logic      [UNITS-1:0] unit_wrsp_valid_o,

  // Memory clients RD_ESAVE and WR_ESAVE
  output logic      esv_req_valid_o,
  input  logic      esv_req_ready_i,
  output mem_req_t  esv_req_o,
  input  logic      esv_rsp_valid_i,
  output logic      esv_rsp_ready_o,
  input  mem_rsp_t  esv_rsp_i,
  output logic      esv_wreq_valid_o,
  input  logic      esv_wreq_ready_i,
  output mem_req_t  esv_wreq_o,
  output logic      esv_wdat_valid_o,
  input  logic      esv_wdat_ready_i,
  output mem_wdat_t esv_wdat_o,
  input  logic      esv_wrsp_valid_i,
  output logic      esv_wrsp_ready_o,
  input  mem_wrsp_t esv_wrsp_i,

  // Unit state
  input logic             parked_i,
  input logic             end_held_i,
  input logic             mbsyn_busy_i,
  input logic             mvp_busy_i,
  input logic             mvp_work_busy_i,
  input logic             mvp_rec_busy_i,
  input logic             cavlc_busy_i,
  input logic             cabad_idle_i,
  input logic             mbsyn_err_valid_i,
  input logic [ERR_W-1:0] mbsyn_err_i,

  // Records to R
  input  logic                    mvp_mb_valid_i,
  output logic                    mvp_mb_ready_o,
  input  mb_rec_t                 mvp_mb_i,
  output logic                    mb_valid_o,
  input  logic                    mb_ready_i,
  output mb_rec_t                 mb_o,
  input  logic    [E2R_CNT_W-1:0] e2r_count_i
);

  localparam logic [23:0] SPIMG_OFS = WK_SAVE_E + 24'h1800;

  logic      [   CTX_W-1:0] cur_ctx;
  logic                     e_held;
  logic      [ NUM_CTX-1:0] img_saved_q;
  logic                     e_quit;
  logic                     writes_open;
  logic                     cnt_idle;
  logic                     spimg_idle;
  logic                     restore_wait;
  logic                     mid_slice;
  logic      [SP_TAG_W-1:0] free_tag;
  logic                     img_alloc_req;
  logic                     img_wr_valid;
  logic                     img_tag_ready;
  logic                     reads_open;
  sp_wr_t                   img_wr;
  logic      [   UNITS-1:0] restore_drop;

  // The entry image and job counter units live here, and so do their lanes
  logic      [   UNITS-1:0] save_done;
  logic      [   UNITS-1:0] restore_done;
  logic      [   UNITS-1:0] u_req_valid;
  mem_req_t  [   UNITS-1:0] u_req;
  logic      [   UNITS-1:0] u_rsp_ready;
  logic      [   UNITS-1:0] u_wreq_valid;
  mem_req_t  [   UNITS-1:0] u_wreq;
  logic      [   UNITS-1:0] u_wdat_valid;
  mem_wdat_t [   UNITS-1:0] u_wdat;
  logic      [   UNITS-1:0] u_wrsp_ready;
  logic                     img_save_done;
  logic                     img_restore_done;
  logic                     img_req_valid;
  mem_req_t                 img_req;
  logic                     img_rsp_ready;
  logic                     img_wreq_valid;
  mem_req_t                 img_wreq;
  logic                     img_wdat_valid;
  mem_wdat_t                img_wdat;
  logic                     img_wrsp_ready;
  logic                     cnt_save_done;
  logic                     cnt_restore_done;

  always_comb begin
    save_done             = save_done_i;
    restore_done          = restore_done_i;
    u_req_valid           = u_req_valid_i;
    u_req                 = u_req_i;
    u_rsp_ready           = u_rsp_ready_i;
    u_wreq_valid          = u_wreq_valid_i;
    u_wreq                = u_wreq_i;
    u_wdat_valid          = u_wdat_valid_i;
    u_wdat                = u_wdat_i;
    u_wrsp_ready          = u_wrsp_ready_i;
    save_done[U_SPIMG]    = img_save_done;
    restore_done[U_SPIMG] = img_restore_done;
    u_req_valid[U_SPIMG]  = img_req_valid;
    u_req[U_SPIMG]        = img_req;
    u_rsp_ready[U_SPIMG]  = img_rsp_ready;
    u_wreq_valid[U_SPIMG] = img_wreq_valid;
    u_wreq[U_SPIMG]       = img_wreq;
    u_wdat_valid[U_SPIMG] = img_wdat_valid;
    u_wdat[U_SPIMG]       = img_wdat;
    u_wrsp_ready[U_SPIMG] = img_wrsp_ready;
    save_done[U_CNT]      = cnt_save_done;
    restore_done[U_CNT]   = cnt_restore_done;
    u_req_valid[U_CNT]    = 1'b0;
    u_req[U_CNT]          = '0;
    u_rsp_ready[U_CNT]    = 1'b0;
    u_wreq_valid[U_CNT]   = 1'b0;
    u_wreq[U_CNT]         = '0;
    u_wdat_valid[U_CNT]   = 1'b0;
    u_wdat[U_CNT]         = '0;
    u_wrsp_ready[U_CNT]   = 1'b0;
  end

  assign ctx_o  = cur_ctx;
  assign held_o = e_held;

  // ==========================================================================
  // Slice parameter entry image of a context switched out in mid-slice
  // ==========================================================================

  hv_estage_spimg u_spimg (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ctx_i              (cur_ctx),
    .base_i             (work_base_i + AXI_ADDR_W'(SPIMG_OFS)),
    .save_req_i         (save_req_o[U_SPIMG]),
    .save_open_i        (mid_slice),
    .save_tag_i         (free_tag),
    .save_done_o        (img_save_done),
    .quit_i             (e_quit),
    .idle_o             (spimg_idle),
    .restore_req_i      (restore_req_o[U_SPIMG]),
    .restore_open_i     (img_saved_q[cur_ctx]),
    .restore_tag_ready_o(img_tag_ready),
    .restore_done_o     (img_restore_done),
    .resume_tag_valid_o (resume_tag_valid_o),
    .resume_tag_o       (resume_tag_o),
    .read_yield_i       (restore_wait),
    .alloc_req_o        (img_alloc_req),
    .alloc_gnt_i        (spt_alloc_gnt_i && !bsfe_alloc_req_i),
    .alloc_tag_i        (spt_alloc_tag_i),
    .rd_valid_o         (spt_rd_valid_o),
    .rd_ready_i         (spt_rd_ready_i),
    .rd_o               (spt_rd_o),
    .rdata_valid_i      (spt_rdata_valid_i),
    .rdata_i            (spt_rdata_i),
    .wr_valid_o         (img_wr_valid),
    .wr_ready_i         (!bsfe_wr_valid_i),
    .wr_o               (img_wr),
    .sv_req_valid_o     (img_req_valid),
    .sv_req_ready_i     (unit_req_ready_o[U_SPIMG]),
    .sv_req_o           (img_req),
    .sv_rsp_valid_i     (unit_rsp_valid_o[U_SPIMG]),
    .sv_rsp_ready_o     (img_rsp_ready),
    .sv_rsp_i           (esv_rsp_i),
    .sv_wreq_valid_o    (img_wreq_valid),
    .sv_wreq_ready_i    (unit_wreq_ready_o[U_SPIMG]),
    .sv_wreq_o          (img_wreq),
    .sv_wdat_valid_o    (img_wdat_valid),
    .sv_wdat_ready_i    (unit_wdat_ready_o[U_SPIMG]),
    .sv_wdat_o          (img_wdat),
    .sv_wrsp_valid_i    (unit_wrsp_valid_o[U_SPIMG]),
    .sv_wrsp_ready_o    (img_wrsp_ready),
    .sv_wrsp_i          (esv_wrsp_i)
  );

  // Contexts whose save record holds an entry image. The restore allocates
  // the entry from this flag rather than from the front end, because the
  // front end is restored at the same time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      img_saved_q <= '0;
    end else if (save_req_o[U_SPIMG] && img_save_done) begin
      img_saved_q[cur_ctx] <= mid_slice;
    end
  end

  // Image rows that arrive after a stop or drain are not written. The job
  // then ends without reading them, and its end marker can free the entry
  // in D while the rest of the image is still being read back.
  logic img_stop;
  logic img_stop_q;

  assign img_stop = img_stop_q || stop_i || drain_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      img_stop_q <= 1'b0;
    end else if (spimg_idle) begin
      img_stop_q <= 1'b0;
    end else if (stop_i || drain_i) begin
      img_stop_q <= 1'b1;
    end
  end

  // The image unit allocates and writes while the context is restored. The
  // front end of a context restored between slices can parse the next slice
  // header at that time, and it takes the table first.
  assign spt_alloc_req_o = bsfe_alloc_req_i || img_alloc_req;
  assign spt_wr_valid_o  = bsfe_wr_valid_i || (img_wr_valid && !img_stop);
  assign spt_wr_o        = bsfe_wr_valid_i ? bsfe_wr_i : img_wr;

  // ==========================================================================
  // Job counters
  // ==========================================================================

  cnt_rec_t cnt_now;
  cnt_rec_t cnt_back;

  hv_estage_cnt u_cnt (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (cur_ctx),
    .cnt_now_i     (cnt_now),
    .cnt_back_o    (cnt_back),
    .save_req_i    (save_req_o[U_CNT]),
    .save_done_o   (cnt_save_done),
    .restore_req_i (restore_req_o[U_CNT]),
    .restore_done_o(cnt_restore_done),
    .idle_o        (cnt_idle)
  );

  // ==========================================================================
  // Save record port, shared by the units
  // ==========================================================================

  logic save_err;
  logic answers_owed;
  logic save_quiet;

  hv_estage_port u_port (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .quit_i           (e_quit),
    .restore_req_i    (restore_req_o),
    .restore_drop_i   (restore_drop),
    .u_req_valid_i    (u_req_valid),
    .u_req_i          (u_req),
    .u_rsp_ready_i    (u_rsp_ready),
    .u_wreq_valid_i   (u_wreq_valid),
    .u_wreq_i         (u_wreq),
    .u_wdat_valid_i   (u_wdat_valid),
    .u_wdat_i         (u_wdat),
    .u_wrsp_ready_i   (u_wrsp_ready),
    .unit_req_ready_o (unit_req_ready_o),
    .unit_rsp_valid_o (unit_rsp_valid_o),
    .unit_wreq_ready_o(unit_wreq_ready_o),
    .unit_wdat_ready_o(unit_wdat_ready_o),
    .unit_wrsp_valid_o(unit_wrsp_valid_o),
    .esv_req_valid_o  (esv_req_valid_o),
    .esv_req_ready_i  (esv_req_ready_i),
    .esv_req_o        (esv_req_o),
    .esv_rsp_valid_i  (esv_rsp_valid_i),
    .esv_rsp_ready_o  (esv_rsp_ready_o),
    .esv_rsp_i        (esv_rsp_i),
    .esv_wreq_valid_o (esv_wreq_valid_o),
    .esv_wreq_ready_i (esv_wreq_ready_i),
    .esv_wreq_o       (esv_wreq_o),
    .esv_wdat_valid_o (esv_wdat_valid_o),
    .esv_wdat_ready_i (esv_wdat_ready_i),
    .esv_wdat_o       (esv_wdat_o),
    .esv_wrsp_valid_i (esv_wrsp_valid_i),
    .esv_wrsp_ready_o (esv_wrsp_ready_o),
    .esv_wrsp_i       (esv_wrsp_i),
    .reads_open_o     (reads_open),
    .writes_open_o    (writes_open),
    .answers_owed_o   (answers_owed),
    .unit_done_i      (save_done),
    .err_clear_i      (grant_valid_i && grant_ready_o),
    .err_o            (save_err)
  );

  // The units of an abandoned save have stopped
  assign save_quiet = spimg_idle && cnt_idle && !answers_owed;

  // ==========================================================================
  // Records to R: the MVP stream, and a switch marker between slices
  // ==========================================================================

  logic    mark_valid;
  mb_rec_t mark;
  logic    rec_mb;
  logic    rec_conceal;
  logic    spare_open;
  logic    spare_free;
  logic    mb_room;
  logic    mb_take_ready;

  // A record of a running job is offered only while the normal entries have
  // room. After a stop the spare entries are open as well.
  assign mb_room        = (e2r_count_i < E2R_CNT_W'(E2R_NORMAL)) || spare_open;
  assign spare_free     = (e2r_count_i <= E2R_CNT_W'(E2R_NORMAL));
  assign mb_take_ready  = mb_ready_i && mb_room;

  assign mb_valid_o     = (mvp_mb_valid_i || mark_valid) && mb_room;
  assign mb_o           = mvp_mb_valid_i ? mvp_mb_i : mark;
  assign mvp_mb_ready_o = mb_take_ready;
  assign rec_mb         = mvp_mb_valid_i && mb_take_ready && mvp_mb_i.hdr.kind == REC_MB;
  assign rec_conceal    = rec_mb && mvp_mb_i.mbc == MBC_CONCEAL;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  hv_estage_seq u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .grant_valid_i    (grant_valid_i),
    .grant_ready_o    (grant_ready_o),
    .grant_ctx_i      (grant_ctx_i),
    .grant_resume_i   (grant_resume_i),
    .job_ready_i      (job_ready_i),
    .job_valid_o      (job_valid_o),
    .job_end_valid_i  (job_end_valid_i),
    .job_end_ready_o  (job_end_ready_o),
    .job_end_i        (job_end_i),
    .job_done_valid_o (job_done_valid_o),
    .job_done_ready_i (job_done_ready_i),
    .job_done_o       (job_done_o),
    .stop_i           (stop_i),
    .drain_i          (drain_i),
    .bsfe_sp_valid_i  (bsfe_sp_valid_i),
    .bsfe_sp_i        (bsfe_sp_i),
    .mbsyn_sp_valid_i (mbsyn_sp_valid_i),
    .mbsyn_sp_kind_i  (mbsyn_sp_kind_i),
    .sp_valid_o       (sp_valid_o),
    .sp_o             (sp_o),
    .sp_ack_i         (sp_ack_i),
    .sp_yield_i       (sp_yield_i),
    .switched_o       (switched_o),
    .ctx_o            (cur_ctx),
    .run_o            (run_o),
    .restoring_o      (restoring_o),
    .restore_wait_o   (restore_wait),
    .ending_o         (ending_o),
    .held_o           (e_held),
    .mid_slice_o      (mid_slice),
    .free_tag_o       (free_tag),
    .cur_tag_i        (cur_tag_i),
    .tag_ready_i      (img_tag_ready),
    .writes_open_i    (writes_open),
    .reads_open_i     (reads_open),
    .save_quiet_i     (save_quiet),
    .save_err_i       (save_err),
    .quit_o           (e_quit),
    .save_req_o       (save_req_o),
    .save_done_i      (save_done),
    .restore_req_o    (restore_req_o),
    .restore_done_i   (restore_done),
    .restore_drop_o   (restore_drop),
    .cnt_now_o        (cnt_now),
    .cnt_back_i       (cnt_back),
    .parked_i         (parked_i),
    .end_held_i       (end_held_i),
    .mbsyn_busy_i     (mbsyn_busy_i),
    .mvp_busy_i       (mvp_busy_i),
    .mvp_work_busy_i  (mvp_work_busy_i),
    .mvp_rec_busy_i   (mvp_rec_busy_i),
    .cavlc_busy_i     (cavlc_busy_i),
    .cabad_idle_i     (cabad_idle_i),
    .mbsyn_err_valid_i(mbsyn_err_valid_i),
    .mbsyn_err_i      (mbsyn_err_i),
    .mvp_mb_valid_i   (mvp_mb_valid_i),
    .mb_ready_i       (mb_take_ready),
    .spare_open_o     (spare_open),
    .spare_free_i     (spare_free),
    .rec_mb_i         (rec_mb),
    .rec_conceal_i    (rec_conceal),
    .mark_valid_o     (mark_valid),
    .mark_o           (mark)
  );

  // ==========================================================================
  // Busy of the held context
  // ==========================================================================

  assign busy_o = mbsyn_busy_i || cavlc_busy_i || !cabad_idle_i || mvp_busy_i || mvp_mb_valid_i
               || e_held || writes_open;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_mb_out, mb_valid_o, mb_ready_i, mb_o)

  // Room of the E-to-R buffer: a running job stays in the normal entries,
  // and a record of a stopped job never waits for R
  `HV_ASSERT(a_e2r_normal,
             !(mb_valid_o && mb_ready_i && !spare_open) || (e2r_count_i < E2R_CNT_W'(E2R_NORMAL)))
  `HV_ASSERT(a_e2r_spare_room, !(spare_open && (mvp_mb_valid_i || mark_valid)) || mb_ready_i)
  `HV_ASSERT(a_table_write_order, !(bsfe_wr_valid_i && img_wr_valid) || (spt_wr_o == bsfe_wr_i))

endmodule
