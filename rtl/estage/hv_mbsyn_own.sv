// ============================================================================
// hv_mbsyn_own.sv : macroblock-layer elements, requests and checks
// ============================================================================

module hv_mbsyn_own
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input own_elem_e elem_i,
  input logic      cabac_i,

  // Context terms and conditions
  input slice_type_e            slice_type_i,
  input logic        [     1:0] mbtype_inc_i,
  input logic        [     1:0] mbtype_inc_b_i,
  input logic        [     7:0] cbp_cond_i,
  input logic                   t8x8_present_i,
  input logic        [     1:0] t8x8_inc_i,
  input logic                   qpd_inc_i,
  input logic        [     5:0] intra_base_i,
  input logic        [QP_W-1:0] qp_pred_i,

  input  elem_rsp_t            rsp_i,
  output elem_req_t            req_o,
  output logic                 fail_o,
  output logic      [QP_W-1:0] qp_o
);

  // ==========================================================================
  // Requests
  // ==========================================================================

  always_comb begin
    req_o             = '0;
    req_o.from_reader = !cabac_i;
    req_o.code        = CV_UE;
    req_o.nbits       = 6'd1;
    req_o.te_max      = 6'd1;
    req_o.kind        = SE_MB_TYPE;
    req_o.aux         = {14'd0, slice_type_i};
    unique case (elem_i)
      OWN_TYPE: begin
        req_o.need = 1'b1;
        if (slice_type_i == SLICE_I) begin
          req_o.inc = 3'(mbtype_inc_i);
        end else if (slice_type_i == SLICE_B) begin
          req_o.inc = 3'(mbtype_inc_b_i);
        end
      end
      OWN_CBP: begin
        req_o.need = 1'b1;
        req_o.kind = SE_CBP;
        req_o.aux  = {8'd0, cbp_cond_i};
      end
      OWN_T8X8: begin
        req_o.need = t8x8_present_i;
        req_o.code = CV_BIT;
        req_o.kind = SE_T8X8;
        req_o.inc  = 3'(t8x8_inc_i);
      end
      OWN_QPD: begin
        req_o.need = 1'b1;
        req_o.code = CV_SE;
        req_o.kind = SE_QP_DELTA;
        req_o.inc  = 3'(qpd_inc_i);
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  always_comb begin
    unique case (elem_i)
      OWN_TYPE: fail_o = rsp_i.done && (rsp_i.err || rsp_i.value > 32'(intra_base_i) + 32'sd25);
      OWN_CBP:  fail_o = rsp_i.done && (rsp_i.err || (!cabac_i && rsp_i.value > 47));
      OWN_T8X8: fail_o = t8x8_present_i && rsp_i.done && rsp_i.err;
      OWN_QPD:  fail_o = rsp_i.done && (rsp_i.err || rsp_i.value < -26 || rsp_i.value > 25);
      default:  fail_o = 1'b0;
    endcase
  end

  // QP after mb_qp_delta, wrapped into 0 to 51
  logic signed [7:0] qp_wide;

  always_comb begin
    qp_wide = $signed({2'b00, qp_pred_i}) + $signed(rsp_i.value[7:0]);
    if (qp_wide < 0) begin
      qp_o = QP_W'(qp_wide + 8'sd52);
    end else if (qp_wide > 8'sd51) begin
      qp_o = QP_W'(qp_wide - 8'sd52);
    end else begin
      qp_o = QP_W'(qp_wide);
    end
  end

  logic unused_trunc;

  assign unused_trunc = rsp_i.trunc;

endmodule
