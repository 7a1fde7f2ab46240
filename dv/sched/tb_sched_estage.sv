// ============================================================================
// tb_sched_estage.sv : E-stage model facing hv_sched
// ============================================================================

module tb_sched_estage
  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    grant_valid_i,
    output logic                    grant_ready_o,
    input  grant_t                  grant_i,
    output logic                    sp_valid_o,
    output sp_req_t                 sp_o,
    input  logic                    sp_ack_i,
    input  logic                    sp_yield_i,
    output logic                    switched_o,
    output logic                    job_done_valid_o,
    input  logic                    job_done_ready_i,
    output job_done_t               job_done_o,
    input  logic                    stop_i,
    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output out_rec_t                out_o,
    output logic      [  CTX_W-1:0] out_ctx_o,
    input  logic      [NUM_CTX-1:0] drain_i,

    output logic [NUM_CTX-1:0] busy_o,
    output logic [NUM_CTX-1:0] wr_pending_o,

    // Job boundary once the job's data writes are answered
    output logic             fence_valid_o,
    output logic [CTX_W-1:0] fence_ctx_o,

    // Job-end marker waiting for a place in the E-to-R buffer
    output logic [NUM_CTX-1:0] mark_wait_o
);

  typedef enum logic [2:0] {
    E_IDLE,
    E_START,
    E_RUN,
    E_SWITCH,
    E_SAVE,
    E_OUTPUTS,
    E_END
  } e_state_e;

  e_state_e                    state;
  int                          ctx;
  int unsigned                 count;
  bit                          sp_taken;
  bit                          result_taken;
  int unsigned                 outputs_left;
  int unsigned                 out_index;
  bit                          stop_seen;
  job_status_e                 end_status;
  logic            [ERR_W-1:0] end_errors;

  // Per-context job progress, kept across switches
  bit                          in_job       [NUM_CTX];
  job_desc_t                   desc         [NUM_CTX];
  logic            [     15:0] desc_index   [NUM_CTX];
  int unsigned                 mbs_done     [NUM_CTX];
  int unsigned                 mbs_total    [NUM_CTX];
  int unsigned                 since_switch [NUM_CTX];
  int unsigned                 headers_left [NUM_CTX];
  bit                          in_header;
  int unsigned                 job_count    [NUM_CTX];
  longint unsigned             pending_until[NUM_CTX];
  logic            [     15:0] fence_queue  [NUM_CTX][$];
  longint unsigned             mark_until   [NUM_CTX];

  function automatic int job_key(int c, logic [15:0] index);
    return c * 65536 + int'(index);
  endfunction

  // ==========================================================================
  // Job end: expected records for the completion ring
  // ==========================================================================

  function automatic out_rec_t make_output(int c, int unsigned index);
    out_rec_t rec;
    rec = '0;
    rec.slot   = SLOT_W'(job_count[c] + index);
    rec.poc    = 32'(2 * job_count[c] + index);
    rec.crop_x = 13'd0;
    rec.crop_y = 13'd0;
    rec.crop_w = 13'(16 * width_mbs[c]);
    rec.crop_h = 13'(16 * 10);
    rec.tag    = desc[c].tag;
    return rec;
  endfunction

  function automatic void expect_job_record(int c, job_result_t result);
    rec_words_t words;
    rec_words_t mask;
    words = job_record_words(result, desc[c].tag, desc_index[c]);
    mask = '1;
    // Charged cycles are the scheduler's own count, checked apart
    mask[4] = '0;
    mask[5] = '0;
    expected_rec[c].push_back(words);
    expected_mask[c].push_back(mask);
    expected_budget[c].push_back(longint'(desc[c].budget));
  endfunction

  function automatic job_result_t make_result(int c);
    job_result_t result;
    result               = '0;
    result.status        = end_status;
    result.errors        = end_errors;
    result.mbs_decoded   = (MBADDR_W + 1)'(mbs_done[c]);
    result.mbs_concealed = '0;
    result.cycles        = 48'(job_charged[c]);
    return result;
  endfunction

  function automatic void begin_end(job_status_e status, logic [ERR_W-1:0] errors);
    end_status   = status;
    end_errors   = errors;
    outputs_left = (status == JOB_OK) ? outputs_per_job[ctx] : 0;
    out_index    = 0;
    stop_seen    = 0;
    for (int i = 0; i < int'(outputs_left); i++) begin
      expected_rec[ctx].push_back(output_record_words(make_output(ctx, i)));
      expected_mask[ctx].push_back('1);
    end
    state = E_OUTPUTS;
  endfunction

  // ==========================================================================
  // Switch points
  // ==========================================================================

  function automatic bit at_switch_point(int c, output sp_kind_e kind);
    kind = SP_INTERVAL;
    if (mbs_done[c] % width_mbs[c] == 0) begin
      kind = SP_ROW_END;
      return 1;
    end
    if (switch_n != 0 && since_switch[c] >= switch_n) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Model process
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state = E_IDLE;
      ctx = 0;
      count = 0;
      holder = -1;
      in_header = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        in_job[c]        = 0;
        headers_left[c]  = 0;
        pending_until[c] = 0;
        job_count[c]     = 0;
        mark_until[c]    = 0;
      end
      grant_ready_o    <= 1'b0;
      sp_valid_o       <= 1'b0;
      sp_o             <= '0;
      switched_o       <= 1'b0;
      job_done_valid_o <= 1'b0;
      job_done_o       <= '0;
      out_valid_o      <= 1'b0;
      out_o            <= '0;
      out_ctx_o        <= '0;
      busy_o           <= '0;
      wr_pending_o     <= '0;
      fence_valid_o    <= 1'b0;
      fence_ctx_o      <= '0;
      mark_wait_o      <= '0;
      for (int c = 0; c < NUM_CTX; c++) fence_queue[c].delete();
    end else begin
      now++;
      switched_o <= 1'b0;
      if (stop_i && holder >= 0) stop_seen = 1;
      if (holder >= 0) begin
        charged[holder]++;
        job_charged[holder]++;
      end

      case (state)
        E_IDLE: begin
          if (grant_valid_i && grant_ready_o) begin
            ctx    = int'(grant_i.ctx);
            holder = ctx;
            grants[ctx]++;
            if (now - last_grant_time[ctx] > longest_wait[ctx] && last_grant_time[ctx] != 0) begin
              longest_wait[ctx] = now - last_grant_time[ctx];
            end
            last_grant_time[ctx] = now;
            grant_ready_o <= 1'b0;
            if (grant_i.new_job) begin
              job_desc_t expected;
              if (in_job[ctx])
                tb_fail($sformatf("E model: new job for context %0d with a job open", ctx));
              if (mark_until[ctx] > now)
                tb_fail($sformatf(
                        "E model: new job for context %0d while the marker of its job before waits outside the E-to-R buffer",
                        ctx));
              if (expected_desc[ctx].size() == 0) begin
                tb_fail($sformatf("E model: new job for context %0d, none posted", ctx));
              end else begin
                expected = expected_desc[ctx].pop_front();
                tb_check(grant_i.desc == expected, $sformatf(
                         "E model: context %0d descriptor %0d differs: got %h, posted %h",
                         ctx,
                         next_desc_index[ctx],
                         grant_i.desc,
                         expected
                         ));
              end
              in_job[ctx]     = 1;
              desc[ctx]       = grant_i.desc;
              desc_index[ctx] = next_desc_index[ctx];
              next_desc_index[ctx]++;
              job_data_until[job_key(ctx, desc_index[ctx])] = 0;
              if (fence_queue[ctx].size() != 0) early_starts++;
              mbs_done[ctx]     = 0;
              mbs_total[ctx]    = grant_i.desc.length;
              headers_left[ctx] = header_points;
              since_switch[ctx] = 0;
              job_charged[ctx]  = 1;
              jobs_started[ctx]++;
              first_mb_time[ctx] = 0;
              first_sp_time[ctx] = 0;
              count = start_cycles / (header_points + 1);
            end else begin
              if (!in_job[ctx])
                tb_fail($sformatf("E model: resume of context %0d without a job", ctx));
              count = restore_cycles;
            end
            state = E_START;
            stop_seen = 0;
            busy_o[ctx] <= 1'b1;
          end else begin
            grant_ready_o <= chance(grant_ready_percent);
          end
        end

        E_START: begin
          if (count > 0) count--;
          if (stop_seen) begin
            begin_end(JOB_TIMEOUT, ERR_W'(1) << ERR_TIMEOUT);
          end else if (count == 0 && drain_i[ctx]) begin
            begin_end(halt_intent[ctx] ? JOB_HALTED : JOB_ABORTED, drain_errors[ctx]);
          end else if (count == 0 && headers_left[ctx] != 0) begin
            headers_left[ctx]--;
            in_header  = 1;
            sp_valid_o <= 1'b1;
            sp_o.ctx   <= CTX_W'(ctx);
            sp_o.kind  <= SP_NAL;
            state = E_SWITCH;
          end else if (count == 0) begin
            state = E_RUN;
            count = cycles_per_mb[ctx];
          end
        end

        E_RUN: begin
          if (count > 0) count--;
          if (stop_seen) begin
            begin_end(JOB_TIMEOUT, ERR_W'(1) << ERR_TIMEOUT);
          end else if (count == 0) begin
            sp_kind_e kind;
            mbs_done[ctx]++;
            since_switch[ctx]++;
            if (first_mb_time[ctx] == 0) first_mb_time[ctx] = now;
            begin
              longint unsigned tail;
              tail = now + urange(50, write_tail_max);
              if (tail > pending_until[ctx]) pending_until[ctx] = tail;
              if (tail > job_data_until[job_key(ctx, desc_index[ctx])]) begin
                job_data_until[job_key(ctx, desc_index[ctx])] = tail;
              end
            end
            if (drain_i[ctx]) begin
              begin_end(halt_intent[ctx] ? JOB_HALTED : JOB_ABORTED, drain_errors[ctx]);
            end else if (mbs_done[ctx] >= mbs_total[ctx]) begin
              begin_end(JOB_OK, '0);
            end else if (at_switch_point(ctx, kind)) begin
              since_switch[ctx] = 0;
              if (first_sp_time[ctx] == 0) first_sp_time[ctx] = now;
              sp_valid_o <= 1'b1;
              sp_o.ctx   <= CTX_W'(ctx);
              sp_o.kind  <= kind;
              state = E_SWITCH;
            end else begin
              count = cycles_per_mb[ctx];
            end
          end
        end

        E_SWITCH: begin
          if (sp_ack_i) begin
            sp_valid_o <= 1'b0;
            if (sp_yield_i) begin
              state = E_SAVE;
              count = save_cycles;
            end else if (in_header) begin
              state = E_START;
              count = start_cycles / (header_points + 1);
            end else begin
              state = E_RUN;
              count = cycles_per_mb[ctx];
            end
            in_header = 0;
          end
        end

        // A stop during the save abandons it and ends the job
        E_SAVE: begin
          if (count > 0) count--;
          if (stop_seen) begin
            saves_cut[ctx]++;
            begin_end(JOB_TIMEOUT, ERR_W'(1) << ERR_TIMEOUT);
          end else if (count == 0) begin
            switched_o  <= 1'b1;
            busy_o[ctx] <= 1'b0;
            holder = -1;
            state  = E_IDLE;
          end
        end

        // Output records of the picture manager come ahead of the job end
        E_OUTPUTS: begin
          if (out_valid_o && out_ready_i) begin
            outputs_left--;
            out_index++;
          end
          if (outputs_left != 0) begin
            out_valid_o <= 1'b1;
            out_o       <= make_output(ctx, out_index);
            out_ctx_o   <= CTX_W'(ctx);
          end else begin
            job_result_t result;
            out_valid_o <= 1'b0;
            result = make_result(ctx);
            expect_job_record(ctx, result);
            job_done_o.ctx    <= CTX_W'(ctx);
            job_done_o.result <= result;
            sp_o.ctx          <= CTX_W'(ctx);
            sp_o.kind         <= SP_JOB_END;
            sp_taken = (job_end_mode == 0);
            result_taken = 0;
            job_done_valid_o <= (job_end_mode != 1);
            sp_valid_o       <= (job_end_mode != 0);
            jobs_ended[ctx]++;
            job_count[ctx]++;
            in_job[ctx] = 0;
            state = E_END;
          end
        end

        // Job end: the job result and the job-end switch point, in either order
        E_END: begin
          if (job_done_valid_o && job_done_ready_i) begin
            job_done_valid_o <= 1'b0;
            result_taken = 1;
            fence_queue[ctx].push_back(desc_index[ctx]);
            if (mark_hold_max != 0) begin
              mark_until[ctx] = now + longint'(urange(mark_hold_max / 2, mark_hold_max));
              mark_wait_o[ctx] <= 1'b1;
              marks_held++;
            end
          end
          if (sp_valid_o && sp_ack_i) begin
            sp_valid_o <= 1'b0;
            sp_taken = 1;
            if (job_end_mode == 1) job_done_valid_o <= 1'b1;
          end
          if (sp_taken && result_taken) begin
            switched_o  <= job_end_switched;
            busy_o[ctx] <= 1'b0;
            holder = -1;
            state  = E_IDLE;
            count  = 0;
          end
        end

        default: state = E_IDLE;
      endcase

      // A marker enters the buffer once its time is up, and only then can
      // its fence come
      for (int c = 0; c < NUM_CTX; c++) begin
        if (mark_until[c] <= now) mark_wait_o[c] <= 1'b0;
      end

      // One boundary a cycle, the oldest job of the first context whose
      // writes are all answered
      fence_valid_o <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (fence_queue[c].size() != 0 && job_data_until[job_key(c, fence_queue[c][0])] <= now &&
            mark_until[c] <= now) begin
          void'(fence_queue[c].pop_front());
          fence_valid_o <= 1'b1;
          fence_ctx_o   <= CTX_W'(c);
          fences_sent++;
          break;
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        wr_pending_o[c] <= (pending_until[c] > now) || (fence_queue[c].size() != 0);
        data_pending[c] = (pending_until[c] > now);
      end
    end
  end

endmodule
