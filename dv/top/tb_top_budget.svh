// ============================================================================
// tb_top_budget.svh : budgets that run out around a switch
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic string e_state_name();
    return u_dut.u_estage.u_ctl.u_seq.state_q.name();
  endfunction

  function automatic bit e_holds(int ctx);
    return int'(u_dut.u_estage.u_ctl.u_seq.ctx_q) == ctx;
  endfunction

  function automatic longint unsigned charged_now(int ctx);
    return longint'(u_dut.u_sched.job_cycles_q[ctx]);
  endfunction

  // Charged cycles from the stop of a context to its job result, and with
  // +trace the states of E, the front end and the picture manager on the way
  task automatic trace_stop(hv_stream_run run, string label);
    int              ctx;
    string           states;
    string           now_states;
    longint unsigned stop_charged;
    longint unsigned load_cycles;
    ctx = run.ctx;
    while ((!u_dut.u_sched.stop_o || !e_holds(ctx)) && !run.done) @(posedge clk);
    if (run.done) return;
    stop_charged = charged_now(ctx);
    load_cycles  = 0;
    states       = "";
    while (e_holds(ctx) && !run.done) begin
      now_states = $sformatf("E %s, front end %s, picture manager %s", e_state_name(),
                             u_dut.u_estage.u_front.u_bsfe.u_ctl.state_q.name(),
                             u_dut.u_estage.u_front.u_picmgr.u_ctl.u_seq.state_q.name());
      if (trace_on && now_states != states) begin
        $display("TRACE %s: %0d charged (+%0d) %s, save writes open %0d", label, charged_now(ctx),
                 charged_now(ctx) - stop_charged, now_states,
                 u_dut.u_estage.u_ctl.u_port.wr_open_q);
      end
      states = now_states;
      if (u_dut.u_estage.u_front.u_picmgr.u_ctl.u_seq.state_q inside
          {hv_picmgr_pkg::M_LOAD_REQ, hv_picmgr_pkg::M_LOAD_DATA}) begin
        load_cycles++;
      end
      if (u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i) begin
        $display("MEASURE stop: %s, job result %0d charged cycles after the stop, %0d of them in the picture manager's image load",
                 label, charged_now(ctx) - stop_charged, load_cycles);
        break;
      end
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Budget stops
  // ==========================================================================

  // With +stoptrace every state change of E, the front end, the picture
  // manager, the syntax decoder and the MVP between a budget stop and its job
  // result, with the charged cycles since the stop and the records in the
  // E-to-R buffer
  bit              stoptrace_on;
  bit              stoptrace_open;
  int              stoptrace_ctx;
  longint unsigned stoptrace_from;
  string           stoptrace_states;

  initial stoptrace_on = $test$plusargs("stoptrace");

  always @(posedge clk) begin
    if (rst_n && powered && stoptrace_on) begin
      string now_states;
      if (!stoptrace_open && u_dut.u_sched.stop_o) begin
        stoptrace_open   = 1;
        stoptrace_ctx    = int'(u_dut.u_sched.hold_ctx_q);
        stoptrace_from   = longint'(u_dut.u_sched.job_cycles_q[stoptrace_ctx]);
        stoptrace_states = "";
      end
      if (stoptrace_open) begin
        now_states = $sformatf("E %s, front end %s, picture manager %s, syntax %s, MVP %s",
                               u_dut.u_estage.u_ctl.u_seq.state_q.name(),
                               u_dut.u_estage.u_front.u_bsfe.u_ctl.state_q.name(),
                               u_dut.u_estage.u_front.u_picmgr.u_ctl.u_seq.state_q.name(),
                               u_dut.u_estage.u_syn.u_mbsyn.u_seq.state_q.name(),
                               u_dut.u_estage.u_mvp.state_q.name());
        if (now_states != stoptrace_states) begin
          $display("STOPTRACE %0d context %0d +%0d charged: %s, E-to-R %0d", top_cycle,
                   stoptrace_ctx,
                   longint'(u_dut.u_sched.job_cycles_q[stoptrace_ctx]) - stoptrace_from,
                   now_states, u_dut.u_e2r.count_o);
        end
        stoptrace_states = now_states;
        if (u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i) begin
          $display("STOPTRACE %0d context %0d job result +%0d charged", top_cycle, stoptrace_ctx,
                   longint'(u_dut.u_sched.job_cycles_q[stoptrace_ctx]) - stoptrace_from);
          stoptrace_open = 0;
        end
      end
    end
  end

  // Save write responses of a context are held from the start of its flush
  task automatic hold_saves(int ctx);
    u_dram.hold_base   = ctx_drv[ctx].win_base[WIN_WORK];
    u_dram.hold_bytes  = ctx_drv[ctx].win_size[WIN_WORK];
    u_dram.hold_writes = 1;
  endtask

  // Responses of the entropy-stage save record alone, so that E_FLUSH waits
  // only for them
  task automatic hold_e_saves(int ctx);
    u_dram.hold_base   = ctx_drv[ctx].win_base[WIN_WORK] + longint'(WK_SAVE_E);
    u_dram.hold_bytes  = longint'(WK_SAVE_R - WK_SAVE_E);
    u_dram.hold_writes = 1;
  endtask

  // Pair of a victim and a neighbour that makes it yield at every switch point
  function automatic bit make_pair(int ctx, longint unsigned budget, output hv_stream_run runs[$]);
    hv_stream_run victim;
    hv_stream_run other;
    victim = make_named(ctx, "cabac_i");
    other  = make_named(ctx + 1, "cavlc_i");
    if (victim == null || other == null) return 0;
    victim.mode            = EXPECT_ANY;
    victim.job_count       = 1;
    victim.budget          = budget;
    victim.check_stat_jobs = 0;
    victim.max_cycles      = 64'd1_500_000;
    other.job_count        = 1;
    other.max_cycles       = 64'd1_500_000;
    runs                   = '{victim, other};
    return 1;
  endfunction

  // ==========================================================================
  // Budget that runs out in the cycle E reports the switch
  // ==========================================================================

  // The save write responses of the victim are held in its first flush that
  // still waits for more than one of them, and let go when its charged
  // cycles are the measured response lag short of the budget, so that the
  // last response turns E_FLUSH into E_SWITCHED in the cycle the budget runs
  // out. The lag is measured first on a victim whose budget cannot run out,
  // released at the same charged count. Each hold lasts longer than the
  // slowest write response, so every held response is due at the release.
  // A stop that meets the flush moves the next release one charged cycle
  // earlier, and a switch before the stop moves it one cycle later.
  task automatic test_switch_stop();
    int unsigned     hold_cycles = 1500;
    longint unsigned cut         = 9000;
    int unsigned     write_delay;
    int unsigned     attempts;
    longint unsigned lag;
    longint unsigned lead;
    int unsigned     hits;
    int unsigned     flush_stops;
    if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 400;
    if (!$value$plusargs("attempts=%d", attempts)) attempts = 8;
    u_dram.write_delay  = write_delay;
    u_dram.gap_percent  = 0;
    u_dram.store.log_enable = 1;
    regs.write(REG_SWITCH_N, 32'd1);
    regs.write(REG_QUANTUM, 32'd32);
    regs.write(REG_CTRL, 32'h1);

    lag         = 0;
    lead        = 0;
    hits        = 0;
    flush_stops = 0;
    for (int k = 0; k <= int'(attempts) && hits == 0; k++) begin
      hv_stream_run    runs[$];
      int              ctx;
      longint unsigned budget;
      longint unsigned released;
      longint unsigned switched;
      bit              held;
      bit              stop_seen;
      ctx    = 8 + 2 * k;
      budget = (k == 0) ? 64'd100_000_000 : cut;
      if (!make_pair(ctx, budget, runs)) return;
      foreach (runs[i]) runs[i].setup(model.map());
      held      = 0;
      released  = 0;
      switched  = 0;
      stop_seen = 0;
      fork
        run_together(runs);
        if (k != 0) trace_stop(runs[0], $sformatf("attempt %0d", k));
        begin
          // First flush of the victim well inside its budget
          while (!runs[0].done) begin
            @(posedge clk);
            if (e_state_name() == "E_FLUSH" && e_holds(ctx) &&
                u_dut.u_estage.u_ctl.u_port.wr_open_q > 1 &&
                charged_now(ctx) + lag + hold_cycles < cut) begin
              hold_e_saves(ctx);
              held = 1;
              if (trace_on) begin
                $display("TRACE attempt %0d: hold at %0d charged, save writes open %0d", k,
                         charged_now(ctx), u_dut.u_estage.u_ctl.u_port.wr_open_q);
              end
              break;
            end
          end
          if (held) begin
            if (k == 0) begin
              while (charged_now(ctx) < cut) @(posedge clk);
            end else begin
              while (charged_now(ctx) + lag + lead < budget) @(posedge clk);
            end
            released          = charged_now(ctx);
            u_dram.hold_writes = 0;
            if (trace_on) begin
              $display("TRACE attempt %0d: release at %0d charged, E %s, save writes open %0d", k,
                       released, e_state_name(), u_dut.u_estage.u_ctl.u_port.wr_open_q);
            end
            while (!runs[0].done) begin
              @(posedge clk);
              if (!e_holds(ctx)) break;
              if (e_state_name() == "E_SWITCHED") begin
                switched  = charged_now(ctx);
                stop_seen = u_dut.u_estage.stop_i;
                break;
              end
              if (e_state_name() == "E_QUIT" || e_state_name() == "E_DONE") break;
            end
          end
        end
      join
      u_dram.hold_writes = 0;

      if (!held) begin
        tb_note($sformatf("attempt %0d: context %0d reached no flush to hold", k, ctx));
      end else if (k == 0) begin
        tb_check(switched != 0, "the measuring victim was not switched out after its flush");
        lag = switched - released;
        $display("MEASURE switch stop: %0d charged cycles from the release of the save responses to E_SWITCHED",
                 lag);
      end else if (switched != 0) begin
        $display("MEASURE switch stop: attempt %0d, released at %0d, E_SWITCHED at %0d of a budget of %0d, stop %0d",
                 k, released, switched, budget, stop_seen);
        if (stop_seen) hits++;
        else if (lead != 0) lead--;
      end else begin
        flush_stops++;
        lead++;
        $display("MEASURE switch stop: attempt %0d, released at %0d, stopped in the flush", k,
                 released);
      end
      if (k != 0 && held) begin
        tb_check(runs[0].jobs_ended == 1 && runs[0].job_result[0][11:8] == JOB_TIMEOUT, $sformatf(
                 "context %0d: job record %08h, expected status 2", ctx,
                 (runs[0].job_result.size() != 0) ? runs[0].job_result[0] : 32'h0));
      end
      check_record_order(ctx, "switch stop");
      report_all(runs);
    end
    $display("MEASURE switch stop: %0d stops in E_SWITCHED, %0d in the flush", hits, flush_stops);
    tb_check_named(hits != 0, "switch_stop_phase", "no budget ran out in the cycle of E_SWITCHED");
    check_contained("switch stop");
  endtask

  // ==========================================================================
  // Save write answered with SLVERR after the job end
  // ==========================================================================

  // The budget runs out while the save responses of the victim are held, so
  // E abandons the save and ends the job with writes in flight. One of them
  // is answered with SLVERR after the job end. Its job record must carry
  // the AXI bit, the context halts, and the neighbour decodes on.
  task automatic test_late_save_error();
    hv_stream_run    runs[$];
    int              ctx;
    int unsigned     write_delay;
    bit              armed;
    bit              ended;
    longint unsigned budget;
    logic     [31:0] value;
    if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 400;
    u_dram.write_delay      = write_delay;
    u_dram.store.log_enable = 1;
    regs.write(REG_SWITCH_N, 32'd1);
    regs.write(REG_QUANTUM, 32'd32);
    regs.write(REG_CTRL, 32'h1);

    ctx    = 8;
    budget = 64'd4000;
    if (!make_pair(ctx, budget, runs)) return;
    foreach (runs[i]) runs[i].setup(model.map());
    armed = 0;
    ended = 0;
    fork
      run_together(runs);
      trace_stop(runs[0], "late save error");
      begin
        while (!runs[0].done) begin
          @(posedge clk);
          if (e_state_name() == "E_SAVE" && e_holds(ctx) && charged_now(ctx) + 300 < budget) begin
            u_dram.store.arm_write_error(ctx_drv[ctx].win_base[WIN_WORK],
                                         ctx_drv[ctx].win_size[WIN_WORK]);
            hold_saves(ctx);
            armed = 1;
            break;
          end
        end
        while (armed && !runs[0].done) begin
          @(posedge clk);
          if (u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i &&
              int'(u_dut.u_estage.job_done_o.ctx) == ctx) begin
            ended = 1;
            break;
          end
        end
        repeat (20) @(posedge clk);
        $display("MEASURE late save error: job end with %0d save writes held, SLVERR %0s",
                 u_dut.u_estage.u_ctl.u_port.wr_open_q,
                 (u_dram.store.error_write_time != 0) ? "taken" : "not taken");
        u_dram.hold_writes = 0;
      end
    join
    u_dram.hold_writes             = 0;
    u_dram.store.error_write_armed = 0;

    tb_check(armed && ended, "the victim's budget did not run out during a held save");
    tb_check(u_dram.store.error_write_time != 0, "no save write was answered with SLVERR");
    if (runs[0].job_result.size() != 0) begin
      tb_check(runs[0].job_result[0][11:8] == JOB_TIMEOUT &&
               runs[0].job_result[0][31:16] == 16'((32'd1 << ERR_TIMEOUT) | (32'd1 << ERR_AXI)),
               $sformatf("context %0d: job record %08h, expected status 2 and errors %04h", ctx,
                         runs[0].job_result[0], 16'((32'd1 << ERR_TIMEOUT) | (32'd1 << ERR_AXI))));
    end else begin
      tb_fail($sformatf("context %0d wrote no job record", ctx));
    end
    wait_idle(ctx, 400);
    ctx_drv[ctx].read_reg(CREG_STATUS, value);
    tb_check(value[1:0] == CTX_HALTED, $sformatf("context %0d STATUS %08h, expected halted", ctx,
                                                 value));
    check_error_bits(ctx, (32'd1 << ERR_TIMEOUT) | (32'd1 << ERR_AXI), "late save SLVERR");
    tb_check(runs[1].jobs_ended == runs[1].job_count, "the neighbour did not end its jobs");
    check_record_order(ctx, "late save error");
    check_contained("late save error");
    report_all(runs);
  endtask

  // ==========================================================================
  // Budget that runs out while E restores from slow reads
  // ==========================================================================

  // Reads of the victim's E save record come read_delay cycles late, so
  // after its first switch nearly all of its charged cycles are restores.
  // The budget runs out in its first restore, and the job record must still
  // come within the budget bound.
  task automatic test_restore_stop();
    hv_stream_run    runs[$];
    int              ctx;
    int unsigned     read_delay;
    longint unsigned budget;
    string           stop_state;
    if (!$value$plusargs("read_delay=%d", read_delay)) read_delay = 3000;
    if (!$value$plusargs("budget=%d", budget)) budget = 64'd4000;
    u_dram.store.log_enable = 1;
    regs.write(REG_SWITCH_N, 32'd1);
    regs.write(REG_QUANTUM, 32'd32);
    regs.write(REG_CTRL, 32'h1);

    ctx = 8;
    if (!make_pair(ctx, budget, runs)) return;
    foreach (runs[i]) runs[i].setup(model.map());
    u_dram.add_slow_reads(ctx_drv[ctx].win_base[WIN_WORK] + longint'(WK_SAVE_E),
                          longint'(WK_SAVE_R - WK_SAVE_E), read_delay);
    stop_state = "";
    fork
      run_together(runs);
      trace_stop(runs[0], "restore stop");
      begin
        while (!runs[0].done) begin
          @(posedge clk);
          if (u_dut.u_sched.stop_o && e_holds(ctx)) begin
            stop_state = e_state_name();
            break;
          end
        end
      end
    join
    u_dram.slow_reads.delete();

    $display("MEASURE restore stop: budget %0d ran out in %s", budget, stop_state);
    tb_check(stop_state == "E_RESTORE", $sformatf(
             "context %0d: the budget ran out in %s, not in a restore", ctx,
             (stop_state == "") ? "no grant" : stop_state));
    tb_check(runs[0].jobs_ended == 1 && runs[0].job_result.size() != 0 &&
             runs[0].job_result[0][11:8] == JOB_TIMEOUT, $sformatf(
             "context %0d: %0d jobs ended, expected one with status 2", ctx, runs[0].jobs_ended));
    tb_check(runs[1].jobs_ended == runs[1].job_count, "the neighbour did not end its jobs");
    check_record_order(ctx, "restore stop");
    check_contained("restore stop");
    report_all(runs);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_budget_test(string name, output bit found);
    found = 1;
    case (name)
      "switch_stop":      test_switch_stop();
      "late_save_error":  test_late_save_error();
      "restore_stop":     test_restore_stop();
      default:            found = 0;
    endcase
  endtask
