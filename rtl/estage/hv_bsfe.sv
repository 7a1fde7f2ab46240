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

  input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_i,
  input logic     [NUM_CTX-1:0] drain_i,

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

  typedef enum logic [4:0] {
    T_IDLE,
    T_START,
    T_RESTORE_WAIT,
    T_RESTORE,
    T_NAL,
    T_PARSE,
    T_STORE,
    T_ALLOC,
    T_PM,
    T_PM_WAIT,
    T_SPW,
    T_HAND,
    T_DATA,
    T_SKIP,
    T_SP_NAL,
    T_SP_BYTES,
    T_SAVE_WAIT,
    T_SAVE,
    T_END,
    T_END_WAIT,
    T_JOB_END
  } top_state_e;

  // Raw bytes a cycle through the emulation-prevention filter
  localparam int unsigned RAW_LANES = 4;
  localparam int unsigned RAW_LANE_W = $clog2(RAW_LANES + 1);

  // Errors of the job that mark its picture as damaged in the output record
  localparam logic [ERR_W-1:0] DAMAGE_ERRORS = ERR_W'((1 << ERR_TRUNCATED) | (1 << ERR_SYNTAX)
                                                    | (1 << ERR_SKIP_RUN) | (1 << ERR_REF_IDX)
                                                    | (1 << ERR_HEADER) | (1 << ERR_SLICE_ORDER));

  top_state_e                   state_q;
  logic       [      CTX_W-1:0] ctx_q;
  job_desc_t                    desc_q;
  logic       [      ERR_W-1:0] errors_q;
  logic                         failed_q;
  logic                         halted_q;
  logic                         stop_q;
  logic                         pic_open_q;
  logic                         pic_damaged_q;
  logic       [     SLOT_W-1:0] cur_slot_q;
  logic       [      POC_W-1:0] cur_poc_q;
  logic       [            7:0] slice_count_q;
  logic       [   MBADDR_W-1:0] last_mb_q;
  logic       [   SP_TAG_W-1:0] entry_q;
  nal_type_e                    nal_type_q;
  logic       [            1:0] nal_ref_idc_q;
  logic       [           15:0] skipped_q;
  logic                         load_started_q;
  save_mode_e                   save_mode_q;
  slice_hdr_t                   slice_q;
  bsfe_save_t                   save_rec;
  bsfe_save_t                   restore_rec;
  logic                         restore_err;
  logic                         save_start;

  ctx_cfg_t                     cfg;
  logic       [ AXI_ADDR_W-1:0] work_base;
  logic                         abort;

  // Fetch
  logic                         fetch_start;
  logic       [      OFS_W-1:0] fetch_ofs;
  logic                         fetch_valid;
  logic       [ RAW_LANE_W-1:0] fetch_count;
  logic       [8*RAW_LANES-1:0] fetch_bytes;
  logic       [ RAW_LANE_W-1:0] fetch_take;
  logic       [      OFS_W-1:0] fetch_byte_ofs;
  logic                         fetch_done;
  logic                         fetch_err;
  logic                         fetch_busy;
  logic                         fetch_req_valid;
  logic                         fetch_req_ready;
  mem_req_t                     fetch_req;
  logic                         fetch_rsp_valid;
  logic                         fetch_rsp_ready;

  // NAL filter
  logic                         nal_start;
  logic                         nal_in_nal;
  logic                         nal_first;
  logic       [            1:0] nal_zeros;
  logic                         rbsp_valid;
  logic       [ RAW_LANE_W-1:0] rbsp_count;
  logic                         rbsp_ready;
  rbsp_byte_t [  RAW_LANES-1:0] rbsp;
  logic                         au_end;
  logic                         filter_in_nal;
  logic       [            1:0] filter_zeros;
  logic                         freeze;

  // Bit reader
  logic                         br_start;
  logic       [            2:0] br_start_bits;
  logic                         br_start_past_end;
  logic       [      OFS_W-1:0] br_start_end_ofs;
  logic                         view_valid;
  br_view_t                     view;
  logic                         take;
  logic       [            5:0] take_count;
  logic                         skip;
  logic                         next_nal;
  logic                         past_end;
  logic       [            3:0] popped;
  logic                         head_valid;
  rbsp_byte_t                   head;
  logic       [      OFS_W-1:0] end_ofs;

  // Parser
  logic                         parse_go;
  logic                         parse_take;
  logic       [            5:0] parse_count;
  logic                         parse_done;
  logic       [      ERR_W-1:0] parse_err;
  logic                         parse_drop;
  sps_rec_t                     parsed_sps;
  logic       [            4:0] parsed_sps_id;
  pps_rec_t                     parsed_pps;
  logic       [            7:0] parsed_pps_id;
  logic                         ps_req;
  logic                         ps_ack;
  sh_info_t                     sh;
  logic       [            3:0] parse_sl_raddr;
  logic       [ AXI_DATA_W-1:0] parse_sl_rdata;
  logic       [            5:0] wt_raddr;
  weight_t                      wt_rdata;

  // Parameter-set memory
  logic                         ps_store;
  logic                         ps_load;
  logic                         ps_store_done;
  logic                         ps_load_done;
  logic                         ps_load_err;
  sps_rec_t                     act_sps;
  pps_rec_t                     act_pps;
  logic                         list_pps;
  logic       [            3:0] list_raddr;
  logic       [ AXI_DATA_W-1:0] list_rdata;
  logic                         ps_req_valid;
  logic                         ps_req_ready;
  mem_req_t                     ps_req_mem;
  logic                         ps_rsp_valid;
  logic                         ps_rsp_ready;
  logic                         ps_busy;

  // Entry writer
  logic                         spw_start;
  logic                         spw_done;
  logic                         spw_wr_valid;
  sp_wr_t                       spw_wr;

  // Read client arbitration
  logic                         rd_lock_q;
  logic                         rd_sel_ps_q;
  logic                         rd_sel_ps;

  assign cfg       = ctx_cfg_i[ctx_q];
  assign work_base = {cfg.win[WIN_WORK].base, 12'h000};
  assign abort     = stop_q || drain_i[ctx_q];

  // ==========================================================================
  // Byte path: prefetch, NAL filter, bit reader
  // ==========================================================================

  hv_bsfe_fetch #(
    .LANES(RAW_LANES)
  ) u_fetch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (fetch_start),
    .ctx_i       (ctx_q),
    .base_i      (desc_q.addr),
    .length_i    (desc_q.length),
    .ofs_i       (fetch_ofs),
    .stop_i      (abort),
    .byte_valid_o(fetch_valid),
    .byte_count_o(fetch_count),
    .bytes_o     (fetch_bytes),
    .byte_ofs_o  (fetch_byte_ofs),
    .take_i      (fetch_take),
    .done_o      (fetch_done),
    .err_o       (fetch_err),
    .busy_o      (fetch_busy),
    .req_valid_o (fetch_req_valid),
    .req_ready_i (fetch_req_ready),
    .req_o       (fetch_req),
    .rsp_valid_i (fetch_rsp_valid),
    .rsp_ready_o (fetch_rsp_ready),
    .rsp_i       (bs_rsp_i)
  );

  hv_bsfe_nal #(
    .LANES(RAW_LANES)
  ) u_nal (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (nal_start),
    .start_in_nal_i(nal_in_nal),
    .start_first_i (nal_first),
    .start_zeros_i (nal_zeros),
    .eager_i       (state_q == T_DATA && slice_q.cabac),
    .byte_valid_i  (fetch_valid && !freeze),
    .byte_count_i  (fetch_count),
    .bytes_i       (fetch_bytes),
    .byte_ofs_i    (fetch_byte_ofs),
    .take_o        (fetch_take),
    .done_i        (fetch_done),
    .out_valid_o   (rbsp_valid),
    .out_count_o   (rbsp_count),
    .out_ready_i   (rbsp_ready),
    .out_o         (rbsp),
    .au_end_o      (au_end),
    .in_nal_o      (filter_in_nal),
    .zeros_o       (filter_zeros)
  );

  // Skipped data is counted and saved at the raw byte position, so the
  // filter input stops while a switch point in skipped data is open
  assign freeze      = (state_q == T_SP_BYTES)
                    || (save_mode_q == SAVE_SKIP && (state_q == T_SAVE_WAIT || state_q == T_SAVE));
  hv_bsfe_br #(
    .LANES(RAW_LANES)
  ) u_br (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (br_start),
    .start_bits_i    (br_start_bits),
    .start_past_end_i(br_start_past_end),
    .eager_i         (state_q == T_DATA && slice_q.cabac),
    .start_end_ofs_i (br_start_end_ofs),
    .in_valid_i      (rbsp_valid),
    .in_count_i      (rbsp_count),
    .in_ready_o      (rbsp_ready),
    .in_i            (rbsp),
    .view_valid_o    (view_valid),
    .view_o          (view),
    .take_i          (take),
    .count_i         (take_count),
    .skip_i          (skip),
    .next_nal_i      (next_nal),
    .past_end_o      (past_end),
    .popped_o        (popped),
    .head_valid_o    (head_valid),
    .head_o          (head),
    .end_ofs_o       (end_ofs)
  );

  // Takes come from the header reader, the parser or, in slice data, outside
  always_comb begin
    take       = 1'b0;
    take_count = '0;
    if (state_q == T_DATA) begin
      take       = br_take_i;
      take_count = br_count_i;
    end else if (state_q == T_PARSE) begin
      take       = parse_take;
      take_count = parse_count;
    end else if (state_q == T_NAL && view_valid && !past_end && head_valid && !abort) begin
      take       = 1'b1;
      take_count = 6'd8;
    end
  end

  assign br_valid_o = (state_q == T_DATA) && view_valid;
  assign br_view_o = view;
  assign skip       = (state_q == T_SKIP) && !abort
                   && !(skipped_q >= 16'(SKIP_SP_BYTES) && filter_in_nal && !past_end);

  // ==========================================================================
  // Header syntax and parameter sets
  // ==========================================================================

  hv_bsfe_parse u_parse (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .view_valid_i (view_valid && state_q == T_PARSE),
    .view_i       (view),
    .take_o       (parse_take),
    .count_o      (parse_count),
    .go_i         (parse_go),
    .abort_i      (abort && state_q == T_PARSE),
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
    .sl_raddr_i   (parse_sl_raddr),
    .sl_rdata_o   (parse_sl_rdata),
    .wt_raddr_i   (wt_raddr),
    .wt_rdata_o   (wt_rdata)
  );

  assign ps_ack  = ps_load_done && (state_q == T_PARSE);
  assign ps_load = (state_q == T_PARSE) && ps_req && !load_started_q && !ps_busy;

  hv_bsfe_psmem u_psmem (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx_q),
    .work_base_i   (work_base),
    .invalidate_i  (job_valid_i && job_ready_o),
    .store_valid_i (ps_store),
    .store_sps_i   (nal_type_q == NAL_SPS),
    .store_id_i    ((nal_type_q == NAL_SPS) ? {3'b0, parsed_sps_id} : parsed_pps_id),
    .store_fields_i((nal_type_q == NAL_SPS) ? 256'(parsed_sps) : 256'(parsed_pps)),
    .sl_raddr_o    (parse_sl_raddr),
    .sl_rdata_i    (parse_sl_rdata),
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
    .busy_o        (ps_busy)
  );

  // ==========================================================================
  // RD_BSFE shared by the prefetch and the parameter-set loads
  // ==========================================================================

  // A waiting request keeps its source until it is taken
  assign rd_sel_ps      = rd_lock_q ? rd_sel_ps_q : ps_req_valid;

  assign bs_req_valid_o = rd_sel_ps ? ps_req_valid : fetch_req_valid;
  always_comb begin
    bs_req_o = fetch_req;
    if (rd_sel_ps) begin
      bs_req_o     = ps_req_mem;
      bs_req_o.tag = MEM_TAG_W'(8'h80);
    end
  end
  assign ps_req_ready    = rd_sel_ps && bs_req_ready_i;
  assign fetch_req_ready = !rd_sel_ps && bs_req_ready_i;

  assign ps_rsp_valid    = bs_rsp_valid_i && bs_rsp_i.tag[MEM_TAG_W-1];
  assign fetch_rsp_valid = bs_rsp_valid_i && !bs_rsp_i.tag[MEM_TAG_W-1];
  assign bs_rsp_ready_o  = bs_rsp_i.tag[MEM_TAG_W-1] ? ps_rsp_ready : fetch_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lock_q   <= 1'b0;
      rd_sel_ps_q <= 1'b0;
    end else begin
      rd_lock_q   <= bs_req_valid_o && !bs_req_ready_i;
      rd_sel_ps_q <= rd_sel_ps;
    end
  end

  // ==========================================================================
  // Slice parameter entry
  // ==========================================================================

  hv_bsfe_spw u_spw (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (spw_start),
    .entry_i      (entry_q),
    .sh_i         (sh),
    .nal_ref_idc_i(nal_ref_idc_q),
    .sps_i        (act_sps),
    .pps_i        (act_pps),
    .slot_i       (cur_slot_q),
    .poc_i        (cur_poc_q),
    .desc_i       (desc_q),
    .frame_base_i (cfg.win[WIN_FRAME].base),
    .slot_stride_i(cfg.slot_stride),
    .done_o       (spw_done),
    .wt_raddr_o   (wt_raddr),
    .wt_rdata_i   (wt_rdata),
    .list_pps_o   (list_pps),
    .list_raddr_o (list_raddr),
    .list_rdata_i (list_rdata),
    .sp_wr_valid_o(spw_wr_valid),
    .sp_wr_o      (spw_wr)
  );

  // Reference POCs are written as the picture manager sends the lists
  always_comb begin
    spt_wr_valid_o = spw_wr_valid;
    spt_wr_o       = spw_wr;
    if (state_q == T_PM_WAIT && ref_valid_i && ref_i.valid && !ref_i.recent) begin
      spt_wr_valid_o = 1'b1;
      spt_wr_o       = '0;
      spt_wr_o.entry = entry_q;
      spt_wr_o.word  = (ref_i.list ? SPW_REF_POC_L1 : SPW_REF_POC_L0) + SP_WORD_W'(ref_i.idx);
      spt_wr_o.data  = ref_i.poc;
      spt_wr_o.be    = 4'hF;
    end
  end

  assign spt_alloc_req_o = (state_q == T_ALLOC) && !abort;

  // Entries that never reached the syntax decoder are freed here
  assign spt_free_valid_o = (state_q == T_PM_WAIT && pm_rsp_valid_i && (pm_rsp_i.fail_job || abort))
                         || (state_q == T_SPW && spw_done && abort)
                         || (state_q == T_HAND && abort);
  assign spt_free_tag_o = entry_q;

  // ==========================================================================
  // Slice header and picture manager request
  // ==========================================================================

  hv_bsfe_req u_req (
    .sh_i         (sh),
    .sps_i        (act_sps),
    .pps_i        (act_pps),
    .idr_i        (nal_type_q == NAL_IDR),
    .nal_ref_idc_i(nal_ref_idc_q),
    .ctx_i        (ctx_q),
    .desc_i       (desc_q),
    .slot_count_i (cfg.slot_count),
    .entry_i      (entry_q),
    .slice_count_i(slice_count_q),
    .cur_slot_i   (cur_slot_q),
    .cur_poc_i    (cur_poc_q),
    .pic_open_i   (pic_open_q),
    .damaged_i    (stop_q || pic_damaged_q || ((errors_q & DAMAGE_ERRORS) != '0)),
    .slice_start_i(state_q == T_PM),
    .slice_o      (slice_o),
    .pm_o         (pm_o)
  );

  assign slice_valid_o = (state_q == T_HAND) && !abort;

  assign pm_valid_o = (state_q == T_PM)
                   || (state_q == T_END && !halted_q && (pic_open_q || desc_q.eos));

  // ==========================================================================
  // Switch points
  // ==========================================================================

  assign sp_valid_o = (state_q == T_SP_NAL) || (state_q == T_SP_BYTES);
  assign sp_o.ctx = ctx_q;
  assign sp_o.kind = (state_q == T_SP_BYTES) ? SP_BYTES : SP_NAL;

  // ==========================================================================
  // Save record
  // ==========================================================================

  always_comb begin
    save_rec             = '0;
    save_rec.valid       = 1'b1;
    save_rec.mode        = save_mode_q;
    save_rec.errors      = errors_q;
    save_rec.failed      = failed_q;
    save_rec.pic_open    = pic_open_q;
    save_rec.pic_damaged = pic_damaged_q;
    save_rec.slice_count = slice_count_q;
    save_rec.last_mb     = last_mb_q;
    save_rec.cur_poc     = cur_poc_q;
    save_rec.cur_slot    = cur_slot_q;
    save_rec.slice       = slice_q;
    save_rec.skipped     = skipped_q;
    if (save_mode_q == SAVE_SKIP) begin
      save_rec.ofs   = fetch_byte_ofs;
      save_rec.zeros = filter_zeros;
    end else if (save_mode_q == SAVE_NAL || past_end) begin
      save_rec.ofs      = end_ofs;
      save_rec.past_end = (save_mode_q != SAVE_NAL);
    end else begin
      save_rec.ofs     = head.ofs;
      save_rec.zeros   = head.zeros;
      save_rec.first   = head.first;
      save_rec.bit_ofs = (save_mode_q == SAVE_SLICE) ? view.bit_ofs : 3'd0;
    end
  end

  // A save starts once the position is known: a byte is buffered or the
  // unit has ended
  assign save_start = (state_q == T_SAVE_WAIT) && !abort && save_req_i
                   && (save_mode_q != SAVE_SLICE || head_valid || past_end);

  hv_bsfe_save u_save (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_i          (ctx_q),
    .work_base_i    (work_base),
    .save_start_i   (save_start),
    .save_rec_i     (save_rec),
    .save_done_o    (save_done_o),
    .restore_start_i((state_q == T_RESTORE_WAIT) && restore_req_i),
    .restore_done_o (restore_done_o),
    .restore_rec_o  (restore_rec),
    .restore_err_o  (restore_err),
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
  // Restart of the byte path
  // ==========================================================================

  always_comb begin
    fetch_start       = 1'b0;
    fetch_ofs         = '0;
    nal_start         = 1'b0;
    nal_in_nal        = 1'b0;
    nal_first         = 1'b0;
    nal_zeros         = '0;
    br_start          = 1'b0;
    br_start_bits     = '0;
    br_start_past_end = 1'b0;
    br_start_end_ofs  = '0;
    if (state_q == T_START) begin
      fetch_start = 1'b1;
      nal_start   = 1'b1;
      br_start    = 1'b1;
    end else if (restore_done_o) begin
      fetch_start       = 1'b1;
      nal_start         = 1'b1;
      br_start          = 1'b1;
      fetch_ofs         = restore_rec.ofs;
      nal_in_nal        = (restore_rec.mode != SAVE_NAL) && !restore_rec.past_end;
      nal_first         = restore_rec.first;
      nal_zeros         = restore_rec.zeros;
      br_start_bits     = restore_rec.bit_ofs;
      br_start_past_end = restore_rec.past_end;
      br_start_end_ofs  = restore_rec.ofs;
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  assign job_ready_o = (state_q == T_IDLE);
  assign parse_go    = (state_q == T_NAL) && take && !failed_q && !view.bits[31]
                    && (view.bits[28:24] inside {NAL_SLICE, NAL_IDR, NAL_SPS, NAL_PPS});
  assign ps_store    = (state_q == T_PARSE) && parse_done && parse_err == '0
                    && (nal_type_q == NAL_SPS || nal_type_q == NAL_PPS);
  assign spw_start = (state_q == T_PM_WAIT) && pm_rsp_valid_i && !pm_rsp_i.fail_job && !abort;
  assign next_nal = (state_q == T_SP_NAL) && sp_ack_i && !sp_yield_i;

  assign job_end_valid_o = (state_q == T_JOB_END);
  assign job_end_o.ctx = ctx_q;
  assign job_end_o.errors = errors_q;
  assign job_end_o.failed = failed_q;
  assign job_end_o.halted = halted_q;

  logic unused_bsfe;
  assign unused_bsfe = ^{job_i.job_seq, job_i.new_job, pm_rsp_i, ref_i, restore_rec, cfg,
                        popped, head};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= T_IDLE;
      ctx_q          <= '0;
      desc_q         <= '0;
      errors_q       <= '0;
      failed_q       <= 1'b0;
      halted_q       <= 1'b0;
      stop_q         <= 1'b0;
      pic_open_q     <= 1'b0;
      pic_damaged_q  <= 1'b0;
      cur_slot_q     <= '0;
      cur_poc_q      <= '0;
      slice_count_q  <= '0;
      last_mb_q      <= '0;
      entry_q        <= '0;
      nal_type_q     <= NAL_SLICE;
      nal_ref_idc_q  <= '0;
      skipped_q      <= '0;
      load_started_q <= 1'b0;
      save_mode_q    <= SAVE_NAL;
      slice_q        <= '0;
    end else begin
      if (stop_i && state_q != T_IDLE) begin
        stop_q <= 1'b1;
      end
      // The job-end record stays as offered, so a drain or fetch error that
      // arrives while it waits for the scheduler is left to the scheduler
      if (drain_i[ctx_q] && state_q != T_IDLE && state_q != T_JOB_END) begin
        halted_q <= 1'b1;
      end
      if (fetch_err && state_q != T_JOB_END) begin
        errors_q[ERR_TRUNCATED] <= 1'b1;
      end

      unique case (state_q)
        T_IDLE: begin
          stop_q <= 1'b0;
          if (job_valid_i) begin
            ctx_q    <= job_i.ctx;
            desc_q   <= job_i.desc;
            halted_q <= 1'b0;
            if (job_i.resume) begin
              state_q <= T_RESTORE_WAIT;
            end else begin
              errors_q      <= '0;
              failed_q      <= 1'b0;
              pic_open_q    <= 1'b0;
              pic_damaged_q <= 1'b0;
              slice_count_q <= '0;
              skipped_q     <= '0;
              state_q       <= T_START;
            end
          end
        end
        T_START: begin
          state_q <= T_NAL;
        end

        // Restore
        T_RESTORE_WAIT: begin
          if (restore_req_i) begin
            state_q <= T_RESTORE;
          end
        end
        T_RESTORE: begin
          if (restore_done_o) begin
            errors_q      <= restore_rec.errors | (restore_err ? ERR_W'(1 << ERR_AXI) : '0);
            failed_q      <= restore_rec.failed;
            pic_open_q    <= restore_rec.pic_open;
            pic_damaged_q <= restore_rec.pic_damaged;
            slice_count_q <= restore_rec.slice_count;
            last_mb_q     <= restore_rec.last_mb;
            cur_poc_q     <= restore_rec.cur_poc;
            cur_slot_q    <= restore_rec.cur_slot;
            slice_q       <= restore_rec.slice;
            skipped_q     <= '0;
            unique case (restore_rec.mode)
              SAVE_SLICE: state_q <= T_DATA;
              SAVE_SKIP:  state_q <= T_SKIP;
              default:    state_q <= T_NAL;
            endcase
          end
        end

        // NAL unit header
        T_NAL: begin
          skipped_q <= '0;
          if (abort) begin
            state_q <= T_END;
          end else if (take) begin
            nal_type_q     <= nal_type_e'(view.bits[28:24]);
            nal_ref_idc_q  <= view.bits[30:29];
            load_started_q <= 1'b0;
            if (parse_go) begin
              state_q <= T_PARSE;
            end else begin
              state_q <= T_SKIP;
            end
          end else if (au_end && !head_valid && !past_end) begin
            state_q <= T_END;
          end
        end

        // Header syntax
        T_PARSE: begin
          if (ps_load) begin
            load_started_q <= 1'b1;
          end
          if (abort) begin
            state_q <= T_END;
          end else if (parse_done) begin
            errors_q <= errors_q | parse_err;
            if (parse_err != '0 || parse_drop) begin
              state_q <= T_SKIP;
            end else if (nal_type_q == NAL_SPS || nal_type_q == NAL_PPS) begin
              state_q <= T_STORE;
            end else if (17'(sh.first_mb) >= 17'({1'b0, act_sps.width_mbs_m1} + 9'd1)
                                           * 17'({1'b0, act_sps.height_mbs_m1} + 9'd1)) begin
              errors_q[ERR_HEADER] <= 1'b1;
              state_q              <= T_SKIP;
            end else if (slice_count_q != '0 && sh.first_mb <= last_mb_q) begin
              errors_q[ERR_SLICE_ORDER] <= 1'b1;
              state_q                   <= T_SKIP;
            end else begin
              state_q <= T_ALLOC;
            end
          end
        end
        T_STORE: begin
          if (ps_store_done) begin
            state_q <= T_SKIP;
          end
        end

        // Slice start
        T_ALLOC: begin
          if (abort) begin
            state_q <= T_END;
          end else if (spt_alloc_gnt_i) begin
            entry_q <= spt_alloc_tag_i;
            state_q <= T_PM;
          end
        end
        T_PM: begin
          if (pm_ready_i) begin
            state_q <= T_PM_WAIT;
          end
        end
        T_PM_WAIT: begin
          if (pm_rsp_valid_i) begin
            errors_q <= errors_q | pm_rsp_i.errors;
            if (pm_rsp_i.fail_job) begin
              failed_q <= 1'b1;
              state_q  <= T_SKIP;
            end else begin
              pic_open_q <= 1'b1;
              cur_slot_q <= pm_rsp_i.cur_slot;
              cur_poc_q  <= pm_rsp_i.cur_poc;
              if (abort) begin
                state_q <= T_END;
              end else begin
                state_q <= T_SPW;
              end
            end
          end
        end
        T_SPW: begin
          if (spw_done) begin
            if (abort) begin
              state_q <= T_END;
            end else begin
              state_q <= T_HAND;
            end
          end
        end
        T_HAND: begin
          if (abort) begin
            state_q <= T_END;
          end else if (slice_ready_i) begin
            slice_q       <= slice_o;
            slice_count_q <= slice_count_q + 8'd1;
            last_mb_q     <= sh.first_mb;
            state_q       <= T_DATA;
          end
        end

        // Slice data, read by the syntax decoder
        T_DATA: begin
          if (abort) begin
            state_q <= T_END;
          end else if (save_req_i) begin
            save_mode_q <= SAVE_SLICE;
            state_q     <= T_SAVE_WAIT;
          end else if (slice_end_i) begin
            last_mb_q     <= slice_last_mb_i;
            pic_damaged_q <= pic_damaged_q || slice_err_i;
            state_q       <= T_SKIP;
          end
        end

        // Rest of the NAL unit
        T_SKIP: begin
          if (abort) begin
            state_q <= T_END;
          end else if (past_end) begin
            state_q <= T_SP_NAL;
          end else if (skip) begin
            skipped_q <= skipped_q + 16'(fetch_take);
          end else begin
            state_q <= T_SP_BYTES;
          end
        end
        T_SP_NAL, T_SP_BYTES: begin
          if (sp_ack_i) begin
            if (sp_yield_i) begin
              save_mode_q <= (state_q == T_SP_NAL) ? SAVE_NAL : SAVE_SKIP;
              state_q     <= T_SAVE_WAIT;
            end else begin
              skipped_q <= '0;
              state_q   <= (state_q == T_SP_NAL) ? T_NAL : T_SKIP;
            end
          end
        end

        // Save
        T_SAVE_WAIT: begin
          if (abort) begin
            state_q <= T_END;
          end else if (save_start) begin
            state_q <= T_SAVE;
          end
        end
        T_SAVE: begin
          if (save_done_o) begin
            state_q <= T_IDLE;
          end
        end

        // Picture and job end
        T_END: begin
          if (halted_q || !(pic_open_q || desc_q.eos)) begin
            state_q <= T_JOB_END;
          end else if (pm_ready_i) begin
            state_q <= T_END_WAIT;
          end
        end
        T_END_WAIT: begin
          if (pm_rsp_valid_i) begin
            errors_q      <= errors_q | pm_rsp_i.errors;
            pic_open_q    <= 1'b0;
            pic_damaged_q <= 1'b0;
            state_q       <= T_JOB_END;
          end
        end
        T_JOB_END: begin
          if (job_end_ready_i) begin
            state_q <= T_IDLE;
          end
        end

        default: begin
          state_q <= T_IDLE;
        end
      endcase
    end
  end

  assign slice_open_o = (state_q == T_DATA);

  assign busy_o       = (fetch_busy || ps_busy || state_q != T_IDLE) ? (NUM_CTX'(1) << ctx_q) : '0;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_bs_req, bs_req_valid_o, bs_req_ready_i, bs_req_o)
  `HV_ASSERT_HANDSHAKE(a_slice, slice_valid_o, slice_ready_i, slice_o)
  `HV_ASSERT_HANDSHAKE(a_pm, pm_valid_o, pm_ready_i, pm_o)
  `HV_ASSERT_HANDSHAKE(a_sp, sp_valid_o, sp_ack_i, sp_o)
  `HV_ASSERT_HANDSHAKE(a_job_end, job_end_valid_o, job_end_ready_i, job_end_o)
  `HV_ASSERT(a_take_in_data, !br_take_i || state_q == T_DATA)
  `HV_ASSERT(a_sps_fits, $bits(sps_rec_t) <= 256)
  `HV_ASSERT(a_free_no_write, !(spt_free_valid_o && spw_wr_valid))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
