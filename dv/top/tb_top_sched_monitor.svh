// ============================================================================
// tb_top_sched_monitor.svh : E grants, switch points and first macroblocks
// ============================================================================

// First macroblock record of each context out of E, after it is armed
longint unsigned sched_first_mb   [NUM_CTX];

// Longest time a context held E between two switch points, after it is armed
longint unsigned sched_interval_max[NUM_CTX];
longint unsigned sched_interval_from;
bit              trace_on;
bit              restoring_was;

// Grants, yields inside a job and job ends of each context, after it is armed
int unsigned     sched_grants     [NUM_CTX];
int unsigned     sched_yields     [NUM_CTX];
longint unsigned sched_first_grant[NUM_CTX];
longint unsigned sched_job_done   [NUM_CTX];

// Grants to other contexts while a context waits with work it can run,
// counted only while the test watches it. A context may first have to
// repay the debt of its last hold, one weight * QUANTUM a pointer pass, so
// the count kept is the grants beyond one per context and pass of that
// repayment, with the debt taken as twice the hold.
bit              sched_watch      [NUM_CTX];
int unsigned     sched_weight     [NUM_CTX];
int unsigned     sched_quantum;
int unsigned     sched_contexts;
int unsigned     sched_wait_grants[NUM_CTX];
int unsigned     sched_wait_max   [NUM_CTX];
longint unsigned sched_wait_at    [NUM_CTX];
longint unsigned sched_hold_cycles[NUM_CTX];
longint unsigned sched_hold_from;
int              sched_holder;

// Cycles in which D writes the held macroblock of one context before
// another context's record
longint unsigned dbf_flush_other_cycles;

// Cycles of the switch points of a context, kept only when asked for
bit              sched_sp_log     [NUM_CTX];
longint unsigned sched_sp_times   [NUM_CTX][$];

function automatic void sched_arm(int ctx);
  sched_first_mb[ctx]     = 0;
  sched_interval_max[ctx] = 0;
  sched_grants[ctx]       = 0;
  sched_yields[ctx]       = 0;
  sched_first_grant[ctx]  = 0;
  sched_job_done[ctx]     = 0;
  sched_sp_times[ctx].delete();
  sched_watch[ctx]       = 0;
  sched_wait_grants[ctx] = 0;
  sched_wait_max[ctx]    = 0;
  sched_wait_at[ctx]     = 0;
  sched_hold_cycles[ctx] = 0;
  sched_weight[ctx]      = 1;
endfunction

function automatic int unsigned sched_wait_excess(int ctx);
  longint unsigned share;
  longint unsigned passes;
  share  = longint'((sched_weight[ctx] == 0) ? 1 : sched_weight[ctx]) *
           longint'((sched_quantum == 0) ? 1 : sched_quantum);
  passes = (2 * sched_hold_cycles[ctx] + share - 1) / share + 1;
  if (longint'(sched_wait_grants[ctx]) <= passes * sched_contexts) return 0;
  return 32'(longint'(sched_wait_grants[ctx]) - passes * sched_contexts);
endfunction

function automatic void sched_watch_set(int ctx, bit on);
  if (on && !sched_watch[ctx]) sched_wait_grants[ctx] = 0;
  sched_watch[ctx] = on;
endfunction

initial begin
  trace_on               = $test$plusargs("trace");
  sched_interval_from    = 0;
  dbf_flush_other_cycles = 0;
  sched_quantum          = 2048;
  sched_contexts         = 1;
  sched_holder           = -1;
  sched_hold_from        = 0;
  for (int c = 0; c < NUM_CTX; c++) begin
    sched_sp_log[c] = 0;
    sched_arm(c);
  end
end

