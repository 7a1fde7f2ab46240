// ============================================================================
// hv_bsfe_req.sv : slice header and picture manager request
// ============================================================================

module hv_bsfe_req
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  // Parsed slice and its parameter sets
  input sh_info_t       sh_i,
  input sps_rec_t       sps_i,
  input pps_rec_t       pps_i,
  input logic           idr_i,
  input logic     [1:0] nal_ref_idc_i,

  // Job and picture state
  input logic      [   CTX_W-1:0] ctx_i,
  input job_desc_t                desc_i,
  input logic      [         5:0] slot_count_i,
  input logic      [SP_TAG_W-1:0] entry_i,
  input logic      [         7:0] slice_count_i,
  input logic      [  SLOT_W-1:0] cur_slot_i,
  input logic      [   POC_W-1:0] cur_poc_i,
  input logic                     pic_open_i,
  input logic                     damaged_i,
  input logic                     slice_start_i,

  output slice_hdr_t slice_o,
  output pm_req_t    pm_o
);

  // ==========================================================================
  // Slice header to the syntax decoder
  // ==========================================================================

  always_comb begin
    slice_o                      = '0;
    slice_o.ctx                  = ctx_i;
    slice_o.sp_tag               = entry_i;
    slice_o.first_mb             = sh_i.first_mb;
    slice_o.slice_type           = sh_i.slice_type;
    slice_o.idr                  = idr_i;
    slice_o.nal_ref_idc          = nal_ref_idc_i;
    slice_o.frame_num            = sh_i.frame_num;
    slice_o.width_mbs            = {1'b0, sps_i.width_mbs_m1} + 1'b1;
    slice_o.height_mbs           = MBY_W'(sps_i.height_mbs_m1) + 1'b1;
    slice_o.cabac                = pps_i.cabac;
    slice_o.cabac_init_idc       = sh_i.cabac_init_idc;
    slice_o.slice_qp             = sh_i.slice_qp;
    slice_o.chroma_qp_ofs        = pps_i.chroma_qp_ofs;
    slice_o.chroma_qp_ofs2       = pps_i.chroma_qp_ofs2;
    slice_o.t8x8_mode            = pps_i.t8x8_mode;
    slice_o.constrained_intra    = pps_i.constrained_intra;
    slice_o.direct_spatial       = sh_i.direct_spatial;
    slice_o.direct_8x8_inference = sps_i.direct_8x8_inference;
    slice_o.wp_mode              = WP_DEFAULT;
    if (sh_i.slice_type == SLICE_P && pps_i.weighted_pred) begin
      slice_o.wp_mode = WP_EXPLICIT;
    end else if (sh_i.slice_type == SLICE_B && pps_i.weighted_bipred == 2'd1) begin
      slice_o.wp_mode = WP_EXPLICIT;
    end else if (sh_i.slice_type == SLICE_B && pps_i.weighted_bipred == 2'd2) begin
      slice_o.wp_mode = WP_IMPLICIT;
    end
    slice_o.num_ref_l0 = sh_i.num_ref_l0;
    slice_o.num_ref_l1 = sh_i.num_ref_l1;
    slice_o.dbf_idc    = sh_i.dbf_idc;
    slice_o.alpha_off  = sh_i.alpha_off;
    slice_o.beta_off   = sh_i.beta_off;
    slice_o.slice_id   = slice_count_i;
    slice_o.cur_slot   = cur_slot_i;
    slice_o.cur_poc    = cur_poc_i;
  end

  // ==========================================================================
  // Picture manager request
  // ==========================================================================

  // A picture end or flush carries no slice header. After a resume the
  // header registers and the active parameter sets belong to whichever
  // context was parsed last, and the picture manager takes what it needs at
  // picture end from its own saved state.
  always_comb begin
    pm_o                  = '0;
    pm_o.first            = !pic_open_i;
    pm_o.eos              = desc_i.eos;
    pm_o.damaged          = damaged_i;
    pm_o.slice.ctx        = ctx_i;
    pm_o.slice.tag        = desc_i.tag;
    pm_o.slice.slot_count = slot_count_i;
    if (slice_start_i) begin
      pm_o.kind                   = PM_SLICE;
      pm_o.slice.idr              = idr_i;
      pm_o.slice.nal_ref_idc      = nal_ref_idc_i;
      pm_o.slice.slice_type       = sh_i.slice_type;
      pm_o.slice.frame_num        = sh_i.frame_num;
      pm_o.slice.poc_lsb          = sh_i.poc_lsb;
      pm_o.slice.delta_poc_bottom = sh_i.delta_poc_bottom;
      pm_o.slice.delta_poc0       = sh_i.delta_poc0;
      pm_o.slice.delta_poc1       = sh_i.delta_poc1;
      pm_o.slice.num_ref_l0       = sh_i.num_ref_l0;
      pm_o.slice.num_ref_l1       = sh_i.num_ref_l1;
      pm_o.slice.no_output_prior  = sh_i.no_output_prior;
      pm_o.slice.long_term_ref    = sh_i.long_term_ref;
      pm_o.slice.adaptive_marking = sh_i.adaptive_marking;
      pm_o.slice.sps              = sps_i;
      pm_o.slice.sps_id           = pps_i.sps_id;
    end else if (pic_open_i) begin
      pm_o.kind = PM_PIC_END;
    end else begin
      pm_o.kind = PM_FLUSH;
    end
  end

  logic unused_req;
  assign unused_req = ^{sh_i, pps_i, desc_i};

endmodule
