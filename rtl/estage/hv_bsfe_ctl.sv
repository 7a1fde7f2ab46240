// ============================================================================
// hv_bsfe_ctl.sv : front-end job, NAL and slice sequencer
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_ctl
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  ctx_cfg_t [   NUM_CTX-1:0] ctx_cfg_i,
  input  logic     [   NUM_CTX-1:0] drain_i,
  output logic     [AXI_ADDR_W-1:0] work_base_o,

  // Job start or resume, and job end
  input  logic      job_valid_i,
  output logic      job_ready_o,
  input  grant_t    job_i,
  output logic      job_end_valid_o,
  input  logic      job_end_ready_i,
  output bsfe_end_t job_end_o,
  input  logic      stop_i,

  // Switch points
  output logic    sp_valid_o,
  output sp_req_t sp_o,
  input  logic    sp_ack_i,
  input  logic    sp_yield_i,

  // Save and restore
  input  logic                   save_req_i,
  output logic                   save_start_o,
  output bsfe_save_t             save_rec_o,
  input  logic                   save_done_i,
  input  logic                   restore_req_i,
  input  logic                   restore_done_i,
  input  bsfe_save_t             restore_rec_i,
  input  logic                   restore_err_i,
  output logic                   restore_start_o,
  output logic                   restore_cancel_o,
  output logic       [CTX_W-1:0] kept_ctx_o,
  input  bsfe_kept_t             kept_i,

  // Byte path
  output logic                   fetch_start_o,
  input  logic                   view_valid_i,
  input  br_view_t               view_i,
  output logic                   take_o,
  output logic       [      5:0] take_count_o,
  output logic                   skip_o,
  output logic                   next_nal_o,
  output logic                   eager_o,
  output logic                   freeze_o,
  input  logic                   past_end_i,
  input  logic                   head_valid_i,
  input  rbsp_byte_t             head_i,
  input  logic       [OFS_W-1:0] end_ofs_i,
  input  logic       [OFS_W-1:0] raw_ofs_i,
  input  logic       [      2:0] raw_take_i,
  input  logic                   in_nal_i,
  input  logic       [      1:0] zeros_i,
  input  logic                   au_end_i,
  input  logic                   fetch_err_i,
  input  logic                   fetch_busy_i,

  // Bit reader during slice data
  output logic       br_valid_o,
  input  logic       br_take_i,
  input  logic [5:0] br_count_i,

  // Header syntax and parameter sets
  output logic                 parse_go_o,
  output logic                 parse_run_o,
  input  logic                 parse_take_i,
  input  logic     [      5:0] parse_count_i,
  input  logic                 parse_done_i,
  input  logic     [ERR_W-1:0] parse_err_i,
  input  logic                 parse_drop_i,
  input  sh_info_t             sh_i,
  input  sps_rec_t             sps_i,
  input  pps_rec_t             pps_i,
  input  logic                 ps_req_i,
  output logic                 ps_ack_o,
  output logic                 ps_load_o,
  input  logic                 ps_load_done_i,
  output logic                 ps_store_o,
  input  logic                 ps_store_done_i,
  input  logic                 ps_store_data_i,
  input  logic                 ps_busy_i,
  input  logic     [CTX_W-1:0] ps_ctx_i,
  output logic                 ps_invalidate_o,

  // Slice start
  output logic                      spt_alloc_req_o,
  input  logic                      spt_alloc_gnt_i,
  input  logic       [SP_TAG_W-1:0] spt_alloc_tag_i,
  output logic                      spt_free_valid_o,
  output logic       [SP_TAG_W-1:0] spt_free_tag_o,
  output logic                      spt_wr_valid_o,
  output sp_wr_t                    spt_wr_o,
  output logic                      pm_valid_o,
  input  logic                      pm_ready_i,
  input  logic                      pm_idle_i,
  output logic                      pm_drop_o,
  output logic                      pm_leave_o,
  output logic                      pm_stop_o,
  input  logic                      pm_rsp_valid_i,
  input  pm_rsp_t                   pm_rsp_i,
  output pm_req_t                   pm_o,
  input  logic                      ref_valid_i,
  input  ref_entry_t                ref_i,
  output logic                      spw_start_o,
  input  logic                      spw_done_i,
  input  logic                      spw_wr_valid_i,
  input  sp_wr_t                    spw_wr_i,
  output logic                      slice_valid_o,
  input  logic                      slice_ready_i,
  output slice_hdr_t                slice_o,
  input  logic                      slice_end_i,
  input  logic                      slice_err_i,
  input  logic       [MBADDR_W-1:0] slice_last_mb_i,
  input  logic                      col_wait_i,
  input  logic                      col_cut_i,

  // Job and picture state
  output bsfe_state_e                state_o,
  output logic        [   CTX_W-1:0] ctx_o,
  output job_desc_t                  desc_o,
  output logic                       abort_o,
  output logic                       damaged_o,
  output logic                       pic_open_o,
  output logic        [  SLOT_W-1:0] cur_slot_o,
  output logic        [   POC_W-1:0] cur_poc_o,
  output logic        [         7:0] slice_count_o,
  output logic        [SP_TAG_W-1:0] entry_o,
  output nal_type_e                  nal_type_o,
  output logic        [         1:0] nal_ref_idc_o,

  output logic               slice_open_o,
  output logic [NUM_CTX-1:0] busy_o
);

  // Errors of the job that mark its picture as damaged in the output record
  localparam logic [ERR_W-1:0] DAMAGE_ERRORS = ERR_W'((1 << ERR_TRUNCATED) | (1 << ERR_SYNTAX)
                                                    | (1 << ERR_SKIP_RUN) | (1 << ERR_REF_IDX)
                                                    | (1 << ERR_HEADER) | (1 << ERR_SLICE_ORDER));

  bsfe_state_e                state_q;
  logic        [   CTX_W-1:0] ctx_q;
  job_desc_t                  desc_q;
  logic        [   ERR_W-1:0] errors_q;
  logic                       failed_q;
  logic                       halted_q;
  logic                       stop_q;
  logic                       pic_open_q;
  logic                       pic_damaged_q;
  logic                       pic_full_q;
  logic                       slice_live_q;
  logic                       damaged_q;
  logic                       end_open_q;
  logic                       store_go_q;
  logic        [  SLOT_W-1:0] cur_slot_q;
  logic        [   POC_W-1:0] cur_poc_q;
  logic        [         7:0] slice_count_q;
  logic        [MBADDR_W-1:0] last_mb_q;
  logic        [SP_TAG_W-1:0] entry_q;
  nal_type_e                  nal_type_q;
  logic        [         1:0] nal_ref_idc_q;
  logic        [        15:0] skipped_q;
  logic                       load_started_q;
  save_mode_e                 save_mode_q;
  slice_hdr_t                 slice_q;

  logic                       abort;
  logic                       take;
  logic        [         5:0] take_count;
  logic                       skip;
  logic                       next_nal;
  logic                       parse_go;
  logic                       ps_store;
  logic                       ps_load;
  logic                       spw_start;
  logic                       save_start;
  logic        [MBADDR_W-1:0] pic_last_mb;
  logic                       damaged_now;
  ctx_cfg_t                   cfg;
  slice_hdr_t                 slice;

  assign abort       = stop_q || drain_i[ctx_q];
  assign pic_last_mb = MBADDR_W'(slice_q.width_mbs) * MBADDR_W'(slice_q.height_mbs) - 1'b1;

  // A stop drops the restore, and the job ends from the state kept on chip,
  // because the record read can take any time. E withdraws the request of a
  // restore already started.
  logic restore_drop;

  assign restore_drop = ((state_q == T_RESTORE_WAIT) && stop_q && !restore_req_i)
                     || ((state_q == T_RESTORE) && !restore_req_i && !restore_done_i);

  // ==========================================================================
  // Byte path control
  // ==========================================================================

  // Skipped data is counted and saved at the raw byte position, so the
  // filter input stops while a switch point in skipped data is open
  assign freeze_o = (state_q == T_SP_BYTES)
                 || (save_mode_q == SAVE_SKIP && (state_q == T_SAVE_WAIT || state_q == T_SAVE));
  assign eager_o = (state_q == T_DATA) && slice_q.cabac;

  // The store of a stopped job reads the table buffer after the job has
  // left, so a later SPS or PPS waits in its NAL header until the last beat
  // has gone. Its parse would overwrite the tables.
  logic ps_nal;
  logic table_wait;

  assign ps_nal = !failed_q && !view_i.bits[31] && (view_i.bits[28:24] inside {NAL_SPS, NAL_PPS});
  assign table_wait = ps_store_data_i && ps_nal;

  // Takes come from the header reader, the parser or, in slice data, outside
  always_comb begin
    take       = 1'b0;
    take_count = '0;
    if (state_q == T_DATA) begin
      take       = br_take_i;
      take_count = br_count_i;
    end else if (state_q == T_PARSE) begin
      take       = parse_take_i;
      take_count = parse_count_i;
    end else if (state_q == T_NAL && view_valid_i && !past_end_i && head_valid_i && !abort
                 && !table_wait) begin
      take       = 1'b1;
      take_count = 6'd8;
    end
  end

  assign br_valid_o = (state_q == T_DATA) && view_valid_i;
  assign skip       = (state_q == T_SKIP) && !abort
                   && !(skipped_q >= 16'(SKIP_SP_BYTES) && in_nal_i && !past_end_i);

  // ==========================================================================
  // Header syntax and parameter sets
  // ==========================================================================

  // A load or store left running by an ended job finishes in the
  // background, so only the operation started here is answered
  assign ps_ack_o = ps_load_done_i && (state_q == T_PARSE) && load_started_q;
  assign ps_load = (state_q == T_PARSE) && ps_req_i && !load_started_q && !ps_busy_i;
  assign ps_load_o = ps_load;

  // ==========================================================================
  // Slice start
  // ==========================================================================

  assign spt_alloc_req_o = (state_q == T_ALLOC) && !abort;

  // Entries that never reached the syntax decoder are freed here. A slice
  // offered to the syntax decoder stays offered under a stop, and that
  // decoder ends it.
  assign spt_free_valid_o = (state_q == T_PM && abort)
                         || (state_q == T_PM_WAIT && (abort || (pm_rsp_valid_i && pm_rsp_i.fail_job)))
                         || (state_q == T_SPW && spw_done_i && abort);
  assign spt_free_tag_o = entry_q;

  assign slice_valid_o = (state_q == T_HAND);

  // A slice start is offered only while the picture manager is idle, so it
  // is taken in the cycle it is offered and a stop never withdraws it. The
  // picture end is offered from the second cycle of T_END with the flag
  // latched in the first, and stays offered until taken.
  assign pm_valid_o = (state_q == T_PM && pm_idle_i && !abort) || (state_q == T_END && end_open_q);

  // A slice start abandoned before its answer is dropped by the picture
  // manager, which then leaves the context's DPB as it was
  assign pm_drop_o = (state_q == T_PM_WAIT) && abort && !pm_rsp_valid_i;

  // A stopped job ends once its picture end is handed over, and the answer
  // is dropped by the front end's holder. Its marking and bumping then run
  // after the job result, and the job record waits for them.
  logic pm_leave;

  assign pm_leave = stop_q && (((state_q == T_END) && end_open_q && pm_ready_i)
                               || ((state_q == T_END_WAIT) && !pm_rsp_valid_i));
  assign pm_leave_o = pm_leave;
  assign pm_stop_o = stop_q;

  // Damaged picture: slice errors, or macroblocks that no slice sent before
  // the job end, which are concealed then or cut off by the stop. A direct
  // macroblock that the stop cut short counts as well, and so does one that
  // still waits under a drain.
  assign damaged_now = pic_damaged_q || ((errors_q & DAMAGE_ERRORS) != '0) || !pic_full_q
                    || col_cut_i || col_wait_i;
  assign damaged_o = damaged_q;

  // ==========================================================================
  // Switch points
  // ==========================================================================

  // The records to the scheduler take the context from a copy of ctx_q,
  // which fans out across the front end. The copy is not reset, so that
  // synthesis does not merge it back into ctx_q.
  logic [CTX_W-1:0] port_ctx_q;

  always_ff @(posedge clk_i) begin
    if ((state_q == T_IDLE) && job_valid_i) begin
      port_ctx_q <= job_i.ctx;
    end
  end

  assign sp_valid_o = (state_q == T_SP_NAL) || (state_q == T_SP_BYTES);
  assign sp_o.ctx   = port_ctx_q;
  assign sp_o.kind  = (state_q == T_SP_BYTES) ? SP_BYTES : SP_NAL;

  // ==========================================================================
  // Save record
  // ==========================================================================

  always_comb begin
    save_rec_o             = '0;
    save_rec_o.valid       = 1'b1;
    save_rec_o.mode        = save_mode_q;
    save_rec_o.errors      = errors_q;
    save_rec_o.failed      = failed_q;
    save_rec_o.pic_open    = pic_open_q;
    save_rec_o.pic_damaged = pic_damaged_q;
    save_rec_o.pic_full    = pic_full_q;
    save_rec_o.slice_count = slice_count_q;
    save_rec_o.last_mb     = last_mb_q;
    save_rec_o.cur_poc     = cur_poc_q;
    save_rec_o.cur_slot    = cur_slot_q;
    save_rec_o.slice       = slice_q;
    save_rec_o.skipped     = skipped_q;
    if (save_mode_q == SAVE_SKIP) begin
      save_rec_o.ofs   = raw_ofs_i;
      save_rec_o.zeros = zeros_i;
    end else if (save_mode_q == SAVE_NAL || past_end_i) begin
      save_rec_o.ofs      = end_ofs_i;
      save_rec_o.past_end = (save_mode_q != SAVE_NAL);
    end else begin
      save_rec_o.ofs     = head_i.ofs;
      save_rec_o.zeros   = head_i.zeros;
      save_rec_o.first   = head_i.first;
      save_rec_o.bit_ofs = (save_mode_q == SAVE_SLICE) ? view_i.bit_ofs : 3'd0;
    end
  end

  // A save starts once the position is known: a byte is buffered or the
  // unit has ended
  assign save_start = (state_q == T_SAVE_WAIT) && !abort && save_req_i
                   && (save_mode_q != SAVE_SLICE || head_valid_i || past_end_i);

  // ==========================================================================
  // Control
  // ==========================================================================

  assign job_ready_o = (state_q == T_IDLE);
  assign parse_go    = (state_q == T_NAL) && take && !failed_q && !view_i.bits[31]
                    && (view_i.bits[28:24] inside {NAL_SLICE, NAL_IDR, NAL_SPS, NAL_PPS});
  assign ps_store = (state_q == T_STORE) && !store_go_q && !ps_busy_i && !abort;
  assign spw_start = (state_q == T_PM_WAIT) && pm_rsp_valid_i && !pm_rsp_i.fail_job && !abort;
  assign next_nal = (state_q == T_SP_NAL) && sp_ack_i && !sp_yield_i;

  assign job_end_valid_o = (state_q == T_JOB_END);
  assign job_end_o.ctx = port_ctx_q;
  assign job_end_o.errors = errors_q;
  assign job_end_o.failed = failed_q;
  assign job_end_o.halted = halted_q;

  logic unused_ctl;
  assign unused_ctl = ^{job_i.job_seq, job_i.new_job, pm_rsp_i, restore_rec_i, head_i, sps_i,
                       view_i.more_data, view_i.at_end, view_i.overrun, view_i.bits_left, ref_i, cfg};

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
      pic_full_q     <= 1'b0;
      slice_live_q   <= 1'b0;
      damaged_q      <= 1'b0;
      end_open_q     <= 1'b0;
      store_go_q     <= 1'b0;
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
      if (restore_drop) begin
        errors_q      <= kept_i.errors;
        failed_q      <= kept_i.failed;
        pic_open_q    <= kept_i.pic_open;
        pic_damaged_q <= kept_i.pic_damaged;
        pic_full_q    <= kept_i.pic_full;
      end
      // The job-end record stays as offered, so a drain or fetch error that
      // arrives while it waits for the scheduler is left to the scheduler
      if (drain_i[ctx_q] && state_q != T_IDLE && state_q != T_JOB_END) begin
        halted_q <= 1'b1;
      end
      // The fetch error of a drained job stays up until the fetch restarts
      // at the end of T_START, so it is not counted there
      if (fetch_err_i && state_q != T_JOB_END && state_q != T_START) begin
        errors_q[ERR_TRUNCATED] <= 1'b1;
      end

      unique case (state_q)
        T_IDLE: begin
          stop_q       <= 1'b0;
          slice_live_q <= 1'b0;
          end_open_q   <= 1'b0;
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
              pic_full_q    <= 1'b0;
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
          end else if (restore_drop) begin
            state_q <= T_END;
          end
        end
        T_RESTORE: begin
          if (restore_drop) begin
            state_q <= T_END;
          end else if (restore_done_i) begin
            errors_q      <= restore_rec_i.errors | (restore_err_i ? ERR_W'(1 << ERR_AXI) : '0);
            failed_q      <= restore_rec_i.failed;
            pic_open_q    <= restore_rec_i.pic_open;
            pic_damaged_q <= restore_rec_i.pic_damaged;
            pic_full_q    <= restore_rec_i.pic_full;
            slice_count_q <= restore_rec_i.slice_count;
            last_mb_q     <= restore_rec_i.last_mb;
            cur_poc_q     <= restore_rec_i.cur_poc;
            cur_slot_q    <= restore_rec_i.cur_slot;
            slice_q       <= restore_rec_i.slice;
            skipped_q     <= '0;
            unique case (restore_rec_i.mode)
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
            nal_type_q     <= nal_type_e'(view_i.bits[28:24]);
            nal_ref_idc_q  <= view_i.bits[30:29];
            load_started_q <= 1'b0;
            if (parse_go) begin
              state_q <= T_PARSE;
            end else begin
              state_q <= T_SKIP;
            end
          end else if (au_end_i && !head_valid_i && !past_end_i) begin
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
          end else if (parse_done_i) begin
            errors_q <= errors_q | parse_err_i;
            if (parse_err_i != '0 || parse_drop_i) begin
              state_q <= T_SKIP;
            end else if (nal_type_q == NAL_SPS || nal_type_q == NAL_PPS) begin
              store_go_q <= 1'b0;
              state_q    <= T_STORE;
            end else if (17'(sh_i.first_mb) >= 17'({1'b0, sps_i.width_mbs_m1} + 9'd1)
                                           * 17'({1'b0, sps_i.height_mbs_m1} + 9'd1)) begin
              errors_q[ERR_HEADER] <= 1'b1;
              state_q              <= T_SKIP;
            end else if (slice_count_q != '0 && sh_i.first_mb <= last_mb_q) begin
              errors_q[ERR_SLICE_ORDER] <= 1'b1;
              state_q                   <= T_SKIP;
            end else begin
              state_q <= T_ALLOC;
            end
          end
        end
        // A stop leaves a store that has started to finish in the
        // background, with its context busy until the write response. The
        // set is then defined as in a job that was not stopped.
        T_STORE: begin
          if (ps_store) begin
            store_go_q <= 1'b1;
          end
          if (abort) begin
            state_q <= T_END;
          end else if (store_go_q && ps_store_done_i) begin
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
          if (abort) begin
            state_q <= T_END;
          end else if (pm_valid_o && pm_ready_i) begin
            state_q <= T_PM_WAIT;
          end
        end
        T_PM_WAIT: begin
          if (!pm_rsp_valid_i && abort) begin
            state_q <= T_END;
          end else if (pm_rsp_valid_i) begin
            errors_q <= errors_q | pm_rsp_i.errors;
            if (pm_rsp_i.fail_job) begin
              failed_q <= 1'b1;
              state_q  <= T_SKIP;
            end else begin
              if (!pic_open_q) begin
                pic_full_q <= 1'b0;
              end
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
          if (spw_done_i) begin
            if (abort) begin
              state_q <= T_END;
            end else begin
              state_q <= T_HAND;
            end
          end
        end
        T_HAND: begin
          if (slice_ready_i) begin
            slice_live_q  <= 1'b1;
            slice_q       <= slice;
            slice_count_q <= slice_count_q + 8'd1;
            last_mb_q     <= sh_i.first_mb;
            state_q       <= T_DATA;
          end
        end

        // Slice data, read by the syntax decoder
        // The last macroblock can leave the syntax decoder before a stop
        // that ends the slice, so its position is taken here as well. A
        // decoder that has not yet read this slice since a restore holds
        // another context's position.
        T_DATA: begin
          if (br_take_i) begin
            slice_live_q <= 1'b1;
          end
          if (abort) begin
            pic_full_q <= (slice_live_q || br_take_i) && (slice_last_mb_i == pic_last_mb);
            state_q    <= T_END;
          end else if (save_req_i) begin
            save_mode_q <= SAVE_SLICE;
            state_q     <= T_SAVE_WAIT;
          end else if (slice_end_i) begin
            last_mb_q     <= slice_last_mb_i;
            pic_damaged_q <= pic_damaged_q || slice_err_i;
            pic_full_q    <= (slice_last_mb_i == pic_last_mb);
            state_q       <= T_SKIP;
          end
        end

        // Rest of the NAL unit
        T_SKIP: begin
          if (abort) begin
            state_q <= T_END;
          end else if (past_end_i) begin
            state_q <= T_SP_NAL;
          end else if (skip) begin
            skipped_q <= skipped_q + 16'(raw_take_i);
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
          if (save_done_i) begin
            state_q <= T_SAVED;
          end
        end

        // The saved state stays until E drops the request at the switch. A
        // stop or drain before then ends the job from here instead.
        T_SAVED: begin
          if (!save_req_i) begin
            state_q <= T_IDLE;
          end else if (stop_i || abort) begin
            state_q <= T_END;
          end
        end

        // Picture and job end
        // A job stopped with no picture open leaves the DPB as it was, so
        // its end-of-stream flush is not sent either. The picture end waits
        // until the last direct macroblock has its co-located motion or has
        // been cut short, because a stop after the end could no longer mark
        // the picture as damaged. Under a stop the MVP ends the wait within
        // its stop bound. A drain, which does not stop the MVP, ends it.
        T_END: begin
          if (!end_open_q) begin
            if (!col_wait_i || drain_i[ctx_q]) begin
              damaged_q <= damaged_now;
              if (halted_q || drain_i[ctx_q] || !(pic_open_q || (desc_q.eos && !stop_q))) begin
                state_q <= T_JOB_END;
              end else begin
                end_open_q <= 1'b1;
              end
            end
          end else if (pm_ready_i) begin
            end_open_q <= 1'b0;
            state_q    <= T_END_WAIT;
          end
          if (pm_leave) begin
            pic_open_q    <= 1'b0;
            pic_damaged_q <= 1'b0;
            state_q       <= T_JOB_END;
          end
        end
        T_END_WAIT: begin
          if (pm_rsp_valid_i || pm_leave) begin
            errors_q      <= errors_q | (pm_rsp_valid_i ? pm_rsp_i.errors : '0);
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

  // A parameter-set store or load can outlast its job
  assign busy_o = ((fetch_busy_i || state_q != T_IDLE) ? (NUM_CTX'(1) << ctx_q) : '0)
                | (ps_busy_i ? (NUM_CTX'(1) << ps_ctx_i) : '0);

  // ==========================================================================
  // Slice header and picture manager request
  // ==========================================================================

  assign cfg = ctx_cfg_i[ctx_q];

  hv_bsfe_req u_req (
    .sh_i         (sh_i),
    .sps_i        (sps_i),
    .pps_i        (pps_i),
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
    .damaged_i    (damaged_q),
    .slice_start_i(state_q == T_PM),
    .slice_o      (slice),
    .pm_o         (pm_o)
  );

  assign slice_o = slice;

  // Reference POCs are written as the picture manager sends the lists,
  // and not in the cycle in which a stop frees the entry
  always_comb begin
    spt_wr_valid_o = spw_wr_valid_i;
    spt_wr_o       = spw_wr_i;
    if (state_q == T_PM_WAIT && !abort && ref_valid_i && ref_i.valid && !ref_i.recent) begin
      spt_wr_valid_o = 1'b1;
      spt_wr_o       = '0;
      spt_wr_o.entry = entry_q;
      spt_wr_o.word  = (ref_i.list ? SPW_REF_POC_L1 : SPW_REF_POC_L0) + SP_WORD_W'(ref_i.idx);
      spt_wr_o.data  = ref_i.poc;
      spt_wr_o.be    = 4'hF;
    end
  end

  // ==========================================================================
  // Job and picture state
  // ==========================================================================

  assign work_base_o      = {cfg.work_base, 12'h000};
  assign fetch_start_o    = (state_q == T_START);
  assign parse_run_o      = (state_q == T_PARSE);
  assign ps_invalidate_o  = job_valid_i && job_ready_o;
  assign restore_start_o  = (state_q == T_RESTORE_WAIT) && restore_req_i;
  assign restore_cancel_o = (state_q == T_RESTORE) && !restore_req_i;
  assign kept_ctx_o       = (state_q == T_IDLE) ? job_i.ctx : ctx_q;

  assign state_o          = state_q;
  assign ctx_o            = ctx_q;
  assign desc_o           = desc_q;
  assign abort_o          = abort;
  assign pic_open_o       = pic_open_q;
  assign cur_slot_o       = cur_slot_q;
  assign cur_poc_o        = cur_poc_q;
  assign slice_count_o    = slice_count_q;
  assign entry_o          = entry_q;
  assign nal_type_o       = nal_type_q;
  assign nal_ref_idc_o    = nal_ref_idc_q;
  assign take_o           = take;
  assign take_count_o     = take_count;
  assign skip_o           = skip;
  assign next_nal_o       = next_nal;
  assign parse_go_o       = parse_go;
  assign ps_store_o       = ps_store;
  assign spw_start_o      = spw_start;
  assign save_start_o     = save_start;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_sp, sp_valid_o, sp_ack_i, sp_o)
  `HV_ASSERT(a_port_ctx, (state_q == T_IDLE) || (port_ctx_q == ctx_q))
  `HV_ASSERT_HANDSHAKE(a_job_end, job_end_valid_o, job_end_ready_i, job_end_o)
  `HV_ASSERT(a_take_in_data, !br_take_i || state_q == T_DATA)
  `HV_ASSERT(a_pm_start_taken, !(state_q == T_PM && pm_valid_o) || pm_ready_i)
  `HV_ASSERT(a_no_store_busy, !ps_store || !ps_busy_i)
  `HV_ASSERT_KNOWN(a_state_known, state_q)
  `HV_ASSERT(a_restore_drop_stopped, !restore_drop || stop_q)
  `HV_ASSERT(a_end_col_taken,
             !(state_q == T_END && end_open_q && !damaged_q) || !(col_wait_i || col_cut_i))

endmodule
