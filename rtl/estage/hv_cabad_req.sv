// ============================================================================
// hv_cabad_req.sv : element request decode and cache region check
// ============================================================================

module hv_cabad_req
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input se_req_t        req_i,
  input logic     [2:0] cache_valid_i,
  input blk_cat_e       cache_cat_i,

  output elem_t       elem_o,
  output ctl_t        state_o,
  output logic        decode_o,
  output logic        region_needed_o,
  output logic  [1:0] region_o,
  output logic        region_ready_o
);

  localparam logic [1:0] REGION_MB = 2'd0;
  localparam logic [1:0] REGION_LU = 2'd1;
  localparam logic [1:0] REGION_CH = 2'd2;

  assign elem_o = '{
      kind: req_i.kind,
      inc: req_i.ctx_inc,
      cond: req_i.aux[7:0],
      slice: slice_type_e'(req_i.aux[1:0]),
      list: req_i.aux[2],
      cat: req_i.cat,
      max: req_i.max_coeff
    };

  always_comb begin
    state_o         = '0;
    decode_o        = 1'b1;
    region_needed_o = 1'b1;
    region_o        = REGION_MB;
    unique case (req_i.kind)
      SE_MB_SKIP:         state_o.ph = PH_SKIP;
      SE_T8X8:            state_o.ph = PH_T8X8;
      SE_PREV_INTRA:      state_o.ph = PH_PREV;
      SE_REM_INTRA:       state_o.ph = PH_REM;
      SE_CHROMA_PRED:     state_o.ph = PH_CHROMA;
      SE_REF_IDX:         state_o.ph = PH_REF;
      SE_QP_DELTA:        state_o.ph = PH_QP;
      SE_MVD_X, SE_MVD_Y: state_o.ph = PH_MVD;
      SE_CBP:             state_o.ph = PH_CBP_L;
      SE_MB_TYPE: begin
        unique case (slice_type_e'(req_i.aux[1:0]))
          SLICE_I: state_o.ph = PH_MBT_I;
          SLICE_P: state_o.ph = PH_MBT_P;
          SLICE_B: state_o.ph = PH_MBT_B;
          default: begin
            state_o.ph      = PH_DONE;
            state_o.err     = 1'b1;
            region_needed_o = 1'b0;
          end
        endcase
      end
      SE_SUB_MB_TYPE: begin
        if (slice_type_e'(req_i.aux[1:0]) == SLICE_P) begin
          state_o.ph = PH_SUB_P;
        end else if (slice_type_e'(req_i.aux[1:0]) == SLICE_B) begin
          state_o.ph = PH_SUB_B;
        end else begin
          state_o.ph      = PH_DONE;
          state_o.err     = 1'b1;
          region_needed_o = 1'b0;
        end
      end
      SE_END_OF_SLICE: begin
        state_o.ph      = PH_EOS;
        region_needed_o = 1'b0;
      end
      SE_RESIDUAL: begin
        if (req_i.cat == CAT_CHROMA_DC || req_i.cat == CAT_CHROMA_AC) begin
          region_o = REGION_CH;
        end else begin
          region_o = REGION_LU;
        end
        if (req_i.cat == CAT_LUMA_8X8) begin
          state_o.ph      = PH_SIG;
          state_o.hist[0] = 1'b1;
        end else begin
          state_o.ph = PH_CBF;
        end
        if (req_i.cat > CAT_LUMA_8X8 || req_i.max_coeff < 7'd2) begin
          state_o.ph      = PH_DONE;
          state_o.err     = 1'b1;
          region_needed_o = 1'b0;
        end
      end
      default: begin
        decode_o        = 1'b0;
        region_needed_o = 1'b0;
      end
    endcase
  end

  // Contexts of the element's region
  always_comb begin
    unique case (region_o)
      REGION_MB: region_ready_o = cache_valid_i[REGION_MB];
      REGION_CH: region_ready_o = cache_valid_i[REGION_CH];
      default:   region_ready_o = cache_valid_i[REGION_LU] && (cache_cat_i == req_i.cat);
    endcase
  end

  logic unused_fields;

  assign unused_fields = ^{req_i.coef_base, req_i.aux[15:8], req_i.is_cb};

endmodule
