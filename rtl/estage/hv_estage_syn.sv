// ============================================================================
// hv_estage_syn.sv : syntax decoder, CAVLC and CABAD on one bit reader
// ============================================================================

`include "hv_assert.svh"

module hv_estage_syn
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration and control
  input logic [           7:0] switch_n_i,
  input logic [AXI_ADDR_W-1:0] work_base_i,
  input logic [     CTX_W-1:0] ctx_i,
  input logic                  stop_i,
  input logic                  hold_i,

  // Slices from the front end
  input  logic                      slice_valid_i,
  output logic                      slice_ready_o,
  input  slice_hdr_t                slice_i,
  output logic                      pic_start_o,
  output logic                      slice_end_o,
  output logic                      slice_err_o,
  output logic       [MBADDR_W-1:0] slice_last_mb_o,
  output logic                      err_valid_o,
  output logic       [   ERR_W-1:0] err_o,
  input  logic                      job_end_i,

  // Switch points
  output logic     sp_valid_o,
  output sp_kind_e sp_kind_o,
  input  logic     sp_ack_i,
  input  logic     sp_yield_i,
  output logic     parked_o,
  output logic     end_held_o,

  // Save and restore of the syntax decoder and the CABAD
  input  logic                mbsyn_save_req_i,
  output logic                mbsyn_save_done_o,
  input  logic                mbsyn_restore_req_i,
  output logic                mbsyn_restore_done_o,
  input  logic                cabad_save_req_i,
  output logic                cabad_save_done_o,
  input  logic                cabad_restore_req_i,
  output logic                cabad_restore_done_o,
  input  logic                resume_tag_valid_i,
  input  logic [SP_TAG_W-1:0] resume_tag_i,
  output logic [SP_TAG_W-1:0] cur_tag_o,

  // Save record port, shared with the other units
  // Only the syntax decoder and CABAD lanes are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic      [UNITS-1:0] sv_req_ready_i,
  input  logic      [UNITS-1:0] sv_rsp_valid_i,
  input  mem_rsp_t              sv_rsp_i,
  input  logic      [UNITS-1:0] sv_wreq_ready_i,
  input  logic      [UNITS-1:0] sv_wdat_ready_i,
  input  logic      [UNITS-1:0] sv_wrsp_valid_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  mem_wrsp_t             sv_wrsp_i,
  output logic                  mbsyn_sv_req_valid_o,
  output mem_req_t              mbsyn_sv_req_o,
  output logic                  mbsyn_sv_rsp_ready_o,
  output logic                  mbsyn_sv_wreq_valid_o,
  output mem_req_t              mbsyn_sv_wreq_o,
  output logic                  mbsyn_sv_wdat_valid_o,
  output mem_wdat_t             mbsyn_sv_wdat_o,
  output logic                  mbsyn_sv_wrsp_ready_o,
  output logic                  cabad_sv_req_valid_o,
  output mem_req_t              cabad_sv_req_o,
  output logic                  cabad_sv_rsp_ready_o,
  output logic                  cabad_sv_wreq_valid_o,
  output mem_req_t              cabad_sv_wreq_o,
  output logic                  cabad_sv_wdat_valid_o,
  output mem_wdat_t             cabad_sv_wdat_o,
  output logic                  cabad_sv_wrsp_ready_o,

  // Bit reader
  input  logic           br_valid_i,
  input  br_view_t       br_view_i,
  output logic           br_take_o,
  output logic     [5:0] br_count_o,

  // Coefficient buffer write side
  output logic     coef_wr_valid_o,
  input  logic     coef_wr_ready_i,
  output coef_wr_t coef_wr_o,
  output logic     coef_commit_o,
  output logic     coef_discard_o,

  // Above neighbours
  output logic         above_start_valid_o,
  output above_start_t above_start_o,
  input  logic         above_valid_i,
  output logic         above_ready_o,
  input  above_win_t   above_i,

  // Records to the motion-vector predictor
  output logic       syn_valid_o,
  input  logic       syn_ready_i,
  output mb_syn_t    syn_o,
  output above_win_t syn_above_o,
  output syn_edge_t  syn_edge_o,
  output slice_hdr_t syn_hdr_o,

  output logic mbsyn_busy_o,
  output logic cavlc_busy_o,
  output logic cabad_idle_o
);

  logic           mbsyn_stop;
  logic           br_valid;
  br_view_t       br_view;
  logic           br_take;
  logic     [5:0] br_count;
  logic           mbsyn_busy;
  logic           cavlc_busy;
  logic           cabad_idle;

  assign mbsyn_stop   = stop_i;
  assign br_valid     = br_valid_i;
  assign br_view      = br_view_i;
  assign br_take_o    = br_take;
  assign br_count_o   = br_count;
  assign mbsyn_busy_o = mbsyn_busy;
  assign cavlc_busy_o = cavlc_busy;
  assign cabad_idle_o = cabad_idle;

  // ==========================================================================
  // Syntax decoder
  // ==========================================================================

  logic             mbsyn_take;
  logic       [5:0] mbsyn_count;
  logic             se_req_valid;
  logic             se_req_ready;
  se_req_t          se_req;
  logic             se_ahead;
  logic       [1:0] se_prev;
  logic             se_drop;
  logic             se_rsp_valid;
  se_rsp_t          se_rsp;
  logic             res_req_valid;
  cavlc_nb_t        res_nb;
  logic             res_req_ready;
  cavlc_req_t       res_req;
  logic             res_rsp_valid;
  cavlc_rsp_t       res_rsp;
  logic             pcm_wr_valid;
  logic             pcm_wr_ready;
  coef_wr_t         pcm_wr;
  /* verilator lint_off UNUSEDSIGNAL */
  slice_hdr_t       cur_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             coef_room;
  logic             cabad_coef_busy;

  // A macroblock is committed only once the CAVLC writer and the CABAD
  // coefficient output have drained, because the last block of either is
  // still written after its answer
  assign coef_room = coef_wr_ready_i && !cavlc_busy && !cabad_coef_busy;

  hv_mbsyn u_mbsyn (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .switch_n_i         (switch_n_i),
    .work_base_i        (work_base_i),
    .stop_i             (mbsyn_stop),
    .hold_i             (hold_i),
    .ctx_i              (ctx_i),
    .slice_valid_i      (slice_valid_i),
    .slice_ready_o      (slice_ready_o),
    .slice_i            (slice_i),
    .pic_start_o        (pic_start_o),
    .slice_end_o        (slice_end_o),
    .slice_err_o        (slice_err_o),
    .slice_last_mb_o    (slice_last_mb_o),
    .err_valid_o        (err_valid_o),
    .err_o              (err_o),
    .job_end_i          (job_end_i),
    .sp_valid_o         (sp_valid_o),
    .sp_kind_o          (sp_kind_o),
    .sp_ack_i           (sp_ack_i),
    .sp_yield_i         (sp_yield_i),
    .parked_o           (parked_o),
    .end_held_o         (end_held_o),
    .save_req_i         (mbsyn_save_req_i),
    .save_done_o        (mbsyn_save_done_o),
    .restore_req_i      (mbsyn_restore_req_i),
    .restore_done_o     (mbsyn_restore_done_o),
    .resume_tag_valid_i (resume_tag_valid_i),
    .resume_tag_i       (resume_tag_i),
    .cur_hdr_o          (cur_hdr),
    .sv_req_valid_o     (mbsyn_sv_req_valid_o),
    .sv_req_ready_i     (sv_req_ready_i[U_MBSYN]),
    .sv_req_o           (mbsyn_sv_req_o),
    .sv_rsp_valid_i     (sv_rsp_valid_i[U_MBSYN]),
    .sv_rsp_ready_o     (mbsyn_sv_rsp_ready_o),
    .sv_rsp_i           (sv_rsp_i),
    .sv_wreq_valid_o    (mbsyn_sv_wreq_valid_o),
    .sv_wreq_ready_i    (sv_wreq_ready_i[U_MBSYN]),
    .sv_wreq_o          (mbsyn_sv_wreq_o),
    .sv_wdat_valid_o    (mbsyn_sv_wdat_valid_o),
    .sv_wdat_ready_i    (sv_wdat_ready_i[U_MBSYN]),
    .sv_wdat_o          (mbsyn_sv_wdat_o),
    .sv_wrsp_valid_i    (sv_wrsp_valid_i[U_MBSYN]),
    .sv_wrsp_ready_o    (mbsyn_sv_wrsp_ready_o),
    .sv_wrsp_i          (sv_wrsp_i),
    .br_valid_i         (br_valid),
    .br_view_i          (br_view),
    .br_take_o          (mbsyn_take),
    .br_count_o         (mbsyn_count),
    .se_req_valid_o     (se_req_valid),
    .se_req_ready_i     (se_req_ready),
    .se_req_o           (se_req),
    .se_ahead_o         (se_ahead),
    .se_prev_o          (se_prev),
    .se_drop_o          (se_drop),
    .se_rsp_valid_i     (se_rsp_valid),
    .se_rsp_i           (se_rsp),
    .res_req_valid_o    (res_req_valid),
    .res_req_ready_i    (res_req_ready),
    .res_req_o          (res_req),
    .res_nb_o           (res_nb),
    .res_rsp_valid_i    (res_rsp_valid),
    .res_rsp_i          (res_rsp),
    .pcm_wr_valid_o     (pcm_wr_valid),
    .pcm_wr_ready_i     (pcm_wr_ready),
    .pcm_wr_o           (pcm_wr),
    .coef_room_i        (coef_room),
    .coef_commit_o      (coef_commit_o),
    .coef_discard_o     (coef_discard_o),
    .above_start_valid_o(above_start_valid_o),
    .above_start_o      (above_start_o),
    .above_valid_i      (above_valid_i),
    .above_ready_o      (above_ready_o),
    .above_i            (above_i),
    .syn_valid_o        (syn_valid_o),
    .syn_ready_i        (syn_ready_i),
    .syn_o              (syn_o),
    .syn_above_o        (syn_above_o),
    .syn_edge_o         (syn_edge_o),
    .syn_hdr_o          (syn_hdr_o),
    .busy_o             (mbsyn_busy)
  );

  // CAVLC residual decoder
  logic           cavlc_take;
  logic     [5:0] cavlc_count;
  logic           cavlc_wr_valid;
  logic           cavlc_wr_ready;
  coef_wr_t       cavlc_wr;

  hv_cavlc u_cavlc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (mbsyn_stop),
    .res_req_valid_i(res_req_valid),
    .res_req_ready_o(res_req_ready),
    .res_req_i      (res_req),
    .res_req_prev_i (res_nb.prev),
    .res_req_ok_i   (res_nb.ok),
    .res_req_tc_a_i (res_nb.tc_a),
    .res_req_tc_b_i (res_nb.tc_b),
    .res_rsp_valid_o(res_rsp_valid),
    .res_rsp_o      (res_rsp),
    .br_valid_i     (br_valid),
    .br_view_i      (br_view),
    .br_take_o      (cavlc_take),
    .br_count_o     (cavlc_count),
    .coef_wr_valid_o(cavlc_wr_valid),
    .coef_wr_ready_i(cavlc_wr_ready),
    .coef_wr_o      (cavlc_wr),
    .busy_o         (cavlc_busy)
  );

  // CABAD
  logic           cabad_take;
  logic     [5:0] cabad_count;
  logic           cabad_wr_valid;
  logic           cabad_wr_ready;
  coef_wr_t       cabad_wr;

  hv_cabad u_cabad (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (mbsyn_stop),
    .se_req_valid_i (se_req_valid),
    .se_req_ready_o (se_req_ready),
    .se_req_i       (se_req),
    .se_req_ahead_i (se_ahead),
    .se_req_prev_i  (se_prev),
    .se_drop_i      (se_drop),
    .se_rsp_valid_o (se_rsp_valid),
    .se_rsp_o       (se_rsp),
    .br_valid_i     (br_valid),
    .br_view_i      (br_view),
    .br_take_o      (cabad_take),
    .br_count_o     (cabad_count),
    .coef_wr_valid_o(cabad_wr_valid),
    .coef_wr_ready_i(cabad_wr_ready),
    .coef_wr_o      (cabad_wr),
    .coef_busy_o    (cabad_coef_busy),
    .save_req_i     (cabad_save_req_i),
    .save_done_o    (cabad_save_done_o),
    .restore_req_i  (cabad_restore_req_i),
    .restore_done_o (cabad_restore_done_o),
    .save_base_i    (work_base_i + AXI_ADDR_W'(WK_SAVE_E)),
    .save_ctx_i     (ctx_i),
    .restore_init_i ({cur_hdr.slice_type, cur_hdr.cabac_init_idc, cur_hdr.slice_qp}),
    .sv_req_valid_o (cabad_sv_req_valid_o),
    .sv_req_ready_i (sv_req_ready_i[U_CABAD]),
    .sv_req_o       (cabad_sv_req_o),
    .sv_rsp_valid_i (sv_rsp_valid_i[U_CABAD]),
    .sv_rsp_ready_o (cabad_sv_rsp_ready_o),
    .sv_rsp_i       (sv_rsp_i),
    .sv_wreq_valid_o(cabad_sv_wreq_valid_o),
    .sv_wreq_ready_i(sv_wreq_ready_i[U_CABAD]),
    .sv_wreq_o      (cabad_sv_wreq_o),
    .sv_wdat_valid_o(cabad_sv_wdat_valid_o),
    .sv_wdat_ready_i(sv_wdat_ready_i[U_CABAD]),
    .sv_wdat_o      (cabad_sv_wdat_o),
    .sv_wrsp_valid_i(sv_wrsp_valid_i[U_CABAD]),
    .sv_wrsp_ready_o(cabad_sv_wrsp_ready_o),
    .sv_wrsp_i      (sv_wrsp_i),
    .idle_o         (cabad_idle)
  );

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

  assign cur_tag_o      = cur_hdr.sp_tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_one_take, $onehot0({mbsyn_take, cavlc_take, cabad_take}))
  `HV_ASSERT(a_one_writer, $onehot0({cavlc_wr_valid, cabad_wr_valid, pcm_wr_valid}))

endmodule
