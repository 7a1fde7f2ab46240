// ============================================================================
// hv_mbsyn_intra.sv : intra prediction syntax of one macroblock
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_intra
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Slice
  input logic        cabac_i,
  input logic        t8x8_mode_i,
  input logic [15:0] slice_aux_i,

  // Macroblock control
  input  logic       clear_i,
  input  logic       start_i,
  input  logic       i16_i,
  input  logic [1:0] i16_mode_i,
  output logic       done_o,
  output logic       fail_o,

  // Elements
  output elem_req_t req_o,
  input  logic      taken_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  elem_rsp_t rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Neighbour terms of the block of interest
  output logic      [3:0] nb_blk_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  nb_avail_t       intra_avail_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [3:0] pred_mode_i,
  input  logic            blk_left_ok_i,
  input  logic            blk_top_ok_i,
  input  logic            blk_corner_ok_i,
  input  logic      [1:0] t8x8_inc_i,
  input  logic      [1:0] chroma_inc_i,

  // Decoded fields
  output logic             t8x8_o,
  output logic [15:0][3:0] mode_o,
  output logic [ 1:0]      chroma_mode_o
);

  typedef enum logic [2:0] {
    IS_IDLE,
    IS_T8X8,
    IS_PREV,
    IS_CHROMA,
    IS_DONE
  } intra_state_e;

  intra_state_e             state_q;
  logic                     i16_q;
  logic                     t8x8_q;
  logic         [15:0][3:0] mode_q;
  logic         [ 1:0]      chroma_mode_q;
  logic         [ 3:0]      blk_q;
  logic         [ 4:0]      sent_q;
  logic                     all_sent;

  // ==========================================================================
  // Element requests
  // ==========================================================================

  always_comb begin
    req_o             = '0;
    req_o.from_reader = !cabac_i;
    req_o.code        = CV_UE;
    req_o.nbits       = 6'd1;
    req_o.te_max      = 6'd1;
    req_o.kind        = SE_PREV_INTRA;
    unique case (state_q)
      IS_T8X8: begin
        req_o.need = 1'b1;
        req_o.code = CV_BIT;
        req_o.kind = SE_T8X8;
        req_o.aux  = slice_aux_i;
        req_o.inc  = 3'(t8x8_inc_i);
      end
      // The CABAD decodes rem_intra_pred_mode in the same element, and
      // takes the next block's request while it decodes this one
      IS_PREV: begin
        req_o.need  = !all_sent;
        req_o.code  = CV_MODE;
        req_o.aux   = 16'd1;
        req_o.ahead = cabac_i;
      end
      IS_CHROMA: begin
        req_o.need = 1'b1;
        req_o.kind = SE_CHROMA_PRED;
        req_o.aux  = slice_aux_i;
        req_o.inc  = 3'(chroma_inc_i);
      end
      default: ;
    endcase
  end

  assign nb_blk_o = t8x8_q ? {blk_q[1:0], 2'b00} : blk_q;
  assign all_sent = cabac_i && (sent_q == (t8x8_q ? 5'd4 : 5'd16));

  // ==========================================================================
  // Mode checks against the neighbours that a prediction reads
  // ==========================================================================

  logic [3:0] new_mode;
  logic       mode_set;
  logic       mode_bad;
  logic       i16_bad;
  logic       chroma_bad;
  logic [1:0] chroma;

  assign chroma = rsp_i.value[1:0];

  // Both entropy modes answer 8 for a set flag and rem_intra_pred_mode otherwise
  assign mode_set = rsp_i.done && (state_q == IS_PREV);
  assign new_mode = (rsp_i.value[3:0] == 4'd8) ? pred_mode_i
                  : ((rsp_i.value[3:0] < pred_mode_i) ? rsp_i.value[3:0] : rsp_i.value[3:0] + 4'd1);

  assign mode_bad = (mode_needs_left(
    new_mode
  ) && !blk_left_ok_i) || (mode_needs_top(
    new_mode
  ) && !blk_top_ok_i) || (mode_needs_corner(
    new_mode
  ) && !blk_corner_ok_i);
  assign i16_bad    = ((i16_mode_i == 2'd0 || i16_mode_i == 2'd3) && !intra_avail_i.b)
                   || ((i16_mode_i == 2'd1 || i16_mode_i == 2'd3) && !intra_avail_i.a)
                   || (i16_mode_i == 2'd3 && !intra_avail_i.d);
  assign chroma_bad = ((chroma == 2'd2 || chroma == 2'd3) && !intra_avail_i.b)
                   || ((chroma == 2'd1 || chroma == 2'd3) && !intra_avail_i.a)
                   || (chroma == 2'd3 && !intra_avail_i.d);

  assign done_o = (state_q == IS_DONE);
  assign fail_o = (mode_set && !rsp_i.err && mode_bad)
               || (rsp_i.done && rsp_i.err)
               || (rsp_i.done && (state_q == IS_CHROMA)
                   && (rsp_i.value > 3 || rsp_i.value < 0 || chroma_bad || (i16_q && i16_bad)));

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= IS_IDLE;
      i16_q         <= 1'b0;
      t8x8_q        <= 1'b0;
      mode_q        <= '0;
      chroma_mode_q <= '0;
      blk_q         <= '0;
      sent_q        <= '0;
    end else if (clear_i) begin
      state_q       <= IS_IDLE;
      i16_q         <= 1'b0;
      t8x8_q        <= 1'b0;
      mode_q        <= {16{4'd2}};
      chroma_mode_q <= '0;
      blk_q         <= '0;
      sent_q        <= '0;
    end else if (!fail_o) begin
      if (state_q == IS_PREV && taken_i) begin
        sent_q <= sent_q + 5'd1;
      end

      unique case (state_q)
        IS_IDLE: begin
          if (start_i) begin
            i16_q   <= i16_i;
            state_q <= i16_i ? IS_CHROMA : (t8x8_mode_i ? IS_T8X8 : IS_PREV);
          end
        end

        IS_T8X8: begin
          if (rsp_i.done) begin
            t8x8_q  <= rsp_i.value[0];
            state_q <= IS_PREV;
          end
        end

        IS_PREV: begin
          if (mode_set) begin
            if (t8x8_q) begin
              for (int b = 0; b < 4; b++) begin
                mode_q[{blk_q[1:0], 2'(b)}] <= new_mode;
              end
            end else begin
              mode_q[blk_q] <= new_mode;
            end
            blk_q <= blk_q + 1'b1;
            if ((t8x8_q && blk_q == 4'd3) || blk_q == 4'd15) begin
              blk_q   <= '0;
              state_q <= IS_CHROMA;
            end else begin
              state_q <= IS_PREV;
            end
          end
        end

        IS_CHROMA: begin
          if (rsp_i.done) begin
            chroma_mode_q <= chroma;
            state_q       <= IS_DONE;
          end
        end

        IS_DONE: begin
          state_q <= IS_IDLE;
        end

        default: state_q <= IS_IDLE;
      endcase
    end
  end

  assign t8x8_o        = t8x8_q;
  assign mode_o        = mode_q;
  assign chroma_mode_o = chroma_mode_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_intra_start_idle, !start_i || state_q == IS_IDLE || state_q == IS_DONE)
  `HV_ASSERT(a_intra_answer_sent, !(cabac_i && mode_set) || sent_q > 5'(blk_q))
  `HV_ASSERT_KNOWN(a_intra_state_known, state_q)

endmodule
