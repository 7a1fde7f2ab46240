// ============================================================================
// hv_bsfe.sv : bitstream front end
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input ctx_cfg_t   [NUM_CTX-1:0] ctx_cfg_i,
  input frame_cfg_t               frame_cfg_i,
  input logic       [NUM_CTX-1:0] drain_i,

  // Job start or resume, and job end
  input  logic      job_valid_i,
  output logic      job_ready_o,
  input  grant_t    job_i,
  output logic      job_end_valid_o,
  input  logic      job_end_ready_i,
  output bsfe_end_t job_end_o,
  input  logic      stop_i,

  // Switch points at NAL boundaries and in skipped data
  output logic    sp_valid_o,
  output sp_req_t sp_o,
  input  logic    sp_ack_i,
  input  logic    sp_yield_i,

  // Save and restore of the front-end region
  input  logic save_req_i,
  output logic save_done_o,
  input  logic restore_req_i,
  output logic restore_done_o,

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

  // RD_BSFE and WR_BSFE
  output logic      bs_req_valid_o,
  input  logic      bs_req_ready_i,
  output mem_req_t  bs_req_o,
  input  logic      bs_rsp_valid_i,
  output logic      bs_rsp_ready_o,
  input  mem_rsp_t  bs_rsp_i,
  output logic      bs_wreq_valid_o,
  input  logic      bs_wreq_ready_i,
  output mem_req_t  bs_wreq_o,
  output logic      bs_wdat_valid_o,
  input  logic      bs_wdat_ready_i,
  output mem_wdat_t bs_wdat_o,
  input  logic      bs_wrsp_valid_i,
  output logic      bs_wrsp_ready_o,
  input  mem_wrsp_t bs_wrsp_i,

  // Bit reader during slice data
  output logic           br_valid_o,
  output br_view_t       br_view_o,
  input  logic           br_take_i,
  input  logic     [5:0] br_count_i,

  // Slice hand-over
  output logic                      slice_valid_o,
  input  logic                      slice_ready_i,
  output slice_hdr_t                slice_o,
  input  logic                      slice_end_i,
  input  logic                      slice_err_i,
  input  logic       [MBADDR_W-1:0] slice_last_mb_i,
  input  logic                      col_wait_i,
  input  logic                      col_cut_i,

  // Slice parameter table
  output logic                  spt_alloc_req_o,
  input  logic                  spt_alloc_gnt_i,
  input  logic   [SP_TAG_W-1:0] spt_alloc_tag_i,
  output logic                  spt_wr_valid_o,
  output sp_wr_t                spt_wr_o,
  output logic                  spt_free_valid_o,
  output logic   [SP_TAG_W-1:0] spt_free_tag_o,

  // Picture manager
  output logic       pm_valid_o,
  input  logic       pm_ready_i,
  input  logic       pm_idle_i,
  output logic       pm_drop_o,
  output logic       pm_leave_o,
  output logic       pm_stop_o,
  output pm_req_t    pm_o,
  output logic       pm_cmd_valid_o,
  input  logic       pm_cmd_ready_i,
  output ref_cmd_t   pm_cmd_o,
  input  logic       pm_rsp_valid_i,
  input  pm_rsp_t    pm_rsp_i,
  input  logic       ref_valid_i,
  input  ref_entry_t ref_i,

  // Restored or running inside slice data
  output logic slice_open_o,

  output logic [NUM_CTX-1:0] busy_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Q of the sequencer state register, under the name the E-stage bench prints
  bsfe_state_e                  state_q;
  logic        [     CTX_W-1:0] job_ctx;
  job_desc_t                    job_desc;
  logic                         damaged;
  logic                         pic_open;
  logic        [    SLOT_W-1:0] cur_slot;
  logic        [     POC_W-1:0] cur_poc;
  logic        [           7:0] slice_count;
  logic        [  SP_TAG_W-1:0] entry;
  nal_type_e                    nal_type;
  logic        [           1:0] nal_ref_idc;
  bsfe_save_t                   save_rec;
  bsfe_save_t                   restore_rec;
  bsfe_kept_t                   kept;
  logic                         restore_err;
  logic                         save_start;
  logic                         restore_start;
  logic                         restore_cancel;
  logic        [     CTX_W-1:0] kept_ctx;

  logic        [AXI_ADDR_W-1:0] work_base;
  logic                         abort;

  // Byte path
  logic                         fetch_start;
  logic                         fetch_err;
  logic                         fetch_busy;
  logic        [           2:0] raw_take;
  logic        [     OFS_W-1:0] raw_ofs;
  logic                         au_end;
  logic                         filter_in_nal;
  logic        [           1:0] filter_zeros;
  logic                         freeze;
  logic                         eager;
  logic                         view_valid;
  br_view_t                     view;
  logic                         hdr_valid;
  br_view_t                     hdr_view;
  logic                         take;
  logic        [           5:0] take_count;
  logic                         skip;
  logic                         next_nal;
  logic                         past_end;
  logic                         head_valid;
  rbsp_byte_t                   head;
  logic        [     OFS_W-1:0] end_ofs;

  // Parser
  logic                         parse_go;
  logic                         parse_run;
  logic                         parse_take;
  logic        [           5:0] parse_count;
  logic                         parse_done;
  logic        [     ERR_W-1:0] parse_err;
  logic                         parse_drop;
  sps_rec_t                     parsed_sps;
  logic        [           4:0] parsed_sps_id;
  pps_rec_t                     parsed_pps;
  logic        [           7:0] parsed_pps_id;
  logic                         ps_req;
  logic                         ps_ack;
  sh_info_t                     sh;

  // Parameter-set table buffer and weight table
  logic        [           1:0] sl_we;
  logic        [           7:0] sl_waddr;
  logic        [           7:0] sl_wdata;
  logic        [           1:0] cycle_we;
  logic        [           7:0] cycle_idx;
  logic        [          31:0] cycle_wdata;
  sl_addr_t                     sl_raddr;
  logic        [AXI_DATA_W-1:0] sl_rdata;
  logic                         wt_we;
  logic        [           5:0] wt_waddr;
  weight_t                      wt_wdata;

  // Parameter-set memory
  logic                         ps_invalidate;
  logic                         ps_store;
  logic                         ps_load;
  logic                         ps_store_done;
  logic                         ps_load_done;
  logic                         ps_load_err;
  sps_rec_t                     act_sps;
  pps_rec_t                     act_pps;
  logic                         list_pps;
  logic        [           3:0] list_raddr;
  logic        [AXI_DATA_W-1:0] list_rdata;
  logic                         ps_req_valid;
  logic                         ps_req_ready;
  mem_req_t                     ps_req_mem;
  logic                         ps_rsp_valid;
  logic                         ps_rsp_ready;
  logic                         ps_busy;
  logic        [     CTX_W-1:0] ps_ctx;
  logic                         ps_store_data;

  // Entry writer
  logic                         spw_start;
  logic                         spw_done;
  logic                         spw_wr_valid;
  sp_wr_t                       spw_wr;

  // ==========================================================================
  // Byte path: prefetch, NAL filter, bit reader
  // ==========================================================================

  hv_bsfe_bytes u_bytes (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (job_ctx),
    .base_i        (job_desc.addr),
    .length_i      (job_desc.length),
    .abort_i       (abort),
    .start_i       (fetch_start),
    .restore_i     (restore_done_o),
    .restore_rec_i (restore_rec),
    .eager_i       (eager),
    .freeze_i      (freeze),
    .view_valid_o  (view_valid),
    .view_o        (view),
    .take_i        (take),
    .take_count_i  (take_count),
    .skip_i        (skip),
    .next_nal_i    (next_nal),
    .past_end_o    (past_end),
    .hdr_valid_o   (hdr_valid),
    .hdr_view_o    (hdr_view),
    .head_valid_o  (head_valid),
    .head_o        (head),
    .end_ofs_o     (end_ofs),
    .raw_ofs_o     (raw_ofs),
    .raw_take_o    (raw_take),
    .in_nal_o      (filter_in_nal),
    .zeros_o       (filter_zeros),
    .au_end_o      (au_end),
    .err_o         (fetch_err),
    .busy_o        (fetch_busy),
    .ps_req_valid_i(ps_req_valid),
    .ps_req_ready_o(ps_req_ready),
    .ps_req_i      (ps_req_mem),
    .ps_rsp_valid_o(ps_rsp_valid),
    .ps_rsp_ready_i(ps_rsp_ready),
    .bs_req_valid_o(bs_req_valid_o),
    .bs_req_ready_i(bs_req_ready_i),
    .bs_req_o      (bs_req_o),
    .bs_rsp_valid_i(bs_rsp_valid_i),
    .bs_rsp_ready_o(bs_rsp_ready_o),
    .bs_rsp_i      (bs_rsp_i)
  );

  // ==========================================================================
  // Header syntax and parameter sets
  // ==========================================================================

  hv_bsfe_parse u_parse (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .view_valid_i (hdr_valid),
    .view_i       (hdr_view),
    .take_o       (parse_take),
    .count_o      (parse_count),
    .go_i         (parse_go),
    .run_i        (parse_run),
    .abort_i      (abort),
    .nal_type_i   (nal_type_e'(view.bits[28:24])),
    .nal_ref_idc_i(view.bits[30:29]),
    .done_o       (parse_done),
    .err_o        (parse_err),
    .drop_o       (parse_drop),
    .sps_o        (parsed_sps),
    .sps_id_o     (parsed_sps_id),
    .pps_o        (parsed_pps),
    .pps_id_o     (parsed_pps_id),
    .ps_req_o     (ps_req),
    .ps_ack_i     (ps_ack),
    .ps_err_i     (ps_load_err),
    .sps_i        (act_sps),
    .pps_i        (act_pps),
    .sh_o         (sh),
    .cmd_valid_o  (pm_cmd_valid_o),
    .cmd_ready_i  (pm_cmd_ready_i),
    .cmd_o        (pm_cmd_o),
    .cmd_flush_i  (abort),
    .sl_we_o      (sl_we),
    .sl_waddr_o   (sl_waddr),
    .sl_wdata_o   (sl_wdata),
    .cycle_we_o   (cycle_we),
    .cycle_idx_o  (cycle_idx),
    .cycle_wdata_o(cycle_wdata),
    .wt_we_o      (wt_we),
    .wt_waddr_o   (wt_waddr),
    .wt_wdata_o   (wt_wdata)
  );

  // Scaling lists and POC cycle table of the NAL unit, lanes 0 to 7 of each
  // beat in the lower half
  for (genvar half = 0; half < 2; half++) begin : g_psbuf
    hv_bsfe_psbuf u_psbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sl_we_i      (sl_we[half]),
      .sl_waddr_i   (sl_waddr),
      .sl_wdata_i   (sl_wdata),
      .cycle_we_i   (cycle_we[half]),
      .cycle_idx_i  (cycle_idx),
      .cycle_wdata_i(cycle_wdata),
      .raddr_i      (sl_raddr),
      .rdata_o      (sl_rdata[64*half+:64])
    );
  end

  hv_bsfe_psmem u_psmem (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_cfg_i     (ctx_cfg_i),
    .ctx_i         (job_ctx),
    .work_base_i   (work_base),
    .invalidate_i  (ps_invalidate),
    .store_valid_i (ps_store),
    .store_nal_i   (nal_type),
    .store_sps_i   (parsed_sps),
    .store_sps_id_i(parsed_sps_id),
    .store_pps_i   (parsed_pps),
    .store_pps_id_i(parsed_pps_id),
    .sl_raddr_o    (sl_raddr),
    .sl_rdata_i    (sl_rdata),
    .store_done_o  (ps_store_done),
    .load_valid_i  (ps_load),
    .load_pps_id_i (sh.pps_id),
    .load_done_o   (ps_load_done),
    .load_err_o    (ps_load_err),
    .sps_o         (act_sps),
    .pps_o         (act_pps),
    .list_pps_i    (list_pps),
    .list_raddr_i  (list_raddr),
    .list_rdata_o  (list_rdata),
    .req_valid_o   (ps_req_valid),
    .req_ready_i   (ps_req_ready),
    .req_o         (ps_req_mem),
    .rsp_valid_i   (ps_rsp_valid),
    .rsp_ready_o   (ps_rsp_ready),
    .rsp_i         (bs_rsp_i),
    .wreq_valid_o  (bs_wreq_valid_o),
    .wreq_ready_i  (bs_wreq_ready_i),
    .wreq_o        (bs_wreq_o),
    .wdat_valid_o  (bs_wdat_valid_o),
    .wdat_ready_i  (bs_wdat_ready_i),
    .wdat_o        (bs_wdat_o),
    .wrsp_valid_i  (bs_wrsp_valid_i),
    .wrsp_ready_o  (bs_wrsp_ready_o),
    .wrsp_i        (bs_wrsp_i),
    .op_ctx_o      (ps_ctx),
    .store_data_o  (ps_store_data),
    .busy_o        (ps_busy)
  );

  // ==========================================================================
  // Slice parameter entry
  // ==========================================================================

  hv_bsfe_spw u_spw (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (spw_start),
    .abort_i      (abort),
    .entry_i      (entry),
    .sh_i         (sh),
    .nal_ref_idc_i(nal_ref_idc),
    .sps_i        (act_sps),
    .pps_i        (act_pps),
    .slot_i       (cur_slot),
    .poc_i        (cur_poc),
    .desc_i       (job_desc),
    .frame_base_i (frame_cfg_i.frame_base),
    .slot_stride_i(frame_cfg_i.slot_stride),
    .done_o       (spw_done),
    .wt_we_i      (wt_we),
    .wt_waddr_i   (wt_waddr),
    .wt_wdata_i   (wt_wdata),
    .list_pps_o   (list_pps),
    .list_raddr_o (list_raddr),
    .list_rdata_i (list_rdata),
    .sp_wr_valid_o(spw_wr_valid),
    .sp_wr_o      (spw_wr)
  );

  // ==========================================================================
  // Save and restore
  // ==========================================================================

  hv_bsfe_save u_save (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_i          (job_ctx),
    .work_base_i    (work_base),
    .save_start_i   (save_start),
    .save_rec_i     (save_rec),
    .save_done_o    (save_done_o),
    .restore_start_i(restore_start),
    .restore_done_o (restore_done_o),
    .restore_rec_o  (restore_rec),
    .restore_err_o  (restore_err),
    .restore_drop_i (restore_cancel),
    .kept_ctx_i     (kept_ctx),
    .kept_o         (kept),
    .req_valid_o    (sv_req_valid_o),
    .req_ready_i    (sv_req_ready_i),
    .req_o          (sv_req_o),
    .rsp_valid_i    (sv_rsp_valid_i),
    .rsp_ready_o    (sv_rsp_ready_o),
    .rsp_i          (sv_rsp_i),
    .wreq_valid_o   (sv_wreq_valid_o),
    .wreq_ready_i   (sv_wreq_ready_i),
    .wreq_o         (sv_wreq_o),
    .wdat_valid_o   (sv_wdat_valid_o),
    .wdat_ready_i   (sv_wdat_ready_i),
    .wdat_o         (sv_wdat_o),
    .wrsp_valid_i   (sv_wrsp_valid_i),
    .wrsp_ready_o   (sv_wrsp_ready_o),
    .wrsp_i         (sv_wrsp_i)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  assign br_view_o = view;

  hv_bsfe_ctl u_ctl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_cfg_i       (ctx_cfg_i),
    .drain_i         (drain_i),
    .work_base_o     (work_base),
    .job_valid_i     (job_valid_i),
    .job_ready_o     (job_ready_o),
    .job_i           (job_i),
    .job_end_valid_o (job_end_valid_o),
    .job_end_ready_i (job_end_ready_i),
    .job_end_o       (job_end_o),
    .stop_i          (stop_i),
    .sp_valid_o      (sp_valid_o),
    .sp_o            (sp_o),
    .sp_ack_i        (sp_ack_i),
    .sp_yield_i      (sp_yield_i),
    .save_req_i      (save_req_i),
    .save_start_o    (save_start),
    .save_rec_o      (save_rec),
    .save_done_i     (save_done_o),
    .restore_req_i   (restore_req_i),
    .restore_done_i  (restore_done_o),
    .restore_rec_i   (restore_rec),
    .restore_err_i   (restore_err),
    .restore_start_o (restore_start),
    .restore_cancel_o(restore_cancel),
    .kept_ctx_o      (kept_ctx),
    .kept_i          (kept),
    .fetch_start_o   (fetch_start),
    .view_valid_i    (view_valid),
    .view_i          (view),
    .take_o          (take),
    .take_count_o    (take_count),
    .skip_o          (skip),
    .next_nal_o      (next_nal),
    .eager_o         (eager),
    .freeze_o        (freeze),
    .past_end_i      (past_end),
    .head_valid_i    (head_valid),
    .head_i          (head),
    .end_ofs_i       (end_ofs),
    .raw_ofs_i       (raw_ofs),
    .raw_take_i      (raw_take),
    .in_nal_i        (filter_in_nal),
    .zeros_i         (filter_zeros),
    .au_end_i        (au_end),
    .fetch_err_i     (fetch_err),
    .fetch_busy_i    (fetch_busy),
    .br_valid_o      (br_valid_o),
    .br_take_i       (br_take_i),
    .br_count_i      (br_count_i),
    .parse_go_o      (parse_go),
    .parse_run_o     (parse_run),
    .parse_take_i    (parse_take),
    .parse_count_i   (parse_count),
    .parse_done_i    (parse_done),
    .parse_err_i     (parse_err),
    .parse_drop_i    (parse_drop),
    .sh_i            (sh),
    .sps_i           (act_sps),
    .pps_i           (act_pps),
    .ps_req_i        (ps_req),
    .ps_ack_o        (ps_ack),
    .ps_load_o       (ps_load),
    .ps_load_done_i  (ps_load_done),
    .ps_store_o      (ps_store),
    .ps_store_done_i (ps_store_done),
    .ps_store_data_i (ps_store_data),
    .ps_busy_i       (ps_busy),
    .ps_ctx_i        (ps_ctx),
    .ps_invalidate_o (ps_invalidate),
    .spt_alloc_req_o (spt_alloc_req_o),
    .spt_alloc_gnt_i (spt_alloc_gnt_i),
    .spt_alloc_tag_i (spt_alloc_tag_i),
    .spt_free_valid_o(spt_free_valid_o),
    .spt_free_tag_o  (spt_free_tag_o),
    .spt_wr_valid_o  (spt_wr_valid_o),
    .spt_wr_o        (spt_wr_o),
    .pm_valid_o      (pm_valid_o),
    .pm_ready_i      (pm_ready_i),
    .pm_idle_i       (pm_idle_i),
    .pm_drop_o       (pm_drop_o),
    .pm_leave_o      (pm_leave_o),
    .pm_stop_o       (pm_stop_o),
    .pm_rsp_valid_i  (pm_rsp_valid_i),
    .pm_rsp_i        (pm_rsp_i),
    .pm_o            (pm_o),
    .ref_valid_i     (ref_valid_i),
    .ref_i           (ref_i),
    .spw_start_o     (spw_start),
    .spw_done_i      (spw_done),
    .spw_wr_valid_i  (spw_wr_valid),
    .spw_wr_i        (spw_wr),
    .slice_valid_o   (slice_valid_o),
    .slice_ready_i   (slice_ready_i),
    .slice_o         (slice_o),
    .slice_end_i     (slice_end_i),
    .slice_err_i     (slice_err_i),
    .slice_last_mb_i (slice_last_mb_i),
    .col_wait_i      (col_wait_i),
    .col_cut_i       (col_cut_i),
    .state_o         (state_q),
    .ctx_o           (job_ctx),
    .desc_o          (job_desc),
    .abort_o         (abort),
    .damaged_o       (damaged),
    .pic_open_o      (pic_open),
    .cur_slot_o      (cur_slot),
    .cur_poc_o       (cur_poc),
    .slice_count_o   (slice_count),
    .entry_o         (entry),
    .nal_type_o      (nal_type),
    .nal_ref_idc_o   (nal_ref_idc),
    .slice_open_o    (slice_open_o),
    .busy_o          (busy_o)
  );

  logic unused_bsfe;
  assign unused_bsfe = ^{damaged, pic_open, slice_count, frame_cfg_i.ctx, frame_cfg_i.frame_size};

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_slice, slice_valid_o, slice_ready_i, slice_o)
  `HV_ASSERT_HANDSHAKE(a_pm, pm_valid_o, pm_ready_i, pm_o)
  `HV_ASSERT(a_sps_fits, $bits(sps_rec_t) <= 256)
  `HV_ASSERT(a_free_no_write, !(spt_free_valid_o && spw_wr_valid))
  `HV_ASSERT(a_tables_steady, !ps_store_data || (sl_we == '0 && cycle_we == '0))

`ifndef SYNTHESIS
  // The slice header registers and active parameter sets hold the last
  // context parsed, so they are read only once this job has parsed a slice
  // header of its own
  logic header_own_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_own_q <= 1'b0;
    end else if (job_valid_i && job_ready_o) begin
      header_own_q <= 1'b0;
    end else if (state_q == T_ALLOC) begin
      header_own_q <= 1'b1;
    end
  end

  `HV_ASSERT(a_header_own_slice, !slice_valid_o || header_own_q)
  `HV_ASSERT(a_header_own_pm, !(pm_valid_o && pm_o.kind == PM_SLICE) || header_own_q)
  `HV_ASSERT(a_header_own_spw, !spw_start || header_own_q)
`endif

endmodule
