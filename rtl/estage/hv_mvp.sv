// ============================================================================
// hv_mvp.sv : motion vectors, boundary strengths and macroblock records
// ============================================================================

`include "hv_assert.svh"

module hv_mvp
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Context and windows
  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] work_base_i,
  input logic [AXI_ADDR_W-1:0] frame_base_i,
  input logic [    PAGE_W-1:0] slot_stride_i,

  // Records from the syntax decoder
  input  logic       syn_valid_i,
  output logic       syn_ready_o,
  input  mb_syn_t    syn_i,
  input  above_win_t syn_above_i,
  input  syn_edge_t  syn_edge_i,
  input  slice_hdr_t syn_hdr_i,
  input  logic       pic_start_i,

  // Reference list entries of the next slice
  input logic       ref_valid_i,
  input ref_entry_t ref_i,
  input slice_hdr_t ref_hdr_i,

  // Above neighbours for the syntax decoder, held while E restores
  input  logic         hold_i,
  input  logic         above_start_valid_i,
  input  above_start_t above_start_i,
  output logic         above_valid_o,
  input  logic         above_ready_i,
  output above_win_t   above_o,

  // Macroblock records to R
  output logic    mb_valid_o,
  input  logic    mb_ready_i,
  output mb_rec_t mb_o,

  // Save and restore
  input  logic                save_req_i,
  output logic                save_done_o,
  input  logic                restore_req_i,
  output logic                restore_done_o,
  input  logic                resume_tag_valid_i,
  input  logic [SP_TAG_W-1:0] resume_tag_i,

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

  // Above-row and co-located motion traffic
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

  // Direct macroblocks without their co-located motion: one still waiting,
  // and one cut short by the stop
  output logic col_wait_o,
  output logic col_cut_o,

  output logic busy_o,
  output logic work_busy_o,
  output logic rec_busy_o
);

  typedef enum logic [2:0] {
    MS_IDLE,
    MS_DIRECT,
    MS_PART,
    MS_WEIGHT,
    MS_BS,
    MS_OUT,
    MS_SAVE,
    MS_RESTORE
  } state_e;

  // ==========================================================================
  // Active reference lists and the concealment source
  // ==========================================================================

  ref_list_t [         1:0] active_q;
  logic      [SP_TAG_W-1:0] active_tag_q;
  logic                     active_set_q;
  logic                     active_recent_q;
  logic      [  SLOT_W-1:0] active_recent_slot_q;
  logic                     accept;
  logic      [MBADDR_W-1:0] accept_addr;
  logic                     take;
  logic                     take_conceal;
  logic                     pic_fresh_q;
  logic                     decoded;
  logic                     source_q;
  logic      [  SLOT_W-1:0] source_slot_q;
  logic                     use_source;
  logic                     conceal_copy;
  logic      [  SLOT_W-1:0] conceal_slot;

  // Concealed macroblocks copy from RefPicList0[0] of the slice of the last
  // decoded macroblock before them, else from the DPB's most recent
  // reference. Those in front of the first decoded macroblock of their
  // picture take the most recent reference as the model does, because no
  // slice precedes them in that picture.
  assign use_source   = source_q && !pic_fresh_q;
  assign conceal_copy = use_source || active_recent_q;
  assign conceal_slot = use_source ? source_slot_q : active_recent_slot_q;

  // ==========================================================================
  // State
  // ==========================================================================

  // Records and headers carry fields for other units
  /* verilator lint_off UNUSEDSIGNAL */
  mb_syn_t                                                  syn_q;
  slice_hdr_t                                               hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */

  state_e                                                   state_q;
  above_win_t                                               win_q;
  syn_edge_t                                                sedge_q;
  mvp_edge_t                                                left_q;
  list_edge_t                                               left_l1_q;
  mv_t         [           1:0][        15:0]               mv_q;
  logic        [           1:0][         3:0]               pf_q;
  logic        [           1:0][         3:0][REFIDX_W-1:0] ref_q;
  logic        [          15:0]                             done_q;
  logic        [           1:0]                             part_idx_q;
  logic        [           1:0]                             sub_idx_q;
  logic        [  MBADDR_W-1:0]                             next_addr_q;
  logic        [  MBADDR_W-1:0]                             mb_addr_q;
  logic        [AXI_ADDR_W-1:0]                             col_base_q;
  logic signed [           3:0][WEIGHT_W-1:0]               w1_q;
  logic                                                     weight_start_q;

  logic                                                     out_valid_q;
  mb_rec_t                                                  out_q;

  logic                                                     is_mb;
  logic                                                     p_inter;
  logic                                                     b_inter;
  logic                                                     inter;
  logic                                                     conceal;
  logic                                                     skip;
  logic                                                     direct16;
  logic                                                     implicit;

  assign is_mb    = (syn_q.hdr.kind == REC_MB);
  assign p_inter  = (syn_q.mbc == MBC_P) || (syn_q.mbc == MBC_P_SKIP);
  assign b_inter  = (syn_q.mbc == MBC_B) || (syn_q.mbc == MBC_B_SKIP);
  assign inter    = p_inter || b_inter;
  assign conceal  = (syn_q.mbc == MBC_CONCEAL);
  assign skip     = (syn_q.mbc == MBC_P_SKIP);
  assign direct16 = b_inter && (syn_q.direct16 || syn_q.mbc == MBC_B_SKIP);
  assign implicit = b_inter && (hdr_q.wp_mode == WP_IMPLICIT);

  // ==========================================================================
  // Neighbour macroblocks, list 1 from the records taken with the window
  // ==========================================================================

  logic      l1_hit;
  above_l1_t l1_above;
  above_l1_t l1_found;

  assign l1_above = l1_hit ? l1_found : '0;

  // ==========================================================================
  // Partition walk
  // ==========================================================================

  part_e                  part_eff;
  sub_part_e              sub_eff;
  /* verilator lint_off UNUSEDSIGNAL */
  part_geom_t             geom;
  logic       [ 3:0]      part_blk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   setup;
  logic       [ 1:0][5:0] direct_setup_ref;
  logic                   direct_part;
  logic       [15:0]      part_mask;
  mv_t        [ 1:0]      mvp;
  mv_t        [ 1:0]      mv_new;
  logic       [ 1:0][5:0] ref_a;
  logic       [ 1:0][5:0] ref_b;
  logic       [ 1:0][5:0] ref_c;

  assign part_eff = (skip || direct16) ? PART_16X16 : syn_q.part;
  assign direct_part = direct16 || (b_inter && syn_q.part == PART_8X8 && syn_q.direct8[part_idx_q]);
  assign sub_eff = direct_part ? SUB_8X8 : syn_q.sub_part[part_idx_q];

  hv_mvp_walk u_walk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .setup_i    (setup),
    .part_i     (part_eff),
    .sub_i      (sub_eff),
    .part_idx_i (part_idx_q),
    .sub_idx_i  (sub_idx_q),
    .skip_i     (skip),
    .setup_ref_i(direct_setup_ref),
    .mvd_i      (syn_q.mvd),
    .mv_i       (mv_q),
    .ref_idx_i  (ref_q),
    .pred_i     (pf_q),
    .done_i     (done_q),
    .first_col_i(syn_q.hdr.mb_x == '0),
    .slice_id_i (syn_q.slice_id),
    .left_i     (left_q),
    .left_l1_i  (left_l1_q),
    .above_i    (win_q),
    .above_l1_i (l1_above),
    .geom_o     (geom),
    .mask_o     (part_mask),
    .blk_o      (part_blk),
    .mvp_o      (mvp),
    .mv_new_o   (mv_new),
    .ref_a_o    (ref_a),
    .ref_b_o    (ref_b),
    .ref_c_o    (ref_c)
  );

  // ==========================================================================
  // Implicit weights
  // ==========================================================================

  logic                            weight_done;
  logic signed [3:0][WEIGHT_W-1:0] weight_w1;

  hv_mvp_weight u_weight (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (weight_start_q),
    .pred_i   (pf_q),
    .ref_idx_i(ref_q),
    .list0_i  (active_q[0]),
    .list1_i  (active_q[1]),
    .cur_poc_i(hdr_q.cur_poc),
    .done_o   (weight_done),
    .w1_o     (weight_w1)
  );

  // ==========================================================================
  // Boundary strengths and records
  // ==========================================================================

  logic                          bs_run;
  logic                          bs_outer;
  logic                          bs_done;
  mb_rec_t                       rec;
  list_edge_t                    bottom_l1;
  mvp_edge_t                     right;
  list_edge_t                    right_l1;
  edge_t                         above_rec;
  logic       [8*AXI_DATA_W-1:0] col_data;

  assign bs_run = (state_q == MS_BS);

  hv_mvp_out u_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .syn_i         (syn_q),
    .edge_i        (sedge_q),
    .hdr_i         (hdr_q),
    .is_mb_i       (is_mb),
    .inter_i       (inter),
    .conceal_i     (conceal),
    .implicit_i    (implicit),
    .pred_i        (pf_q),
    .ref_idx_i     (ref_q),
    .mv_i          (mv_q),
    .w1_i          (w1_q),
    .lists_i       (active_q),
    .conceal_copy_i(conceal_copy),
    .conceal_slot_i(conceal_slot),
    .left_i        (left_q),
    .left_l1_i     (left_l1_q),
    .top_valid_i   (win_q.b_valid),
    .top_i         (win_q.b.mvp),
    .top_l1_i      (l1_above.b),
    .bs_run_i      (bs_run),
    .bs_clear_i    (conceal),
    .bs_outer_o    (bs_outer),
    .bs_done_o     (bs_done),
    .rec_o         (rec),
    .above_o       (above_rec),
    .bottom_l1_o   (bottom_l1),
    .right_o       (right),
    .right_l1_o    (right_l1),
    .col_o         (col_data)
  );

  // ==========================================================================
  // Memory traffic
  // ==========================================================================

  logic                         aw_valid;
  logic                         aw_ready;
  logic                         cw_valid;
  logic                         cw_ready;
  logic                         mem_idle;
  // Read by the syntax decoder bench in its watchdog report
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         writes_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         mem_work_idle;
  logic                         set_issued;
  logic        [  MBADDR_W-1:0] set_issued_addr;
  above_keep_t                  keep_now;
  above_keep_t                  keep_back;
  logic        [AXI_ADDR_W-1:0] col_addr;

  assign col_addr = col_base_q + AXI_ADDR_W'({mb_addr_q, 7'd0});

  // After a budget stop a record leaves without its motion writes, whose
  // queue can wait for write responses. The stopped picture decodes no row
  // below, and its co-located motion is that of a damaged reference.
  logic out_writes;

  assign out_writes = is_mb && !stop_i;
  assign aw_valid = (state_q == MS_OUT) && out_writes && !(out_valid_q && !mb_ready_i) && cw_ready;
  assign cw_valid = (state_q == MS_OUT) && out_writes && !(out_valid_q && !mb_ready_i) && aw_ready;

  // ==========================================================================
  // Co-located motion and direct prediction
  // ==========================================================================

  logic       [  MBADDR_W-1:0]                     pic_mbs;
  logic                                            direct_need;
  logic                                            direct_start;
  logic                                            direct_done;
  logic                                            direct_cut;
  logic                                            direct_waiting;
  logic                                            cut_q;
  mv_t        [           1:0][15:0]               direct_mv;
  logic       [           1:0][ 3:0]               direct_pf;
  logic       [           1:0][ 3:0][REFIDX_W-1:0] direct_ref;
  logic                                            cl_load;
  logic       [    SLOT_W-1:0]                     cl_slot;
  logic                                            next_valid;
  logic       [    SLOT_W-1:0]                     next_slot;
  logic       [  MBADDR_W-1:0]                     cl_mb;
  logic       [AXI_ADDR_W-1:0]                     cl_addr;
  col_state_e                                      cl_state;
  col_mb_t                                         cl_data;

  assign pic_mbs = MBADDR_W'(hdr_q.width_mbs) * MBADDR_W'(hdr_q.height_mbs);
  assign direct_need = (syn_i.hdr.kind == REC_MB)
                    && (syn_i.mbc == MBC_B_SKIP || (syn_i.mbc == MBC_B
                        && (syn_i.direct16 || (syn_i.part == PART_8X8 && syn_i.direct8 != '0))));
  assign direct_start = accept && direct_need;

  hv_mvp_direct u_direct (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_i       (stop_i),
    .frame_base_i (frame_base_i),
    .slot_stride_i(slot_stride_i),
    .pic_mbs_i    (pic_mbs),
    .spatial_i    (hdr_q.direct_spatial),
    .inference_i  (hdr_q.direct_8x8_inference),
    .cur_poc_i    (hdr_q.cur_poc),
    .list0_i      (active_q[0]),
    .col_ref_i    (active_q[1][0]),
    .take_i       (accept),
    .take_b_i     (syn_i.hdr.kind == REC_MB && syn_hdr_i.slice_type == SLICE_B),
    .take_mb_i    (accept_addr),
    .start_i      (direct_start),
    .mb_i         (mb_addr_q),
    .done_o       (direct_done),
    .cut_o        (direct_cut),
    .waiting_o    (direct_waiting),
    .setup_o      (setup),
    .setup_ref_o  (direct_setup_ref),
    .mv_o         (direct_mv),
    .pred_o       (direct_pf),
    .ref_idx_o    (direct_ref),
    .ref_a_i      (ref_a),
    .ref_b_i      (ref_b),
    .ref_c_i      (ref_c),
    .mvp_i        (mvp),
    .cl_load_o    (cl_load),
    .cl_mb_o      (cl_mb),
    .cl_addr_o    (cl_addr),
    .cl_slot_o    (cl_slot),
    .next_valid_i (next_valid),
    .next_mb_i    (ref_hdr_i.first_mb),
    .next_slot_i  (next_slot),
    .next_width_i (ref_hdr_i.width_mbs),
    .next_height_i(ref_hdr_i.height_mbs),
    .cl_state_i   (cl_state),
    .cl_data_i    (cl_data)
  );

  // Cut macroblocks of a stopped job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= 1'b0;
    end else begin
      cut_q <= stop_i && (cut_q || direct_cut);
    end
  end

  // The front end holds the picture end while a direct macroblock waits, and
  // takes the picture as damaged after a cut
  assign col_wait_o = (syn_valid_i && direct_need) || (state_q == MS_DIRECT && direct_waiting);
  assign col_cut_o  = cut_q;

  hv_mvp_mem u_mem (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop_i           (stop_i),
    .ctx_i            (ctx_i),
    .work_base_i      (work_base_i),
    .pic_start_i      (pic_start_i),
    .hold_i           (hold_i),
    .start_valid_i    (above_start_valid_i),
    .start_i          (above_start_i),
    .win_valid_o      (above_valid_o),
    .win_ready_i      (above_ready_i),
    .win_o            (above_o),
    .l1_addr_i        (mb_addr_q),
    .l1_hit_o         (l1_hit),
    .l1_o             (l1_found),
    .aw_valid_i       (aw_valid),
    .aw_ready_o       (aw_ready),
    .aw_addr_i        (mb_addr_q),
    .aw_x_i           (syn_q.hdr.mb_x),
    .aw_data_i        (above_rec),
    .aw_l1_i          (bottom_l1),
    .cw_valid_i       (cw_valid),
    .cw_ready_o       (cw_ready),
    .cw_addr_i        (col_addr),
    .cw_slot_i        (hdr_q.cur_slot),
    .cw_data_i        (col_data),
    .cl_load_i        (cl_load),
    .cl_mb_i          (cl_mb),
    .cl_addr_i        (cl_addr),
    .cl_slot_i        (cl_slot),
    .cl_state_o       (cl_state),
    .cl_data_o        (cl_data),
    .set_issued_i     (set_issued),
    .set_issued_addr_i(set_issued_addr),
    .resume_addr_i    (next_addr_q),
    .keep_o           (keep_now),
    .keep_set_i       (restore_done_o),
    .keep_i           (keep_back),
    .mv_req_valid_o   (mv_req_valid_o),
    .mv_req_ready_i   (mv_req_ready_i),
    .mv_req_o         (mv_req_o),
    .mv_rsp_valid_i   (mv_rsp_valid_i),
    .mv_rsp_ready_o   (mv_rsp_ready_o),
    .mv_rsp_i         (mv_rsp_i),
    .mv_wreq_valid_o  (mv_wreq_valid_o),
    .mv_wreq_ready_i  (mv_wreq_ready_i),
    .mv_wreq_o        (mv_wreq_o),
    .mv_wdat_valid_o  (mv_wdat_valid_o),
    .mv_wdat_ready_i  (mv_wdat_ready_i),
    .mv_wdat_o        (mv_wdat_o),
    .mv_wrsp_valid_i  (mv_wrsp_valid_i),
    .mv_wrsp_ready_o  (mv_wrsp_ready_o),
    .mv_wrsp_i        (mv_wrsp_i),
    .writes_idle_o    (writes_idle),
    .idle_o           (mem_idle),
    .work_idle_o      (mem_work_idle)
  );

  // ==========================================================================
  // Save record
  // ==========================================================================

  localparam int unsigned SAVE_BEATS = ($bits(mvp_save_t) + AXI_DATA_W - 1) / AXI_DATA_W;
  localparam logic [23:0] SAVE_OFS = WK_SAVE_E + 24'h200;

  mvp_save_t save_now;
  mvp_save_t save_back;
  logic      save_go;
  logic      restore_go;
  logic      save_idle;
  logic      save_written;
  logic      save_read;

  assign keep_back = save_back.keep;
  assign save_now.keep = keep_now;
  assign save_now.left = left_q;
  assign save_now.left_l1 = left_l1_q;
  assign save_now.recent = active_recent_q;
  assign save_now.recent_slot = active_recent_slot_q;
  assign save_now.fresh = pic_fresh_q;
  assign save_now.source = source_q;
  assign save_now.source_slot = source_slot_q;
  assign save_now.refs = active_q;
  assign save_now.next_addr = next_addr_q;
  assign save_now.tag = active_tag_q;

  // The record is written once the motion writes are issued, while their
  // responses are still open. E waits for them before the switch ends.
  assign save_go = (state_q == MS_IDLE) && save_req_i && mem_work_idle && !out_valid_q && save_idle
                && !syn_valid_i;
  assign restore_go = (state_q == MS_IDLE) && restore_req_i && save_idle;
  assign save_done_o = (state_q == MS_SAVE) && save_written;
  assign restore_done_o = (state_q == MS_RESTORE) && save_read;

  hv_estage_save #(
    .T    (mvp_save_t),
    .BEATS(SAVE_BEATS)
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
    .idle_o         (save_idle),
    .write_done_o   (save_written),
    .read_done_o    (save_read),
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

  assign set_issued = restore_done_o;
  assign set_issued_addr = save_back.next_addr;

  // ==========================================================================
  // Reference lists: staged for the next slice, active for the current one
  // ==========================================================================

  assign accept = (state_q == MS_IDLE) && syn_valid_i && syn_ready_o && !save_go && !restore_go;
  assign accept_addr = MBADDR_W'(syn_i.hdr.mb_y) * MBADDR_W'(syn_hdr_i.width_mbs)
                     + MBADDR_W'(syn_i.hdr.mb_x);
  // A slice can get the entry of the slice before it, so its first
  // macroblock takes the lists even when the tag is the same. Concealed
  // records carry no first_in_slice, so a picture that starts concealed
  // takes the lists of its first slice at macroblock 0.
  assign take_conceal = (syn_i.hdr.kind == REC_MB) && (syn_i.mbc == MBC_CONCEAL);
  assign take         = accept && (!active_set_q || syn_i.hdr.sp_tag != active_tag_q ||
                                   (syn_i.hdr.kind == REC_MB && syn_i.hdr.first_in_slice) ||
                                   (take_conceal && syn_i.hdr.first_in_pic));

  assign decoded = accept && (syn_i.hdr.kind == REC_MB) && !take_conceal;

  // No macroblock of the picture decoded yet, kept over a switch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pic_fresh_q <= 1'b0;
    end else if (restore_done_o) begin
      pic_fresh_q <= save_back.fresh;
    end else if (accept && syn_i.hdr.kind == REC_MB) begin
      pic_fresh_q <= take_conceal && (syn_i.hdr.first_in_pic || pic_fresh_q);
    end
  end

  hv_mvp_lists u_lists (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctx_i             (ctx_i),
    .ref_valid_i       (ref_valid_i),
    .ref_i             (ref_i),
    .ref_hdr_i         (ref_hdr_i),
    .take_i            (take),
    .take_tag_i        (syn_i.hdr.sp_tag),
    .take_hdr_i        (syn_hdr_i),
    .decoded_i         (decoded),
    .restore_i         (restore_done_o),
    .restore_data_i    (save_back),
    .resume_tag_valid_i(resume_tag_valid_i),
    .resume_tag_i      (resume_tag_i),
    .active_o          (active_q),
    .tag_o             (active_tag_q),
    .set_o             (active_set_q),
    .recent_o          (active_recent_q),
    .recent_slot_o     (active_recent_slot_q),
    .source_o          (source_q),
    .source_slot_o     (source_slot_q),
    .next_valid_o      (next_valid),
    .next_slot_o       (next_slot)
  );


  // ==========================================================================
  // Sequencer
  // ==========================================================================

  assign syn_ready_o = (state_q == MS_IDLE) && !save_go && !restore_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= MS_IDLE;
      syn_q          <= '0;
      win_q          <= '0;
      sedge_q        <= '0;
      hdr_q          <= '0;
      left_q         <= '0;
      left_l1_q      <= '0;
      mv_q           <= '0;
      pf_q           <= '0;
      ref_q          <= '0;
      done_q         <= '0;
      part_idx_q     <= '0;
      sub_idx_q      <= '0;
      next_addr_q    <= '0;
      mb_addr_q      <= '0;
      col_base_q     <= '0;
      w1_q           <= '0;
      weight_start_q <= 1'b0;
    end else begin
      weight_start_q <= 1'b0;

      case (state_q)
        MS_IDLE: begin
          if (save_go) begin
            state_q <= MS_SAVE;
          end else if (restore_go) begin
            state_q <= MS_RESTORE;
          end else if (syn_valid_i && syn_ready_o) begin
            syn_q      <= syn_i;
            win_q      <= syn_above_i;
            sedge_q    <= syn_edge_i;
            hdr_q      <= syn_hdr_i;
            mv_q       <= '0;
            done_q     <= '0;
            part_idx_q <= '0;
            sub_idx_q  <= '0;
            w1_q       <= '0;
            mb_addr_q  <= accept_addr;
            ref_q      <= syn_i.ref_idx;
            pf_q       <= syn_i.pred_flag;
            if (syn_i.mbc == MBC_P || syn_i.mbc == MBC_P_SKIP) begin
              pf_q     <= '0;
              pf_q[0]  <= 4'hF;
              ref_q[1] <= '0;
            end
            if (syn_i.hdr.kind != REC_MB) begin
              state_q <= MS_OUT;
            end else if (syn_i.mbc == MBC_P || syn_i.mbc == MBC_P_SKIP) begin
              state_q <= MS_PART;
            end else if (direct_need) begin
              state_q <= MS_DIRECT;
            end else if (syn_i.mbc == MBC_B) begin
              state_q <= MS_PART;
            end else begin
              state_q <= MS_BS;
            end
          end
        end

        // A macroblock cut short by a stop has no direct vectors and
        // leaves as a concealed one
        MS_DIRECT: begin
          if (direct_cut) begin
            syn_q.mbc     <= MBC_CONCEAL;
            syn_q.cbf     <= '0;
            syn_q.nz_luma <= '0;
            syn_q.t8x8    <= 1'b0;
            pf_q          <= '0;
            ref_q         <= '0;
            state_q       <= MS_BS;
          end else if (direct_done) begin
            for (int k = 0; k < 4; k++) begin
              if (direct16 || syn_q.direct8[k]) begin
                for (int l = 0; l < 2; l++) begin
                  pf_q[l][k]  <= direct_pf[l][k];
                  ref_q[l][k] <= direct_ref[l][k];
                end
              end
            end
            state_q <= MS_PART;
          end
        end

        MS_PART: begin
          for (int b = 0; b < 16; b++) begin
            if (part_mask[b]) begin
              for (int l = 0; l < 2; l++) begin
                if (direct_part) begin
                  mv_q[l][b] <= direct_mv[l][b];
                end else if (pf_q[l][part_blk[3:2]]) begin
                  mv_q[l][b] <= mv_new[l];
                end
              end
              done_q[b] <= 1'b1;
            end
          end
          if (!skip && !direct16 && syn_q.part == PART_8X8 && 3'(sub_idx_q) + 3'd1 != geom.num_subs) begin
            sub_idx_q <= sub_idx_q + 1'b1;
          end else if (!skip && !direct16 && 3'(part_idx_q) + 3'd1 != geom.num_parts) begin
            sub_idx_q  <= '0;
            part_idx_q <= part_idx_q + 1'b1;
          end else if (implicit) begin
            weight_start_q <= 1'b1;
            state_q        <= MS_WEIGHT;
          end else begin
            state_q <= MS_BS;
          end
        end

        MS_WEIGHT: begin
          if (weight_done) begin
            w1_q    <= weight_w1;
            state_q <= MS_BS;
          end
        end

        MS_BS: begin
          // Frame slot of the picture, then the motion area after both planes
          col_base_q <= frame_base_i
                      + (AXI_ADDR_W'(hdr_q.cur_slot) * AXI_ADDR_W'(slot_stride_i) << PAGE_SHIFT)
                      + AXI_ADDR_W'(MBADDR_W'(hdr_q.width_mbs) * MBADDR_W'(hdr_q.height_mbs)) * 384;
          if (bs_done) begin
            state_q <= MS_OUT;
          end
        end

        MS_OUT: begin
          if (!out_valid_q || mb_ready_i) begin
            if (!is_mb) begin
              state_q <= MS_IDLE;
            end else if (!out_writes || (aw_ready && cw_ready)) begin
              left_q      <= right;
              left_l1_q   <= right_l1;
              next_addr_q <= mb_addr_q + 1'b1;
              state_q     <= MS_IDLE;
            end
          end
        end

        MS_SAVE: begin
          if (save_done_o) begin
            state_q <= MS_IDLE;
          end
        end

        // A withdrawn request drops the restore
        MS_RESTORE: begin
          if (!restore_req_i && !restore_done_o) begin
            state_q <= MS_IDLE;
          end else if (restore_done_o) begin
            left_q      <= save_back.left;
            left_l1_q   <= save_back.left_l1;
            next_addr_q <= save_back.next_addr;
            state_q     <= MS_IDLE;
          end
        end

        default: state_q <= MS_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic emit;

  assign emit = (state_q == MS_OUT) && (!out_valid_q || mb_ready_i)
             && (!out_writes || (aw_ready && cw_ready));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
      out_q       <= rec;
    end else if (mb_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign mb_valid_o  = out_valid_q;
  assign mb_o        = out_q;

  assign busy_o      = (state_q != MS_IDLE) || out_valid_q || !mem_idle || !save_idle;

  // Busy apart from issued writes that wait for their responses, which E
  // need not wait for at a job end
  assign work_busy_o = (state_q != MS_IDLE) || out_valid_q || !mem_work_idle || !save_idle;

  // A record or a save still inside, apart from the reads and writes in flight
  assign rec_busy_o  = (state_q != MS_IDLE) || out_valid_q || !save_idle;

  // ==========================================================================
  // Records after a stop
  // ==========================================================================

  // Cycles that a stop waits for the records held here, apart from those in
  // which R holds a record back
  localparam int unsigned STOP_CYCLES = 64;
  localparam int unsigned STOP_W = $clog2(STOP_CYCLES + 2);

  logic              stop_hold;
  logic [STOP_W-1:0] stop_wait_q;

  assign stop_hold = ((state_q inside {MS_DIRECT, MS_PART, MS_WEIGHT, MS_BS, MS_OUT}) || out_valid_q)
                  && !(out_valid_q && !mb_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_wait_q <= '0;
    end else if (!stop_i || accept) begin
      stop_wait_q <= '0;
    end else if (stop_hold && stop_wait_q <= STOP_W'(STOP_CYCLES)) begin
      stop_wait_q <= stop_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_mb_out, mb_valid_o, mb_ready_i, mb_o)
  `HV_ASSERT(a_syn_idle, !(syn_valid_i && syn_ready_o) || state_q == MS_IDLE)
  `HV_ASSERT(a_skip_one_part, !(state_q == MS_PART && (skip || direct16)) || part_idx_q == '0)
  `HV_ASSERT(a_l1_found, !(bs_outer && is_mb && !conceal && win_q.b_valid) || l1_hit)
  `HV_ASSERT(a_bs_state, !bs_outer || state_q == MS_BS)
  `HV_ASSERT(a_out_pair, !(emit && out_writes) || (aw_ready && cw_ready))
  `HV_ASSERT(a_stop_records, stop_wait_q <= STOP_W'(STOP_CYCLES))
  `HV_ASSERT(a_cut_direct, !direct_cut || (state_q == MS_DIRECT && stop_i))

endmodule
