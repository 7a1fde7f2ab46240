// ============================================================================
// hv_estage_seq.sv : entropy stage grant, switch and save sequencer
// ============================================================================

`include "hv_assert.svh"

module hv_estage_seq
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Grant, job and job result
  input  logic                  grant_valid_i,
  output logic                  grant_ready_o,
  input  logic      [CTX_W-1:0] grant_ctx_i,
  input  logic                  grant_resume_i,
  input  logic                  job_ready_i,
  output logic                  job_valid_o,
  input  logic                  job_end_valid_i,
  output logic                  job_end_ready_o,
  // The job end names the context held here already
  /* verilator lint_off UNUSEDSIGNAL */
  input  bsfe_end_t             job_end_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  job_done_valid_o,
  input  logic                  job_done_ready_i,
  output job_done_t             job_done_o,
  input  logic                  stop_i,
  input  logic                  drain_i,

  // Switch points
  input  logic     bsfe_sp_valid_i,
  input  sp_req_t  bsfe_sp_i,
  input  logic     mbsyn_sp_valid_i,
  input  sp_kind_e mbsyn_sp_kind_i,
  output logic     sp_valid_o,
  output sp_req_t  sp_o,
  input  logic     sp_ack_i,
  input  logic     sp_yield_i,
  output logic     switched_o,

  // Context held and its state
  output logic [   CTX_W-1:0] ctx_o,
  output logic                run_o,
  output logic                restoring_o,
  output logic                restore_wait_o,
  output logic                ending_o,
  output logic                held_o,
  output logic                mid_slice_o,
  output logic [SP_TAG_W-1:0] free_tag_o,
  input  logic [SP_TAG_W-1:0] cur_tag_i,
  input  logic                tag_ready_i,
  input  logic                writes_open_i,
  input  logic                reads_open_i,
  input  logic                save_quiet_i,
  input  logic                save_err_i,
  output logic                quit_o,

  // Save and restore of each unit
  output logic     [UNITS-1:0] save_req_o,
  input  logic     [UNITS-1:0] save_done_i,
  output logic     [UNITS-1:0] restore_req_o,
  input  logic     [UNITS-1:0] restore_done_i,
  output logic     [UNITS-1:0] restore_drop_o,
  output cnt_rec_t             cnt_now_o,
  input  cnt_rec_t             cnt_back_i,

  // Unit state
  input logic             parked_i,
  input logic             end_held_i,
  input logic             mbsyn_busy_i,
  input logic             mvp_busy_i,
  input logic             mvp_work_busy_i,
  input logic             mvp_rec_busy_i,
  input logic             cavlc_busy_i,
  input logic             cabad_idle_i,
  input logic             mbsyn_err_valid_i,
  input logic [ERR_W-1:0] mbsyn_err_i,

  // Records to R
  input  logic    mvp_mb_valid_i,
  input  logic    mb_ready_i,
  output logic    spare_open_o,
  input  logic    spare_free_i,
  input  logic    rec_mb_i,
  input  logic    rec_conceal_i,
  output logic    mark_valid_o,
  output mb_rec_t mark_o
);

  typedef enum logic [3:0] {
    E_IDLE,
    E_RESTORE,
    E_RUN,
    E_MARK,
    E_SAVE,
    E_FLUSH,
    E_QUIT,
    E_FREE,
    E_SWITCHED,
    E_DONE
  } state_e;

  // ==========================================================================
  // Context of the grant
  // ==========================================================================

  state_e                state_q;
  logic   [   CTX_W-1:0] ctx_q;
  logic                  stopped_q;
  logic   [  MBADDR_W:0] mbs_q;
  logic   [  MBADDR_W:0] concealed_q;
  logic   [   ERR_W-1:0] errors_q;
  logic                  mid_slice_q;
  logic   [SP_TAG_W-1:0] free_tag_q;
  logic                  job_done_taken_q;
  logic                  job_sp_taken_q;
  logic                  quit_q;
  logic                  pipe_idle;
  logic                  quit_now;
  logic                  quitting;
  logic   [   UNITS-1:0] save_open_q;
  logic   [   UNITS-1:0] saved_q;
  logic   [   UNITS-1:0] save_ready;
  logic   [   UNITS-1:0] save_start;
  logic   [   UNITS-1:0] saved;
  logic   [   UNITS-1:0] restore_open_q;
  logic   [   UNITS-1:0] restored_q;
  logic   [   UNITS-1:0] restore_ready;
  logic   [   UNITS-1:0] restore_start;
  logic   [   UNITS-1:0] restored;
  logic   [   UNITS-1:0] restore_keep;
  logic                  restore_drop;
  logic   [   UNITS-1:0] drop_mask;
  logic                  restore_end;
  logic                  restore_wait_q;

  assign ctx_o       = ctx_q;
  assign run_o       = (state_q == E_RUN);
  assign restoring_o = (state_q == E_RESTORE);
  assign ending_o    = (state_q == E_DONE);
  assign held_o      = (state_q != E_IDLE);
  assign mid_slice_o = mid_slice_q;
  assign free_tag_o  = free_tag_q;
  assign cnt_now_o   = '{errors: errors_q, mbs: mbs_q, concealed: concealed_q};

  // ==========================================================================
  // Stop or drain during a save
  // ==========================================================================

  // The save is abandoned, because the job ends. Units stop at their next
  // burst boundary, and the front end takes the job end as it would in
  // E_RUN. A stop still ends the job in E_SWITCHED, where the save is
  // complete, because the budget may run out in that cycle.
  logic in_save;

  assign in_save  = state_q inside {E_MARK, E_SAVE, E_FLUSH, E_FREE};
  assign quit_now = ((stop_i || drain_i) && in_save) || (stop_i && (state_q == E_SWITCHED));
  assign quitting = quit_q || quit_now;
  assign quit_o   = quitting;

  // ==========================================================================
  // Switch marker between slices
  // ==========================================================================

  // After a switch in mid-slice the end marker frees the saved entry
  always_comb begin
    mark_o            = '0;
    mark_o.hdr.kind   = (state_q == E_FREE) ? REC_END : REC_SWITCH;
    mark_o.hdr.ctx    = ctx_q;
    mark_o.hdr.sp_tag = (state_q == E_FREE) ? free_tag_q : cur_tag_i;
  end

  assign mark_valid_o = (state_q == E_MARK || state_q == E_FREE)
                     && !mvp_mb_valid_i && !mvp_rec_busy_i && !mbsyn_busy_i;

  // ==========================================================================
  // Switch points
  // ==========================================================================

  // Switch points wait while the units are still being restored. The job
  // end is a switch point of its own, offered with the job result.
  logic job_sp_valid;

  assign job_sp_valid = (state_q == E_DONE) && job_end_valid_i && pipe_idle && !job_sp_taken_q;
  assign sp_valid_o = ((bsfe_sp_valid_i || mbsyn_sp_valid_i) && (state_q == E_RUN)) || job_sp_valid;

  always_comb begin
    if (state_q == E_DONE) begin
      sp_o.ctx  = ctx_q;
      sp_o.kind = SP_JOB_END;
    end else if (mbsyn_sp_valid_i) begin
      sp_o.ctx  = ctx_q;
      sp_o.kind = mbsyn_sp_kind_i;
    end else begin
      sp_o = bsfe_sp_i;
    end
  end

  // ==========================================================================
  // Save of the units
  // ==========================================================================

  // The syntax decoder parks first. The MVP and the CABAD save once it has,
  // so that no macroblock reaches them after their save, and the job
  // counters are written once the MVP has sent its last record.
  always_comb begin
    save_ready          = '1;
    save_ready[U_MVP]   = saved_q[U_MBSYN];
    save_ready[U_CABAD] = saved_q[U_MBSYN];
    save_ready[U_CNT]   = saved_q[U_MBSYN] && saved_q[U_MVP];
  end

  assign save_start = (state_q == E_SAVE && !quitting) ? (save_ready & ~save_open_q & ~saved_q)
                                                     : '0;
  assign saved = saved_q | (save_done_i & save_open_q);

  // ==========================================================================
  // Restore of the units
  // ==========================================================================

  // Every unit reads its region at once, but for two orderings. The syntax
  // decoder and the MVP take the tag of the new entry, so they wait for the
  // image unit to allocate it. The CABAD initializes its contexts from the
  // slice header that the syntax decoder restores.
  always_comb begin
    restore_ready          = '1;
    restore_ready[U_MBSYN] = tag_ready_i;
    restore_ready[U_MVP]   = tag_ready_i;
    restore_ready[U_CABAD] = restored_q[U_MBSYN];
  end

  // A stop during the restore starts no further unit but the job counters,
  // which are read on chip. From the next cycle the request of every other
  // open restore is withdrawn, and each such unit leaves its restore at
  // once. The save port drops the read beats still owed to them, and the
  // front end ends the job from the state it keeps on chip.
  localparam logic [UNITS-1:0] STOP_KEEP = UNITS'(1) << U_CNT;

  assign restore_keep = (stop_i || stopped_q) ? STOP_KEEP : '1;
  assign restore_drop = (state_q == E_RESTORE) && stopped_q;
  assign drop_mask = restore_drop ? ~STOP_KEEP : '0;

  assign restore_start = (state_q == E_RESTORE)
                       ? (restore_ready & restore_keep & ~restore_open_q & ~restored_q) : '0;
  assign restored = restored_q | (restore_done_i & restore_open_q);
  assign restore_drop_o = restore_open_q & drop_mask;
  // Units other than the entry image still to be restored, registered
  // because it holds back the image reads at the save port
  assign restore_wait_o = restore_wait_q;

  assign restore_end = (restored == '1)
                    || (restore_drop && ((restore_open_q & STOP_KEEP & ~restore_done_i) == '0)
                        && ((restored & STOP_KEEP) == STOP_KEEP));

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic job_done_finish;

  assign job_done_finish = (state_q == E_DONE)
                        && (job_done_taken_q || (job_done_valid_o && job_done_ready_i))
                        && (job_sp_taken_q || (job_sp_valid && sp_ack_i));

  // Save writes of an abandoned save may still be in flight. Reads are
  // counted too, so that no beat of one context reaches the next.
  logic port_open;
  logic grant_wait;

  assign port_open     = writes_open_i || reads_open_i;

  // The job result waits neither for the memory work of the MVP nor for R
  // to empty the spare entries of the E-to-R buffer, so the next grant does
  assign grant_wait    = port_open || mvp_work_busy_i || !spare_free_i;

  assign grant_ready_o = (state_q == E_IDLE) && job_ready_i && !grant_wait;
  assign job_valid_o   = (state_q == E_IDLE) && grant_valid_i && !grant_wait;

  always_comb begin
    save_req_o    = '0;
    restore_req_o = '0;
    // The syntax decoder saves once parked, or when it holds no slice. The
    // front end request stays up until the switch is reported, because a
    // stop before then turns its saved state into the job end.
    if (state_q == E_SAVE && !quitting) begin
      save_req_o          = save_open_q;
      save_req_o[U_MBSYN] = save_open_q[U_MBSYN] && (parked_i || !mbsyn_busy_i);
    end
    if ((state_q inside {E_SAVE, E_FLUSH, E_FREE, E_QUIT, E_SWITCHED}) ||
        (state_q == E_DONE && quit_q)) begin
      save_req_o[U_BSFE] = 1'b1;
    end
    restore_req_o = restore_open_q & ~drop_mask;
  end

  // Job result, once the last records have left the units
  assign pipe_idle        = !mbsyn_busy_i && !mvp_rec_busy_i && !mvp_mb_valid_i && !cavlc_busy_i
                         && cabad_idle_i && save_quiet_i;
  assign job_done_valid_o = (state_q == E_DONE) && job_end_valid_i && pipe_idle
                         && !job_done_taken_q;
  assign job_end_ready_o = job_done_finish;

  always_comb begin
    job_done_o                      = '0;
    job_done_o.ctx                  = ctx_q;
    job_done_o.result.errors        = errors_q | job_end_i.errors;
    job_done_o.result.mbs_decoded   = mbs_q - concealed_q;
    job_done_o.result.mbs_concealed = concealed_q;
    if (job_end_i.halted) begin
      job_done_o.result.status = JOB_HALTED;
    end else if (stopped_q) begin
      job_done_o.result.status = JOB_TIMEOUT;
    end else if (job_end_i.failed) begin
      job_done_o.result.status = JOB_FAILED;
    end else if ((concealed_q != '0) || ((errors_q | job_end_i.errors) != '0)) begin
      job_done_o.result.status = JOB_CONCEALED;
    end else begin
      job_done_o.result.status = JOB_OK;
    end
    if (stopped_q) begin
      job_done_o.result.errors[ERR_TIMEOUT] = 1'b1;
    end
    if (save_err_i) begin
      job_done_o.result.errors[ERR_AXI] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= E_IDLE;
      ctx_q            <= '0;
      stopped_q        <= 1'b0;
      mbs_q            <= '0;
      concealed_q      <= '0;
      errors_q         <= '0;
      mid_slice_q      <= 1'b0;
      free_tag_q       <= '0;
      job_done_taken_q <= 1'b0;
      job_sp_taken_q   <= 1'b0;
      quit_q           <= 1'b0;
      restore_open_q   <= '0;
      restored_q       <= '0;
      restore_wait_q   <= 1'b0;
      save_open_q      <= '0;
      saved_q          <= '0;
    end else begin
      save_open_q <= (state_q == E_SAVE && !quitting) ? ((save_open_q | save_start) & ~saved) : '0;
      saved_q <= (state_q == E_SAVE) ? saved : '0;
      restore_open_q <= (restore_open_q | restore_start) & ~restore_done_i & ~drop_mask;
      restored_q <= (state_q == E_RESTORE) ? restored : '0;
      restore_wait_q <= (state_q == E_IDLE) ? (grant_valid_i && grant_ready_o && grant_resume_i)
                      : (state_q == E_RESTORE) && !restore_end
                        && ((restore_keep & ~restored & ~(UNITS'(1) << U_SPIMG)) != '0);

      if (restore_done_i[U_CNT]) begin
        mbs_q       <= cnt_back_i.mbs;
        concealed_q <= cnt_back_i.concealed;
        errors_q    <= cnt_back_i.errors;
      end else if (rec_mb_i) begin
        mbs_q <= mbs_q + 1'b1;
      end
      if (rec_conceal_i && !restore_done_i[U_CNT]) begin
        concealed_q <= concealed_q + 1'b1;
      end
      // A stop ends the slice with TIMEOUT in the syntax decoder, also for a
      // drain, so the bit is taken from the budget here instead
      if (mbsyn_err_valid_i && !restore_done_i[U_CNT]) begin
        errors_q <= errors_q | (mbsyn_err_i & ~(ERR_W'(1) << ERR_TIMEOUT));
      end
      if (stop_i && state_q != E_IDLE) begin
        stopped_q <= 1'b1;
      end
      if (quit_now) begin
        quit_q <= 1'b1;
      end

      case (state_q)
        E_IDLE: begin
          if (grant_valid_i && grant_ready_o) begin
            ctx_q     <= grant_ctx_i;
            stopped_q <= 1'b0;
            quit_q    <= 1'b0;
            if (grant_resume_i) begin
              state_q <= E_RESTORE;
            end else begin
              mbs_q       <= '0;
              concealed_q <= '0;
              errors_q    <= '0;
              state_q     <= E_RUN;
            end
          end
        end

        E_RESTORE: begin
          if (restore_end) begin
            state_q <= E_RUN;
          end
        end

        E_RUN: begin
          if (sp_valid_o && sp_ack_i && sp_yield_i) begin
            state_q     <= mbsyn_sp_valid_i ? E_SAVE : E_MARK;
            mid_slice_q <= mbsyn_sp_valid_i;
            free_tag_q  <= cur_tag_i;
          end else if (job_end_valid_i) begin
            state_q <= E_DONE;
          end
        end

        // Between slices the marker comes from here, once the pipe is empty.
        // A slice end held by the syntax decoder keeps its entry only in the
        // saved image, so that a drain while switched out cannot leak it. A
        // marker already offered is sent before a quit.
        E_MARK: begin
          if (mark_valid_o && mb_ready_i) begin
            mid_slice_q <= end_held_i && !quitting;
            state_q     <= quitting ? E_QUIT : E_SAVE;
          end else if (quitting && !mark_valid_o) begin
            state_q <= E_QUIT;
          end
        end

        E_SAVE: begin
          if (quit_now) begin
            state_q <= E_QUIT;
          end else if (saved == '1) begin
            state_q <= E_FLUSH;
          end
        end

        // The context is saved once every write response is back, the
        // motion writes of the MVP included
        E_FLUSH: begin
          if (quit_now) begin
            state_q <= E_QUIT;
          end else if (!writes_open_i && !mvp_busy_i) begin
            state_q <= mid_slice_q ? E_FREE : E_SWITCHED;
          end
        end

        // Once the unit in its save has stopped, the entry of the switch is
        // freed by an end marker from here. A slice end that the syntax
        // decoder still holds, because its save did not run, is ended by
        // that decoder's own flush at the job end and is not freed here.
        E_QUIT: begin
          if (save_quiet_i) begin
            state_q <= (mid_slice_q && !end_held_i) ? E_FREE : E_DONE;
          end
        end

        E_FREE: begin
          if (mark_valid_o && mb_ready_i) begin
            state_q <= quitting ? E_DONE : E_SWITCHED;
          end
        end

        // Entries were freed on the way here, so a stop goes to the job end
        E_SWITCHED: begin
          state_q <= quit_now ? E_DONE : E_IDLE;
        end

        // The job result and its switch point are taken in either order
        E_DONE: begin
          if (job_done_valid_o && job_done_ready_i) begin
            job_done_taken_q <= 1'b1;
          end
          if (job_sp_valid && sp_ack_i) begin
            job_sp_taken_q <= 1'b1;
          end
          if (job_done_finish) begin
            job_done_taken_q <= 1'b0;
            job_sp_taken_q   <= 1'b0;
            state_q          <= E_IDLE;
          end
        end

        default: state_q <= E_IDLE;
      endcase
    end
  end

  assign switched_o   = (state_q == E_SWITCHED) && !stop_i;

  // Records of a stopped job may take the spare entries of the E-to-R buffer
  assign spare_open_o = (state_q != E_IDLE) && (stop_i || stopped_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_job_done, job_done_valid_o, job_done_ready_i, job_done_o)
  `HV_ASSERT(a_one_sp, !(bsfe_sp_valid_i && mbsyn_sp_valid_i))
  `HV_ASSERT(a_save_once, (save_start & saved_q) == '0)
  `HV_ASSERT(a_restore_once, (restore_start & restored_q) == '0)
  `HV_ASSERT(a_restore_done_open, (restore_done_i & ~restore_open_q) == '0)
  `HV_ASSERT(a_restored_at_run, !(state_q == E_RUN && $past(state_q) == E_RESTORE) || $past
             (restore_end))
  `HV_ASSERT(a_no_save_in_restore, (save_req_o & ~(UNITS'(1) << U_BSFE) & restore_open_q) == '0)
  `HV_ASSERT(a_restore_in_state, restore_open_q == '0 || state_q == E_RESTORE)
  `HV_ASSERT(a_drop_stopped, restore_drop_o == '0 || stopped_q)
  `HV_ASSERT(a_drop_ends_restore,
             !restore_drop || restore_end || (restore_open_q & STOP_KEEP) != '0)
  `HV_ASSERT(a_quit_no_save, !(quit_q && ((save_req_o & ~(UNITS'(1) << U_BSFE)) != '0)))
  `HV_ASSERT(a_grant_quiet, !(grant_valid_i && grant_ready_o) || !port_open)
  `HV_ASSERT(a_grant_spare, !(grant_valid_i && grant_ready_o) || spare_free_i)
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
