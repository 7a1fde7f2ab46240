// ============================================================================
// hv_bsfe_parse_vui.sv : VUI and HRD syntax of an SPS
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_parse_vui
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic go_i,
  input  logic abort_i,
  output logic active_o,
  output logic done_o,
  output logic err_o,

  // Element request and result
  output el_kind_e        el_kind_o,
  output logic     [ 5:0] el_bits_o,
  input  logic            el_done_i,
  input  logic     [31:0] el_u_i,

  // Fields kept from the VUI
  output logic       restriction_o,
  output logic [4:0] max_num_reorder_o,
  output logic [4:0] max_dec_buffering_o,
  output logic       oversize_o
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [5:0] {
    V_IDLE,
    V_AR,
    V_AR_IDC,
    V_SAR_W,
    V_SAR_H,
    V_OVERSCAN,
    V_OVERSCAN_OK,
    V_SIGNAL,
    V_FORMAT,
    V_RANGE,
    V_COLOUR,
    V_PRIMARIES,
    V_TRANSFER,
    V_MATRIX,
    V_CHROMA_LOC,
    V_LOC_TOP,
    V_LOC_BOT,
    V_TIMING,
    V_UNITS,
    V_SCALE,
    V_FIXED,
    V_NAL_HRD,
    V_VCL_HRD,
    V_LOW_DELAY,
    V_PIC_STRUCT,
    V_RESTRICT,
    V_MV_BOUND,
    V_BYTES,
    V_BITS,
    V_MV_H,
    V_MV_V,
    V_REORDER,
    V_DPB,
    // Hypothetical reference decoder parameters
    V_HRD_CNT,
    V_HRD_SCALES,
    V_HRD_RATE,
    V_HRD_SIZE,
    V_HRD_CBR,
    V_HRD_TAIL
  } vui_state_e;

  vui_state_e       state_q;
  vui_state_e       hrd_return_q;
  logic       [1:0] hrd_tail_q;
  logic       [4:0] hrd_count_q;
  logic       [4:0] hrd_idx_q;
  el_kind_e         el_kind_q;
  logic       [5:0] el_bits_q;
  logic             done_q;
  logic             err_q;
  logic             restriction_q;
  logic       [4:0] max_num_reorder_q;
  logic       [4:0] max_dec_buffering_q;
  logic             oversize_q;

  logic             el_flag;

  assign el_flag = el_u_i[0];

  // ==========================================================================
  // Element of each state
  // ==========================================================================

  function automatic logic [7:0] element_of(input vui_state_e state, input logic [1:0] tail);
    el_kind_e       el_kind;
    logic     [5:0] el_bits;
    el_kind = EL_U;
    el_bits = 6'd1;
    unique case (state)
      V_AR_IDC, V_PRIMARIES, V_TRANSFER, V_MATRIX, V_HRD_SCALES: el_bits = 6'd8;
      V_SAR_W, V_SAR_H: el_bits = 6'd16;
      V_UNITS, V_SCALE: el_bits = 6'd32;
      V_FORMAT: el_bits = 6'd3;
      V_HRD_TAIL: el_bits = 6'd5;
      V_AR, V_OVERSCAN, V_OVERSCAN_OK, V_SIGNAL, V_RANGE, V_COLOUR, V_CHROMA_LOC,
      V_TIMING, V_FIXED, V_NAL_HRD, V_VCL_HRD, V_PIC_STRUCT, V_RESTRICT,
      V_MV_BOUND, V_HRD_CBR:
      el_bits = 6'd1;
      V_IDLE: begin
        el_kind = EL_NONE;
        el_bits = '0;
      end
      // low_delay_hrd_flag is present only after HRD parameters
      V_LOW_DELAY: el_kind = (tail != 2'b00) ? EL_U : EL_NONE;
      default: begin
        el_kind = EL_UE;
        el_bits = '0;
      end
    endcase
    return {el_kind, el_bits};
  endfunction

  // ==========================================================================
  // Syntax
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= V_IDLE;
      hrd_return_q        <= V_IDLE;
      hrd_tail_q          <= '0;
      hrd_count_q         <= '0;
      hrd_idx_q           <= '0;
      el_kind_q           <= EL_NONE;
      el_bits_q           <= '0;
      done_q              <= 1'b0;
      err_q               <= 1'b0;
      restriction_q       <= 1'b0;
      max_num_reorder_q   <= '0;
      max_dec_buffering_q <= '0;
      oversize_q          <= 1'b0;
    end else begin
      vui_state_e       state_d;
      logic       [1:0] tail_d;
      logic       [7:0] element;
      logic             finish;
      state_d = state_q;
      tail_d  = hrd_tail_q;
      finish  = 1'b0;

      if (abort_i) begin
        state_d = V_IDLE;
      end else if (go_i) begin
        tail_d  = '0;
        state_d = V_AR;
        err_q               <= 1'b0;
        restriction_q       <= 1'b0;
        max_num_reorder_q   <= '0;
        max_dec_buffering_q <= '0;
        oversize_q          <= 1'b0;
      end else if (el_done_i || el_kind_q == EL_NONE) begin
        unique case (state_q)
          V_IDLE:        state_d = V_IDLE;
          V_AR:          state_d = el_flag ? V_AR_IDC : V_OVERSCAN;
          V_AR_IDC:      state_d = (el_u_i[7:0] == 8'd255) ? V_SAR_W : V_OVERSCAN;
          V_SAR_W:       state_d = V_SAR_H;
          V_SAR_H:       state_d = V_OVERSCAN;
          V_OVERSCAN:    state_d = el_flag ? V_OVERSCAN_OK : V_SIGNAL;
          V_OVERSCAN_OK: state_d = V_SIGNAL;
          V_SIGNAL:      state_d = el_flag ? V_FORMAT : V_CHROMA_LOC;
          V_FORMAT:      state_d = V_RANGE;
          V_RANGE:       state_d = V_COLOUR;
          V_COLOUR:      state_d = el_flag ? V_PRIMARIES : V_CHROMA_LOC;
          V_PRIMARIES:   state_d = V_TRANSFER;
          V_TRANSFER:    state_d = V_MATRIX;
          V_MATRIX:      state_d = V_CHROMA_LOC;
          V_CHROMA_LOC:  state_d = el_flag ? V_LOC_TOP : V_TIMING;
          V_LOC_TOP:     state_d = V_LOC_BOT;
          V_LOC_BOT:     state_d = V_TIMING;
          V_TIMING:      state_d = el_flag ? V_UNITS : V_NAL_HRD;
          V_UNITS:       state_d = V_SCALE;
          V_SCALE:       state_d = V_FIXED;
          V_FIXED:       state_d = V_NAL_HRD;
          V_NAL_HRD, V_VCL_HRD: begin
            tail_d = {hrd_tail_q[0], el_flag};
            if (el_flag) begin
              hrd_return_q <= (state_q == V_NAL_HRD) ? V_VCL_HRD : V_LOW_DELAY;
              state_d = V_HRD_CNT;
            end else begin
              state_d = (state_q == V_NAL_HRD) ? V_VCL_HRD : V_LOW_DELAY;
            end
          end
          V_LOW_DELAY:   state_d = V_PIC_STRUCT;
          V_PIC_STRUCT:  state_d = V_RESTRICT;
          V_RESTRICT: begin
            restriction_q <= el_flag;
            if (el_flag) begin
              state_d = V_MV_BOUND;
            end else begin
              finish = 1'b1;
            end
          end
          V_MV_BOUND:    state_d = V_BYTES;
          V_BYTES:       state_d = V_BITS;
          V_BITS:        state_d = V_MV_H;
          V_MV_H:        state_d = V_MV_V;
          V_MV_V:        state_d = V_REORDER;
          V_REORDER: begin
            max_num_reorder_q <= (el_u_i > 32'd16) ? 5'd16 : el_u_i[4:0];
            state_d = V_DPB;
          end
          V_DPB: begin
            max_dec_buffering_q <= (el_u_i > 32'd16) ? 5'd16 : el_u_i[4:0];
            oversize_q          <= (el_u_i > 32'd16);
            finish = 1'b1;
          end

          // HRD parameters, skipped
          V_HRD_CNT: begin
            hrd_count_q <= el_u_i[4:0];
            hrd_idx_q   <= '0;
            if (el_u_i > 32'd31) begin
              err_q <= 1'b1;
              finish = 1'b1;
            end else begin
              state_d = V_HRD_SCALES;
            end
          end
          V_HRD_SCALES: state_d = V_HRD_RATE;
          V_HRD_RATE:   state_d = V_HRD_SIZE;
          V_HRD_SIZE:   state_d = V_HRD_CBR;
          V_HRD_CBR: begin
            hrd_idx_q <= hrd_idx_q + 5'd1;
            if (hrd_idx_q == hrd_count_q) begin
              hrd_count_q <= 5'd3;
              hrd_idx_q   <= '0;
              state_d = V_HRD_TAIL;
            end else begin
              state_d = V_HRD_RATE;
            end
          end
          V_HRD_TAIL: begin
            hrd_idx_q <= hrd_idx_q + 5'd1;
            if (hrd_idx_q == hrd_count_q) begin
              state_d = hrd_return_q;
            end
          end
          default: begin
            finish = 1'b1;
          end
        endcase
      end

      if (finish) begin
        state_d = V_IDLE;
      end
      element = element_of(state_d, tail_d);

      state_q    <= state_d;
      hrd_tail_q <= tail_d;
      done_q     <= finish;
      el_kind_q  <= el_kind_e'(element[7:6]);
      el_bits_q  <= element[5:0];
    end
  end

  assign active_o            = (state_q != V_IDLE);
  assign done_o              = done_q;
  assign err_o               = err_q;
  assign el_kind_o           = el_kind_q;
  assign el_bits_o           = el_bits_q;
  assign restriction_o       = restriction_q;
  assign max_num_reorder_o   = max_num_reorder_q;
  assign max_dec_buffering_o = max_dec_buffering_q;
  assign oversize_o          = oversize_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_go_idle, !go_i || state_q == V_IDLE)
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
