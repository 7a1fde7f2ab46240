// ============================================================================
// hv_mbsyn.sv : macroblock layer syntax decoder
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration and control
  input logic [           7:0] switch_n_i,
  input logic [AXI_ADDR_W-1:0] work_base_i,
  input logic                  stop_i,
  input logic                  hold_i,
  input logic [     CTX_W-1:0] ctx_i,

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

  // Save and restore
  input  logic                      save_req_i,
  output logic                      save_done_o,
  input  logic                      restore_req_i,
  output logic                      restore_done_o,
  input  logic                      resume_tag_valid_i,
  input  logic       [SP_TAG_W-1:0] resume_tag_i,
  output slice_hdr_t                cur_hdr_o,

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

  // Bit reader
  input  logic           br_valid_i,
  input  br_view_t       br_view_i,
  output logic           br_take_o,
  output logic     [5:0] br_count_o,

  // CABAD
  output logic          se_req_valid_o,
  input  logic          se_req_ready_i,
  output se_req_t       se_req_o,
  output logic          se_ahead_o,
  output logic    [1:0] se_prev_o,
  output logic          se_drop_o,
  input  logic          se_rsp_valid_i,
  input  se_rsp_t       se_rsp_i,

  // CAVLC residual
  output logic       res_req_valid_o,
  input  logic       res_req_ready_i,
  output cavlc_req_t res_req_o,
  output cavlc_nb_t  res_nb_o,
  input  logic       res_rsp_valid_i,
  input  cavlc_rsp_t res_rsp_i,

  // I_PCM samples and coefficient slots
  output logic     pcm_wr_valid_o,
  input  logic     pcm_wr_ready_i,
  output coef_wr_t pcm_wr_o,
  input  logic     coef_room_i,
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

  output logic busy_o
);


  // ==========================================================================
  // Sequencer
  // ==========================================================================

  slice_hdr_t              hdr;
  logic        [MBX_W-1:0] mb_x;
  logic        [MBY_W-1:0] mb_y;
  logic                    first_in_pic;
  logic                    last_in_pic;
  logic                    first_in_slice;
  logic                    row_end;
  logic                    conceal_now;
  syn_edge_t               left;
  above_win_t              above;
  logic        [ QP_W-1:0] qp_pred;
  logic                    qpd_inc;
  logic                    mb_clear;
  logic                    mb_start;
  logic                    emit_mb;
  logic                    emit_marker;
  rec_kind_e               marker_kind;
  above_win_t              out_above;
  logic                    syn_valid_q;
  mbsyn_save_t             save_now;
  mbsyn_save_t             save_back;
  logic                    save_go;
  logic                    restore_go;
  logic                    sv_idle;
  logic                    sv_write_done;
  logic                    sv_read_done;
  slice_req_e              slice_req;
  elem_req_t               mb_req;
  elem_rsp_t               rsp;
  elem_rsp_t               mb_rsp;
  logic                    req_need;
  logic                    req_taken;
  logic        [      1:0] skip_inc;
  logic                    mb_done;
  logic                    mb_fail;
  logic        [      3:0] mb_fail_bit;
  logic                    mb_busy;
  logic        [ QP_W-1:0] mb_qp;
  logic                    mb_qpd_nz;
  mb_syn_t                 rec;
  syn_edge_t               bottom;
  syn_edge_t               right;

  hv_mbsyn_seq u_seq (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .switch_n_i         (switch_n_i),
    .stop_i             (stop_i),
    .hold_i             (hold_i),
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
    .save_req_i         (save_req_i),
    .save_done_o        (save_done_o),
    .restore_req_i      (restore_req_i),
    .restore_done_o     (restore_done_o),
    .resume_tag_valid_i (resume_tag_valid_i),
    .resume_tag_i       (resume_tag_i),
    .save_go_o          (save_go),
    .restore_go_o       (restore_go),
    .save_now_o         (save_now),
    .save_back_i        (save_back),
    .sv_idle_i          (sv_idle),
    .sv_write_done_i    (sv_write_done),
    .sv_read_done_i     (sv_read_done),
    .br_valid_i         (br_valid_i),
    .br_overrun_i       (br_view_i.overrun),
    .br_more_data_i     (br_view_i.more_data),
    .slice_req_o        (slice_req),
    .req_need_i         (req_need),
    .rsp_i              (rsp),
    .hdr_o              (hdr),
    .mb_x_o             (mb_x),
    .mb_y_o             (mb_y),
    .first_in_pic_o     (first_in_pic),
    .last_in_pic_o      (last_in_pic),
    .first_in_slice_o   (first_in_slice),
    .row_end_o          (row_end),
    .conceal_o          (conceal_now),
    .left_o             (left),
    .above_o            (above),
    .qp_pred_o          (qp_pred),
    .qpd_inc_o          (qpd_inc),
    .mb_clear_o         (mb_clear),
    .mb_start_o         (mb_start),
    .mb_done_i          (mb_done),
    .mb_fail_i          (mb_fail),
    .mb_fail_bit_i      (mb_fail_bit),
    .mb_busy_i          (mb_busy),
    .mb_qp_i            (mb_qp),
    .mb_qpd_nz_i        (mb_qpd_nz),
    .right_i            (right),
    .emit_mb_o          (emit_mb),
    .emit_marker_o      (emit_marker),
    .marker_kind_o      (marker_kind),
    .out_above_o        (out_above),
    .syn_valid_i        (syn_valid_q),
    .syn_ready_i        (syn_ready_i),
    .coef_room_i        (coef_room_i),
    .coef_commit_o      (coef_commit_o),
    .coef_discard_o     (coef_discard_o),
    .above_start_valid_o(above_start_valid_o),
    .above_start_o      (above_start_o),
    .above_valid_i      (above_valid_i),
    .above_ready_o      (above_ready_o),
    .above_i            (above_i),
    .busy_o             (busy_o)
  );

  assign cur_hdr_o = hdr;

  // ==========================================================================
  // Element transport
  // ==========================================================================


  hv_mbsyn_elem u_elem (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stop_i        (stop_i),
    .slice_req_i   (slice_req),
    .slice_type_i  (hdr.slice_type),
    .cabac_i       (hdr.cabac),
    .init_idc_i    (hdr.cabac_init_idc),
    .slice_qp_i    (hdr.slice_qp),
    .bit_ofs_i     (br_view_i.bit_ofs),
    .skip_inc_i    (skip_inc),
    .mb_req_i      (mb_req),
    .drop_i        (mb_fail),
    .need_o        (req_need),
    .taken_o       (req_taken),
    .rsp_o         (rsp),
    .mb_rsp_o      (mb_rsp),
    .br_valid_i    (br_valid_i),
    .br_bits_i     (br_view_i.bits),
    .br_at_end_i   (br_view_i.at_end),
    .br_overrun_i  (br_view_i.overrun),
    .br_take_o     (br_take_o),
    .br_count_o    (br_count_o),
    .se_req_valid_o(se_req_valid_o),
    .se_req_ready_i(se_req_ready_i),
    .se_kind_o     (se_req_o.kind),
    .se_inc_o      (se_req_o.ctx_inc),
    .se_aux_o      (se_req_o.aux),
    .se_ahead_o    (se_ahead_o),
    .se_prev_o     (se_prev_o),
    .se_rsp_valid_i(se_rsp_valid_i),
    .se_value_i    (se_rsp_i.value),
    .se_err_i      (se_rsp_i.err)
  );

  assign se_req_o.is_cb = 1'b0;
  assign se_drop_o      = mb_fail;

  // ==========================================================================
  // Macroblock layer
  // ==========================================================================

  hv_mbsyn_mb u_mb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .stop_i          (stop_i),
    .hdr_i           (hdr),
    .mb_x_i          (mb_x),
    .mb_y_i          (mb_y),
    .first_in_pic_i  (first_in_pic),
    .last_in_pic_i   (last_in_pic),
    .first_in_slice_i(first_in_slice),
    .row_end_i       (row_end),
    .conceal_i       (conceal_now),
    .left_i          (left),
    .above_i         (above),
    .qp_pred_i       (qp_pred),
    .qpd_inc_i       (qpd_inc),
    .clear_i         (mb_clear),
    .start_i         (mb_start),

    .done_o         (mb_done),
    .fail_o         (mb_fail),
    .fail_bit_o     (mb_fail_bit),
    .busy_o         (mb_busy),
    .req_o          (mb_req),
    .taken_i        (req_taken),
    .rsp_i          (mb_rsp),
    .bit_ofs_i      (br_view_i.bit_ofs),
    .res_cat_o      (se_req_o.cat),
    .res_base_o     (se_req_o.coef_base),
    .res_max_o      (se_req_o.max_coeff),
    .se_rsp_i       (se_rsp_i),
    .skip_inc_o     (skip_inc),
    .res_req_valid_o(res_req_valid_o),
    .res_req_ready_i(res_req_ready_i),
    .res_req_o      (res_req_o),
    .res_nb_o       (res_nb_o),
    .res_rsp_valid_i(res_rsp_valid_i),
    .res_rsp_i      (res_rsp_i),
    .pcm_wr_valid_o (pcm_wr_valid_o),
    .pcm_wr_ready_i (pcm_wr_ready_i),
    .pcm_wr_o       (pcm_wr_o),
    .qp_o           (mb_qp),
    .qpd_nz_o       (mb_qpd_nz),
    .rec_o          (rec),
    .bottom_o       (bottom),
    .right_o        (right)
  );

  // ==========================================================================
  // Output register
  // ==========================================================================

  hv_mbsyn_out u_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .emit_mb_i    (emit_mb),
    .emit_marker_i(emit_marker),
    .marker_kind_i(marker_kind),
    .rec_i        (rec),
    .above_i      (out_above),
    .edge_i       (bottom),
    .hdr_i        (hdr),
    .mb_x_i       (mb_x),
    .mb_y_i       (mb_y),
    .syn_valid_o  (syn_valid_q),
    .syn_ready_i  (syn_ready_i),
    .syn_o        (syn_o),
    .syn_above_o  (syn_above_o),
    .syn_edge_o   (syn_edge_o),
    .syn_hdr_o    (syn_hdr_o)
  );

  assign syn_valid_o = syn_valid_q;

  // ==========================================================================
  // Save record transfer
  // ==========================================================================

  localparam logic [23:0] SAVE_OFS = WK_SAVE_E + 24'h80;

  // The MVP record starts at WK_SAVE_E + 0x200
  if (SYN_SAVE_BEATS * AXI_DATA_W / 8 > 32'h180) begin : g_save_size
    $error("hv_mbsyn: the save record runs into the MVP record");
  end

  hv_estage_save #(
    .T    (mbsyn_save_t),
    .BEATS(SYN_SAVE_BEATS)
  ) u_save (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_i          (ctx_i),
    .addr_i         (work_base_i + AXI_ADDR_W'(SAVE_OFS)),
    .save_go_i      (save_go),
    .restore_go_i   (restore_go),
    .restore_drop_i (!restore_req_i),
    .save_i         (save_now),
    .save_o         (save_back),
    .idle_o         (sv_idle),
    .write_done_o   (sv_write_done),
    .read_done_o    (sv_read_done),
    .sv_req_valid_o (sv_req_valid_o),
    .sv_req_ready_i (sv_req_ready_i),
    .sv_req_o       (sv_req_o),
    .sv_rsp_valid_i (sv_rsp_valid_i),
    .sv_rsp_ready_o (sv_rsp_ready_o),
    .sv_rsp_i       (sv_rsp_i),
    .sv_wreq_valid_o(sv_wreq_valid_o),
    .sv_wreq_ready_i(sv_wreq_ready_i),
    .sv_wreq_o      (sv_wreq_o),
    .sv_wdat_valid_o(sv_wdat_valid_o),
    .sv_wdat_ready_i(sv_wdat_ready_i),
    .sv_wdat_o      (sv_wdat_o),
    .sv_wrsp_valid_i(sv_wrsp_valid_i),
    .sv_wrsp_ready_o(sv_wrsp_ready_o),
    .sv_wrsp_i      (sv_wrsp_i)
  );

  // A cut unit is found from the overrun flag after the take
  logic unused_view;
  assign unused_view = ^br_view_i.bits_left;

  // ==========================================================================
  // Assertions
  // ==========================================================================


  `HV_ASSERT_HANDSHAKE(a_syn, syn_valid_o, syn_ready_i, syn_o)
`ifndef SYNTHESIS
  // A request that waits for the CABAD stays offered and unchanged. A stop
  // may withdraw it, and so may the drop of a failed macroblock from the
  // cycle after the drop.
  logic se_wait;

  assign se_wait = se_req_valid_o && !se_req_ready_i && !se_drop_o;

  `HV_ASSERT(a_se_req_hold, se_wait |=> (se_req_valid_o || stop_i))
  `HV_ASSERT(a_se_req_stable, se_wait |=> ($stable(se_req_o) || stop_i))
`endif
  `HV_ASSERT(a_one_requester, !(se_req_valid_o && res_req_valid_o))

endmodule
