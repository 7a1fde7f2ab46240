// ============================================================================
// hv_mbsyn_seq.sv : slice and macroblock sequencer of the syntax decoder
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_seq
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration and control
  input logic [7:0] switch_n_i,
  input logic       stop_i,
  input logic       hold_i,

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
  input  logic                       save_req_i,
  output logic                       save_done_o,
  input  logic                       restore_req_i,
  output logic                       restore_done_o,
  input  logic                       resume_tag_valid_i,
  input  logic        [SP_TAG_W-1:0] resume_tag_i,
  output logic                       save_go_o,
  output logic                       restore_go_o,
  output mbsyn_save_t                save_now_o,
  input  mbsyn_save_t                save_back_i,
  input  logic                       sv_idle_i,
  input  logic                       sv_write_done_i,
  input  logic                       sv_read_done_i,

  // Bit reader state
  input logic br_valid_i,
  input logic br_overrun_i,
  input logic br_more_data_i,

  // Element transport
  output slice_req_e slice_req_o,
  input  logic       req_need_i,
  input  elem_rsp_t  rsp_i,

  // Macroblock layer
  output slice_hdr_t             hdr_o,
  output logic       [MBX_W-1:0] mb_x_o,
  output logic       [MBY_W-1:0] mb_y_o,
  output logic                   first_in_pic_o,
  output logic                   last_in_pic_o,
  output logic                   first_in_slice_o,
  output logic                   row_end_o,
  output logic                   conceal_o,
  output syn_edge_t              left_o,
  output above_win_t             above_o,
  output logic       [ QP_W-1:0] qp_pred_o,
  output logic                   qpd_inc_o,
  output logic                   mb_clear_o,
  output logic                   mb_start_o,
  input  logic                   mb_done_i,
  input  logic                   mb_fail_i,
  input  logic       [      3:0] mb_fail_bit_i,
  input  logic                   mb_busy_i,
  input  logic       [ QP_W-1:0] mb_qp_i,
  input  logic                   mb_qpd_nz_i,
  input  syn_edge_t              right_i,

  // Output register
  output logic       emit_mb_o,
  output logic       emit_marker_o,
  output rec_kind_e  marker_kind_o,
  output above_win_t out_above_o,
  input  logic       syn_valid_i,
  input  logic       syn_ready_i,

  // Coefficient slots
  input  logic coef_room_i,
  output logic coef_commit_o,
  output logic coef_discard_o,

  // Above neighbours
  output logic         above_start_valid_o,
  output above_start_t above_start_o,
  input  logic         above_valid_i,
  output logic         above_ready_o,
  input  above_win_t   above_i,

  output logic busy_o
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FLUSH,
    ST_FLUSH_END,
    ST_SLICE,
    ST_GAP,
    ST_CINIT,
    ST_CALIGN,
    ST_EINIT,
    ST_MB,
    ST_SP,
    ST_SWITCH,
    ST_PARK,
    ST_SKIP_RUN,
    ST_SKIP_FLAG,
    ST_SKIP_EMIT,
    ST_LAYER,
    ST_EMIT,
    ST_EOS,
    ST_ERR,
    ST_END,
    ST_SAVE,
    ST_RESTORE
  } state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  state_e                    state_q;
  slice_hdr_t                hdr_q;
  logic                      cabac;
  logic       [MBADDR_W-1:0] mb_addr;
  logic       [   MBX_W-1:0] mb_x;
  logic       [   MBY_W-1:0] mb_y;
  logic       [MBADDR_W-1:0] pic_size;
  logic                      first_mb_q;
  logic                      sp_skip_q;
  logic       [         7:0] sp_count_q;
  logic                      above_start_q;
  logic                      above_have_q;
  above_win_t                above_q;

  // Picture coverage and the held end of a slice that stopped short of the
  // picture end: its end marker waits until the macroblocks after it are
  // concealed under its own slice parameters
  logic                      pic_open;
  logic       [  SLOT_W-1:0] pic_slot;
  logic       [   POC_W-1:0] pic_poc;
  logic       [MBADDR_W-1:0] next_expected;
  logic                      end_held_q;
  logic       [MBADDR_W-1:0] flush_to_q;
  logic                      gap_err_q;

  // Previous macroblock in decoding order and skip run
  logic       [    QP_W-1:0] qp_pred_q;
  logic                      prev_valid_q;
  logic                      prev_qpd_nz_q;
  logic       [  MBADDR_W:0] skip_left_q;
  logic                      run_read_q;
  syn_edge_t                 left_q;

  // Errors
  logic                      err_q;
  logic       [   ERR_W-1:0] err_bits_q;
  logic                      slice_err_q;

  // Output record
  logic                      out_free;

  assign cabac    = hdr_q.cabac;
  assign out_free = !syn_valid_i || syn_ready_i;

  // ==========================================================================
  // Element transport
  // ==========================================================================

  always_comb begin
    unique case (state_q)
      ST_CINIT:     slice_req_o = SR_INIT;
      ST_CALIGN:    slice_req_o = SR_ALIGN;
      ST_EINIT:     slice_req_o = SR_ENGINE;
      ST_SKIP_RUN:  slice_req_o = SR_RUN;
      ST_SKIP_FLAG: slice_req_o = SR_SKIP;
      ST_EOS:       slice_req_o = SR_EOS;
      ST_LAYER:     slice_req_o = SR_LAYER;
      default:      slice_req_o = SR_NONE;
    endcase
  end


  // ==========================================================================
  // Macroblock layer
  // ==========================================================================

  logic pic_last;
  logic row_last;
  logic conceal_now;
  logic mb_clear;
  logic layer_go;


  assign hdr_o            = hdr_q;
  assign mb_x_o           = mb_x;
  assign mb_y_o           = mb_y;
  assign first_in_pic_o   = (mb_addr == '0);
  assign last_in_pic_o    = pic_last;
  assign first_in_slice_o = first_mb_q;
  assign row_end_o        = row_last;
  assign conceal_o        = conceal_now;
  assign left_o           = left_q;
  assign above_o          = above_q;
  assign qp_pred_o        = qp_pred_q;
  assign qpd_inc_o        = prev_valid_q && prev_qpd_nz_q;
  assign mb_clear_o       = mb_clear;
  assign mb_start_o       = (state_q == ST_LAYER) || layer_go;

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic      emit_mb;
  logic      emit_marker;
  logic      hold_end;
  rec_kind_e marker_kind;

  assign emit_mb_o     = emit_mb;
  assign emit_marker_o = emit_marker;
  assign marker_kind_o = marker_kind;
  assign out_above_o   = (state_q == ST_GAP || state_q == ST_FLUSH) ? '0 : above_q;

  // ==========================================================================
  // Switch points
  // ==========================================================================

  logic sp_row;
  logic sp_interval;
  logic sp_due;

  assign sp_row      = (mb_x == '0) && !first_mb_q;
  assign sp_interval = (switch_n_i != 8'd0) && (sp_count_q >= switch_n_i) && !first_mb_q;
  assign sp_due      = (sp_row || sp_interval) && !sp_skip_q;

  assign sp_valid_o  = (state_q == ST_SP);
  assign sp_kind_o   = sp_row ? SP_ROW_END : SP_INTERVAL;
  assign parked_o    = (state_q == ST_PARK) && !syn_valid_i;

  // ==========================================================================
  // Save record
  // ==========================================================================

  mbsyn_save_t save_now;
  logic        save_go;
  logic        restore_go;

  always_comb begin
    save_now               = '0;
    save_now.in_slice      = (state_q == ST_PARK);
    save_now.hdr           = hdr_q;
    save_now.mb_addr       = mb_addr;
    save_now.mb_x          = mb_x;
    save_now.mb_y          = mb_y;
    save_now.pic_size      = pic_size;
    save_now.skip_left     = skip_left_q;
    save_now.run_read      = run_read_q;
    save_now.qp_pred       = qp_pred_q;
    save_now.prev_valid    = prev_valid_q;
    save_now.prev_qpd_nz   = prev_qpd_nz_q;
    save_now.sp_count      = sp_count_q;
    save_now.pic_open      = pic_open;
    save_now.next_expected = next_expected;
    save_now.pic_slot      = pic_slot;
    save_now.pic_poc       = pic_poc;
    save_now.end_held      = end_held_q;
    save_now.left          = left_q;
    save_now.err           = err_q;
    save_now.err_bits      = err_bits_q;
    save_now.slice_err     = slice_err_q;
    save_now.gap_err       = gap_err_q;
  end

  assign save_go    = save_req_i && (state_q == ST_PARK || state_q == ST_IDLE) && !syn_valid_i
                   && sv_idle_i;
  assign restore_go = restore_req_i && state_q == ST_IDLE && sv_idle_i;

  assign save_now_o = save_now;
  assign save_go_o = save_go;
  assign restore_go_o = restore_go;

  assign save_done_o = (state_q == ST_SAVE) && sv_write_done_i;
  assign restore_done_o = (state_q == ST_RESTORE) && sv_read_done_i;

  // ==========================================================================
  // Above stream
  // ==========================================================================

  assign above_start_valid_o = above_start_q;
  assign above_start_o.mb_x = mb_x;
  assign above_start_o.mb_y = mb_y;
  assign above_start_o.width_mbs = hdr_q.width_mbs;
  assign above_ready_o = (state_q == ST_MB) && !above_have_q && !above_start_q;

  // ==========================================================================
  // Main sequencer
  // ==========================================================================

  logic                new_pic;
  logic                flush_go;
  logic [MBADDR_W-1:0] flush_to;
  logic                cut;
  logic                stopping;
  logic                pos_take;
  logic                pos_rewind;
  logic                pos_close;
  logic                pos_restore;

  hv_mbsyn_pos u_pos (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slice_i        (slice_i),
    .width_mbs_i    (hdr_q.width_mbs),
    .job_end_i      (job_end_i),
    .stop_i         (stop_i),
    .take_i         (pos_take),
    .step_i         (emit_mb),
    .rewind_i       (pos_rewind),
    .close_i        (pos_close),
    .restore_i      (pos_restore),
    .back_i         (save_back_i),
    .mb_addr_o      (mb_addr),
    .mb_x_o         (mb_x),
    .mb_y_o         (mb_y),
    .pic_size_o     (pic_size),
    .pic_last_o     (pic_last),
    .row_last_o     (row_last),
    .pic_open_o     (pic_open),
    .pic_slot_o     (pic_slot),
    .pic_poc_o      (pic_poc),
    .next_expected_o(next_expected),
    .new_pic_o      (new_pic),
    .flush_to_o     (flush_to)
  );

  // Position updates, in the states that the sequencer below names
  // A switch once taken ends through the save, and E sends the end marker
  // of its entry then. Ending the slice here as well would free the entry
  // a second time.
  assign stopping = stop_i && state_q != ST_IDLE && state_q != ST_PARK && state_q != ST_SAVE
                 && state_q != ST_RESTORE && state_q != ST_END && state_q != ST_FLUSH_END
                 && state_q != ST_SWITCH && !(state_q == ST_SP && sp_ack_i && sp_yield_i);

  // The macroblock layer starts in the cycle that the sequencer moves to it
  always_comb begin
    layer_go = 1'b0;
    unique case (state_q)
      ST_MB: begin
        layer_go = !hold_i && (mb_addr < pic_size) && !sp_due && above_have_q
                && ((hdr_q.slice_type == SLICE_I) || (!cabac && run_read_q && skip_left_q == '0));
      end
      ST_SKIP_RUN:  layer_go = rsp_i.done && !rsp_i.err && (rsp_i.value == 0);
      ST_SKIP_FLAG: layer_go = rsp_i.done && !rsp_i.err && !rsp_i.value[0];
      default:      layer_go = 1'b0;
    endcase
    if (stopping) begin
      layer_go = 1'b0;
    end
  end

  assign pos_take    = (state_q == ST_IDLE) && !save_go && !restore_go && !flush_go
                    && slice_valid_i && slice_ready_o;
  assign pos_rewind  = ((state_q == ST_IDLE) && !save_go && !restore_go && flush_go)
                    || ((state_q == ST_SLICE) && !stopping);
  assign pos_close   = ((state_q == ST_IDLE) && !save_go && !restore_go && !flush_go
                     && !(slice_valid_i && slice_ready_o) && job_end_i && !end_held_q)
                    || ((state_q == ST_SAVE) && sv_write_done_i);
  assign pos_restore = (state_q == ST_RESTORE) && sv_read_done_i;

  // A slice offered under a stop is taken and ended at once, because the
  // front end keeps every offer until it is taken
  assign slice_ready_o = (state_q == ST_IDLE) && !end_held_q && !hold_i && !save_req_i
                      && !restore_req_i;
  assign pic_start_o = slice_valid_i && slice_ready_o && new_pic;

  // A held slice end is released by the job end or by the next slice, after
  // the macroblocks up to that slice or to the picture end are concealed
  assign flush_go = (state_q == ST_IDLE) && end_held_q && !hold_i && !save_req_i && !restore_req_i
                 && (job_end_i || slice_valid_i || stop_i);

  // Emission conditions. In CAVLC the overrun flag of the bit reader marks
  // a macroblock that was finished on the zero bits past a cut unit.
  assign cut = !cabac && br_overrun_i;
  assign conceal_now = (state_q == ST_GAP) || (state_q == ST_ERR) || (state_q == ST_FLUSH);
  assign emit_mb     = (((state_q == ST_EMIT || state_q == ST_SKIP_EMIT) && !cut)
                     || (state_q == ST_GAP && mb_addr != hdr_q.first_mb && mb_addr < pic_size)
                     || (state_q == ST_FLUSH && mb_addr < flush_to_q)
                     || (state_q == ST_ERR && mb_addr < pic_size))
                    && out_free && coef_room_i && !mb_busy_i && !stop_i;
  assign hold_end    = (state_q == ST_END) && !stop_i && !err_bits_q[ERR_TIMEOUT] && pic_open
                    && (next_expected < pic_size);
  assign emit_marker = (((state_q == ST_END) && !hold_end) || (state_q == ST_SWITCH)
                     || (state_q == ST_FLUSH_END)) && out_free;
  assign marker_kind = (state_q == ST_SWITCH) ? REC_SWITCH : REC_END;

  assign coef_commit_o = emit_mb;
  assign coef_discard_o = (state_q == ST_ERR && emit_mb) || (stop_i && state_q != ST_IDLE);

  assign mb_clear = (state_q == ST_SLICE) || (state_q == ST_MB);

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic fail(input int unsigned bit_index);
    err_q                 <= 1'b1;
    err_bits_q[bit_index] <= 1'b1;
    state_q               <= ST_ERR;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // After the macroblock layer: move to the next macroblock, which the
  // position unit takes from emit_mb
  task automatic advance();
    first_mb_q   <= 1'b0;
    sp_skip_q    <= 1'b0;
    sp_count_q   <= row_last ? 8'd0 : sp_count_q + 8'd1;
    above_have_q <= 1'b0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      hdr_q         <= '0;
      first_mb_q    <= 1'b0;
      sp_skip_q     <= 1'b0;
      sp_count_q    <= '0;
      above_start_q <= 1'b0;
      above_have_q  <= 1'b0;
      above_q       <= '0;
      end_held_q    <= 1'b0;
      flush_to_q    <= '0;
      gap_err_q     <= 1'b0;
      qp_pred_q     <= '0;
      prev_valid_q  <= 1'b0;
      prev_qpd_nz_q <= 1'b0;
      skip_left_q   <= '0;
      run_read_q    <= 1'b0;
      left_q        <= '0;
      err_q         <= 1'b0;
      err_bits_q    <= '0;
      slice_err_q   <= 1'b0;
    end else begin
      if (above_start_q) begin
        above_start_q <= 1'b0;
      end
      if (above_valid_i && above_ready_o) begin
        above_q      <= above_i;
        above_have_q <= 1'b1;
      end

      if (stopping) begin
        err_bits_q[ERR_TIMEOUT] <= 1'b1;
        state_q                 <= (state_q == ST_FLUSH) ? ST_FLUSH_END : ST_END;
      end else begin
        unique case (state_q)
          // ------------------------------------------------------------------
          // Slice start, held slice ends and gap concealment
          // ------------------------------------------------------------------
          // A gap concealed in front of the slice is reported again at the
          // end of that slice, so that its picture is marked as damaged
          ST_IDLE: begin
            err_q                      <= 1'b0;
            err_bits_q                 <= '0;
            err_bits_q[ERR_MISSING_MB] <= gap_err_q;
            slice_err_q                <= 1'b0;
            if (pos_take || pos_close) begin
              gap_err_q <= 1'b0;
            end
            if (save_go) begin
              state_q <= ST_SAVE;
            end else if (restore_go) begin
              state_q <= ST_RESTORE;
            end else if (flush_go) begin
              flush_to_q <= flush_to;
              state_q    <= stop_i ? ST_FLUSH_END : ST_FLUSH;
            end else if (slice_valid_i && slice_ready_o) begin
              hdr_q     <= slice_i;
              qp_pred_q <= slice_i.slice_qp;
              state_q   <= ST_SLICE;
            end
          end

          // Rest of a held slice, up to the next slice or the picture end
          ST_FLUSH: begin
            if (mb_addr >= flush_to_q) begin
              state_q <= ST_FLUSH_END;
            end else if (emit_mb) begin
              left_q.avail               <= 1'b0;
              err_bits_q[ERR_MISSING_MB] <= 1'b1;
              gap_err_q                  <= (flush_to_q < pic_size);
            end
          end

          ST_FLUSH_END: begin
            if (emit_marker) begin
              end_held_q <= 1'b0;
              state_q    <= ST_IDLE;
            end
          end

          ST_SLICE: begin
            prev_valid_q  <= 1'b0;
            prev_qpd_nz_q <= 1'b0;
            skip_left_q   <= '0;
            run_read_q    <= 1'b0;
            first_mb_q    <= 1'b1;
            sp_skip_q     <= 1'b1;
            sp_count_q    <= '0;
            if (hdr_q.first_mb < next_expected) begin
              err_bits_q[ERR_SLICE_ORDER] <= 1'b1;
              slice_err_q                 <= 1'b1;
              state_q                     <= ST_END;
            end else begin
              state_q <= ST_GAP;
            end
          end

          // Conceal from the first uncovered macroblock up to first_mb
          ST_GAP: begin
            if (mb_addr == hdr_q.first_mb || mb_addr >= pic_size) begin
              if (mb_addr >= pic_size) begin
                state_q <= ST_END;
              end else begin
                state_q       <= cabac ? ST_CINIT : ST_MB;
                above_start_q <= 1'b1;
                above_have_q  <= 1'b0;
              end
            end else if (emit_mb) begin
              left_q.avail               <= 1'b0;
              err_bits_q[ERR_MISSING_MB] <= 1'b1;
            end
          end

          ST_CINIT: begin
            if (rsp_i.done) begin
              state_q <= ST_CALIGN;
            end
          end

          ST_CALIGN: begin
            if (!req_need_i || rsp_i.done) begin
              state_q <= ST_EINIT;
            end
          end

          // codIOffset 510 or 511 comes back as an element error
          ST_EINIT: begin
            if (rsp_i.done) begin
              if (rsp_i.err) begin
                fail(rsp_i.trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else begin
                state_q <= ST_MB;
              end
            end
          end

          // ------------------------------------------------------------------
          // Macroblock start, switch points
          // ------------------------------------------------------------------
          // The other units may still be restoring, so hold before the first element
          ST_MB: begin
            if (hold_i) begin
              state_q <= ST_MB;
            end else if (mb_addr >= pic_size) begin
              fail(ERR_SKIP_RUN);
            end else if (sp_due) begin
              state_q <= ST_SP;
            end else if (above_have_q) begin
              if (hdr_q.slice_type == SLICE_I) begin
                state_q <= ST_LAYER;
              end else if (cabac) begin
                state_q <= ST_SKIP_FLAG;
              end else if (!run_read_q) begin
                state_q <= ST_SKIP_RUN;
              end else if (skip_left_q != '0) begin
                state_q <= ST_SKIP_EMIT;
              end else begin
                state_q <= ST_LAYER;
              end
            end
          end

          ST_SP: begin
            if (sp_ack_i) begin
              sp_count_q <= '0;
              sp_skip_q  <= 1'b1;
              state_q    <= sp_yield_i ? ST_SWITCH : ST_MB;
            end
          end

          ST_SWITCH: begin
            if (emit_marker) begin
              state_q <= ST_PARK;
            end
          end

          // A stop before the save leaves the save to E, which ends the job
          ST_PARK: begin
            if (save_go) begin
              state_q <= ST_SAVE;
            end else if (stop_i) begin
              state_q <= ST_IDLE;
            end
          end

          // ------------------------------------------------------------------
          // Skipped macroblocks
          // ------------------------------------------------------------------
          ST_SKIP_RUN: begin
            if (rsp_i.done) begin
              run_read_q  <= 1'b1;
              skip_left_q <= (MBADDR_W + 1)'(rsp_i.value);
              if (rsp_i.err) begin
                fail(rsp_i.trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else if (rsp_i.value > 32'(pic_size - mb_addr)) begin
                fail(ERR_SKIP_RUN);
              end else if (rsp_i.value == 0) begin
                state_q <= ST_LAYER;
              end else begin
                state_q <= ST_SKIP_EMIT;
              end
            end
          end

          ST_SKIP_FLAG: begin
            if (rsp_i.done) begin
              if (rsp_i.err) begin
                fail(rsp_i.trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else if (rsp_i.value[0]) begin
                state_q <= ST_SKIP_EMIT;
              end else begin
                state_q <= ST_LAYER;
              end
            end
          end

          ST_SKIP_EMIT: begin
            if (cut) begin
              fail(ERR_TRUNCATED);
            end else if (emit_mb) begin
              left_q        <= right_i;
              prev_valid_q  <= 1'b1;
              prev_qpd_nz_q <= 1'b0;
              advance();
              if (cabac) begin
                state_q <= ST_EOS;
              end else begin
                skip_left_q <= skip_left_q - 1'b1;
                // The last macroblock of a run is followed by a more-data check
                state_q     <= (skip_left_q == (MBADDR_W + 1)'(1)) ? ST_EOS : ST_MB;
              end
            end
          end

          // ------------------------------------------------------------------
          // Macroblock layer in its own sequencer
          // ------------------------------------------------------------------
          ST_LAYER: begin
            run_read_q <= 1'b0;
            if (mb_fail_i) begin
              fail(int'(mb_fail_bit_i));
            end else if (mb_done_i) begin
              state_q <= ST_EMIT;
            end
          end

          // ------------------------------------------------------------------
          // Record out, end of slice
          // ------------------------------------------------------------------
          ST_EMIT: begin
            if (cut) begin
              fail(ERR_TRUNCATED);
            end else if (emit_mb) begin
              left_q        <= right_i;
              prev_valid_q  <= 1'b1;
              prev_qpd_nz_q <= mb_qpd_nz_i;
              qp_pred_q     <= mb_qp_i;
              advance();
              state_q <= ST_EOS;
            end
          end

          // A CAVLC macroblock can finish on the zero bits past a cut unit,
          // so the slice is failed here rather than ended quietly
          ST_EOS: begin
            if (!cabac) begin
              if (br_overrun_i) begin
                fail(ERR_TRUNCATED);
              end else if (br_valid_i) begin
                state_q <= br_more_data_i ? ST_MB : ST_END;
              end
            end else if (rsp_i.done) begin
              if (rsp_i.err) begin
                fail(rsp_i.trunc ? ERR_TRUNCATED : ERR_SYNTAX);
              end else if (rsp_i.value[0]) begin
                state_q <= ST_END;
              end else begin
                state_q <= ST_MB;
              end
            end
          end

          // The failing macroblock is concealed, the rest of the slice later
          // An element that failed on the zero bits past a cut unit counts as
          // the truncation that the bit reader flagged after its take
          ST_ERR: begin
            slice_err_q <= 1'b1;
            if (cut) begin
              err_bits_q[ERR_TRUNCATED] <= 1'b1;
              err_bits_q[ERR_SYNTAX]    <= 1'b0;
              err_bits_q[ERR_SKIP_RUN]  <= 1'b0;
              err_bits_q[ERR_REF_IDX]   <= 1'b0;
            end
            if (mb_addr >= pic_size) begin
              state_q <= ST_END;
            end else if (emit_mb) begin
              left_q.avail               <= 1'b0;
              err_bits_q[ERR_MISSING_MB] <= 1'b1;
              state_q                    <= ST_END;
            end
          end

          ST_END: begin
            if (hold_end) begin
              end_held_q <= 1'b1;
              state_q    <= ST_IDLE;
            end else if (emit_marker) begin
              state_q <= ST_IDLE;
            end
          end

          // ------------------------------------------------------------------
          // Save and restore
          // ------------------------------------------------------------------
          // The held slice end, the open picture and the gap error now live in
          // the save record. They are cleared so that a new job of the next
          // context does not flush them as its own under a tag that may be
          // reused. A stop abandons the save at once and keeps them, so a
          // held slice end is flushed at the job end as after a stop before
          // the save. The record transfer still open ends at the save port.
          ST_SAVE: begin
            if (sv_write_done_i) begin
              end_held_q <= 1'b0;
              gap_err_q  <= 1'b0;
              state_q    <= ST_IDLE;
            end else if (stop_i) begin
              state_q <= ST_IDLE;
            end
          end

          // A withdrawn request drops the restore, and the decoder stays as
          // it was before it, holding no slice
          ST_RESTORE: begin
            if (!restore_req_i && !sv_read_done_i) begin
              state_q <= ST_IDLE;
            end else if (sv_read_done_i) begin
              hdr_q <= save_back_i.hdr;
              if (resume_tag_valid_i) begin
                hdr_q.sp_tag <= resume_tag_i;
              end
              skip_left_q   <= save_back_i.skip_left;
              run_read_q    <= save_back_i.run_read;
              qp_pred_q     <= save_back_i.qp_pred;
              prev_valid_q  <= save_back_i.prev_valid;
              prev_qpd_nz_q <= save_back_i.prev_qpd_nz;
              sp_count_q    <= save_back_i.sp_count;
              end_held_q    <= save_back_i.end_held;
              left_q        <= save_back_i.left;
              // The error bits come back as well, because the slice end
              // reports them for the damaged flag of the picture
              err_q         <= save_back_i.err;
              err_bits_q    <= save_back_i.err_bits;
              slice_err_q   <= save_back_i.slice_err;
              gap_err_q     <= save_back_i.gap_err;
              first_mb_q    <= 1'b0;
              sp_skip_q     <= 1'b1;
              above_have_q  <= 1'b0;
              above_start_q <= save_back_i.in_slice;
              state_q       <= save_back_i.in_slice ? ST_MB : ST_IDLE;
            end
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Slice end and errors
  // ==========================================================================

  assign slice_end_o = (state_q == ST_END) && (hold_end || emit_marker);
  assign slice_last_mb_o = next_expected - 1'b1;
  assign slice_err_o = slice_err_q || err_q || (err_bits_q != '0);
  assign err_valid_o     = (slice_end_o || ((state_q == ST_FLUSH_END) && emit_marker))
                        && (err_bits_q != '0);
  assign err_o = err_bits_q;

  assign busy_o = (state_q != ST_IDLE) || syn_valid_i || mb_busy_i || !sv_idle_i
               || (end_held_q && (job_end_i || stop_i) && !hold_i);
  assign end_held_o = end_held_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_commit_room, !coef_commit_o || coef_room_i)
  `HV_ASSERT(a_layer_go, layer_go |=> (state_q == ST_LAYER))
  `HV_ASSERT(a_mb_in_pic, !(emit_mb && !conceal_now) || mb_addr < pic_size)
  `HV_ASSERT(a_sp_hold, !(sp_valid_o && !sp_ack_i) || (state_q == ST_SP))
  `HV_ASSERT(a_flush_held, !(state_q == ST_FLUSH) || end_held_q)
  `HV_ASSERT(a_no_slice_while_held, !(slice_ready_o && end_held_q))
  `HV_ASSERT(a_park_not_failed, !(state_q == ST_PARK) || (!err_q && !slice_err_q))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
