// ============================================================================
// tb_top_drain_trace.svh : what holds a draining context
// ============================================================================

// With +draintrace, each change of the terms that keep a context in its
// drain is printed, together with the state of its running job
bit         draintrace_on;
logic [8:0] draintrace_last[NUM_CTX];

initial begin
  draintrace_on = $test$plusargs("draintrace");
  foreach (draintrace_last[c]) draintrace_last[c] = '0;
end

always @(posedge clk) begin
  if (rst_n && powered && draintrace_on) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      automatic hv_sched_pkg::ctx_fsm_e state = u_dut.u_sched.u_ctx.cstate_q[c];
      automatic logic [8:0] now;
      now = {state == hv_sched_pkg::CS_DRAIN, u_dut.u_sched.in_e[c], u_dut.u_sched.fetching[c],
             u_dut.estage_busy[c], u_dut.rstage_busy[c], u_dut.dstage_busy[c], u_dut.mem_busy[c],
             u_dut.wr_pending[c],
             u_dut.u_sched.comp_active && (int'(u_dut.u_sched.comp_ctx) == c)};
      if (state inside {hv_sched_pkg::CS_DRAIN, hv_sched_pkg::CS_FINISH} && now != draintrace_last[c]) begin
        $display("DRAINTRACE %0d ctx %0d %s in_e %b fetching %b busy E %b R %b D %b mem %b wr %b comp %b job_active %b record pending %b",
                 top_cycle, c, state.name(), now[7], now[6], now[5], now[4], now[3], now[2], now[1],
                 now[0], u_dut.u_sched.job_active[c], u_dut.u_sched.rec_any[c]);
      end
      draintrace_last[c] = now;
    end
  end
end

// With +sptrace, every grant and free of a slice parameter entry, and every
// write to an entry that is not allocated, with the state of the front end
bit sptrace_on;

initial sptrace_on = $test$plusargs("sptrace");

always @(posedge clk) begin
  if (rst_n && powered && sptrace_on) begin
    if (u_dut.sp_alloc_req && u_dut.sp_alloc_gnt) begin
      $display("SPTRACE %0d alloc %0d ctx %0d", top_cycle, u_dut.sp_alloc_tag,
               u_dut.u_estage.u_front.u_bsfe.u_ctl.ctx_q);
    end
    for (int f = 0; f < 2; f++) begin
      if (u_dut.sp_free_valid[f]) begin
        $display("SPTRACE %0d free %0d by %s, front end %s abort %b", top_cycle,
                 u_dut.sp_free_tag[f], (f == 0) ? "E" : "D",
                 u_dut.u_estage.u_front.u_bsfe.u_ctl.state_q.name(),
                 u_dut.u_estage.u_front.u_bsfe.u_ctl.abort);
      end
    end
    if (u_dut.sp_wr_valid && !u_dut.u_sptab.busy_q[u_dut.sp_wr.entry]) begin
      $display("SPTRACE %0d write to free entry %0d word %h, front end %s abort %b ctx %0d, parameter writer %b",
               top_cycle, u_dut.sp_wr.entry, u_dut.sp_wr.word,
               u_dut.u_estage.u_front.u_bsfe.u_ctl.state_q.name(),
               u_dut.u_estage.u_front.u_bsfe.u_ctl.abort, u_dut.u_estage.u_front.u_bsfe.u_ctl.ctx_q,
               u_dut.u_estage.u_front.u_bsfe.spw_wr_valid);
    end
  end
end

// With +abovetrace, the read ahead of the R stage and the records around it
bit abovetrace_on;

initial abovetrace_on = $test$plusargs("abovetrace");

always @(posedge clk) begin
  if (rst_n && powered && abovetrace_on) begin
    if (u_dut.u_rstage.rq_push) begin
      $display("ABOVETRACE %0d push %0d ctx %0d %s mb %0d %0d noop %b adopt %b ahead done %b drain %b",
               top_cycle, u_dut.u_rstage.tail_idx, u_dut.u_rstage.push_entry.hdr.ctx,
               u_dut.u_rstage.push_entry.hdr.kind.name(), u_dut.u_rstage.push_entry.hdr.mb_x,
               u_dut.u_rstage.push_entry.hdr.mb_y, u_dut.u_rstage.push_entry.noop,
               u_dut.u_rstage.u_above.adopt, u_dut.u_rstage.u_above.ahead_done_q,
               u_dut.u_rstage.drain_i[u_dut.u_rstage.push_entry.hdr.ctx]);
    end
    if (u_dut.u_rstage.rq_pop) begin
      $display("ABOVETRACE %0d pop %0d ctx %0d read done %b owned %b owner %0d", top_cycle,
               u_dut.u_rstage.head_idx, u_dut.u_rstage.head.hdr.ctx,
               u_dut.u_rstage.rd_done[u_dut.u_rstage.head_idx],
               u_dut.u_rstage.u_above.ahead_owned_q, u_dut.u_rstage.u_above.ahead_owner_q);
    end
    if (u_dut.u_rstage.u_above.ahead_issue) begin
      $display("ABOVETRACE %0d ahead issue ctx %0d mb %0d %0d", top_cycle,
               u_dut.u_rstage.u_above.ahead_ctx_q, u_dut.u_rstage.u_above.ahead_x_q,
               u_dut.u_rstage.u_above.ahead_y_q);
    end
    if (u_dut.u_rstage.u_above.ahead_take) begin
      $display("ABOVETRACE %0d ahead beat %0d last %b owner valid %b index %0d", top_cycle,
               u_dut.u_rstage.u_above.ahead_beat_q, u_dut.u_rstage.u_above.rsp_i.last,
               u_dut.u_rstage.u_above.owner_valid, u_dut.u_rstage.u_above.owner_idx);
    end
  end
end