always @(posedge clk) begin
  if (rst_n && powered) begin
    automatic int holder = int'(u_dut.u_estage.sp_o.ctx);

    // Grants
    if (u_dut.u_estage.grant_valid_i && u_dut.u_estage.grant_ready_o) begin
      automatic int granted = int'(u_dut.u_estage.grant_i.ctx);
      sched_grants[granted]++;
      if (sched_first_grant[granted] == 0) sched_first_grant[granted] = top_cycle;
      sched_interval_from = top_cycle;
      if (sched_holder >= 0) sched_hold_cycles[sched_holder] = top_cycle - sched_hold_from;
      sched_holder    = granted;
      sched_hold_from = top_cycle;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (c == granted) begin
          sched_wait_grants[c] = 0;
        end else if (sched_watch[c]) begin
          sched_wait_grants[c]++;
          if (sched_wait_excess(c) > sched_wait_max[c]) begin
            sched_wait_max[c] = sched_wait_excess(c);
            sched_wait_at[c]  = top_cycle;
          end
        end
      end
      if (trace_on) begin
        $display("TRACE %0d grant ctx %0d %s", top_cycle, u_dut.u_estage.grant_i.ctx,
                 u_dut.u_estage.grant_i.resume ? "resume" : "new job");
      end
    end

    // Switch points
    if (u_dut.u_estage.sp_valid_o && u_dut.u_estage.sp_ack_i) begin
      if (top_cycle - sched_interval_from > sched_interval_max[holder]) begin
        sched_interval_max[holder] = top_cycle - sched_interval_from;
      end
      sched_interval_from = top_cycle;
      if (u_dut.u_estage.sp_yield_i && u_dut.u_estage.sp_o.kind != SP_JOB_END) begin
        sched_yields[holder]++;
      end
      if (sched_sp_log[holder]) sched_sp_times[holder].push_back(top_cycle);
      if (trace_on) begin
        $display("TRACE %0d switch point ctx %0d %s %s", top_cycle, holder,
                 u_dut.u_estage.sp_o.kind.name(), u_dut.u_estage.sp_yield_i ? "yield" : "keep");
      end
    end

    // Macroblock records
    if (u_dut.u_estage.mb_valid_o && u_dut.u_estage.mb_ready_i &&
        u_dut.u_estage.mb_o.hdr.kind == REC_MB) begin
      automatic int ctx = int'(u_dut.u_estage.mb_o.hdr.ctx);
      if (sched_first_mb[ctx] == 0) sched_first_mb[ctx] = top_cycle;
      if (trace_on && u_dut.u_estage.mb_o.hdr.first_in_pic) begin
        $display("TRACE %0d first macroblock of a picture ctx %0d", top_cycle, ctx);
      end
    end

    if (trace_on && restoring_was && !u_dut.u_estage.e_restoring) begin
      $display("TRACE %0d restored", top_cycle);
    end
    restoring_was = u_dut.u_estage.e_restoring;
    if (u_dut.u_dbf.u_seq.state_q == hv_dbf_pkg::ST_FLUSH_OTHER) dbf_flush_other_cycles++;
    if (trace_on && u_dut.u_estage.switched_o) begin
      $display("TRACE %0d switched out", top_cycle);
    end
    if (u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i) begin
      sched_job_done[int'(u_dut.u_estage.job_done_o.ctx)] = top_cycle;
    end
    if (trace_on && u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i) begin
      $display("TRACE %0d job done ctx %0d status %0d", top_cycle, u_dut.u_estage.job_done_o.ctx,
               u_dut.u_estage.job_done_o.result.status);
    end
  end
end

// Cycle of the last DESC_PI write of each context, at its address handshake
longint unsigned doorbell_taken[NUM_CTX];

initial for (int c = 0; c < NUM_CTX; c++) doorbell_taken[c] = 0;

always @(posedge clk) begin
  if (rst_n && powered && axil.awvalid === 1'b1 && axil.awready === 1'b1 &&
      axil.awaddr >= 16'h0400 && axil.awaddr < 16'h2400 && axil.awaddr[7:0] == CREG_DESC_PI) begin
    doorbell_taken[int'((axil.awaddr - 16'h0400) >> 8)] = top_cycle;
  end
end
