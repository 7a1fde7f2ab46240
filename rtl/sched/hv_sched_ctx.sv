// ============================================================================
// hv_sched_ctx.sv : context states, job starts and job summaries
// ============================================================================

`include "hv_assert.svh"

module hv_sched_ctx
  import hv_pkg::*;
  import hv_sched_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration, halts and memory errors
  input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_i,
  input logic     [NUM_CTX-1:0] halt_req_i,
  input logic                   mem_err_valid_i,
  input logic     [  CTX_W-1:0] mem_err_ctx_i,
  input logic     [  ERR_W-1:0] mem_err_code_i,

  // Errors that E finds for a job after its job result, such as those of
  // the picture end of a stopped job
  input logic             late_err_valid_i,
  input logic [CTX_W-1:0] late_err_ctx_i,
  input logic [ERR_W-1:0] late_err_code_i,

  // Descriptors and what may start
  input logic               load_valid_i,
  input logic [  CTX_W-1:0] load_ctx_i,
  input logic               load_err_i,
  input logic [NUM_CTX-1:0] ring_busy_i,
  input logic [NUM_CTX-1:0] room_i,
  input logic [NUM_CTX-1:0] desc_bad_i,
  input logic [NUM_CTX-1:0] in_e_i,
  input logic [NUM_CTX-1:0] fetching_i,
  input logic [NUM_CTX-1:0] busy_i,
  input logic [NUM_CTX-1:0] work_i,

  // Job start, budget and end in E
  input logic                               start_i,
  input logic      [       31:0]            start_tag_i,
  input logic      [  CTX_W-1:0]            hold_ctx_i,
  input logic                               timed_out_i,
  input logic                               done_take_i,
  input job_done_t                          job_done_i,
  input logic                               charge_i,
  input logic      [NUM_CTX-1:0][CYC_W-1:0] cycles_i,

  // Every R and D write before a job's end is answered
  input logic             fence_valid_i,
  input logic [CTX_W-1:0] fence_ctx_i,

  // Completion writer
  input logic               comp_active_i,
  input logic [  CTX_W-1:0] comp_ctx_i,
  input logic               comp_done_i,
  input logic [OUT_CNT_W:0] comp_records_i,

  // Context table
  output ctx_fsm_e [NUM_CTX-1:0]            cstate_o,
  output logic     [NUM_CTX-1:0]            enable_rise_o,
  output logic     [NUM_CTX-1:0]            job_active_o,
  output logic     [NUM_CTX-1:0]            rec_any_o,
  output logic     [NUM_CTX-1:0]            rec_two_o,
  output logic     [NUM_CTX-1:0]            rec_fenced_o,
  output logic     [NUM_CTX-1:0]            rec_next_o,
  output logic     [NUM_CTX-1:0]            rec_entry_o,
  output logic     [NUM_CTX-1:0]            fetch_free_o,
  output logic     [NUM_CTX-1:0]            desc_loaded_o,
  output logic     [NUM_CTX-1:0][IDX_W-1:0] desc_ci_o,
  output logic     [NUM_CTX-1:0][IDX_W-1:0] comp_pi_o,
  output logic     [NUM_CTX-1:0][IDX_W-1:0] job_idx_o,
  output logic     [NUM_CTX-1:0][IDX_W-1:0] rec_idx_o,
  output logic     [NUM_CTX-1:0]            halt_done_o,
  output logic     [NUM_CTX-1:0]            leave_o,
  output logic     [NUM_CTX-1:0]            cut_o,
  output logic     [NUM_CTX-1:0]            cut_halt_o,

  // Job summaries and late memory errors
  output logic                              sum_we_o,
  output logic     [  CTX_W-1:0]            sum_ctx_o,
  output logic                              sum_entry_o,
  output job_sum_t                          sum_o,
  output logic     [NUM_CTX-1:0][ERR_W-1:0] job_err_o,
  output logic     [NUM_CTX-1:0][ERR_W-1:0] late_err_o
);

  ctx_fsm_e [NUM_CTX-1:0]            cstate_q;
  logic     [NUM_CTX-1:0]            enable_q;
  logic     [NUM_CTX-1:0]            halt_final_q;
  logic     [NUM_CTX-1:0]            cut_halt_q;
  logic     [NUM_CTX-1:0][IDX_W-1:0] job_idx_q;
  logic     [NUM_CTX-1:0][IDX_W-1:0] desc_ci_q;
  logic     [NUM_CTX-1:0][IDX_W-1:0] comp_pi_q;
  logic     [NUM_CTX-1:0]            desc_loaded_q;
  logic     [NUM_CTX-1:0]            job_active_q;
  logic     [NUM_CTX-1:0][      1:0] rec_q;
  logic     [NUM_CTX-1:0][      1:0] fenced_q;
  logic     [NUM_CTX-1:0][      1:0] cut_q;
  logic     [NUM_CTX-1:0][      1:0] failed_q;
  logic     [NUM_CTX-1:0][     31:0] run_tag_q;
  logic     [NUM_CTX-1:0]            fired_q;
  logic     [NUM_CTX-1:0]            active;
  logic     [NUM_CTX-1:0]            enable_rise;
  logic     [NUM_CTX-1:0]            enable_fall;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      active[c] = (cstate_q[c] == CS_ACTIVE);
    end
  end

  // ==========================================================================
  // Job entries
  // ==========================================================================

  // A context has two job entries, chosen by the low bit of the descriptor
  // index. The job that runs, or last ran, is in the entry of job_idx_q. The
  // other entry holds the job before it while that job's record is pending.
  logic [NUM_CTX-1:0] run_entry;
  logic [NUM_CTX-1:0] rec_entry;
  logic [NUM_CTX-1:0] rec_any;
  logic [NUM_CTX-1:0] rec_two;
  logic [NUM_CTX-1:0] fence_entry;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      run_entry[c] = job_idx_q[c][0];
      rec_entry[c] = rec_q[c][!run_entry[c]] ? !run_entry[c] : run_entry[c];
      rec_any[c] = (rec_q[c] != '0);
      rec_two[c] = (rec_q[c] == 2'b11);
      fence_entry[c] = (rec_q[c][rec_entry[c]] && !fenced_q[c][rec_entry[c]]) ?
                       rec_entry[c] : !rec_entry[c];
    end
  end


  logic [NUM_CTX-1:0]                 halt_now;
  logic [NUM_CTX-1:0]                 leave;
  logic [NUM_CTX-1:0]                 quiet;
  logic [NUM_CTX-1:0]                 drained;
  logic [NUM_CTX-1:0]                 fail_ready;
  logic [NUM_CTX-1:0]                 cut_write;
  logic [NUM_CTX-1:0]                 fail_write;
  logic [NUM_CTX-1:0]                 halt_done_q;
  logic [NUM_CTX-1:0]                 win_err_q;
  logic [NUM_CTX-1:0]                 axi_err_q;
  logic [NUM_CTX-1:0][1:0][ERR_W-1:0] late_err_q;
  logic [    CTX_W:0]                 cut_pick;
  logic [    CTX_W:0]                 fail_pick;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      enable_rise[c] = ctx_cfg_i[c].enable && !enable_q[c];
      enable_fall[c] = !ctx_cfg_i[c].enable && enable_q[c];
      // The drain answers a descriptor read in flight with the error flag,
      // so only an active context takes a load error as a halt
      halt_now[c]    = halt_req_i[c] ||
                       (mem_err_valid_i && (mem_err_ctx_i == CTX_W'(c))) ||
                       (load_valid_i && load_err_i && (load_ctx_i == CTX_W'(c)) && active[c]);
      leave[c] = active[c] && (enable_fall[c] || halt_now[c]);
      quiet[c]       = !in_e_i[c] && !fetching_i[c] && !busy_i[c] &&
                       !(comp_active_i && (comp_ctx_i == CTX_W'(c)));
      drained[c] = (cstate_q[c] == CS_DRAIN) && quiet[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      job_err_o[c]             = '0;
      job_err_o[c][ERR_WINDOW] = win_err_q[c];
      job_err_o[c][ERR_AXI]    = axi_err_q[c];
    end
  end

  // A descriptor whose bitstream lies outside its window fails at start
  assign fail_ready = active & ~leave & ring_busy_i & desc_loaded_q & desc_bad_i & ~job_active_q &
                      ~rec_any & ~in_e_i & room_i;

  // Job summaries: E first, then a job cut by a drain, then a failed start
  assign cut_pick = lowest_set(drained & job_active_q);
  assign fail_pick = lowest_set(fail_ready);

  always_comb begin
    cut_write  = '0;
    fail_write = '0;
    if (!done_take_i && cut_pick[CTX_W]) begin
      cut_write[cut_pick[CTX_W-1:0]] = 1'b1;
    end else if (!done_take_i && fail_pick[CTX_W]) begin
      fail_write[fail_pick[CTX_W-1:0]] = 1'b1;
    end
  end

  // The budget may run out in the very cycle that E ends the job
  logic [NUM_CTX-1:0] fired;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      fired[c] = fired_q[c] || (timed_out_i && (hold_ctx_i == CTX_W'(c)));
    end
  end

  // Memory errors belong to the oldest job without a record, so a job that
  // ends behind a pending record leaves them to that record. A drain that
  // an error started gives its bits to both records.
  logic [NUM_CTX-1:0] own_err;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      own_err[c] = !rec_q[c][!run_entry[c]] || !active[c];
    end
  end

  always_comb begin
    sum_we_o    = 1'b0;
    sum_ctx_o   = job_done_i.ctx;
    sum_entry_o = run_entry[job_done_i.ctx];
    sum_o       = '0;
    if (done_take_i) begin
      sum_we_o = 1'b1;
      sum_o.status        = cut_q[job_done_i.ctx][run_entry[job_done_i.ctx]] ?
                          (cut_halt_q[job_done_i.ctx] ? JOB_HALTED : JOB_ABORTED) :
                          job_done_i.result.status;
      sum_o.errors = job_done_i.result.errors;
      sum_o.mbs_decoded = job_done_i.result.mbs_decoded;
      sum_o.mbs_concealed = job_done_i.result.mbs_concealed;
      sum_o.cycles = cycles_i[job_done_i.ctx] + CYC_W'(charge_i && (hold_ctx_i == job_done_i.ctx));
      sum_o.tag_kept = 1'b1;
      sum_o.tag = run_tag_q[job_done_i.ctx];
      if (fired[job_done_i.ctx]) begin
        sum_o.errors[ERR_TIMEOUT] = 1'b1;
      end
      if (own_err[job_done_i.ctx]) begin
        sum_o.errors[ERR_WINDOW] = sum_o.errors[ERR_WINDOW] || win_err_q[job_done_i.ctx];
        sum_o.errors[ERR_AXI]    = sum_o.errors[ERR_AXI] || axi_err_q[job_done_i.ctx];
      end

      // A job that E ended as its budget ran out is still a timeout. A
      // memory error halts the context, so a job that E ended clean or
      // concealed takes status 4 with it, and any other error bit gives 1.
      if (sum_o.status inside {JOB_OK, JOB_CONCEALED}) begin
        if (fired[job_done_i.ctx]) begin
          sum_o.status = JOB_TIMEOUT;
        end else if (sum_o.errors[ERR_WINDOW] || sum_o.errors[ERR_AXI]) begin
          sum_o.status = JOB_HALTED;
        end else if (sum_o.errors != '0) begin
          sum_o.status = JOB_CONCEALED;
        end
      end
    end else if (cut_pick[CTX_W]) begin
      sum_we_o       = 1'b1;
      sum_ctx_o      = cut_pick[CTX_W-1:0];
      sum_entry_o    = run_entry[sum_ctx_o];
      sum_o.status   = cut_halt_q[sum_ctx_o] ? JOB_HALTED : JOB_ABORTED;
      sum_o.cycles   = cycles_i[sum_ctx_o];
      sum_o.tag_kept = 1'b1;
      sum_o.tag      = run_tag_q[sum_ctx_o];
      if (fired[sum_ctx_o]) begin
        sum_o.errors[ERR_TIMEOUT] = 1'b1;
      end
      if (own_err[sum_ctx_o]) begin
        sum_o.errors[ERR_WINDOW] = win_err_q[sum_ctx_o];
        sum_o.errors[ERR_AXI]    = axi_err_q[sum_ctx_o];
      end
    end else if (fail_pick[CTX_W]) begin
      sum_we_o               = 1'b1;
      sum_ctx_o              = fail_pick[CTX_W-1:0];
      sum_entry_o            = desc_ci_q[sum_ctx_o][0];
      sum_o.status           = JOB_FAILED;
      sum_o.errors[ERR_DESC] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cstate_q      <= {NUM_CTX{CS_IDLE}};
      enable_q      <= '0;
      halt_final_q  <= '0;
      cut_halt_q    <= '0;
      desc_ci_q     <= '0;
      comp_pi_q     <= '0;
      job_idx_q     <= '0;
      desc_loaded_q <= '0;
      job_active_q  <= '0;
      rec_q         <= '0;
      fenced_q      <= '0;
      cut_q         <= '0;
      failed_q      <= '0;
      run_tag_q     <= '0;
      fired_q       <= '0;
      halt_done_q   <= '0;
      win_err_q     <= '0;
      axi_err_q     <= '0;
      late_err_q    <= '0;
    end else begin
      halt_done_q <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        enable_q[c] <= ctx_cfg_i[c].enable;

        unique case (cstate_q[c])
          CS_IDLE, CS_HALTED: begin
            if (enable_rise[c]) begin
              cstate_q[c]      <= CS_ACTIVE;
              desc_loaded_q[c] <= 1'b0;
              job_active_q[c]  <= 1'b0;
              rec_q[c]         <= '0;
              fenced_q[c]      <= '0;
              failed_q[c]      <= '0;
              cut_q[c]         <= '0;
              fired_q[c]       <= 1'b0;
            end else if (enable_fall[c]) begin
              cstate_q[c] <= CS_IDLE;
            end
          end
          CS_ACTIVE: begin
            if (enable_fall[c] || halt_now[c]) begin
              cstate_q[c]      <= CS_DRAIN;
              halt_final_q[c]  <= !enable_fall[c];
              cut_halt_q[c]    <= !enable_fall[c];
              desc_loaded_q[c] <= 1'b0;
              // A job that E has ended is cut too while R or D still hold
              // its records, because the drain turns them into no-ops
              for (int e = 0; e < 2; e++) begin
                cut_q[c][e] <= (job_active_q[c] && (run_entry[c] == 1'(e))) ||
                               (rec_q[c][e] && !fenced_q[c][e] && work_i[c]);
              end
            end
          end
          default: begin
            // A later halt or disable only changes where the drain ends
            if (enable_fall[c]) begin
              halt_final_q[c] <= 1'b0;
            end else if (halt_now[c]) begin
              halt_final_q[c] <= 1'b1;
            end
            if ((cstate_q[c] == CS_DRAIN) && drained[c] && (!job_active_q[c] || cut_write[c])) begin
              if (rec_any[c] || job_active_q[c]) begin
                cstate_q[c] <= CS_FINISH;
              end else begin
                cstate_q[c]    <= halt_final_q[c] ? CS_HALTED : CS_IDLE;
                halt_done_q[c] <= halt_final_q[c];
              end
            end else if ((cstate_q[c] == CS_FINISH) && !rec_any[c] && quiet[c]) begin
              cstate_q[c]    <= halt_final_q[c] ? CS_HALTED : CS_IDLE;
              halt_done_q[c] <= halt_final_q[c];
            end
          end
        endcase

        // Descriptor arrival, dropped when the ring emptied meanwhile
        if (load_valid_i && (load_ctx_i == CTX_W'(c)) && !load_err_i && active[c] && ring_busy_i[c]) begin
          desc_loaded_q[c] <= 1'b1;
        end
        if (!ring_busy_i[c]) begin
          desc_loaded_q[c] <= 1'b0;
        end

        // Memory errors of the job go into its record, also those of writes
        // answered after the job end, such as an abandoned save
        if (mem_err_valid_i && (mem_err_ctx_i == CTX_W'(c)) && (job_active_q[c] || rec_any[c])) begin
          win_err_q[c] <= win_err_q[c] || mem_err_code_i[ERR_WINDOW];
          axi_err_q[c] <= axi_err_q[c] || mem_err_code_i[ERR_AXI];
        end
        // A late error of E belongs to the job that E ran last, since the
        // next job starts only once E has no work of that job left
        if (late_err_valid_i && (late_err_ctx_i == CTX_W'(c)) && (job_active_q[c] || rec_any[c])) begin
          late_err_q[c][run_entry[c]] <= late_err_q[c][run_entry[c]] | late_err_code_i;
        end

        // Record written, its entry is free
        if (comp_done_i && (comp_ctx_i == CTX_W'(c))) begin
          rec_q[c][rec_entry[c]]      <= 1'b0;
          failed_q[c][rec_entry[c]]   <= 1'b0;
          fenced_q[c][rec_entry[c]]   <= 1'b0;
          cut_q[c][rec_entry[c]]      <= 1'b0;
          late_err_q[c][rec_entry[c]] <= '0;
          // A drain that the error started reports it in every record
          if (active[c]) begin
            win_err_q[c] <= 1'b0;
            axi_err_q[c] <= 1'b0;
          end
          comp_pi_q[c] <= comp_pi_q[c] + IDX_W'(comp_records_i);
        end

        // Start of a job, or a failed one, from the next descriptor
        if ((start_i && (hold_ctx_i == CTX_W'(c))) || fail_write[c]) begin
          job_active_q[c]                <= !fail_write[c];
          desc_loaded_q[c]               <= 1'b0;
          fired_q[c]                     <= 1'b0;
          job_idx_q[c]                   <= desc_ci_q[c];
          desc_ci_q[c]                   <= desc_ci_q[c] + 1'b1;
          cut_q[c][desc_ci_q[c][0]]      <= 1'b0;
          fenced_q[c][desc_ci_q[c][0]]   <= fail_write[c];
          late_err_q[c][desc_ci_q[c][0]] <= '0;
          if (!rec_any[c]) begin
            win_err_q[c] <= 1'b0;
            axi_err_q[c] <= 1'b0;
          end
        end
        if (fail_write[c]) begin
          rec_q[c][desc_ci_q[c][0]]    <= 1'b1;
          failed_q[c][desc_ci_q[c][0]] <= 1'b1;
        end
        // The summary keeps the tag, so the descriptor entry of a job whose
        // record is pending can take the next descriptor but one. A failed
        // descriptor's record reads its tag from the store, so its entry is
        // kept until then.
        if (start_i && (hold_ctx_i == CTX_W'(c))) begin
          run_tag_q[c] <= start_tag_i;
        end
        if (timed_out_i && (hold_ctx_i == CTX_W'(c))) begin
          fired_q[c] <= 1'b1;
        end

        // Job end in E, or a job cut by a drain
        if ((done_take_i && (job_done_i.ctx == CTX_W'(c))) || (cut_write[c])) begin
          job_active_q[c]        <= 1'b0;
          rec_q[c][run_entry[c]] <= 1'b1;
        end

        // Boundary of the oldest job that E has ended
        if (fence_valid_i && (fence_ctx_i == CTX_W'(c))) begin
          fenced_q[c][fence_entry[c]] <= 1'b1;
        end
      end
    end
  end

  assign cstate_o      = cstate_q;
  assign enable_rise_o = enable_rise;
  assign job_active_o  = job_active_q;
  assign rec_any_o     = rec_any;
  assign rec_two_o     = rec_two;
  assign rec_entry_o   = rec_entry;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rec_fenced_o[c] = fenced_q[c][rec_entry[c]];
      rec_next_o[c]   = rec_q[c][rec_entry[c]] && (job_active_q[c] || rec_q[c][!rec_entry[c]]);
      rec_idx_o[c]    = (rec_entry[c] == run_entry[c]) ? job_idx_q[c] : job_idx_q[c] - 1'b1;
      fetch_free_o[c] = !(rec_q[c][desc_ci_q[c][0]] && failed_q[c][desc_ci_q[c][0]]);
      cut_o[c]        = cut_q[c][rec_entry[c]];
      late_err_o[c]   = late_err_q[c][rec_entry[c]];
    end
  end
  assign desc_loaded_o = desc_loaded_q;
  assign desc_ci_o     = desc_ci_q;
  assign comp_pi_o     = comp_pi_q;
  assign job_idx_o     = job_idx_q;
  assign halt_done_o   = halt_done_q;
  assign leave_o       = leave;
  assign cut_halt_o    = cut_halt_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_done_job, !done_take_i || job_active_q[job_done_i.ctx])
  `HV_ASSERT(a_two_jobs, (job_active_q & rec_two) == '0)
  `HV_ASSERT(a_run_entry_free, !start_i || !rec_q[hold_ctx_i][desc_ci_q[hold_ctx_i][0]])
  `HV_ASSERT(
    a_fence_job,
    !fence_valid_i || (rec_q[fence_ctx_i][fence_entry[fence_ctx_i]] && !fenced_q[fence_ctx_i][fence_entry[fence_ctx_i]]))
  `HV_ASSERT(a_fail_not_running, (fail_write & job_active_q) == '0)
  `HV_ASSERT(a_no_start_drain,
             !start_i || (cstate_q[hold_ctx_i] == CS_ACTIVE && !leave[hold_ctx_i]))

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    `HV_ASSERT(a_final_quiet,
               ((cstate_q[c] == CS_DRAIN) || (cstate_q[c] == CS_FINISH)) |=>
               (((cstate_q[c] != CS_IDLE) && (cstate_q[c] != CS_HALTED)) || $past(
                 quiet[c]
               )))
  end

endmodule
