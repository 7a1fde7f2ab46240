// ============================================================================
// hv_mbsyn_elem.sv : element transport to the bit reader and CABAD
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_elem
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Slice-level requests, or the macroblock layer's
  input  slice_req_e             slice_req_i,
  input  slice_type_e            slice_type_i,
  input  logic                   cabac_i,
  input  logic        [     1:0] init_idc_i,
  input  logic        [QP_W-1:0] slice_qp_i,
  input  logic        [     2:0] bit_ofs_i,
  input  logic        [     1:0] skip_inc_i,
  input  elem_req_t              mb_req_i,
  input  logic                   drop_i,
  output logic                   need_o,
  output logic                   taken_o,
  output elem_rsp_t              rsp_o,
  output elem_rsp_t              mb_rsp_o,

  // Bit reader
  input  logic        br_valid_i,
  input  logic [31:0] br_bits_i,
  input  logic        br_at_end_i,
  input  logic        br_overrun_i,
  output logic        br_take_o,
  output logic [ 5:0] br_count_o,

  // CABAD
  output logic               se_req_valid_o,
  input  logic               se_req_ready_i,
  output se_kind_e           se_kind_o,
  output logic        [ 2:0] se_inc_o,
  output logic        [15:0] se_aux_o,
  output logic               se_ahead_o,
  output logic        [ 1:0] se_prev_o,
  input  logic               se_rsp_valid_i,
  input  logic signed [31:0] se_value_i,
  input  logic               se_err_i
);

  logic        [ 1:0] out_q;
  logic        [ 1:0] out_d;
  logic               room;
  logic               answer;
  elem_req_t          own_req;
  elem_req_t          req_i;
  logic signed [31:0] cv_value;
  logic        [ 5:0] cv_len;
  logic               cv_err;

  // ==========================================================================
  // Requests
  // ==========================================================================

  always_comb begin
    own_req             = '0;
    own_req.from_reader = !cabac_i;
    own_req.code        = CV_UE;
    own_req.nbits       = 6'd1;
    own_req.te_max      = 6'd1;
    own_req.kind        = SE_MB_SKIP;
    unique case (slice_req_i)
      SR_INIT: begin
        own_req.need        = 1'b1;
        own_req.from_reader = 1'b0;
        own_req.kind        = SE_SLICE_INIT;
        own_req.aux         = {6'd0, slice_type_i, init_idc_i, slice_qp_i};
      end
      SR_ALIGN: begin
        own_req.need        = (bit_ofs_i != 3'd0);
        own_req.from_reader = 1'b1;
        own_req.code        = CV_BITS;
        own_req.nbits       = 6'(4'd8 - {1'b0, bit_ofs_i});
      end
      SR_ENGINE: begin
        own_req.need        = 1'b1;
        own_req.from_reader = 1'b0;
        own_req.kind        = SE_ENGINE_INIT;
      end
      SR_RUN: begin
        own_req.need        = 1'b1;
        own_req.from_reader = 1'b1;
      end
      SR_SKIP: begin
        own_req.need = 1'b1;
        own_req.aux  = {14'd0, slice_type_i};
        own_req.inc  = 3'(skip_inc_i);
      end
      SR_EOS: begin
        own_req.need = cabac_i;
        own_req.kind = SE_END_OF_SLICE;
      end
      default: ;
    endcase
  end

  assign req_i  = (slice_req_i == SR_LAYER) ? mb_req_i : own_req;
  assign need_o = req_i.need;

  hv_mbsyn_expg u_expg (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .bits_i  (br_bits_i),
    .code_i  (req_i.code),
    .nbits_i (req_i.nbits),
    .te_max_i(req_i.te_max),
    .value_o (cv_value),
    .len_o   (cv_len),
    .err_o   (cv_err)
  );

  // ==========================================================================
  // Completion
  // ==========================================================================

  // CABAD answers come in request order, and an ahead element may still be
  // answered after its sequencer has moved past its last request
  always_comb begin
    rsp_o       = '0;
    rsp_o.value = cv_value;
    if (!stop_i) begin
      if (out_q != '0) begin
        rsp_o.done  = se_rsp_valid_i;
        rsp_o.value = se_value_i;
        rsp_o.err   = se_err_i || br_overrun_i;
        rsp_o.trunc = br_overrun_i;
      end else if (req_i.need && req_i.from_reader) begin
        rsp_o.done  = br_valid_i;
        rsp_o.err   = cv_err || br_at_end_i;
        rsp_o.trunc = br_at_end_i;
      end
    end
  end

  always_comb begin
    mb_rsp_o      = rsp_o;
    mb_rsp_o.done = rsp_o.done && (slice_req_i == SR_LAYER);
  end

  // An ordinary request waits for every answer. An ahead request may have
  // one element before it, which the CABAD holds in its queue.
  assign room           = req_i.ahead ? (out_q != 2'd2) : (out_q == '0);
  assign se_req_valid_o = req_i.need && !req_i.from_reader && !stop_i && room;
  assign se_kind_o      = req_i.kind;
  assign se_inc_o       = req_i.inc;
  assign se_aux_o       = req_i.aux;
  assign se_ahead_o     = req_i.ahead;
  assign se_prev_o      = req_i.prev;
  assign taken_o        = se_req_valid_o && se_req_ready_i;
  assign answer         = (out_q != '0) && se_rsp_valid_i;

  always_comb begin
    br_take_o = rsp_o.done && (out_q == '0) && req_i.from_reader && !cv_err && !br_at_end_i;
  end

  assign br_count_o = cv_len;

  // A failed macroblock layer drops the element that the CABAD still holds
  always_comb begin
    out_d = out_q;
    if (taken_o && !answer) begin
      out_d = out_q + 2'd1;
    end else if (answer && !taken_o) begin
      out_d = out_q - 2'd1;
    end
    if (stop_i || drop_i) begin
      out_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_take_valid, !br_take_o || br_valid_i)
  `HV_ASSERT(a_out_range, out_q != 2'd3)
  `HV_ASSERT(a_take_count, !br_take_o || (br_count_o != '0 && br_count_o <= 6'd32))

endmodule
