// ============================================================================
// hv_estage.sv : entropy stage with switch and save sequencing
// ============================================================================

`include "hv_assert.svh"

module hv_estage
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration
  input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_i,
  input glb_cfg_t               glb_cfg_i,
  input logic     [NUM_CTX-1:0] drain_i,

  // Window table port, data in the cycle after the enable
  output logic     win_re_o,
  output wt_addr_t win_raddr_o,
  input  win_cfg_t win_rdata_i,

  // Scheduler
  input  logic      grant_valid_i,
  output logic      grant_ready_o,
  input  grant_t    grant_i,
  output logic      sp_valid_o,
  output sp_req_t   sp_o,
  input  logic      sp_ack_i,
  input  logic      sp_yield_i,
  output logic      switched_o,
  output logic      job_done_valid_o,
  input  logic      job_done_ready_i,
  output job_done_t job_done_o,
  input  logic      stop_i,

  // Picture manager outputs and slot releases
  output logic                                  out_valid_o,
  input  logic                                  out_ready_i,
  output out_rec_t                              out_o,
  output logic     [  CTX_W-1:0]                out_ctx_o,
  input  logic                                  slot_rel_valid_i,
  input  logic     [  CTX_W-1:0]                slot_rel_ctx_i,
  input  logic     [ SLOT_W-1:0]                slot_rel_slot_i,
  output logic     [NUM_CTX-1:0]                slot_free_o,
  output logic     [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held_o,

  // Slice parameter table
  output logic                  spt_alloc_req_o,
  input  logic                  spt_alloc_gnt_i,
  input  logic   [SP_TAG_W-1:0] spt_alloc_tag_i,
  output logic                  spt_wr_valid_o,
  output sp_wr_t                spt_wr_o,
  output logic                  spt_free_valid_o,
  output logic   [SP_TAG_W-1:0] spt_free_tag_o,
  output logic                  spt_rd_valid_o,
  input  logic                  spt_rd_ready_i,
  output sp_rd_t                spt_rd_o,
  input  logic                  spt_rdata_valid_i,
  input  logic   [SP_ROW_W-1:0] spt_rdata_i,

  // Coefficient buffer write side
  output logic     coef_wr_valid_o,
  input  logic     coef_wr_ready_i,
  output coef_wr_t coef_wr_o,
  output logic     coef_commit_o,
  output logic     coef_discard_o,

  // Records to R
  output logic                    mb_valid_o,
  input  logic                    mb_ready_i,
  output mb_rec_t                 mb_o,
  input  logic    [E2R_CNT_W-1:0] e2r_count_i,

  // Memory clients RD_BSFE and WR_BSFE
  output logic      bsfe_req_valid_o,
  input  logic      bsfe_req_ready_i,
  output mem_req_t  bsfe_req_o,
  input  logic      bsfe_rsp_valid_i,
  output logic      bsfe_rsp_ready_o,
  input  mem_rsp_t  bsfe_rsp_i,
  output logic      bsfe_wreq_valid_o,
  input  logic      bsfe_wreq_ready_i,
  output mem_req_t  bsfe_wreq_o,
  output logic      bsfe_wdat_valid_o,
  input  logic      bsfe_wdat_ready_i,
  output mem_wdat_t bsfe_wdat_o,
  input  logic      bsfe_wrsp_valid_i,
  output logic      bsfe_wrsp_ready_o,
  input  mem_wrsp_t bsfe_wrsp_i,

  // Memory clients RD_PICMGR and WR_PICMGR
  output logic      pm_req_valid_o,
  input  logic      pm_req_ready_i,
  output mem_req_t  pm_req_o,
  input  logic      pm_rsp_valid_i,
  output logic      pm_rsp_ready_o,
  input  mem_rsp_t  pm_rsp_i,
  output logic      pm_wreq_valid_o,
  input  logic      pm_wreq_ready_i,
  output mem_req_t  pm_wreq_o,
  output logic      pm_wdat_valid_o,
  input  logic      pm_wdat_ready_i,
  output mem_wdat_t pm_wdat_o,
  input  logic      pm_wrsp_valid_i,
  output logic      pm_wrsp_ready_o,
  input  mem_wrsp_t pm_wrsp_i,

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

  // Memory clients RD_MVP and WR_MVP
  output logic      mvp_req_valid_o,
  input  logic      mvp_req_ready_i,
  output mem_req_t  mvp_req_o,
  input  logic      mvp_rsp_valid_i,
  output logic      mvp_rsp_ready_o,
  input  mem_rsp_t  mvp_rsp_i,
  output logic      mvp_wreq_valid_o,
  input  logic      mvp_wreq_ready_i,
  output mem_req_t  mvp_wreq_o,
  output logic      mvp_wdat_valid_o,
  input  logic      mvp_wdat_ready_i,
  output mem_wdat_t mvp_wdat_o,
  input  logic      mvp_wrsp_valid_i,
  output logic      mvp_wrsp_ready_o,
  input  mem_wrsp_t mvp_wrsp_i,

  // Errors of a job found after its job result (picture end of a stopped job)
  output logic             late_err_valid_o,
  output logic [CTX_W-1:0] late_err_ctx_o,
  output logic [ERR_W-1:0] late_err_code_o,

  output logic [NUM_CTX-1:0] busy_o
);


  // ==========================================================================
  // Context of the grant
  // ==========================================================================

  logic       [     CTX_W-1:0] cur_ctx;
  logic                        e_run;
  logic                        e_restoring;
  logic                        e_ending;
  logic                        e_held;

  logic       [AXI_ADDR_W-1:0] work_base;
  logic       [AXI_ADDR_W-1:0] frame_base;
  logic       [    PAGE_W-1:0] slot_stride;

  // Frame store of the granted context
  // The frame window and the slot stride are read from the window table in
  // the cycle of the grant and the one after, and held for the whole grant,
  // because configuration registers change only while the context is idle.
  logic                        grant_take;
  logic       [           1:0] frame_load_q;
  logic       [     CTX_W-1:0] frame_ctx_q;
  frame_cfg_t                  frame_q;

  assign grant_take = grant_valid_i && grant_ready_o;
  assign win_re_o = grant_take || frame_load_q[0];
  assign win_raddr_o = grant_take ?
    '{ctx: grant_i.ctx, idx: WIN_FRAME} :
    '{ctx: frame_ctx_q, idx: WT_STRIDE};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_load_q <= '0;
      frame_ctx_q  <= '0;
      frame_q      <= '0;
    end else begin
      frame_load_q <= {frame_load_q[0], grant_take};
      if (grant_take) begin
        frame_ctx_q <= grant_i.ctx;
      end
      if (frame_load_q[0]) begin
        frame_q.frame_base <= win_rdata_i.base;
        frame_q.frame_size <= win_rdata_i.size;
      end
      if (frame_load_q[1]) begin
        frame_q.ctx         <= frame_ctx_q;
        frame_q.slot_stride <= win_rdata_i.base;
      end
    end
  end

  assign work_base   = AXI_ADDR_W'(ctx_cfg_i[cur_ctx].work_base) << PAGE_SHIFT;
  assign frame_base  = AXI_ADDR_W'(frame_q.frame_base) << PAGE_SHIFT;
  assign slot_stride = frame_q.slot_stride;

  // ==========================================================================
  // Units
  // ==========================================================================

  // Front end
  logic                      job_valid;
  logic                      job_ready;
  logic                      job_end_valid;
  logic                      job_end_ready;
  bsfe_end_t                 job_end;
  logic                      bsfe_sp_valid;
  sp_req_t                   bsfe_sp;
  logic                      br_valid;
  br_view_t                  br_view;
  logic                      br_take;
  logic       [         5:0] br_count;
  logic                      slice_valid;
  logic                      slice_ready;
  slice_hdr_t                slice_hdr;
  logic                      slice_end;
  logic                      slice_err;
  logic       [MBADDR_W-1:0] slice_last_mb;
  logic                      ref_valid;
  ref_entry_t                ref_entry;
  logic       [ NUM_CTX-1:0] front_busy;
  logic                      bsfe_alloc_req;
  logic                      bsfe_wr_valid;
  sp_wr_t                    bsfe_wr;
  logic                      resume_tag_valid;
  logic       [SP_TAG_W-1:0] resume_tag;

  // Per-unit save ports, whose entry image and job counter lanes are used
  // inside the control block
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   UNITS-1:0] save_req;
  logic       [   UNITS-1:0] restore_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   UNITS-1:0] save_done;
  logic       [   UNITS-1:0] restore_done;
  logic       [   UNITS-1:0] u_req_valid;
  mem_req_t   [   UNITS-1:0] u_req;
  logic       [   UNITS-1:0] u_rsp_ready;
  logic       [   UNITS-1:0] u_wreq_valid;
  mem_req_t   [   UNITS-1:0] u_wreq;
  logic       [   UNITS-1:0] u_wdat_valid;
  mem_wdat_t  [   UNITS-1:0] u_wdat;
  logic       [   UNITS-1:0] u_wrsp_ready;
  logic       [   UNITS-1:0] unit_req_ready;
  logic       [   UNITS-1:0] unit_rsp_valid;
  logic       [   UNITS-1:0] unit_wreq_ready;
  logic       [   UNITS-1:0] unit_wdat_ready;
  logic       [   UNITS-1:0] unit_wrsp_valid;
  logic                      end_held;
  logic                      mvp_col_wait;
  logic                      mvp_col_cut;

  hv_estage_front u_front (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_cfg_i        (ctx_cfg_i),
    .frame_cfg_i      (frame_q),
    .glb_cfg_i        (glb_cfg_i),
    .drain_i          (drain_i),
    .grant_take_i     (grant_valid_i && grant_ready_o),
    .grant_i          (grant_i),
    .ctx_i            (cur_ctx),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_end_valid_o  (job_end_valid),
    .job_end_ready_i  (job_end_ready),
    .job_end_o        (job_end),
    .job_done_valid_i (job_done_valid_o),
    .job_done_ready_i (job_done_ready_i),
    .job_done_ctx_i   (job_done_o.ctx),
    .stop_i           (stop_i),
    .sp_valid_o       (bsfe_sp_valid),
    .sp_o             (bsfe_sp),
    .sp_ack_i         (sp_ack_i && bsfe_sp_valid && e_run),
    .sp_yield_i       (sp_yield_i),
    .switched_i       (switched_o),
    .save_req_i       (save_req[U_BSFE]),
    .save_done_o      (save_done[U_BSFE]),
    .restore_req_i    (restore_req[U_BSFE]),
    .restore_done_o   (restore_done[U_BSFE]),
    .sv_req_valid_o   (u_req_valid[U_BSFE]),
    .sv_req_ready_i   (unit_req_ready[U_BSFE]),
    .sv_req_o         (u_req[U_BSFE]),
    .sv_rsp_valid_i   (unit_rsp_valid[U_BSFE]),
    .sv_rsp_ready_o   (u_rsp_ready[U_BSFE]),
    .sv_rsp_i         (esv_rsp_i),
    .sv_wreq_valid_o  (u_wreq_valid[U_BSFE]),
    .sv_wreq_ready_i  (unit_wreq_ready[U_BSFE]),
    .sv_wreq_o        (u_wreq[U_BSFE]),
    .sv_wdat_valid_o  (u_wdat_valid[U_BSFE]),
    .sv_wdat_ready_i  (unit_wdat_ready[U_BSFE]),
    .sv_wdat_o        (u_wdat[U_BSFE]),
    .sv_wrsp_valid_i  (unit_wrsp_valid[U_BSFE]),
    .sv_wrsp_ready_o  (u_wrsp_ready[U_BSFE]),
    .sv_wrsp_i        (esv_wrsp_i),
    .br_valid_o       (br_valid),
    .br_view_o        (br_view),
    .br_take_i        (br_take),
    .br_count_i       (br_count),
    .slice_valid_o    (slice_valid),
    .slice_ready_i    (slice_ready),
    .slice_o          (slice_hdr),
    .slice_end_i      (slice_end),
    .slice_err_i      (slice_err),
    .slice_last_mb_i  (slice_last_mb),
    .col_wait_i       (mvp_col_wait),
    .col_cut_i        (mvp_col_cut),
    .ref_valid_o      (ref_valid),
    .ref_o            (ref_entry),
    .bsfe_alloc_req_o (bsfe_alloc_req),
    .spt_alloc_req_i  (spt_alloc_req_o),
    .spt_alloc_gnt_i  (spt_alloc_gnt_i),
    .spt_alloc_tag_i  (spt_alloc_tag_i),
    .bsfe_wr_valid_o  (bsfe_wr_valid),
    .bsfe_wr_o        (bsfe_wr),
    .spt_free_valid_o (spt_free_valid_o),
    .spt_free_tag_o   (spt_free_tag_o),
    .mb_valid_i       (mb_valid_o),
    .mb_ready_i       (mb_ready_i),
    .mb_kind_i        (mb_o.hdr.kind),
    .mb_tag_i         (mb_o.hdr.sp_tag),
    .out_valid_o      (out_valid_o),
    .out_ready_i      (out_ready_i),
    .out_o            (out_o),
    .out_ctx_o        (out_ctx_o),
    .slot_rel_valid_i (slot_rel_valid_i),
    .slot_rel_ctx_i   (slot_rel_ctx_i),
    .slot_rel_slot_i  (slot_rel_slot_i),
    .slot_free_o      (slot_free_o),
    .slot_held_o      (slot_held_o),
    .bsfe_req_valid_o (bsfe_req_valid_o),
    .bsfe_req_ready_i (bsfe_req_ready_i),
    .bsfe_req_o       (bsfe_req_o),
    .bsfe_rsp_valid_i (bsfe_rsp_valid_i),
    .bsfe_rsp_ready_o (bsfe_rsp_ready_o),
    .bsfe_rsp_i       (bsfe_rsp_i),
    .bsfe_wreq_valid_o(bsfe_wreq_valid_o),
    .bsfe_wreq_ready_i(bsfe_wreq_ready_i),
    .bsfe_wreq_o      (bsfe_wreq_o),
    .bsfe_wdat_valid_o(bsfe_wdat_valid_o),
    .bsfe_wdat_ready_i(bsfe_wdat_ready_i),
    .bsfe_wdat_o      (bsfe_wdat_o),
    .bsfe_wrsp_valid_i(bsfe_wrsp_valid_i),
    .bsfe_wrsp_ready_o(bsfe_wrsp_ready_o),
    .bsfe_wrsp_i      (bsfe_wrsp_i),
    .pm_req_valid_o   (pm_req_valid_o),
    .pm_req_ready_i   (pm_req_ready_i),
    .pm_req_o         (pm_req_o),
    .pm_rsp_valid_i   (pm_rsp_valid_i),
    .pm_rsp_ready_o   (pm_rsp_ready_o),
    .pm_rsp_i         (pm_rsp_i),
    .pm_wreq_valid_o  (pm_wreq_valid_o),
    .pm_wreq_ready_i  (pm_wreq_ready_i),
    .pm_wreq_o        (pm_wreq_o),
    .pm_wdat_valid_o  (pm_wdat_valid_o),
    .pm_wdat_ready_i  (pm_wdat_ready_i),
    .pm_wdat_o        (pm_wdat_o),
    .pm_wrsp_valid_i  (pm_wrsp_valid_i),
    .pm_wrsp_ready_o  (pm_wrsp_ready_o),
    .pm_wrsp_i        (pm_wrsp_i),
    .late_err_valid_o (late_err_valid_o),
    .late_err_ctx_o   (late_err_ctx_o),
    .late_err_code_o  (late_err_code_o),
    .busy_o           (front_busy)
  );


  // Syntax decoder, CAVLC and CABAD
  logic                        mbsyn_stop;
  logic                        mbsyn_err_valid;
  logic         [   ERR_W-1:0] mbsyn_err;
  logic                        mbsyn_sp_valid;
  sp_kind_e                    mbsyn_sp_kind;
  logic                        parked;
  logic                        pic_start;
  logic                        above_start_valid;
  above_start_t                above_start;
  logic                        above_valid;
  logic                        above_ready;
  above_win_t                  above_win;
  logic                        syn_valid;
  logic                        syn_ready;
  mb_syn_t                     syn;
  above_win_t                  syn_above;
  syn_edge_t                   syn_edge;
  slice_hdr_t                  syn_hdr;
  logic         [SP_TAG_W-1:0] cur_tag;
  logic                        mbsyn_busy;
  logic                        cavlc_busy;
  logic                        cabad_idle;

  assign mbsyn_stop = stop_i || drain_i[cur_ctx];

  hv_estage_syn u_syn (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .switch_n_i           (glb_cfg_i.switch_n),
    .work_base_i          (work_base),
    .ctx_i                (cur_ctx),
    .stop_i               (mbsyn_stop),
    .hold_i               (e_held && !e_run && !e_ending),
    .slice_valid_i        (slice_valid),
    .slice_ready_o        (slice_ready),
    .slice_i              (slice_hdr),
    .pic_start_o          (pic_start),
    .slice_end_o          (slice_end),
    .slice_err_o          (slice_err),
    .slice_last_mb_o      (slice_last_mb),
    .err_valid_o          (mbsyn_err_valid),
    .err_o                (mbsyn_err),
    .job_end_i            (e_ending && job_end_valid),
    .sp_valid_o           (mbsyn_sp_valid),
    .sp_kind_o            (mbsyn_sp_kind),
    .sp_ack_i             (sp_ack_i && mbsyn_sp_valid && e_run),
    .sp_yield_i           (sp_yield_i),
    .parked_o             (parked),
    .mbsyn_save_req_i     (save_req[U_MBSYN]),
    .mbsyn_save_done_o    (save_done[U_MBSYN]),
    .mbsyn_restore_req_i  (restore_req[U_MBSYN]),
    .mbsyn_restore_done_o (restore_done[U_MBSYN]),
    .cabad_save_req_i     (save_req[U_CABAD]),
    .cabad_save_done_o    (save_done[U_CABAD]),
    .cabad_restore_req_i  (restore_req[U_CABAD]),
    .cabad_restore_done_o (restore_done[U_CABAD]),
    .resume_tag_valid_i   (resume_tag_valid),
    .resume_tag_i         (resume_tag),
    .cur_tag_o            (cur_tag),
    .end_held_o           (end_held),
    .sv_req_ready_i       (unit_req_ready),
    .sv_rsp_valid_i       (unit_rsp_valid),
    .sv_rsp_i             (esv_rsp_i),
    .sv_wreq_ready_i      (unit_wreq_ready),
    .sv_wdat_ready_i      (unit_wdat_ready),
    .sv_wrsp_valid_i      (unit_wrsp_valid),
    .sv_wrsp_i            (esv_wrsp_i),
    .mbsyn_sv_req_valid_o (u_req_valid[U_MBSYN]),
    .mbsyn_sv_req_o       (u_req[U_MBSYN]),
    .mbsyn_sv_rsp_ready_o (u_rsp_ready[U_MBSYN]),
    .mbsyn_sv_wreq_valid_o(u_wreq_valid[U_MBSYN]),
    .mbsyn_sv_wreq_o      (u_wreq[U_MBSYN]),
    .mbsyn_sv_wdat_valid_o(u_wdat_valid[U_MBSYN]),
    .mbsyn_sv_wdat_o      (u_wdat[U_MBSYN]),
    .mbsyn_sv_wrsp_ready_o(u_wrsp_ready[U_MBSYN]),
    .cabad_sv_req_valid_o (u_req_valid[U_CABAD]),
    .cabad_sv_req_o       (u_req[U_CABAD]),
    .cabad_sv_rsp_ready_o (u_rsp_ready[U_CABAD]),
    .cabad_sv_wreq_valid_o(u_wreq_valid[U_CABAD]),
    .cabad_sv_wreq_o      (u_wreq[U_CABAD]),
    .cabad_sv_wdat_valid_o(u_wdat_valid[U_CABAD]),
    .cabad_sv_wdat_o      (u_wdat[U_CABAD]),
    .cabad_sv_wrsp_ready_o(u_wrsp_ready[U_CABAD]),
    .br_valid_i           (br_valid),
    .br_view_i            (br_view),
    .br_take_o            (br_take),
    .br_count_o           (br_count),
    .coef_wr_valid_o      (coef_wr_valid_o),
    .coef_wr_ready_i      (coef_wr_ready_i),
    .coef_wr_o            (coef_wr_o),
    .coef_commit_o        (coef_commit_o),
    .coef_discard_o       (coef_discard_o),
    .above_start_valid_o  (above_start_valid),
    .above_start_o        (above_start),
    .above_valid_i        (above_valid),
    .above_ready_o        (above_ready),
    .above_i              (above_win),
    .syn_valid_o          (syn_valid),
    .syn_ready_i          (syn_ready),
    .syn_o                (syn),
    .syn_above_o          (syn_above),
    .syn_edge_o           (syn_edge),
    .syn_hdr_o            (syn_hdr),
    .mbsyn_busy_o         (mbsyn_busy),
    .cavlc_busy_o         (cavlc_busy),
    .cabad_idle_o         (cabad_idle)
  );


  // Motion-vector predictor
  logic    mvp_mb_valid;
  logic    mvp_mb_ready;
  mb_rec_t mvp_mb;
  logic    mvp_busy;
  logic    mvp_work_busy;
  logic    mvp_rec_busy;

  hv_mvp u_mvp (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .stop_i             (stop_i),
    .ctx_i              (cur_ctx),
    .work_base_i        (work_base),
    .frame_base_i       (frame_base),
    .slot_stride_i      (slot_stride),
    .syn_valid_i        (syn_valid),
    .syn_ready_o        (syn_ready),
    .syn_i              (syn),
    .syn_above_i        (syn_above),
    .syn_edge_i         (syn_edge),
    .syn_hdr_i          (syn_hdr),
    .pic_start_i        (pic_start),
    .ref_valid_i        (ref_valid),
    .ref_i              (ref_entry),
    .ref_hdr_i          (slice_hdr),
    .hold_i             (e_restoring),
    .above_start_valid_i(above_start_valid),
    .above_start_i      (above_start),
    .above_valid_o      (above_valid),
    .above_ready_i      (above_ready),
    .above_o            (above_win),
    .mb_valid_o         (mvp_mb_valid),
    .mb_ready_i         (mvp_mb_ready),
    .mb_o               (mvp_mb),
    .save_req_i         (save_req[U_MVP]),
    .save_done_o        (save_done[U_MVP]),
    .restore_req_i      (restore_req[U_MVP]),
    .restore_done_o     (restore_done[U_MVP]),
    .resume_tag_valid_i (resume_tag_valid),
    .resume_tag_i       (resume_tag),
    .sv_req_valid_o     (u_req_valid[U_MVP]),
    .sv_req_ready_i     (unit_req_ready[U_MVP]),
    .sv_req_o           (u_req[U_MVP]),
    .sv_rsp_valid_i     (unit_rsp_valid[U_MVP]),
    .sv_rsp_ready_o     (u_rsp_ready[U_MVP]),
    .sv_rsp_i           (esv_rsp_i),
    .sv_wreq_valid_o    (u_wreq_valid[U_MVP]),
    .sv_wreq_ready_i    (unit_wreq_ready[U_MVP]),
    .sv_wreq_o          (u_wreq[U_MVP]),
    .sv_wdat_valid_o    (u_wdat_valid[U_MVP]),
    .sv_wdat_ready_i    (unit_wdat_ready[U_MVP]),
    .sv_wdat_o          (u_wdat[U_MVP]),
    .sv_wrsp_valid_i    (unit_wrsp_valid[U_MVP]),
    .sv_wrsp_ready_o    (u_wrsp_ready[U_MVP]),
    .sv_wrsp_i          (esv_wrsp_i),
    .mv_req_valid_o     (mvp_req_valid_o),
    .mv_req_ready_i     (mvp_req_ready_i),
    .mv_req_o           (mvp_req_o),
    .mv_rsp_valid_i     (mvp_rsp_valid_i),
    .mv_rsp_ready_o     (mvp_rsp_ready_o),
    .mv_rsp_i           (mvp_rsp_i),
    .mv_wreq_valid_o    (mvp_wreq_valid_o),
    .mv_wreq_ready_i    (mvp_wreq_ready_i),
    .mv_wreq_o          (mvp_wreq_o),
    .mv_wdat_valid_o    (mvp_wdat_valid_o),
    .mv_wdat_ready_i    (mvp_wdat_ready_i),
    .mv_wdat_o          (mvp_wdat_o),
    .mv_wrsp_valid_i    (mvp_wrsp_valid_i),
    .mv_wrsp_ready_o    (mvp_wrsp_ready_o),
    .mv_wrsp_i          (mvp_wrsp_i),
    .col_wait_o         (mvp_col_wait),
    .col_cut_o          (mvp_col_cut),
    .busy_o             (mvp_busy),
    .work_busy_o        (mvp_work_busy),
    .rec_busy_o         (mvp_rec_busy)
  );

  // ==========================================================================
  // Sequencer, save port and job counters
  // ==========================================================================

  logic ctl_busy;

  // The entry image and job counter lanes are driven inside the control block
  assign {save_done[U_SPIMG], restore_done[U_SPIMG], u_req_valid[U_SPIMG], u_rsp_ready[U_SPIMG],
          u_wreq_valid[U_SPIMG], u_wdat_valid[U_SPIMG], u_wrsp_ready[U_SPIMG]} = '0;
  assign {save_done[U_CNT], restore_done[U_CNT], u_req_valid[U_CNT], u_rsp_ready[U_CNT],
          u_wreq_valid[U_CNT], u_wdat_valid[U_CNT], u_wrsp_ready[U_CNT]} = '0;
  assign {u_req[U_SPIMG], u_wreq[U_SPIMG], u_wdat[U_SPIMG]} = '0;
  assign {u_req[U_CNT], u_wreq[U_CNT], u_wdat[U_CNT]} = '0;

  hv_estage_ctl u_ctl (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .grant_valid_i     (grant_valid_i),
    .grant_ready_o     (grant_ready_o),
    .grant_ctx_i       (grant_i.ctx),
    .grant_resume_i    (grant_i.resume),
    .job_ready_i       (job_ready),
    .job_valid_o       (job_valid),
    .job_end_valid_i   (job_end_valid),
    .job_end_ready_o   (job_end_ready),
    .job_end_i         (job_end),
    .job_done_valid_o  (job_done_valid_o),
    .job_done_ready_i  (job_done_ready_i),
    .job_done_o        (job_done_o),
    .stop_i            (stop_i),
    .drain_i           (drain_i[cur_ctx]),
    .bsfe_sp_valid_i   (bsfe_sp_valid),
    .bsfe_sp_i         (bsfe_sp),
    .mbsyn_sp_valid_i  (mbsyn_sp_valid),
    .mbsyn_sp_kind_i   (mbsyn_sp_kind),
    .sp_valid_o        (sp_valid_o),
    .sp_o              (sp_o),
    .sp_ack_i          (sp_ack_i),
    .sp_yield_i        (sp_yield_i),
    .switched_o        (switched_o),
    .work_base_i       (work_base),
    .ctx_o             (cur_ctx),
    .run_o             (e_run),
    .restoring_o       (e_restoring),
    .ending_o          (e_ending),
    .held_o            (e_held),
    .busy_o            (ctl_busy),
    .cur_tag_i         (cur_tag),
    .end_held_i        (end_held),
    .resume_tag_valid_o(resume_tag_valid),
    .resume_tag_o      (resume_tag),
    .bsfe_alloc_req_i  (bsfe_alloc_req),
    .bsfe_wr_valid_i   (bsfe_wr_valid),
    .bsfe_wr_i         (bsfe_wr),
    .spt_alloc_req_o   (spt_alloc_req_o),
    .spt_alloc_gnt_i   (spt_alloc_gnt_i),
    .spt_alloc_tag_i   (spt_alloc_tag_i),
    .spt_wr_valid_o    (spt_wr_valid_o),
    .spt_wr_o          (spt_wr_o),
    .spt_rd_valid_o    (spt_rd_valid_o),
    .spt_rd_ready_i    (spt_rd_ready_i),
    .spt_rd_o          (spt_rd_o),
    .spt_rdata_valid_i (spt_rdata_valid_i),
    .spt_rdata_i       (spt_rdata_i),
    .save_req_o        (save_req),
    .save_done_i       (save_done),
    .restore_req_o     (restore_req),
    .restore_done_i    (restore_done),
    .u_req_valid_i     (u_req_valid),
    .u_req_i           (u_req),
    .u_rsp_ready_i     (u_rsp_ready),
    .u_wreq_valid_i    (u_wreq_valid),
    .u_wreq_i          (u_wreq),
    .u_wdat_valid_i    (u_wdat_valid),
    .u_wdat_i          (u_wdat),
    .u_wrsp_ready_i    (u_wrsp_ready),
    .unit_req_ready_o  (unit_req_ready),
    .unit_rsp_valid_o  (unit_rsp_valid),
    .unit_wreq_ready_o (unit_wreq_ready),
    .unit_wdat_ready_o (unit_wdat_ready),
    .unit_wrsp_valid_o (unit_wrsp_valid),
    .esv_req_valid_o   (esv_req_valid_o),
    .esv_req_ready_i   (esv_req_ready_i),
    .esv_req_o         (esv_req_o),
    .esv_rsp_valid_i   (esv_rsp_valid_i),
    .esv_rsp_ready_o   (esv_rsp_ready_o),
    .esv_rsp_i         (esv_rsp_i),
    .esv_wreq_valid_o  (esv_wreq_valid_o),
    .esv_wreq_ready_i  (esv_wreq_ready_i),
    .esv_wreq_o        (esv_wreq_o),
    .esv_wdat_valid_o  (esv_wdat_valid_o),
    .esv_wdat_ready_i  (esv_wdat_ready_i),
    .esv_wdat_o        (esv_wdat_o),
    .esv_wrsp_valid_i  (esv_wrsp_valid_i),
    .esv_wrsp_ready_o  (esv_wrsp_ready_o),
    .esv_wrsp_i        (esv_wrsp_i),
    .parked_i          (parked),
    .mbsyn_busy_i      (mbsyn_busy),
    .mvp_busy_i        (mvp_busy),
    .mvp_work_busy_i   (mvp_work_busy),
    .mvp_rec_busy_i    (mvp_rec_busy),
    .cavlc_busy_i      (cavlc_busy),
    .cabad_idle_i      (cabad_idle),
    .mbsyn_err_valid_i (mbsyn_err_valid),
    .mbsyn_err_i       (mbsyn_err),
    .mvp_mb_valid_i    (mvp_mb_valid),
    .mvp_mb_ready_o    (mvp_mb_ready),
    .mvp_mb_i          (mvp_mb),
    .mb_valid_o        (mb_valid_o),
    .mb_ready_i        (mb_ready_i),
    .mb_o              (mb_o),
    .e2r_count_i       (e2r_count_i)
  );

  // ==========================================================================
  // Busy per context
  // ==========================================================================

  // Writes waiting for their responses are counted per context of the
  // request, because E may already hold another context when they are
  // answered. Each port answers in request order, so the context of each
  // write is queued at issue and the response takes the queue head. A
  // client has at most MAX_WR_OUT writes in the memory unit's completion
  // ring and two in its window check.
  localparam int unsigned WR_PORTS = 4;
  localparam int unsigned WR_QUEUE = MAX_WR_OUT + 4;
  localparam int unsigned OPEN_W = $clog2(WR_PORTS * WR_QUEUE + 1);

  logic [WR_PORTS-1:0]             wr_issue;
  logic [WR_PORTS-1:0][ CTX_W-1:0] wr_issue_ctx;
  logic [WR_PORTS-1:0]             wr_answer;
  logic [WR_PORTS-1:0]             issue_q;
  logic [WR_PORTS-1:0][ CTX_W-1:0] issue_ctx_q;
  logic [WR_PORTS-1:0]             answer_q;
  logic [WR_PORTS-1:0][ CTX_W-1:0] answer_ctx_q;
  logic [WR_PORTS-1:0]             queue_ready;
  logic [WR_PORTS-1:0]             queue_valid;
  logic [WR_PORTS-1:0][ CTX_W-1:0] queue_head;
  logic [ NUM_CTX-1:0][OPEN_W-1:0] open_q;
  logic [ NUM_CTX-1:0]             writes_busy;

  // Ports WR_BSFE, WR_PICMGR, WR_ESAVE and WR_MVP
  assign wr_issue = {
    mvp_wreq_valid_o && mvp_wreq_ready_i,
    esv_wreq_valid_o && esv_wreq_ready_i,
    pm_wreq_valid_o && pm_wreq_ready_i,
    bsfe_wreq_valid_o && bsfe_wreq_ready_i
  };
  assign wr_issue_ctx = {mvp_wreq_o.ctx, esv_wreq_o.ctx, pm_wreq_o.ctx, bsfe_wreq_o.ctx};
  assign wr_answer = {
    mvp_wrsp_valid_i && mvp_wrsp_ready_o,
    esv_wrsp_valid_i && esv_wrsp_ready_o,
    pm_wrsp_valid_i && pm_wrsp_ready_o,
    bsfe_wrsp_valid_i && bsfe_wrsp_ready_o
  };

  // Issues and answers are registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= '0;
      issue_ctx_q  <= '0;
      answer_q     <= '0;
      answer_ctx_q <= '0;
    end else begin
      issue_q      <= wr_issue;
      issue_ctx_q  <= wr_issue_ctx;
      answer_q     <= wr_answer;
      answer_ctx_q <= queue_head;
    end
  end

  // Context queue per port
  for (genvar p = 0; p < WR_PORTS; p++) begin : g_wr_queue
    hv_fifo #(
      .T    (logic [CTX_W-1:0]),
      .DEPTH(WR_QUEUE)
    ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_q[p]),
      .in_ready_o (queue_ready[p]),
      .in_data_i  (issue_ctx_q[p]),
      .out_valid_o(queue_valid[p]),
      .out_ready_i(wr_answer[p]),
      .out_data_o (queue_head[p]),
      .count_o    ()
    );
  end

  // Open writes per context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [OPEN_W-1:0] next;
        next = open_q[c];
        for (int p = 0; p < WR_PORTS; p++) begin
          next = next + OPEN_W'(issue_q[p] && (issue_ctx_q[p] == CTX_W'(c)))
                      - OPEN_W'(answer_q[p] && (answer_ctx_q[p] == CTX_W'(c)));
        end
        open_q[c] <= next;
      end
    end
  end

  // A registered issue is not in the count yet
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      writes_busy[c] = (open_q[c] != '0);
      for (int p = 0; p < WR_PORTS; p++) begin
        writes_busy[c] = writes_busy[c] || (issue_q[p] && (issue_ctx_q[p] == CTX_W'(c)));
      end
    end
  end

  assign busy_o = front_busy | (ctl_busy ? (NUM_CTX'(1) << cur_ctx) : '0) | writes_busy;

  // The scheduler adds late errors to the pending record of a busy context
  `HV_ASSERT(a_late_err_busy, !late_err_valid_o || busy_o[late_err_ctx_o])
  // A response comes at least two cycles after its request, so its context
  // is already queued, and the queue never runs full
  `HV_ASSERT(a_wr_queue_known, (wr_answer & ~queue_valid) == '0)
  `HV_ASSERT(a_wr_queue_room, (issue_q & ~queue_ready) == '0)
  `HV_ASSERT(a_frame_grant_once, !(grant_take && (frame_load_q != '0)))
  `HV_ASSERT(
    a_frame_loaded,
    !(mvp_req_valid_o && (mvp_req_o.win == WIN_FRAME)) || ((frame_load_q == '0) && (frame_q.ctx == cur_ctx)))

endmodule
