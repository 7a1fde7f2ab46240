// ============================================================================
// hv_estage.sv : entropy stage with switch and save sequencing
// ============================================================================

`include "hv_assert.svh"

module hv_estage
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // Configuration
  input  ctx_cfg_t [NUM_CTX-1:0]          ctx_cfg_i,
  input  glb_cfg_t                        glb_cfg_i,
  input  logic [NUM_CTX-1:0]              drain_i,

  // Scheduler
  input  logic                            grant_valid_i,
  output logic                            grant_ready_o,
  input  grant_t                          grant_i,
  output logic                            sp_valid_o,
  output sp_req_t                         sp_o,
  input  logic                            sp_ack_i,
  input  logic                            sp_yield_i,
  output logic                            switched_o,
  output logic                            job_done_valid_o,
  input  logic                            job_done_ready_i,
  output job_done_t                       job_done_o,
  input  logic                            stop_i,

  // Picture manager outputs and slot releases
  output logic                            out_valid_o,
  input  logic                            out_ready_i,
  output out_rec_t                        out_o,
  output logic [CTX_W-1:0]                out_ctx_o,
  input  logic                            slot_rel_valid_i,
  input  logic [CTX_W-1:0]                slot_rel_ctx_i,
  input  logic [SLOT_W-1:0]               slot_rel_slot_i,
  output logic [NUM_CTX-1:0]              slot_free_o,
  output logic [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held_o,

  // Slice parameter table
  output logic                            spt_alloc_req_o,
  input  logic                            spt_alloc_gnt_i,
  input  logic [SP_TAG_W-1:0]             spt_alloc_tag_i,
  output logic                            spt_wr_valid_o,
  output sp_wr_t                          spt_wr_o,
  output logic                            spt_free_valid_o,
  output logic [SP_TAG_W-1:0]             spt_free_tag_o,
  output logic                            spt_rd_valid_o,
  input  logic                            spt_rd_ready_i,
  output sp_rd_t                          spt_rd_o,
  input  logic                            spt_rdata_valid_i,
  input  logic [31:0]                     spt_rdata_i,

  // Coefficient buffer write side
  output logic                            coef_wr_valid_o,
  input  logic                            coef_wr_ready_i,
  output coef_wr_t                        coef_wr_o,
  output logic                            coef_commit_o,
  output logic                            coef_discard_o,

  // Records to R
  output logic                            mb_valid_o,
  input  logic                            mb_ready_i,
  output mb_rec_t                         mb_o,

  // Memory clients RD_BSFE and WR_BSFE
  output logic                            bsfe_req_valid_o,
  input  logic                            bsfe_req_ready_i,
  output mem_req_t                        bsfe_req_o,
  input  logic                            bsfe_rsp_valid_i,
  output logic                            bsfe_rsp_ready_o,
  input  mem_rsp_t                        bsfe_rsp_i,
  output logic                            bsfe_wreq_valid_o,
  input  logic                            bsfe_wreq_ready_i,
  output mem_req_t                        bsfe_wreq_o,
  output logic                            bsfe_wdat_valid_o,
  input  logic                            bsfe_wdat_ready_i,
  output mem_wdat_t                       bsfe_wdat_o,
  input  logic                            bsfe_wrsp_valid_i,
  output logic                            bsfe_wrsp_ready_o,
  input  mem_wrsp_t                       bsfe_wrsp_i,

  // Memory clients RD_PICMGR and WR_PICMGR
  output logic                            pm_req_valid_o,
  input  logic                            pm_req_ready_i,
  output mem_req_t                        pm_req_o,
  input  logic                            pm_rsp_valid_i,
  output logic                            pm_rsp_ready_o,
  input  mem_rsp_t                        pm_rsp_i,
  output logic                            pm_wreq_valid_o,
  input  logic                            pm_wreq_ready_i,
  output mem_req_t                        pm_wreq_o,
  output logic                            pm_wdat_valid_o,
  input  logic                            pm_wdat_ready_i,
  output mem_wdat_t                       pm_wdat_o,
  input  logic                            pm_wrsp_valid_i,
  output logic                            pm_wrsp_ready_o,
  input  mem_wrsp_t                       pm_wrsp_i,

  // Memory clients RD_ESAVE and WR_ESAVE
  output logic                            esv_req_valid_o,
  input  logic                            esv_req_ready_i,
  output mem_req_t                        esv_req_o,
  input  logic                            esv_rsp_valid_i,
  output logic                            esv_rsp_ready_o,
  input  mem_rsp_t                        esv_rsp_i,
  output logic                            esv_wreq_valid_o,
  input  logic                            esv_wreq_ready_i,
  output mem_req_t                        esv_wreq_o,
  output logic                            esv_wdat_valid_o,
  input  logic                            esv_wdat_ready_i,
  output mem_wdat_t                       esv_wdat_o,
  input  logic                            esv_wrsp_valid_i,
  output logic                            esv_wrsp_ready_o,
  input  mem_wrsp_t                       esv_wrsp_i,

  // Memory clients RD_MVP and WR_MVP
  output logic                            mvp_req_valid_o,
  input  logic                            mvp_req_ready_i,
  output mem_req_t                        mvp_req_o,
  input  logic                            mvp_rsp_valid_i,
  output logic                            mvp_rsp_ready_o,
  input  mem_rsp_t                        mvp_rsp_i,
  output logic                            mvp_wreq_valid_o,
  input  logic                            mvp_wreq_ready_i,
  output mem_req_t                        mvp_wreq_o,
  output logic                            mvp_wdat_valid_o,
  input  logic                            mvp_wdat_ready_i,
  output mem_wdat_t                       mvp_wdat_o,
  input  logic                            mvp_wrsp_valid_i,
  output logic                            mvp_wrsp_ready_o,
  input  mem_wrsp_t                       mvp_wrsp_i,

  output logic [NUM_CTX-1:0]              busy_o
);

  localparam int unsigned UNITS     = 6;
  localparam logic [23:0] CNT_OFS   = WK_SAVE_E + 24'h40;
  localparam logic [23:0] SPIMG_OFS = WK_SAVE_E + 24'h1800;

  typedef enum logic [2:0] {
    U_BSFE  = 3'd0,
    U_SPIMG = 3'd1,
    U_MBSYN = 3'd2,
    U_MVP   = 3'd3,
    U_CABAD = 3'd4,
    U_CNT   = 3'd5
  } unit_e;

  typedef enum logic [2:0] {
    E_IDLE,
    E_RESTORE,
    E_RUN,
    E_MARK,
    E_SAVE,
    E_FREE,
    E_SWITCHED,
    E_DONE
  } state_e;

  // ==========================================================================
  // Context of the grant
  // ==========================================================================

  state_e                 state_q;
  unit_e                  unit_q;
  logic                   unit_go_q;
  logic [CTX_W-1:0]       ctx_q;
  logic                   stopped_q;
  logic [MBADDR_W:0]      mbs_q;
  logic [MBADDR_W:0]      concealed_q;
  logic [ERR_W-1:0]       errors_q;
  logic                   mid_slice_q;
  logic [SP_TAG_W-1:0]    free_tag_q;
  logic                   job_done_taken_q;
  logic                   job_sp_taken_q;
  logic                   pipe_idle;

  logic [AXI_ADDR_W-1:0]  work_base;
  logic [AXI_ADDR_W-1:0]  frame_base;
  logic [PAGE_W-1:0]      slot_stride;

  assign work_base   = AXI_ADDR_W'(ctx_cfg_i[ctx_q].win[WIN_WORK].base) << PAGE_SHIFT;
  assign frame_base  = AXI_ADDR_W'(ctx_cfg_i[ctx_q].win[WIN_FRAME].base) << PAGE_SHIFT;
  assign slot_stride = ctx_cfg_i[ctx_q].slot_stride;

  // ==========================================================================
  // Units
  // ==========================================================================

  // Front end
  logic        job_valid;
  logic        job_ready;
  logic        job_end_valid;
  logic        job_end_ready;
  // The job end names the context held here already
  /* verilator lint_off UNUSEDSIGNAL */
  bsfe_end_t   job_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        bsfe_sp_valid;
  sp_req_t     bsfe_sp;
  logic        br_valid;
  br_view_t    br_view;
  logic        br_take;
  logic [5:0]  br_count;
  logic        slice_valid;
  logic        slice_ready;
  slice_hdr_t  slice_hdr;
  logic        slice_end;
  logic        slice_err;
  logic [MBADDR_W-1:0] slice_last_mb;
  logic        pm_valid;
  logic        pm_ready;
  pm_req_t     pm_req;
  logic        pm_cmd_valid;
  logic        pm_cmd_ready;
  ref_cmd_t    pm_cmd;
  logic        pm_result_valid;
  pm_rsp_t     pm_result;
  logic        ref_valid;
  ref_entry_t  ref_entry;
  logic [NUM_CTX-1:0] bsfe_busy;
  logic [NUM_CTX-1:0] picmgr_busy;
  logic               bsfe_alloc_req;
  logic               bsfe_wr_valid;
  sp_wr_t             bsfe_wr;
  logic               bsfe_slice_open;
  logic               img_alloc_req;
  logic               img_wr_valid;
  sp_wr_t             img_wr;
  logic               resume_tag_valid;
  logic [SP_TAG_W-1:0] resume_tag;

  // Per-unit save ports
  logic [UNITS-1:0]      save_req;
  logic [UNITS-1:0]      save_done;
  logic [UNITS-1:0]      restore_req;
  logic [UNITS-1:0]      restore_done;
  logic [UNITS-1:0]      u_req_valid;
  mem_req_t [UNITS-1:0]  u_req;
  logic [UNITS-1:0]      u_rsp_ready;
  logic [UNITS-1:0]      u_wreq_valid;
  mem_req_t [UNITS-1:0]  u_wreq;
  logic [UNITS-1:0]      u_wdat_valid;
  mem_wdat_t [UNITS-1:0] u_wdat;
  logic [UNITS-1:0]      u_wrsp_ready;

  hv_bsfe u_bsfe (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_cfg_i       (ctx_cfg_i),
    .drain_i         (drain_i),
    .job_valid_i     (job_valid),
    .job_ready_o     (job_ready),
    .job_i           (grant_i),
    .job_end_valid_o (job_end_valid),
    .job_end_ready_i (job_end_ready),
    .job_end_o       (job_end),
    .stop_i          (stop_i),
    .sp_valid_o      (bsfe_sp_valid),
    .sp_o            (bsfe_sp),
    .sp_ack_i        (sp_ack_i && bsfe_sp_valid && state_q == E_RUN),
    .sp_yield_i      (sp_yield_i),
    .save_req_i      (save_req[U_BSFE]),
    .save_done_o     (save_done[U_BSFE]),
    .restore_req_i   (restore_req[U_BSFE]),
    .restore_done_o  (restore_done[U_BSFE]),
    .sv_req_valid_o  (u_req_valid[U_BSFE]),
    .sv_req_ready_i  (esv_req_ready_i && unit_q == U_BSFE),
    .sv_req_o        (u_req[U_BSFE]),
    .sv_rsp_valid_i  (esv_rsp_valid_i && unit_q == U_BSFE),
    .sv_rsp_ready_o  (u_rsp_ready[U_BSFE]),
    .sv_rsp_i        (esv_rsp_i),
    .sv_wreq_valid_o (u_wreq_valid[U_BSFE]),
    .sv_wreq_ready_i (esv_wreq_ready_i && unit_q == U_BSFE),
    .sv_wreq_o       (u_wreq[U_BSFE]),
    .sv_wdat_valid_o (u_wdat_valid[U_BSFE]),
    .sv_wdat_ready_i (esv_wdat_ready_i && unit_q == U_BSFE),
    .sv_wdat_o       (u_wdat[U_BSFE]),
    .sv_wrsp_valid_i (esv_wrsp_valid_i && unit_q == U_BSFE),
    .sv_wrsp_ready_o (u_wrsp_ready[U_BSFE]),
    .sv_wrsp_i       (esv_wrsp_i),
    .bs_req_valid_o  (bsfe_req_valid_o),
    .bs_req_ready_i  (bsfe_req_ready_i),
    .bs_req_o        (bsfe_req_o),
    .bs_rsp_valid_i  (bsfe_rsp_valid_i),
    .bs_rsp_ready_o  (bsfe_rsp_ready_o),
    .bs_rsp_i        (bsfe_rsp_i),
    .bs_wreq_valid_o (bsfe_wreq_valid_o),
    .bs_wreq_ready_i (bsfe_wreq_ready_i),
    .bs_wreq_o       (bsfe_wreq_o),
    .bs_wdat_valid_o (bsfe_wdat_valid_o),
    .bs_wdat_ready_i (bsfe_wdat_ready_i),
    .bs_wdat_o       (bsfe_wdat_o),
    .bs_wrsp_valid_i (bsfe_wrsp_valid_i),
    .bs_wrsp_ready_o (bsfe_wrsp_ready_o),
    .bs_wrsp_i       (bsfe_wrsp_i),
    .br_valid_o      (br_valid),
    .br_view_o       (br_view),
    .br_take_i       (br_take),
    .br_count_i      (br_count),
    .slice_valid_o   (slice_valid),
    .slice_ready_i   (slice_ready),
    .slice_o         (slice_hdr),
    .slice_end_i     (slice_end),
    .slice_err_i     (slice_err),
    .slice_last_mb_i (slice_last_mb),
    .spt_alloc_req_o (bsfe_alloc_req),
    .spt_alloc_gnt_i (spt_alloc_gnt_i),
    .spt_alloc_tag_i (spt_alloc_tag_i),
    .spt_wr_valid_o  (bsfe_wr_valid),
    .spt_wr_o        (bsfe_wr),
    .spt_free_valid_o(spt_free_valid_o),
    .spt_free_tag_o  (spt_free_tag_o),
    .pm_valid_o      (pm_valid),
    .pm_ready_i      (pm_ready),
    .pm_o            (pm_req),
    .pm_cmd_valid_o  (pm_cmd_valid),
    .pm_cmd_ready_i  (pm_cmd_ready),
    .pm_cmd_o        (pm_cmd),
    .pm_rsp_valid_i  (pm_result_valid),
    .pm_rsp_i        (pm_result),
    .ref_valid_i     (ref_valid),
    .ref_i           (ref_entry),
    .slice_open_o    (bsfe_slice_open),
    .busy_o          (bsfe_busy)
  );

  // Slice parameter entry image of a context switched out in mid-slice
  hv_estage_spimg u_spimg (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ctx_i              (ctx_q),
    .base_i             (work_base + AXI_ADDR_W'(SPIMG_OFS)),
    .save_req_i         (save_req[U_SPIMG]),
    .save_open_i        (mid_slice_q),
    .save_tag_i         (free_tag_q),
    .save_done_o        (save_done[U_SPIMG]),
    .restore_req_i      (restore_req[U_SPIMG]),
    .restore_open_i     (bsfe_slice_open),
    .restore_done_o     (restore_done[U_SPIMG]),
    .resume_tag_valid_o (resume_tag_valid),
    .resume_tag_o       (resume_tag),
    .alloc_req_o        (img_alloc_req),
    .alloc_gnt_i        (spt_alloc_gnt_i),
    .alloc_tag_i        (spt_alloc_tag_i),
    .rd_valid_o         (spt_rd_valid_o),
    .rd_ready_i         (spt_rd_ready_i),
    .rd_o               (spt_rd_o),
    .rdata_valid_i      (spt_rdata_valid_i),
    .rdata_i            (spt_rdata_i),
    .wr_valid_o         (img_wr_valid),
    .wr_o               (img_wr),
    .sv_req_valid_o     (u_req_valid[U_SPIMG]),
    .sv_req_ready_i     (esv_req_ready_i && unit_q == U_SPIMG),
    .sv_req_o           (u_req[U_SPIMG]),
    .sv_rsp_valid_i     (esv_rsp_valid_i && unit_q == U_SPIMG),
    .sv_rsp_ready_o     (u_rsp_ready[U_SPIMG]),
    .sv_rsp_i           (esv_rsp_i),
    .sv_wreq_valid_o    (u_wreq_valid[U_SPIMG]),
    .sv_wreq_ready_i    (esv_wreq_ready_i && unit_q == U_SPIMG),
    .sv_wreq_o          (u_wreq[U_SPIMG]),
    .sv_wdat_valid_o    (u_wdat_valid[U_SPIMG]),
    .sv_wdat_ready_i    (esv_wdat_ready_i && unit_q == U_SPIMG),
    .sv_wdat_o          (u_wdat[U_SPIMG]),
    .sv_wrsp_valid_i    (esv_wrsp_valid_i && unit_q == U_SPIMG),
    .sv_wrsp_ready_o    (u_wrsp_ready[U_SPIMG]),
    .sv_wrsp_i          (esv_wrsp_i)
  );

  // The front end allocates and writes at slice start, the image unit only
  // while the context is restored, so the two never meet
  assign spt_alloc_req_o = bsfe_alloc_req || img_alloc_req;
  assign spt_wr_valid_o  = bsfe_wr_valid || img_wr_valid;
  assign spt_wr_o        = img_wr_valid ? img_wr : bsfe_wr;

  hv_picmgr u_picmgr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_cfg_i        (ctx_cfg_i),
    .glb_cfg_i        (glb_cfg_i),
    .drain_i          (drain_i),
    .pm_valid_i       (pm_valid),
    .pm_ready_o       (pm_ready),
    .pm_i             (pm_req),
    .cmd_valid_i      (pm_cmd_valid),
    .cmd_ready_o      (pm_cmd_ready),
    .cmd_i            (pm_cmd),
    .pm_rsp_valid_o   (pm_result_valid),
    .pm_rsp_o         (pm_result),
    .ref_valid_o      (ref_valid),
    .ref_o            (ref_entry),
    .out_valid_o      (out_valid_o),
    .out_ready_i      (out_ready_i),
    .out_o            (out_o),
    .out_ctx_o        (out_ctx_o),
    .slot_rel_valid_i (slot_rel_valid_i),
    .slot_rel_ctx_i   (slot_rel_ctx_i),
    .slot_rel_slot_i  (slot_rel_slot_i),
    .slot_free_o      (slot_free_o),
    .slot_held_o      (slot_held_o),
    .wk_req_valid_o   (pm_req_valid_o),
    .wk_req_ready_i   (pm_req_ready_i),
    .wk_req_o         (pm_req_o),
    .wk_rsp_valid_i   (pm_rsp_valid_i),
    .wk_rsp_ready_o   (pm_rsp_ready_o),
    .wk_rsp_i         (pm_rsp_i),
    .wk_wreq_valid_o  (pm_wreq_valid_o),
    .wk_wreq_ready_i  (pm_wreq_ready_i),
    .wk_wreq_o        (pm_wreq_o),
    .wk_wdat_valid_o  (pm_wdat_valid_o),
    .wk_wdat_ready_i  (pm_wdat_ready_i),
    .wk_wdat_o        (pm_wdat_o),
    .wk_wrsp_valid_i  (pm_wrsp_valid_i),
    .wk_wrsp_ready_o  (pm_wrsp_ready_o),
    .wk_wrsp_i        (pm_wrsp_i),
    .busy_o           (picmgr_busy)
  );

  // Syntax decoder
  logic         mbsyn_stop;
  logic         mbsyn_err_valid;
  logic [ERR_W-1:0] mbsyn_err;
  logic         mbsyn_sp_valid;
  sp_kind_e     mbsyn_sp_kind;
  logic         parked;
  logic         mbsyn_take;
  logic [5:0]   mbsyn_count;
  logic         se_req_valid;
  logic         se_req_ready;
  se_req_t      se_req;
  logic         se_rsp_valid;
  se_rsp_t      se_rsp;
  logic         res_req_valid;
  logic         res_req_ready;
  cavlc_req_t   res_req;
  logic         res_rsp_valid;
  cavlc_rsp_t   res_rsp;
  logic         pcm_wr_valid;
  logic         pcm_wr_ready;
  coef_wr_t     pcm_wr;
  logic         pic_start;
  logic         above_start_valid;
  above_start_t above_start;
  logic         above_valid;
  logic         above_ready;
  above_win_t   above_win;
  logic         syn_valid;
  logic         syn_ready;
  mb_syn_t      syn;
  above_win_t   syn_above;
  syn_edge_t    syn_edge;
  slice_hdr_t   syn_hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  slice_hdr_t   cur_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         mbsyn_busy;

  assign mbsyn_stop = stop_i || drain_i[ctx_q];

  hv_mbsyn u_mbsyn (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .switch_n_i          (glb_cfg_i.switch_n),
    .work_base_i         (work_base),
    .stop_i              (mbsyn_stop),
    .hold_i              (state_q == E_RESTORE),
    .ctx_i               (ctx_q),
    .slice_valid_i       (slice_valid),
    .slice_ready_o       (slice_ready),
    .slice_i             (slice_hdr),
    .pic_start_o         (pic_start),
    .slice_end_o         (slice_end),
    .slice_err_o         (slice_err),
    .slice_last_mb_o     (slice_last_mb),
    .err_valid_o         (mbsyn_err_valid),
    .err_o               (mbsyn_err),
    .job_end_i           (state_q == E_DONE && job_end_valid),
    .sp_valid_o          (mbsyn_sp_valid),
    .sp_kind_o           (mbsyn_sp_kind),
    .sp_ack_i            (sp_ack_i && mbsyn_sp_valid && state_q == E_RUN),
    .sp_yield_i          (sp_yield_i),
    .parked_o            (parked),
    .save_req_i          (save_req[U_MBSYN]),
    .save_done_o         (save_done[U_MBSYN]),
    .restore_req_i       (restore_req[U_MBSYN]),
    .restore_done_o      (restore_done[U_MBSYN]),
    .resume_tag_valid_i  (resume_tag_valid),
    .resume_tag_i        (resume_tag),
    .cur_hdr_o           (cur_hdr),
    .sv_req_valid_o      (u_req_valid[U_MBSYN]),
    .sv_req_ready_i      (esv_req_ready_i && unit_q == U_MBSYN),
    .sv_req_o            (u_req[U_MBSYN]),
    .sv_rsp_valid_i      (esv_rsp_valid_i && unit_q == U_MBSYN),
    .sv_rsp_ready_o      (u_rsp_ready[U_MBSYN]),
    .sv_rsp_i            (esv_rsp_i),
    .sv_wreq_valid_o     (u_wreq_valid[U_MBSYN]),
    .sv_wreq_ready_i     (esv_wreq_ready_i && unit_q == U_MBSYN),
    .sv_wreq_o           (u_wreq[U_MBSYN]),
    .sv_wdat_valid_o     (u_wdat_valid[U_MBSYN]),
    .sv_wdat_ready_i     (esv_wdat_ready_i && unit_q == U_MBSYN),
    .sv_wdat_o           (u_wdat[U_MBSYN]),
    .sv_wrsp_valid_i     (esv_wrsp_valid_i && unit_q == U_MBSYN),
    .sv_wrsp_ready_o     (u_wrsp_ready[U_MBSYN]),
    .sv_wrsp_i           (esv_wrsp_i),
    .br_valid_i          (br_valid),
    .br_view_i           (br_view),
    .br_take_o           (mbsyn_take),
    .br_count_o          (mbsyn_count),
    .se_req_valid_o      (se_req_valid),
    .se_req_ready_i      (se_req_ready),
    .se_req_o            (se_req),
    .se_rsp_valid_i      (se_rsp_valid),
    .se_rsp_i            (se_rsp),
    .res_req_valid_o     (res_req_valid),
    .res_req_ready_i     (res_req_ready),
    .res_req_o           (res_req),
    .res_rsp_valid_i     (res_rsp_valid),
    .res_rsp_i           (res_rsp),
    .pcm_wr_valid_o      (pcm_wr_valid),
    .pcm_wr_ready_i      (pcm_wr_ready),
    .pcm_wr_o            (pcm_wr),
    .coef_room_i         (coef_wr_ready_i),
    .coef_commit_o       (coef_commit_o),
    .coef_discard_o      (coef_discard_o),
    .above_start_valid_o (above_start_valid),
    .above_start_o       (above_start),
    .above_valid_i       (above_valid),
    .above_ready_o       (above_ready),
    .above_i             (above_win),
    .syn_valid_o         (syn_valid),
    .syn_ready_i         (syn_ready),
    .syn_o               (syn),
    .syn_above_o         (syn_above),
    .syn_edge_o          (syn_edge),
    .syn_hdr_o           (syn_hdr),
    .busy_o              (mbsyn_busy)
  );

  // CAVLC residual decoder
  logic        cavlc_take;
  logic [5:0]  cavlc_count;
  logic        cavlc_wr_valid;
  logic        cavlc_wr_ready;
  coef_wr_t    cavlc_wr;
  logic        cavlc_busy;

  hv_cavlc u_cavlc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (mbsyn_stop),
    .res_req_valid_i (res_req_valid),
    .res_req_ready_o (res_req_ready),
    .res_req_i       (res_req),
    .res_rsp_valid_o (res_rsp_valid),
    .res_rsp_o       (res_rsp),
    .br_valid_i      (br_valid),
    .br_view_i       (br_view),
    .br_take_o       (cavlc_take),
    .br_count_o      (cavlc_count),
    .coef_wr_valid_o (cavlc_wr_valid),
    .coef_wr_ready_i (cavlc_wr_ready),
    .coef_wr_o       (cavlc_wr),
    .busy_o          (cavlc_busy)
  );

  // CABAD
  logic        cabad_take;
  logic [5:0]  cabad_count;
  logic        cabad_wr_valid;
  logic        cabad_wr_ready;
  coef_wr_t    cabad_wr;
  logic        cabad_idle;

  hv_cabad u_cabad (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (mbsyn_stop),
    .se_req_valid_i  (se_req_valid),
    .se_req_ready_o  (se_req_ready),
    .se_req_i        (se_req),
    .se_rsp_valid_o  (se_rsp_valid),
    .se_rsp_o        (se_rsp),
    .br_valid_i      (br_valid),
    .br_view_i       (br_view),
    .br_take_o       (cabad_take),
    .br_count_o      (cabad_count),
    .coef_wr_valid_o (cabad_wr_valid),
    .coef_wr_ready_i (cabad_wr_ready),
    .coef_wr_o       (cabad_wr),
    .save_req_i      (save_req[U_CABAD]),
    .save_done_o     (save_done[U_CABAD]),
    .restore_req_i   (restore_req[U_CABAD]),
    .restore_done_o  (restore_done[U_CABAD]),
    .save_base_i     (work_base + AXI_ADDR_W'(WK_SAVE_E)),
    .save_ctx_i      (ctx_q),
    .restore_init_i  ({cur_hdr.slice_type, cur_hdr.cabac_init_idc, cur_hdr.slice_qp}),
    .sv_req_valid_o  (u_req_valid[U_CABAD]),
    .sv_req_ready_i  (esv_req_ready_i && unit_q == U_CABAD),
    .sv_req_o        (u_req[U_CABAD]),
    .sv_rsp_valid_i  (esv_rsp_valid_i && unit_q == U_CABAD),
    .sv_rsp_ready_o  (u_rsp_ready[U_CABAD]),
    .sv_rsp_i        (esv_rsp_i),
    .sv_wreq_valid_o (u_wreq_valid[U_CABAD]),
    .sv_wreq_ready_i (esv_wreq_ready_i && unit_q == U_CABAD),
    .sv_wreq_o       (u_wreq[U_CABAD]),
    .sv_wdat_valid_o (u_wdat_valid[U_CABAD]),
    .sv_wdat_ready_i (esv_wdat_ready_i && unit_q == U_CABAD),
    .sv_wdat_o       (u_wdat[U_CABAD]),
    .sv_wrsp_valid_i (esv_wrsp_valid_i && unit_q == U_CABAD),
    .sv_wrsp_ready_o (u_wrsp_ready[U_CABAD]),
    .sv_wrsp_i       (esv_wrsp_i),
    .idle_o          (cabad_idle)
  );

  // Motion-vector predictor
  logic     mvp_mb_valid;
  logic     mvp_mb_ready;
  mb_rec_t  mvp_mb;
  logic     mvp_busy;

  hv_mvp u_mvp (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ctx_i               (ctx_q),
    .work_base_i         (work_base),
    .frame_base_i        (frame_base),
    .slot_stride_i       (slot_stride),
    .syn_valid_i         (syn_valid),
    .syn_ready_o         (syn_ready),
    .syn_i               (syn),
    .syn_above_i         (syn_above),
    .syn_edge_i          (syn_edge),
    .syn_hdr_i           (syn_hdr),
    .pic_start_i         (pic_start),
    .ref_valid_i         (ref_valid),
    .ref_i               (ref_entry),
    .above_start_valid_i (above_start_valid),
    .above_start_i       (above_start),
    .above_valid_o       (above_valid),
    .above_ready_i       (above_ready),
    .above_o             (above_win),
    .mb_valid_o          (mvp_mb_valid),
    .mb_ready_i          (mvp_mb_ready),
    .mb_o                (mvp_mb),
    .save_req_i          (save_req[U_MVP]),
    .save_done_o         (save_done[U_MVP]),
    .restore_req_i       (restore_req[U_MVP]),
    .restore_done_o      (restore_done[U_MVP]),
    .resume_tag_valid_i  (resume_tag_valid),
    .resume_tag_i        (resume_tag),
    .sv_req_valid_o      (u_req_valid[U_MVP]),
    .sv_req_ready_i      (esv_req_ready_i && unit_q == U_MVP),
    .sv_req_o            (u_req[U_MVP]),
    .sv_rsp_valid_i      (esv_rsp_valid_i && unit_q == U_MVP),
    .sv_rsp_ready_o      (u_rsp_ready[U_MVP]),
    .sv_rsp_i            (esv_rsp_i),
    .sv_wreq_valid_o     (u_wreq_valid[U_MVP]),
    .sv_wreq_ready_i     (esv_wreq_ready_i && unit_q == U_MVP),
    .sv_wreq_o           (u_wreq[U_MVP]),
    .sv_wdat_valid_o     (u_wdat_valid[U_MVP]),
    .sv_wdat_ready_i     (esv_wdat_ready_i && unit_q == U_MVP),
    .sv_wdat_o           (u_wdat[U_MVP]),
    .sv_wrsp_valid_i     (esv_wrsp_valid_i && unit_q == U_MVP),
    .sv_wrsp_ready_o     (u_wrsp_ready[U_MVP]),
    .sv_wrsp_i           (esv_wrsp_i),
    .mv_req_valid_o      (mvp_req_valid_o),
    .mv_req_ready_i      (mvp_req_ready_i),
    .mv_req_o            (mvp_req_o),
    .mv_rsp_valid_i      (mvp_rsp_valid_i),
    .mv_rsp_ready_o      (mvp_rsp_ready_o),
    .mv_rsp_i            (mvp_rsp_i),
    .mv_wreq_valid_o     (mvp_wreq_valid_o),
    .mv_wreq_ready_i     (mvp_wreq_ready_i),
    .mv_wreq_o           (mvp_wreq_o),
    .mv_wdat_valid_o     (mvp_wdat_valid_o),
    .mv_wdat_ready_i     (mvp_wdat_ready_i),
    .mv_wdat_o           (mvp_wdat_o),
    .mv_wrsp_valid_i     (mvp_wrsp_valid_i),
    .mv_wrsp_ready_o     (mvp_wrsp_ready_o),
    .mv_wrsp_i           (mvp_wrsp_i),
    .busy_o              (mvp_busy)
  );

  // ==========================================================================
  // Job counters: one beat of the save record, written and read here
  // ==========================================================================

  typedef enum logic [2:0] {
    C_IDLE,
    C_WREQ,
    C_WDAT,
    C_WRSP,
    C_RREQ,
    C_RDAT
  } cnt_state_e;

  typedef struct packed {
    logic [ERR_W-1:0]  errors;
    logic [MBADDR_W:0] mbs;
    logic [MBADDR_W:0] concealed;
  } cnt_rec_t;

  cnt_state_e cnt_state_q;
  cnt_rec_t   cnt_now;
  cnt_rec_t   cnt_back;

  assign cnt_now  = '{errors: errors_q, mbs: mbs_q, concealed: concealed_q};
  assign cnt_back = cnt_rec_t'(esv_rsp_i.data[$bits(cnt_rec_t)-1:0]);

  always_comb begin
    u_req[U_CNT]            = '0;
    u_req[U_CNT].ctx        = ctx_q;
    u_req[U_CNT].win        = WIN_WORK;
    u_req[U_CNT].addr       = work_base + AXI_ADDR_W'(CNT_OFS);
    u_wreq[U_CNT]           = u_req[U_CNT];
    u_req_valid[U_CNT]      = (cnt_state_q == C_RREQ);
    u_rsp_ready[U_CNT]      = (cnt_state_q == C_RDAT);
    u_wreq_valid[U_CNT]     = (cnt_state_q == C_WREQ);
    u_wdat_valid[U_CNT]     = (cnt_state_q == C_WDAT);
    u_wdat[U_CNT].data      = AXI_DATA_W'(cnt_now);
    u_wdat[U_CNT].strb      = '1;
    u_wdat[U_CNT].last      = 1'b1;
    u_wrsp_ready[U_CNT]     = (cnt_state_q == C_WRSP);
    save_done[U_CNT]        = (cnt_state_q == C_WRSP) && esv_wrsp_valid_i && unit_q == U_CNT;
    restore_done[U_CNT]     = (cnt_state_q == C_RDAT) && esv_rsp_valid_i && unit_q == U_CNT;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_state_q <= C_IDLE;
    end else begin
      case (cnt_state_q)
        C_IDLE: begin
          if (save_req[U_CNT]) begin
            cnt_state_q <= C_WREQ;
          end else if (restore_req[U_CNT]) begin
            cnt_state_q <= C_RREQ;
          end
        end
        C_WREQ: if (esv_wreq_ready_i) cnt_state_q <= C_WDAT;
        C_WDAT: if (esv_wdat_ready_i) cnt_state_q <= C_WRSP;
        C_WRSP: if (esv_wrsp_valid_i) cnt_state_q <= C_IDLE;
        C_RREQ: if (esv_req_ready_i) cnt_state_q <= C_RDAT;
        C_RDAT: if (esv_rsp_valid_i) cnt_state_q <= C_IDLE;
        default: cnt_state_q <= C_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Bit reader and coefficient write muxes
  // ==========================================================================

  // One reader is active at a time: the syntax decoder, CAVLC or the CABAD
  assign br_take = mbsyn_take || cavlc_take || cabad_take;

  always_comb begin
    if (cavlc_take) begin
      br_count = cavlc_count;
    end else if (cabad_take) begin
      br_count = cabad_count;
    end else begin
      br_count = mbsyn_count;
    end
  end

  always_comb begin
    coef_wr_valid_o = cavlc_wr_valid || cabad_wr_valid || pcm_wr_valid;
    if (cavlc_wr_valid) begin
      coef_wr_o = cavlc_wr;
    end else if (cabad_wr_valid) begin
      coef_wr_o = cabad_wr;
    end else begin
      coef_wr_o = pcm_wr;
    end
  end

  assign cavlc_wr_ready = coef_wr_ready_i;
  assign cabad_wr_ready = coef_wr_ready_i && !cavlc_wr_valid;
  assign pcm_wr_ready   = coef_wr_ready_i && !cavlc_wr_valid && !cabad_wr_valid;

  // ==========================================================================
  // Save record port, owned by one unit at a time
  // ==========================================================================

  always_comb begin
    esv_req_valid_o  = u_req_valid[unit_q];
    esv_req_o        = u_req[unit_q];
    esv_rsp_ready_o  = u_rsp_ready[unit_q];
    esv_wreq_valid_o = u_wreq_valid[unit_q];
    esv_wreq_o       = u_wreq[unit_q];
    esv_wdat_valid_o = u_wdat_valid[unit_q];
    esv_wdat_o       = u_wdat[unit_q];
    esv_wrsp_ready_o = u_wrsp_ready[unit_q];
  end

  // ==========================================================================
  // Records to R: the MVP stream, and a switch marker between slices
  // ==========================================================================

  logic    mark_valid;
  mb_rec_t mark;

  // After a switch in mid-slice the end marker frees the saved entry
  always_comb begin
    mark            = '0;
    mark.hdr.kind   = (state_q == E_FREE) ? REC_END : REC_SWITCH;
    mark.hdr.ctx    = ctx_q;
    mark.hdr.sp_tag = (state_q == E_FREE) ? free_tag_q : cur_hdr.sp_tag;
  end

  assign mark_valid   = (state_q == E_MARK || state_q == E_FREE)
                     && !mvp_mb_valid && !mvp_busy && !mbsyn_busy;
  assign mb_valid_o   = mvp_mb_valid || mark_valid;
  assign mb_o         = mvp_mb_valid ? mvp_mb : mark;
  assign mvp_mb_ready = mb_ready_i;

  // ==========================================================================
  // Switch points
  // ==========================================================================

  // Switch points wait while the units are still being restored. The job
  // end is a switch point of its own, offered with the job result.
  logic job_sp_valid;

  assign job_sp_valid = (state_q == E_DONE) && job_end_valid && pipe_idle && !job_sp_taken_q;
  assign sp_valid_o   = ((bsfe_sp_valid || mbsyn_sp_valid) && (state_q == E_RUN)) || job_sp_valid;
  always_comb begin
    if (state_q == E_DONE) begin
      sp_o.ctx  = ctx_q;
      sp_o.kind = SP_JOB_END;
    end else if (mbsyn_sp_valid) begin
      sp_o.ctx  = ctx_q;
      sp_o.kind = mbsyn_sp_kind;
    end else begin
      sp_o = bsfe_sp;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic unit_done;
  logic rec_mb;
  logic rec_conceal;
  logic job_done_finish;

  assign unit_done   = (state_q == E_SAVE) ? save_done[unit_q] : restore_done[unit_q];
  assign rec_mb      = mb_valid_o && mb_ready_i && mb_o.hdr.kind == REC_MB;
  assign rec_conceal = rec_mb && mb_o.mbc == MBC_CONCEAL;

  assign job_done_finish = (state_q == E_DONE)
                        && (job_done_taken_q || (job_done_valid_o && job_done_ready_i))
                        && (job_sp_taken_q || (job_sp_valid && sp_ack_i));

  assign grant_ready_o = (state_q == E_IDLE) && job_ready;
  assign job_valid     = (state_q == E_IDLE) && grant_valid_i;

  always_comb begin
    save_req    = '0;
    restore_req = '0;
    // The syntax decoder saves once parked, or when it holds no slice
    if (unit_go_q && state_q == E_SAVE) begin
      save_req[unit_q] = (unit_q != U_MBSYN) || parked || !mbsyn_busy;
    end
    if (unit_go_q && state_q == E_RESTORE) begin
      restore_req[unit_q] = 1'b1;
    end
  end

  // Job result, once the last records have left the units
  assign pipe_idle        = !mbsyn_busy && !mvp_busy && !mvp_mb_valid && !cavlc_busy && cabad_idle;
  assign job_done_valid_o = (state_q == E_DONE) && job_end_valid && pipe_idle && !job_done_taken_q;
  assign job_end_ready    = job_done_finish;

  always_comb begin
    job_done_o                      = '0;
    job_done_o.ctx                  = ctx_q;
    job_done_o.result.errors        = errors_q | job_end.errors;
    job_done_o.result.mbs_decoded   = mbs_q - concealed_q;
    job_done_o.result.mbs_concealed = concealed_q;
    if (job_end.halted) begin
      job_done_o.result.status = JOB_HALTED;
    end else if (stopped_q) begin
      job_done_o.result.status = JOB_TIMEOUT;
    end else if (job_end.failed) begin
      job_done_o.result.status = JOB_FAILED;
    end else if ((concealed_q != '0) || ((errors_q | job_end.errors) != '0)) begin
      job_done_o.result.status = JOB_CONCEALED;
    end else begin
      job_done_o.result.status = JOB_OK;
    end
    if (stopped_q) begin
      job_done_o.result.errors[ERR_TIMEOUT] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= E_IDLE;
      unit_q         <= U_BSFE;
      unit_go_q      <= 1'b0;
      ctx_q          <= '0;
      stopped_q      <= 1'b0;
      mbs_q          <= '0;
      concealed_q    <= '0;
      errors_q       <= '0;
      mid_slice_q    <= 1'b0;
      free_tag_q     <= '0;
      job_done_taken_q <= 1'b0;
      job_sp_taken_q   <= 1'b0;
    end else begin
      if (restore_done[U_CNT]) begin
        mbs_q       <= cnt_back.mbs;
        concealed_q <= cnt_back.concealed;
        errors_q    <= cnt_back.errors;
      end else if (rec_mb) begin
        mbs_q <= mbs_q + 1'b1;
      end
      if (rec_conceal && !restore_done[U_CNT]) begin
        concealed_q <= concealed_q + 1'b1;
      end
      // A stop ends the slice with TIMEOUT in the syntax decoder, also for a
      // drain, so the bit is taken from the budget here instead
      if (mbsyn_err_valid && !restore_done[U_CNT]) begin
        errors_q <= errors_q | (mbsyn_err & ~(ERR_W'(1) << ERR_TIMEOUT));
      end
      if (stop_i && state_q != E_IDLE) begin
        stopped_q <= 1'b1;
      end

      case (state_q)
        E_IDLE: begin
          unit_go_q <= 1'b0;
          if (grant_valid_i && job_ready) begin
            ctx_q     <= grant_i.ctx;
            stopped_q <= 1'b0;
            if (grant_i.resume) begin
              unit_q    <= U_BSFE;
              unit_go_q <= 1'b1;
              state_q   <= E_RESTORE;
            end else begin
              mbs_q       <= '0;
              concealed_q <= '0;
              errors_q    <= '0;
              state_q     <= E_RUN;
            end
          end
        end

        // Each unit reads its region back in turn
        E_RESTORE: begin
          if (unit_done) begin
            unit_go_q <= 1'b1;
            if (unit_q == U_CNT) begin
              unit_go_q <= 1'b0;
              state_q   <= E_RUN;
            end else begin
              unit_q <= unit_e'(unit_q + 3'd1);
            end
          end
        end

        E_RUN: begin
          if (sp_valid_o && sp_ack_i && sp_yield_i) begin
            state_q        <= mbsyn_sp_valid ? E_SAVE : E_MARK;
            unit_q         <= U_BSFE;
            unit_go_q      <= mbsyn_sp_valid;
            mid_slice_q    <= mbsyn_sp_valid;
            free_tag_q     <= cur_hdr.sp_tag;
          end else if (job_end_valid) begin
            state_q <= E_DONE;
          end
        end

        // Between slices the marker comes from here, once the pipe is empty
        E_MARK: begin
          if (mark_valid && mb_ready_i) begin
            unit_go_q <= 1'b1;
            state_q   <= E_SAVE;
          end
        end

        // Each unit writes its region in turn; the syntax decoder first parks
        E_SAVE: begin
          if (unit_done) begin
            if (unit_q == U_CNT) begin
              unit_go_q <= 1'b0;
              state_q   <= mid_slice_q ? E_FREE : E_SWITCHED;
            end else begin
              unit_q <= unit_e'(unit_q + 3'd1);
            end
          end
        end

        E_FREE: begin
          if (mark_valid && mb_ready_i) begin
            state_q <= E_SWITCHED;
          end
        end

        E_SWITCHED: begin
          state_q <= E_IDLE;
        end

        // The job result and its switch point are taken in either order
        E_DONE: begin
          if (job_done_valid_o && job_done_ready_i) begin
            job_done_taken_q <= 1'b1;
          end
          if (job_sp_valid && sp_ack_i) begin
            job_sp_taken_q <= 1'b1;
          end
          if (job_done_finish) begin
            job_done_taken_q <= 1'b0;
            job_sp_taken_q   <= 1'b0;
            state_q          <= E_IDLE;
          end
        end

        default: state_q <= E_IDLE;
      endcase
    end
  end

  assign switched_o = (state_q == E_SWITCHED);

  // ==========================================================================
  // Busy per context
  // ==========================================================================

  logic stage_busy;

  assign stage_busy = mbsyn_busy || cavlc_busy || !cabad_idle || mvp_busy || mvp_mb_valid
                   || (state_q != E_IDLE);
  assign busy_o     = bsfe_busy | picmgr_busy | (stage_busy ? (NUM_CTX'(1) << ctx_q) : '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_mb_out, mb_valid_o, mb_ready_i, mb_o)
  `HV_ASSERT_HANDSHAKE(a_job_done, job_done_valid_o, job_done_ready_i, job_done_o)
  `HV_ASSERT(a_one_take, $onehot0({mbsyn_take, cavlc_take, cabad_take}))
  `HV_ASSERT(a_one_writer, $onehot0({cavlc_wr_valid, cabad_wr_valid, pcm_wr_valid}))
  `HV_ASSERT(a_one_sp, !(bsfe_sp_valid && mbsyn_sp_valid))
  `HV_ASSERT(a_one_table_writer, !(bsfe_wr_valid && img_wr_valid))
  `HV_ASSERT(a_one_table_alloc, !(bsfe_alloc_req && img_alloc_req))
  `HV_ASSERT(a_esv_owner, (u_req_valid | u_wreq_valid) == '0
                          || ((u_req_valid | u_wreq_valid) & ~(UNITS'(1) << unit_q)) == '0)

endmodule
