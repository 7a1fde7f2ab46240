// ============================================================================
// tb_top_errors.svh : concealment, statistics and busy-context registers
// ============================================================================

  // ==========================================================================
  // Concealment against the model
  // ==========================================================================

  // A damaged stream next to a clean one: pixels, records, ERROR and counts
  task automatic test_conceal();
    hv_stream_run bad;
    hv_stream_run good;
    hv_stream_run runs [$];
    string        name;
    logic [31:0]  expected;
    int unsigned  switch_n;
    if (!$value$plusargs("stream=%s", name)) name = "conceal/p_mb_type";

    // A small quantum moves the engine between the two at every switch point
    if ($value$plusargs("switch_n=%d", switch_n)) begin
      regs.write(REG_SWITCH_N, 32'(switch_n));
      regs.write(REG_QUANTUM, 32'd32);
    end

    bad  = make_named(20, name);
    good = make_named(21, neighbour_name());
    if (bad == null || good == null) return;
    bad.budget = 64'd2_000_000;
    bad.check_stat_jobs  = 0;
    good.check_stat_jobs = 0;
    runs = '{bad, good};
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);

    expected = '0;
    foreach (bad.stream.job_errors[i]) expected |= 32'(bad.stream.job_errors[i]);
    check_error_bits(20, expected, name);
    check_error_bits(21, 32'd0, neighbour_name());
    check_stats_against(20, bad, 1'b0, {name, ":"});
    check_stats_against(21, good, 1'b0, {neighbour_name(), ":"});
    check_no_request_outside(20, name);
    check_contained(name);
    report_all(runs);
  endtask

  // ==========================================================================
  // Statistics
  // ==========================================================================

  // One read of every counter, LO before HI
  task automatic read_stats(int ctx, output stat_sums_t sums);
    logic [31:0] value;
    logic [31:0] high;
    ctx_drv[ctx].read_reg(CREG_STAT_JOBS, value);
    sums.jobs = value;
    ctx_drv[ctx].read_reg(CREG_STAT_MBS, value);
    sums.decoded = value;
    ctx_drv[ctx].read_reg(CREG_STAT_CONCEAL, value);
    sums.concealed = value;
    ctx_drv[ctx].read_reg(CREG_STAT_ERRORS, value);
    sums.errors = value;
    ctx_drv[ctx].read_reg(CREG_STAT_CYC_LO, value);
    ctx_drv[ctx].read_reg(CREG_STAT_CYC_HI, high);
    sums.charged = {high, value};
  endtask

  function automatic stat_sums_t record_sums(hv_stream_run run);
    stat_sums_t sums;
    sums.jobs      = run.jobs_ended;
    sums.decoded   = run.decoded_total;
    sums.concealed = run.concealed_total;
    sums.errors    = run.error_jobs;
    sums.charged   = run.charged_total;
    return sums;
  endfunction

  function automatic stat_sums_t model_sums(hv_stream_run run);
    stat_sums_t sums;
    sums = '{default: 0};
    for (int i = 0; i < run.job_count; i++) begin
      sums.jobs++;
      sums.decoded   += run.stream.job_decoded[i];
      sums.concealed += run.stream.job_concealed[i];
      if (run.stream.job_errors[i] != 0) sums.errors++;
    end
    return sums;
  endfunction

  task automatic compare_sums(stat_sums_t actual, stat_sums_t expected, bit with_cycles,
                              string label);
    tb_check(actual.jobs == expected.jobs, $sformatf("%s STAT_JOBS %0d, expected %0d", label,
                                                     actual.jobs, expected.jobs));
    tb_check(actual.decoded == expected.decoded, $sformatf(
             "%s STAT_MBS %0d, expected %0d", label, actual.decoded, expected.decoded));
    tb_check(actual.concealed == expected.concealed, $sformatf(
             "%s STAT_CONCEAL %0d, expected %0d", label, actual.concealed, expected.concealed));
    tb_check(actual.errors == expected.errors, $sformatf(
             "%s STAT_ERRORS %0d, expected %0d", label, actual.errors, expected.errors));
    if (with_cycles) begin
      tb_check(actual.charged == expected.charged, $sformatf(
               "%s STAT_CYC %0d, expected %0d", label, actual.charged, expected.charged));
    end
  endtask

  // Counters of a finished run against its records and the model, and
  // optionally cleared by that read
  task automatic check_stats_against(int ctx, hv_stream_run run, bit check_clear, string label);
    stat_sums_t counted;
    stat_sums_t cleared;
    stat_sums_t zero;
    zero = '{default: 0};
    read_stats(ctx, counted);
    compare_sums(counted, record_sums(run), 1'b1, {label, " records:"});
    if (run.mode == EXPECT_MODEL) compare_sums(counted, model_sums(run), 1'b0, {label, " model:"});
    if (check_clear) begin
      read_stats(ctx, cleared);
      compare_sums(cleared, zero, 1'b1, {label, " second read:"});
    end
  endtask

  // Status 1 for every completed job with a nonzero error field
  task automatic check_error_status(hv_stream_run run);
    foreach (run.job_result[i]) begin
      logic [3:0] status;
      status = run.job_result[i][11:8];
      if (run.job_result[i][31:16] != 0 && status inside {JOB_OK, JOB_CONCEALED}) begin
        tb_check(status == JOB_CONCEALED, $sformatf(
                 "context %0d %s job %0d: error bits %04h with status %0d", run.ctx,
                 run.stream.name, i, run.job_result[i][31:16], status));
      end
    end
  endtask

  task automatic test_stats();
    hv_stream_run    first;
    hv_stream_run    second;
    hv_stream_run    neighbour;
    hv_stream_run    runs [$];
    stat_sums_t      counted;
    stat_sums_t      polled;
    stat_sums_t      zero;
    string           name;
    logic     [31:0] value;
    bit              stop;
    int unsigned     rounds;

    // Counters read 0 after reset, and a write changes nothing
    zero  = '{default: 0};
    first = make_named(7, "conceal/p_ref_idx");
    if (first == null) return;
    first.mode            = EXPECT_ANY;
    first.check_stat_jobs = 0;
    first.setup(model.map());
    read_stats(7, counted);
    compare_sums(counted, zero, 1'b1, "reset:");
    regs.write(REG_CTRL, 32'h1);
    first.run();
    foreach (STAT_OFFSETS[i]) ctx_drv[7].write_reg(STAT_OFFSETS[i], 32'hDEAD_BEEF);
    check_stats_against(7, first, 1'b1, "conceal/p_ref_idx, after writes:");
    check_error_status(first);

    // Back-to-back reads of one counter at a time across each completion of
    // a second stream beside a neighbour. The values read add up to the
    // records whatever cycle a read met a completion in.
    if (!$value$plusargs("stream=%s", name)) name = "conceal/b_cbp";
    second    = make_named(9, name);
    neighbour = make_named(8, "cavlc_p");
    if (second == null || neighbour == null) return;
    second.mode               = EXPECT_ANY;
    second.check_stat_jobs    = 0;
    neighbour.check_stat_jobs = 0;
    runs = '{second, neighbour};
    foreach (runs[i]) runs[i].setup(model.map());

    burst_done     = 0;
    burst_covered  = 0;
    burst_landed   = 0;
    burst_reads    = 0;
    burst_cycles   = 0;
    burst_landed_at.delete();
    burst_ctx      = 9;
    polled         = '{default: 0};
    stop           = 0;
    rounds         = 0;
    fork
      begin
        run_together(runs);
        stop = 1;
      end
      begin
        // The bus is left to the runners for a while after every burst, so
        // that they collect records and post jobs
        while (!stop) begin
          repeat (1500) @(posedge clk);
          if (stop) break;
          burst_read(9, STAT_OFFSETS[rounds % 5], 8, 32'(second.job_count), stop, polled);
          rounds++;
        end
      end
    join
    burst_ctx = -1;
    read_stats(9, counted);
    polled.jobs      += counted.jobs;
    polled.decoded   += counted.decoded;
    polled.concealed += counted.concealed;
    polled.errors    += counted.errors;
    polled.charged   += counted.charged;
    compare_sums(polled, record_sums(second), 1'b1, {name, " polled, records:"});
    check_error_status(second);

    // A read in the completion cycle, where reads are accepted every cycle
    $display("MEASURE stats: %0d bursts, %0d reads accepted in %0d cycles, %0d completions, %0d during a burst, a read accepted in the cycle of %0d (%p by offset)",
             rounds, burst_reads, burst_cycles, burst_done, burst_covered, burst_landed,
             burst_landed_at);
    tb_check(burst_done == second.jobs_ended, $sformatf(
             "%0d completions seen on the statistics port, %0d job records", burst_done,
             second.jobs_ended));
    tb_check(burst_covered != 0, "no job completed during a burst of counter reads");
    if (burst_reads == burst_cycles) begin
      tb_check(burst_landed == burst_covered, $sformatf(
               "reads accepted in every cycle of a burst, but only %0d of %0d completions met one",
               burst_landed, burst_covered));
    end else begin
      tb_note($sformatf("reads accepted in %0d of %0d burst cycles, so a completion can fall between two",
                        burst_reads, burst_cycles));
    end

    // The neighbour was never read, so its counters hold its whole run
    check_stats_against(8, neighbour, 1'b1, "cavlc_p neighbour:");
    read_stats(9, counted);
    compare_sums(counted, zero, 1'b1, {name, " after the last read:"});
    for (int c = 0; c < NUM_CTX; c++) begin
      if (c inside {7, 8, 9}) continue;
      ctx_drv[c].read_reg(CREG_STAT_JOBS, value);
      tb_check(value == 0, $sformatf("context %0d STAT_JOBS %0d without a job", c, value));
    end
    check_contained("stats");
    report_all(runs);
  endtask

  // ==========================================================================
  // Configuration refused while a job runs and while draining
  // ==========================================================================

  // SCHED unchanged by a refused write, and ERROR bit 10 set for it
  task automatic check_refused(int ctx, logic [31:0] previous, string label);
    logic [31:0] value;
    ctx_drv[ctx].read_reg(CREG_SCHED, value);
    tb_check(value == previous, $sformatf("%s: SCHED %08h after a refused write, %08h before",
                                          label, value, previous));
    ctx_drv[ctx].read_reg(CREG_ERROR, value);
    tb_check(value[ERR_CONFIG], $sformatf("%s: ERROR %08h without bit 10", label, value));
    ctx_drv[ctx].write_reg(CREG_ERROR, 32'd1 << ERR_CONFIG);
  endtask

  task automatic test_regs_busy();
    hv_stream_run run;
    logic [31:0]  status;
    logic [31:0]  sched;
    logic [31:0]  value;
    bit           running_seen;
    bit           draining_seen;
    int unsigned  polls;
    run = make_named(11, "cabac_p");
    if (run == null) return;
    run.mode = EXPECT_ANY;
    run.check_stat_jobs = 0;
    run.setup(model.map());
    ctx_drv[11].read_reg(CREG_SCHED, sched);
    regs.write(REG_CTRL, 32'h1);
    fork
      run.run();
    join_none

    // A job running, STATUS active with bit 2. Polls leave the bus free
    // between them, so the runner can post its jobs.
    running_seen = 0;
    for (polls = 0; polls < 20000 && !running_seen && !run.done; polls++) begin
      repeat (40) @(posedge clk);
      ctx_drv[11].read_reg(CREG_STATUS, status);
      if (status[1:0] == CTX_ACTIVE && status[2]) begin
        running_seen = 1;
        ctx_drv[11].write_reg(CREG_SCHED, 32'h0000_00E1);
        check_refused(11, sched, "job running");
        ctx_drv[11].read_reg(CREG_STATUS, status);
        tb_note($sformatf("configuration write while a job runs, STATUS after it %08h", status));
      end
    end
    tb_check(running_seen, "context 11 never read as running a job");
    regs.write(REG_DRAM_MAP, 32'h0010_030C);
    regs.check(REG_DRAM_MAP, "DRAM_MAP while a job runs");

    // A halt with traffic in flight, then a write that STATUS shows to have
    // landed inside the drain
    draining_seen = 0;
    ctx_drv[11].halt();
    for (polls = 0; polls < 200 && !draining_seen; polls++) begin
      ctx_drv[11].read_reg(CREG_STATUS, status);
      if (status[1:0] == CTX_HALTED) break;
      if (status[1:0] != CTX_DRAINING) continue;
      ctx_drv[11].write_reg(CREG_SCHED, 32'h0000_00E1);
      ctx_drv[11].read_reg(CREG_STATUS, value);
      if (value[1:0] != CTX_DRAINING) continue;
      draining_seen = 1;
      check_refused(11, sched, "draining");
    end
    tb_check(draining_seen, "no configuration write was placed while context 11 read as draining");
    while (!run.done) @(posedge clk);
    wait_idle(11, 200);
    model.drained(11, 1);

    // Halted: the same write is taken
    ctx_drv[11].read_reg(CREG_STATUS, status);
    tb_check(status[1:0] == CTX_HALTED, $sformatf("context 11 STATUS %08h after the halt", status));
    ctx_drv[11].write_reg(CREG_ERROR, 32'hFFFF_FFFF);
    ctx_drv[11].write_reg(CREG_SCHED, 32'h0000_00E1);
    ctx_drv[11].check_reg(CREG_SCHED, "SCHED written while halted");
    ctx_drv[11].read_reg(CREG_ERROR, value);
    tb_check(!value[ERR_CONFIG], $sformatf("ERROR %08h after a write while halted", value));
    check_contained("regs_busy");
  endtask

  // ==========================================================================
  // Damaged flag across switch points
  // ==========================================================================

  function automatic int unsigned gap_draw(ref int unsigned state, input int unsigned range);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return (range == 0) ? 0 : state % range;
  endfunction

  // Bit 16 of each output record against the job record of the job that
  // decoded the picture, which the runner has by the end of the run. The
  // budget term of bit 16 is left out because these budgets never run out.
  task automatic check_damaged_records(hv_stream_run run);
    foreach (run.output_job[i]) begin
      int          job;
      logic [31:0] word;
      bit          expected;
      job = run.output_job[i];
      if (job >= run.job_result.size()) begin
        tb_fail($sformatf("context %0d %s: output %0d names job %0d, which has no record",
                          run.ctx, run.stream.name, i, job));
        continue;
      end
      word     = run.job_result[job];
      expected = (word[16+:6] != 0) || (run.record_concealed[job] != 0);
      tb_check_named(run.output_damaged[i] == expected, "damaged_flag", $sformatf(
                     "context %0d %s: output %0d (POC %0d, job %0d) damaged flag %0d, job record %08h with %0d concealed",
                     run.ctx, run.stream.name, i, run.output_poc[i], job, run.output_damaged[i],
                     word, run.record_concealed[job]));
    end
  endtask

  // Yields of one context at switch points inside each of its jobs
  int          gap_watch_ctx = -1;
  int          gap_watch_job;
  int unsigned gap_job_yields[int];

  always @(posedge clk) begin
    if (rst_n && powered && gap_watch_ctx >= 0) begin
      if (u_dut.u_estage.sp_valid_o && u_dut.u_estage.sp_ack_i && u_dut.u_estage.sp_yield_i &&
          u_dut.u_estage.sp_o.kind != SP_JOB_END && int'(u_dut.u_estage.sp_o.ctx) == gap_watch_ctx)
      begin
        if (!gap_job_yields.exists(gap_watch_job)) gap_job_yields[gap_watch_job] = 0;
        gap_job_yields[gap_watch_job]++;
      end
      if (u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i &&
          int'(u_dut.u_estage.job_done_o.ctx) == gap_watch_ctx) begin
        gap_watch_job++;
      end
    end
  end

  task automatic test_gap_switch();
    hv_stream_run runs           [$];
    string        names          [3];
    int           ctx            [3] = '{1, 14, 27};
    int           jobs           [3] = '{0, 40, 40};
    int unsigned  quantum_choices[4] = '{64, 128, 256, 512};
    int unsigned  switch_n;
    int unsigned  seed;
    int unsigned  state;
    int unsigned  quantum;
    int unsigned  gap_weight;
    int unsigned  yields;
    int unsigned  gap_jobs;
    string        per_job;
    logic  [31:0] expected;

    if (!$value$plusargs("stream=%s", names[0])) names[0] = "errors/gap_cavlc";
    if (!$value$plusargs("s1=%s", names[1])) names[1] = "streams/arb_2x2";
    if (!$value$plusargs("s2=%s", names[2])) names[2] = "streams/arb_3x2";
    void'($value$plusargs("j1=%d", jobs[1]));
    void'($value$plusargs("j2=%d", jobs[2]));
    if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = 1;
    if (!$value$plusargs("gseed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap_weight=%d", gap_weight)) gap_weight = 1;

    // Quantum, weights and memory timing drawn from the seed. The damaged
    // context has the lowest weight and the neighbours hold work for its
    // whole run, so that it yields inside its short pictures.
    state = 32'h6A09_E667 ^ (seed * 32'h9E37_79B9);
    if (state == 0) state = 1;
    void'(gap_draw(state, 1));
    quantum              = quantum_choices[gap_draw(state, 4)];
    u_dram.mean_latency  = 20 + gap_draw(state, 281);
    u_dram.ready_percent = 30 + int'(gap_draw(state, 71));
    u_dram.gap_percent   = int'(gap_draw(state, 51));
    u_dram.write_delay   = (gap_draw(state, 4) == 0) ? 50 + gap_draw(state, 351) : 0;
    bus.max_delay        = int'(gap_draw(state, 6));
    bus.ready_percent    = 30 + int'(gap_draw(state, 71));
    regs.write(REG_SWITCH_N, 32'(switch_n));
    regs.write(REG_QUANTUM, 32'(quantum));
    tb_note($sformatf("gap seed %0d: SWITCH_N %0d, QUANTUM %0d, DRAM latency %0d, ready %0d%%, gap %0d%%, write delay %0d, AXI4-Lite delay %0d, ready %0d%%",
                      seed, switch_n, quantum, u_dram.mean_latency, u_dram.ready_percent,
                      u_dram.gap_percent, u_dram.write_delay, bus.max_delay, bus.ready_percent));

    foreach (names[i]) begin
      hv_stream_run run;
      run = make_named(ctx[i], names[i]);
      if (run == null) return;
      run.weight          = (i == 0) ? gap_weight : 1 + gap_draw(state, 3);
      run.poll_gap        = 100 + gap_draw(state, 401);
      run.max_cycles      = 64'd4_000_000;
      run.check_stat_jobs = 0;
      if (jobs[i] != 0 && jobs[i] < run.job_count) run.job_count = jobs[i];
      tb_note($sformatf("context %0d %s: %0d jobs, weight %0d, poll gap %0d", ctx[i], names[i],
                        run.job_count, run.weight, run.poll_gap));
      runs.push_back(run);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    gap_watch_job = 0;
    gap_job_yields.delete();
    gap_watch_ctx = ctx[0];
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    gap_watch_ctx = -1;

    foreach (runs[i]) begin
      string label;
      label = $sformatf("context %0d %s:", runs[i].ctx, runs[i].stream.name);
      check_damaged_records(runs[i]);
      expected = '0;
      for (int j = 0; j < runs[i].job_count; j++) begin
        expected |= 32'(runs[i].stream.job_errors[j]);
      end
      check_error_bits(runs[i].ctx, expected, label);
      check_stats_against(runs[i].ctx, runs[i], 1'b0, label);
      check_no_request_outside(runs[i].ctx, label);
    end

    // The case needs a switch inside a picture with a gap
    yields   = 0;
    gap_jobs = 0;
    per_job  = "";
    for (int j = 0; j < runs[0].job_count; j++) begin
      if (runs[0].stream.job_concealed[j] == 0) continue;
      gap_jobs++;
      yields += gap_job_yields.exists(j) ? gap_job_yields[j] : 0;
      per_job = {per_job, $sformatf(" %0d:%0d", j, gap_job_yields.exists(j) ? gap_job_yields[j] : 0)};
    end
    $display("MEASURE gap yields: %0d inside %0d jobs with concealed macroblocks (job:yields%s)",
             yields, gap_jobs, per_job);
    tb_check_named(yields != 0, "gap_yield", $sformatf(
                   "context %0d never yielded inside a job with concealed macroblocks", ctx[0]));
    check_contained($sformatf("gap seed %0d", seed));
    report_all(runs);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_error_test(string name, output bit found);
    found = 1;
    case (name)
      "conceal":    test_conceal();
      "stats":      test_stats();
      "regs_busy":  test_regs_busy();
      "gap_switch": test_gap_switch();
      default:      found = 0;
    endcase
  endtask
