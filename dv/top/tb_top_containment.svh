// ============================================================================
// tb_top_containment.svh : containment, drains and registers
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic hv_stream_run make_named(int ctx, string name);
    hv_stream stream;
    stream = load_stream(name);
    if (stream == null) return null;
    return make_run(ctx, stream);
  endfunction

  // Runs every decode at once and waits for all of them
  task automatic run_together(hv_stream_run runs[$]);
    int finished;
    finished = 0;
    foreach (runs[i]) begin
      automatic int k = i;
      fork
        begin
          runs[k].run();
          finished++;
        end
      join_none
    end
    while (finished < runs.size()) @(posedge clk);
  endtask

  task automatic check_contained(string label);
    tb_check(u_dram.store.violations == 0, $sformatf(
             "%s: %0d beats outside the windows of their issuing context (%0d with no request)",
             label, u_dram.store.violations, u_dram.store.unclaimed));
  endtask

  task automatic check_no_request_outside(int ctx, string label);
    tb_check(u_dram.store.requests_outside[ctx] == 0, $sformatf(
             "%s: context %0d made %0d requests outside its windows", label, ctx,
             u_dram.store.requests_outside[ctx]));
  endtask

  task automatic check_error_bits(int ctx, logic [31:0] expected, string label);
    logic [31:0] value;
    ctx_drv[ctx].read_reg(CREG_ERROR, value);
    tb_check_named(value == expected, "error_reg", $sformatf(
                   "%s: context %0d ERROR %08h, expected %08h", label, ctx, value, expected));
  endtask

  // What keeps a backlogged context from the entropy stage
  function automatic void sched_state_note(int ctx, string label);
    tb_note($sformatf(
            "%s: context %0d state %0d, ring %0d, job %0d, record pending %0d, descriptor %0d bad %0d fetching %0d, slot free %0d, room %0d, busy %0d",
            label, ctx, u_dut.u_sched.cstate[ctx], u_dut.u_sched.ring_busy[ctx],
            u_dut.u_sched.job_active[ctx], u_dut.u_sched.rec_any[ctx],
            u_dut.u_sched.desc_loaded[ctx], u_dut.u_sched.desc_bad[ctx],
            u_dut.u_sched.fetching[ctx], u_dut.u_sched.slot_free_i[ctx], u_dut.u_sched.room_q[ctx],
            u_dut.u_sched.busy[ctx]));
    tb_note($sformatf(
            "%s: context %0d deficit %0d, owed %0d, candidate %0d, runnable %0d; E %s held by %0d; turn %0d (%0d), next %0d (%0d), decision %s",
            label, ctx, u_dut.u_sched.u_arb.deficit_q[ctx], u_dut.u_sched.u_arb.owed_q[ctx],
            u_dut.u_sched.cand[ctx], u_dut.u_sched.runnable[ctx], u_dut.u_sched.estate_q.name(),
            u_dut.u_sched.hold_ctx_q, u_dut.u_sched.u_arb.turn_q,
            u_dut.u_sched.u_arb.turn_valid_q, u_dut.u_sched.u_arb.next_q,
            u_dut.u_sched.u_arb.next_valid_q, u_dut.u_sched.dec.name()));
  endfunction

  task automatic report_all(hv_stream_run runs[$]);
    longint unsigned macroblocks;
    macroblocks = 0;
    foreach (runs[i]) begin
      runs[i].report();
      macroblocks += runs[i].mbs_total;
    end
    traffic_report(macroblocks);
  endtask

  // ==========================================================================
  // Containment: one corrupted context among three clean ones
  // ==========================================================================

  task automatic test_contain();
    string           entropy;
    string           kind;
    int unsigned     cseed;
    int              job;
    hv_stream_run    bad;
    hv_stream_run    good    [3];
    hv_stream_run    runs    [$];
    string           names   [3];
    int              ctx     [3] = '{1, 11, 22};
    int              weight  [3] = '{2, 5, 9};
    if (!$value$plusargs("entropy=%s", entropy)) entropy = "cavlc";
    if (!$value$plusargs("kind=%s", kind)) kind = "flip";
    if (!$value$plusargs("cseed=%d", cseed)) cseed = 1;
    if (entropy == "cabac") names = '{"cabac_i8x8", "cavlc_i", "cabac_i"};
    else names = '{"cavlc_i8x8", "cabac_i", "cavlc_i"};

    bad = make_named(6, (entropy == "cabac") ? "cabac_i" : "cavlc_i");
    if (bad == null) return;
    bad.mode       = EXPECT_ANY;
    bad.budget     = 64'd200_000;
    bad.weight     = 3;
    bad.max_cycles = 64'd1_500_000;
    job            = int'(cseed % bad.job_count);
    if (kind != "none") bad.damage(kind, job, cseed);
    runs.push_back(bad);
    for (int i = 0; i < 3; i++) begin
      good[i] = make_named(ctx[i], names[i]);
      if (good[i] == null) return;
      good[i].weight     = weight[i];
      good[i].max_cycles = 64'd1_500_000;
      runs.push_back(good[i]);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);

    // The damaged context ends every job, within its budget, without a halt
    tb_check(bad.jobs_ended == bad.job_count, $sformatf(
             "damaged context: %0d of %0d job records", bad.jobs_ended, bad.job_count));
    foreach (bad.job_result[i]) begin
      tb_check(!(bad.job_result[i][11:8] inside {JOB_HALTED, JOB_ABORTED}), $sformatf(
               "damaged context job %0d: status %0d on a bitstream error (record %08h)", i,
               bad.job_result[i][11:8], bad.job_result[i]));
    end
    check_no_request_outside(6, "damaged context");
    check_contained("contain");
    for (int i = 0; i < 3; i++) check_error_bits(ctx[i], 32'h0, "clean neighbour");
    report_all(runs);
  endtask

  // ==========================================================================
  // Disable at every stage of a macroblock
  // ==========================================================================

  // Each pass disables a fresh context a little later after its trigger: the
  // first R or D request of the picture (+skip_jobs=N waits for N job records
  // first). A neighbour decodes beside it, and a clean decode runs at the end.
  task automatic test_drain_sweep();
    string           victim_name;
    string           neighbour_name;
    int unsigned     passes;
    int unsigned     step;
    int unsigned     skip_jobs;
    int unsigned     disabled;
    int unsigned     between;
    bit              stopped;
    logic     [31:0] desc_ci;
    hv_stream_run    victim;
    hv_stream_run    neighbour;
    hv_stream_run    clean;
    if (!$value$plusargs("victim=%s", victim_name)) victim_name = "cavlc_i";
    if (!$value$plusargs("neighbour=%s", neighbour_name)) neighbour_name = "cabac_i";
    if (!$value$plusargs("passes=%d", passes)) passes = 15;
    if (!$value$plusargs("step=%d", step)) step = 63;
    if (!$value$plusargs("skip_jobs=%d", skip_jobs)) skip_jobs = 0;
    if (passes > 15) passes = 15;
    disabled = 0;
    between  = 0;
    regs.write(REG_SWITCH_N, 32'd2);
    regs.write(REG_CTRL, 32'h1);

    for (int unsigned pass = 0; pass < passes; pass++) begin
      automatic int victim_ctx    = 1 + int'(pass);
      automatic int neighbour_ctx = 16 + int'(pass);
      automatic int unsigned wait_cycles = pass * step;
      victim    = make_named(victim_ctx, victim_name);
      neighbour = make_named(neighbour_ctx, neighbour_name);
      if (victim == null || neighbour == null) return;
      victim.mode          = EXPECT_ANY;
      victim.poll_gap      = 50;
      victim.max_cycles    = 64'd600_000;
      neighbour.max_cycles = 64'd1_500_000;
      victim.setup(model.map());
      neighbour.setup(model.map());
      stopped = 0;
      fork
        neighbour.run();
        victim.run();
        begin
          while (victim.jobs_ended < int'(skip_jobs) && !victim.done) @(posedge clk);
          mon_arm(victim_ctx);
          while (mon_first_late[victim_ctx] == 0 && !victim.done) @(posedge clk);
          repeat (wait_cycles) @(posedge clk);
          if (!victim.done) begin
            ctx_drv[victim_ctx].disable_ctx();
            stopped = 1;

            // A disable between two jobs cuts none, so no record ends the run
            wait_idle(victim_ctx, 400);
            repeat (4 * victim.poll_gap + 2000) @(posedge clk);
            victim.abort = 1;
          end
        end
      join
      if (!stopped && victim.jobs_ended < victim.job_count) begin
        sched_state_note(victim_ctx, $sformatf("pass %0d", pass));
      end

      if (stopped) begin
        if (victim.halt_seen != 0) begin
          disabled++;
          tb_check(victim.job_result[$][11:8] == JOB_ABORTED, $sformatf(
                   "pass %0d: context %0d last record %08h, expected status %0d", pass,
                   victim_ctx, victim.job_result[$], JOB_ABORTED));
        end else begin
          between++;
          tb_note($sformatf("pass %0d: context %0d disabled after job %0d ended, before the next started",
                            pass, victim_ctx, victim.jobs_ended - 1));
        end
        wait_idle(victim_ctx, 400);
        model.drained(victim_ctx, 1'b0);
        ctx_drv[victim_ctx].check_reg(CREG_STATUS, "STATUS idle after disable");
        ctx_drv[victim_ctx].read_reg(CREG_DESC_CI, desc_ci);
        tb_check(desc_ci[15:0] == victim.desc_first + 16'(victim.jobs_ended), $sformatf(
                 "pass %0d: context %0d DESC_CI %0d after %0d job records from %0d", pass,
                 victim_ctx, desc_ci[15:0], victim.jobs_ended, victim.desc_first));
      end else begin
        tb_note($sformatf("pass %0d: context %0d ended its jobs before the disable", pass,
                          victim_ctx));
      end
      check_no_request_outside(victim_ctx, $sformatf("pass %0d", pass));
      check_error_bits(neighbour_ctx, 32'h0, "neighbour");
      neighbour.report();
    end
    tb_check(disabled != 0, "no pass disabled its context in mid-job");
    tb_note($sformatf("%0d of %0d passes disabled their context in mid-job, %0d between two jobs",
                      disabled, passes, between));

    clean = make_named(31, victim_name);
    if (clean == null) return;
    clean.setup(model.map());
    clean.run();
    clean.report();
    check_contained("drain sweep");
  endtask

  // ==========================================================================
  // Jobs cut in mid-row by their budget, with slow write responses
  // ==========================================================================

  // Every frame-store and NV12 write of a context has its response before the
  // issue of the context's last completion write
  task automatic check_record_order(int ctx, string label);
    longint unsigned record_issue;
    int              late;
    int              data_writes;
    record_issue = 0;
    late         = 0;
    data_writes  = 0;
    foreach (u_dram.store.log[i]) begin
      if (u_dram.store.log[i].write &&
          u_dram.store.inside_window(ctx, WIN_COMP, longint'(u_dram.store.log[i].addr), 16) &&
          u_dram.store.log[i].issue_time > record_issue) begin
        record_issue = u_dram.store.log[i].issue_time;
      end
    end
    tb_check(record_issue != 0, $sformatf("%s: context %0d wrote no record", label, ctx));
    foreach (u_dram.store.log[i]) begin
      if (u_dram.store.log[i].write &&
          (u_dram.store.inside_window(ctx, WIN_FRAME, longint'(u_dram.store.log[i].addr), 16) ||
           u_dram.store.inside_window(ctx, WIN_OUTPUT, longint'(u_dram.store.log[i].addr), 16))) begin
        data_writes++;
        if (u_dram.store.log[i].done_time == 0 || u_dram.store.log[i].done_time > record_issue) begin
          late++;
          if (late <= 4) begin
            tb_note($sformatf("%s: context %0d write at 0x%010h issued %0d, response %0d, record %0d",
                              label, ctx, u_dram.store.log[i].addr,
                              u_dram.store.log[i].issue_time, u_dram.store.log[i].done_time,
                              record_issue));
          end
        end
      end
    end
    tb_check(late == 0, $sformatf("%s: context %0d has %0d of %0d data writes without a response before its record",
                                  label, ctx, late, data_writes));
  endtask

  task automatic test_midrow_end();
    hv_stream_run    runs [$];
    int unsigned     write_delay;
    int unsigned     count;
    if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 800;
    if (!$value$plusargs("count=%d", count)) count = 6;
    u_dram.write_delay      = write_delay;
    u_dram.store.log_enable = 1;
    for (int unsigned k = 0; k < count; k++) begin
      hv_stream_run run;
      run = make_named(8 + int'(k), (k % 2 == 0) ? "cavlc_i" : "cabac_i");
      if (run == null) return;
      run.mode            = EXPECT_ANY;
      run.job_count       = 1;
      run.budget          = 64'd10_000 + 64'd1_500 * k;
      run.check_stat_jobs = 0;
      run.max_cycles      = 64'd1_500_000;
      runs.push_back(run);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    foreach (runs[i]) begin
      tb_check(runs[i].jobs_ended == 1, $sformatf("context %0d: %0d job records", runs[i].ctx,
                                                  runs[i].jobs_ended));
      check_record_order(runs[i].ctx, "mid-row end");
    end
    check_contained("mid-row end");
    report_all(runs);
  endtask

  // ==========================================================================
  // Hostile streams of the design review
  // ==========================================================================

  // Every picture a reference with no sliding window
  task automatic test_dpb_no_window();
    hv_stream_run hostile;
    hv_stream_run good;
    hv_stream_run runs[$];
    logic [31:0]  value;
    hostile = make_named(8, "top/dpb_no_window");
    if (hostile == null) return;

    // The model reports a job with only ERR_DPB_OVERFLOW as concealed and
    // its picture as damaged; the specification does not say which status
    // or damaged flag such a job has
    hostile.any_status = 1;
    runs = '{hostile};
    if ($test$plusargs("neighbour")) begin
      good = make_named(19, "cabac_i");
      if (good == null) return;
      runs.push_back(good);
    end
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    foreach (hostile.job_result[i]) begin
      tb_check(hostile.job_result[i][11:8] inside {JOB_OK, JOB_CONCEALED}, $sformatf(
               "dpb_no_window job %0d: status %0d", i, hostile.job_result[i][11:8]));
    end
    ctx_drv[8].read_reg(CREG_ERROR, value);
    tb_check(value[ERR_DPB_OVERFLOW], $sformatf("context 8 ERROR %08h without bit 11", value));
    check_contained("dpb_no_window");
    check_no_request_outside(8, "dpb_no_window");
    report_all(runs);
  endtask

  // An SPS whose max_num_ref_frames exceeds the DPB size fails its job
  task automatic test_sps_refs();
    hv_stream_run hostile;
    hv_stream_run good;
    hv_stream_run runs[$];
    logic [31:0]  value;
    hostile = make_named(12, "top/sps_refs");
    if (hostile == null) return;

    // Four slots, so only max_num_ref_frames breaks the limits
    hostile.slot_count = 4;
    runs = '{hostile};
    if ($test$plusargs("neighbour")) begin
      good = make_named(25, "cavlc_i8x8");
      if (good == null) return;
      runs.push_back(good);
    end
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    ctx_drv[12].read_reg(CREG_ERROR, value);
    tb_check(value[ERR_SPS_LIMIT], $sformatf("context 12 ERROR %08h without bit 6", value));
    check_contained("sps_refs");
    report_all(runs);
  endtask

  // A latency job posted while another context parses a 4 MB filler NAL
  task automatic test_filler_latency();
    hv_stream_run    filler;
    hv_stream_run    urgent;
    longint unsigned lead;
    longint unsigned start;
    longint unsigned bound;
    longint unsigned interval;
    longint unsigned spacing;
    longint unsigned early;
    longint unsigned after_sp;
    longint unsigned before_sp;
    int unsigned     seen;
    bit              in_filler;
    string           align;
    if (!$value$plusargs("lead=%d", lead)) lead = 64'd30_000;
    if (!$value$plusargs("align=%s", align)) align = "";
    if (!$value$plusargs("early=%d", early)) early = 64'd200;
    filler = make_named(10, "top/filler_4m");
    urgent = make_named(4, "cavlc_i");
    if (filler == null || urgent == null) return;
    filler.bitstream_size = 64'h0080_0000;
    filler.weight         = 15;
    filler.max_cycles     = 64'd20_000_000;
    urgent.latency        = 1;
    urgent.job_count      = 1;

    // With weight 1 against 15 the urgent job gets about a sixteenth of E
    // once it has started, so its end is allowed many filler intervals
    urgent.max_cycles = 64'd2_000_000;
    filler.setup(model.map());
    urgent.setup(model.map());
    sched_arm(10);
    sched_sp_log[10] = 1;
    regs.write(REG_CTRL, 32'h1);
    in_filler = 0;

    // The filler job is left running once the latency job is done, because
    // parsing 4 MB takes millions of cycles and is not what is measured
    fork
      filler.run();
      begin
        while (filler.doorbell_cycle == 0 || top_cycle < filler.doorbell_cycle + lead) begin
          @(posedge clk);
        end

        // Doorbell at once after a filler switch point, or aimed at the
        // spacing of the last two so that it lands just before the next
        if (align != "") begin
          seen = sched_sp_times[10].size();
          while (sched_sp_times[10].size() < seen + ((align == "after") ? 1 : 2)) begin
            @(posedge clk);
          end
          if (align == "before") begin
            spacing = sched_sp_times[10][$] - sched_sp_times[10][$-1];
            while (top_cycle + early < sched_sp_times[10][$] + spacing) @(posedge clk);
          end
        end

        in_filler = (sched_first_mb[10] == 0 && filler.jobs_ended == 0);
        interval  = sched_interval_max[10];
        sched_arm(4);
        mon_arm(4);
        urgent.run();
        filler.abort = 1;
      end
    join

    // The filler's row is its longest hold of E between two switch points
    // in the 4096-byte skipped intervals before the doorbell
    tb_check(in_filler, "the latency job was not posted while the filler NAL was parsed");
    bound = interval + 3000;
    start = (sched_first_mb[4] > urgent.doorbell_cycle) ?
            sched_first_mb[4] - urgent.doorbell_cycle : 0;
    $display("MEASURE latency start behind a 4 MB filler NAL: %0d cycles from DESC_PI to the first macroblock out of E, first R or D request after %0d (bound %0d: the filler's longest switch interval of %0d cycles, 4096 bytes skipped, plus 3000)",
             start, mon_first_late[4] - urgent.doorbell_cycle, bound, interval);
    tb_check(sched_first_mb[4] != 0 && start <= bound, $sformatf(
             "latency job started %0d cycles after its doorbell, bound %0d", start, bound));

    // Where the DESC_PI write fell between two filler switch points
    if (align != "") begin
      after_sp  = 0;
      before_sp = 0;
      foreach (sched_sp_times[10][i]) begin
        if (sched_sp_times[10][i] <= doorbell_taken[4]) after_sp = doorbell_taken[4] - sched_sp_times[10][i];
        else if (before_sp == 0) before_sp = sched_sp_times[10][i] - doorbell_taken[4];
      end
      $display("MEASURE latency doorbell %s a filler switch point: DESC_PI taken %0d cycles after one and %0d before the next, start %0d cycles (bound %0d)",
               align, after_sp, before_sp, start, bound);
      if (align == "after") begin
        tb_check(after_sp <= 100, $sformatf(
                 "doorbell taken %0d cycles after the filler switch point, aimed at once", after_sp));
      end else begin
        tb_check(before_sp != 0 && before_sp <= 400, $sformatf(
                 "doorbell taken %0d cycles before the next filler switch point, aimed at %0d",
                 before_sp, early));
      end
    end
    check_contained("filler");
    urgent.report();
  endtask

  // ==========================================================================
  // Several contexts at once, a switch at every switch point
  // ==========================================================================

  task automatic test_multi4();
    hv_stream_run runs   [$];
    int           ctx    [4] = '{2, 9, 18, 31};
    int           weight [4] = '{1, 3, 7, 15};
    string        names  [4] = '{"cavlc_i", "cabac_i", "cavlc_i8x8", "cabac_i8x8"};
    int unsigned  quantum;
    if ($test$plusargs("p_streams")) names = '{"cavlc_p", "cabac_p", "cavlc_p", "cabac_p"};
    void'($value$plusargs("s0=%s", names[0]));
    void'($value$plusargs("s1=%s", names[1]));
    void'($value$plusargs("s2=%s", names[2]));
    void'($value$plusargs("s3=%s", names[3]));

    // A quantum of 32 cycles spends even a weight of 15 within one macroblock
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 32;
    regs.write(REG_SWITCH_N, 32'd1);
    regs.write(REG_QUANTUM, 32'(quantum));
    for (int i = 0; i < 4; i++) begin
      hv_stream_run run;
      run = make_named(ctx[i], names[i]);
      if (run == null) return;
      run.weight     = weight[i];
      run.max_cycles = 64'd2_000_000;
      runs.push_back(run);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    check_contained("multi4");
    report_all(runs);
  endtask

  // A picture waits for a frame slot that software keeps, then gets it
  task automatic test_slot_wait();
    hv_stream_run held;
    hv_stream_run runs [$];
    int           waits;
    logic [31:0]  status;
    logic [31:0]  comp_before;
    logic [31:0]  comp_after;
    held = make_named(5, "top/pcm_refs");
    if (held == null) return;
    held.hold_slots = 1;
    held.max_cycles = 64'd1_500_000;
    runs.push_back(held);
    if (!$test$plusargs("alone")) begin
      runs.push_back(make_named(14, "cavlc_i8x8"));
      runs.push_back(make_named(23, "cabac_i"));
    end
    foreach (runs[i]) if (runs[i] == null) return;
    regs.write(REG_SWITCH_N, 32'd1);
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    waits = 0;
    fork
      run_together(runs);
      begin
        while (!held.done) begin
          repeat (200) @(posedge clk);
          if (held.held_slots.size() == 0 || held.done) continue;
          ctx_drv[5].read_reg(CREG_STATUS, status);
          if (!(status[3] && !status[4])) continue;

          // Backlogged with no free slot: nothing moves until a release
          ctx_drv[5].read_reg(CREG_COMP_PI, comp_before);
          repeat (4000) @(posedge clk);
          ctx_drv[5].read_reg(CREG_COMP_PI, comp_after);
          ctx_drv[5].read_reg(CREG_STATUS, status);
          tb_check(comp_after == comp_before && !status[4], $sformatf(
                   "context 5 moved without a free slot: COMP_PI %0d to %0d, STATUS %08h",
                   comp_before, comp_after, status));
          waits++;
          held.release_held(1);
        end
      end
    join
    tb_check(waits != 0, "context 5 never waited for a frame slot");
    tb_note($sformatf("context 5 waited for a slot %0d times", waits));
    check_contained("slot_wait");
    report_all(runs);
  endtask

  // ==========================================================================
  // Halt or disable with traffic in flight, then reconfigure and re-enable
  // ==========================================================================

  task automatic test_drain_reenable();
    string           how;
    hv_stream_run    victim;
    hv_stream_run    again;
    hv_stream_run    others [$];
    logic     [31:0] value;
    logic     [31:0] desc_ci;
    logic     [31:0] comp_pi;
    longint unsigned saved_base;
    int              finished;
    bit              halt;
    if (!$value$plusargs("how=%s", how)) how = "halt";
    halt = (how == "halt");
    victim = make_named(3, "cabac_i");
    if (victim == null) return;
    victim.mode = EXPECT_ANY;
    if (!$test$plusargs("alone")) begin
      others.push_back(make_named(16, "cavlc_i"));
      others.push_back(make_named(27, "cabac_i8x8"));
    end
    foreach (others[i]) begin
      if (others[i] == null) return;
      others[i].max_cycles = 64'd3_000_000;
    end
    regs.write(REG_SWITCH_N, 32'd4);
    victim.setup(model.map());
    foreach (others[i]) others[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);

    finished = 0;
    foreach (others[i]) begin
      automatic int k = i;
      fork
        begin
          others[k].run();
          finished++;
        end
      join_none
    end

    // Stop the victim once its R and D stages have requests in flight
    mon_arm(3);
    fork
      victim.run();
      begin
        while (mon_first_late[3] == 0 && !victim.done) @(posedge clk);
        repeat (200) @(posedge clk);
        if (halt) ctx_drv[3].halt();
        else ctx_drv[3].disable_ctx();
      end
    join
    tb_check(victim.halt_seen == 1, $sformatf("context 3: no job record of status %0d after the %s",
                                              halt ? 4 : 5, how));
    if (victim.job_result.size() != 0) begin
      tb_check(victim.job_result[$][11:8] == (halt ? JOB_HALTED : JOB_ABORTED), $sformatf(
               "context 3: last record %08h, expected status %0d", victim.job_result[$],
               halt ? 4 : 5));
    end
    wait_idle(3, 400);
    model.drained(3, halt);
    ctx_drv[3].check_reg(CREG_STATUS, halt ? "STATUS halted" : "STATUS idle after disable");
    ctx_drv[3].read_reg(CREG_DESC_CI, desc_ci);
    tb_check(desc_ci[15:0] == victim.desc_first + 16'(victim.jobs_ended), $sformatf(
             "context 3: DESC_CI %0d after %0d started jobs from %0d", desc_ci[15:0],
             victim.jobs_ended, victim.desc_first));

    // Withdraw the rest, move every window, enable again at once
    ctx_drv[3].read_reg(CREG_COMP_PI, comp_pi);
    ctx_drv[3].write_reg(CREG_DESC_PI, desc_ci);
    saved_base  = region_base;
    region_base = region_base + 64'h40_0000_0000;
    ctx_drv[3]  = new(3, regs, u_dram.store);
    ctx_drv[3].desc_pi = desc_ci[15:0];
    ctx_drv[3].comp_ci = comp_pi[15:0];
    ctx_drv[3].write_reg(CREG_COMP_CI, comp_pi);
    again = make_named(3, "cabac_i");
    region_base = saved_base;
    if (again == null) return;
    again.check_stat_jobs = 0;
    again.setup(model.map());
    if (halt) begin
      ctx_drv[3].disable_ctx();
      ctx_drv[3].enable_ctx();
    end
    ctx_drv[3].check_reg(CREG_CTRL, "CTRL after re-enable");
    ctx_drv[3].check_reg(CREG_STATUS, "STATUS after re-enable");
    again.run();
    while (finished < others.size()) @(posedge clk);
    check_contained("drain");
    check_no_request_outside(3, "drained context");
    again.report();
    foreach (others[i]) others[i].report();
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [7:0] CTX_OFFSETS[30] = '{
      CREG_CTRL, CREG_STATUS, CREG_ERROR, CREG_SCHED, CREG_DESC_PI, CREG_DESC_CI, CREG_COMP_PI,
      CREG_COMP_CI, CREG_RINGS, CREG_SLOTS, CREG_SLOT_STRIDE, CREG_SLOT_HELD, 8'h40, 8'h44,
      8'h48, 8'h4C, 8'h50, 8'h54, 8'h58, 8'h5C, 8'h60, 8'h64, 8'h68, 8'h6C, CREG_STAT_JOBS,
      CREG_STAT_MBS, CREG_STAT_CONCEAL, CREG_STAT_CYC_LO, CREG_STAT_CYC_HI, CREG_STAT_ERRORS};

  // Offsets of a context page that the map leaves free
  localparam logic [7:0] CTX_HOLES[8] = '{8'h34, 8'h38, 8'h3C, 8'h70, 8'h7C, 8'h98, 8'hC0, 8'hFC};

  task automatic check_reset_values(string label);
    logic [31:0] value;
    regs.check(REG_ID, {label, " ID"});
    regs.check(REG_CTRL, {label, " CTRL"});
    regs.check(REG_SWITCH_N, {label, " SWITCH_N"});
    regs.check(REG_QUANTUM, {label, " QUANTUM"});
    regs.check(REG_DRAM_MAP, {label, " DRAM_MAP"});
    regs.read(REG_IRQ_STATUS, value);
    tb_check(value == 0, $sformatf("%s IRQ_STATUS %08h", label, value));
    regs.check(REG_IRQ_ENABLE, {label, " IRQ_ENABLE"});
    regs.check(REG_CTX_IDLE, {label, " CTX_IDLE"});
    regs.read(REG_CYCLES_HI, value);
    tb_check(value == 0, $sformatf("%s CYCLES_HI %08h", label, value));
    for (int c = 0; c < NUM_CTX; c++) begin
      foreach (CTX_OFFSETS[i]) begin
        ctx_drv[c].read_reg(CTX_OFFSETS[i], value);
        if (CTX_OFFSETS[i] == CREG_SCHED) begin
          tb_check(value == 32'h10, $sformatf("%s context %0d SCHED %08h, reset 00000010", label,
                                              c, value));
        end else begin
          tb_check(value == 0, $sformatf("%s context %0d offset %02h: %08h, reset 0", label, c,
                                         CTX_OFFSETS[i], value));
        end
      end
    end
  endtask

  // Writes a pattern and checks the read against the register model
  task automatic write_and_check(logic [15:0] addr, logic [31:0] data, string label);
    regs.write(addr, data);
    regs.check(addr, label);
  endtask

  task automatic test_regs();
    logic [31:0]     value;
    logic [31:0]     earlier;
    logic [31:0]     later;
    longint unsigned released;
    logic [7:0]      cfg[$];
    hv_ctx_driver    drv;
    longint unsigned block;
    int              pages    [3] = '{0, 17, 31};
    logic [7:0]      readonly [4] = '{CREG_STATUS, CREG_DESC_CI, CREG_COMP_PI, CREG_SLOT_HELD};

    // Reset values of every register of every page, and the cycle counter
    released = top_cycle;
    regs.read(REG_CYCLES_LO, value);
    tb_check(64'(value) <= top_cycle - released + 64, $sformatf(
             "CYCLES_LO %0d read %0d cycles after reset", value, top_cycle - released));
    check_reset_values("reset:");
    regs.read(REG_CYCLES_LO, earlier);
    regs.read(REG_CYCLES_LO, later);
    tb_check(later > earlier, $sformatf("CYCLES_LO does not count: %0d then %0d", earlier, later));
    foreach (CTX_HOLES[i]) begin
      ctx_drv[9].read_reg(CTX_HOLES[i], value);
      tb_check(value == 0, $sformatf("unmapped context offset %02h reads %08h", CTX_HOLES[i],
                                     value));
    end

    // Global page: RO, RW masked to fields, W1C, partial strobes ignored
    write_and_check(REG_ID, 32'hFFFF_FFFF, "ID is RO");
    write_and_check(REG_CTRL, 32'hFFFF_FFFE, "CTRL field");
    write_and_check(REG_SWITCH_N, 32'hFFFF_FF5A, "SWITCH_N field");
    write_and_check(REG_QUANTUM, 32'hFFFF_FFFF, "QUANTUM field");
    write_and_check(REG_IRQ_ENABLE, 32'hA5A5_5A5A, "IRQ_ENABLE");
    write_and_check(REG_IRQ_STATUS, 32'hFFFF_FFFF, "IRQ_STATUS W1C with nothing set");
    write_and_check(REG_CTX_IDLE, 32'h0, "CTX_IDLE is RO");
    write_and_check(REG_DRAM_MAP, 32'hFFFF_FFFF, "DRAM_MAP fields");
    write_and_check(REG_DRAM_MAP, 32'h0010_020D, "DRAM_MAP default again");
    regs.write(REG_CYCLES_HI, 32'hFFFF_FFFF);
    regs.read(REG_CYCLES_LO, value);
    regs.read(REG_CYCLES_HI, value);
    tb_check(value == 0, $sformatf("CYCLES_HI %08h after a write, RO", value));
    regs.write(REG_SWITCH_N, 32'h0000_0033, 4'b0111);
    regs.check(REG_SWITCH_N, "SWITCH_N after a partial strobe");
    regs.write(16'h0200, 32'hFFFF_FFFF);
    regs.check(16'h0200, "unmapped global write");
    regs.write(REG_SWITCH_N, 32'd16);
    regs.write(REG_QUANTUM, 32'd2048);
    regs.write(REG_CTRL, 32'd0);
    regs.write(REG_IRQ_ENABLE, 32'd0);

    // Context pages: cfg read-back while idle, RO and W1C registers hold
    foreach (pages[i]) begin
      int c;
      c   = pages[i];
      drv = ctx_drv[c];
      drv.write_reg(CREG_SCHED, 32'hFFFF_FFFF);
      drv.check_reg(CREG_SCHED, "SCHED fields");
      drv.write_reg(CREG_RINGS, 32'h0000_0C0C);
      drv.check_reg(CREG_RINGS, "RINGS");
      drv.write_reg(CREG_SLOTS, 32'd32);
      drv.check_reg(CREG_SLOTS, "SLOTS");
      drv.write_reg(CREG_SLOT_STRIDE, 32'hFFFF_FFFF);
      drv.check_reg(CREG_SLOT_STRIDE, "SLOT_STRIDE field");
      for (int w = 0; w < NUM_WIN; w++) begin
        drv.write_reg(CREG_WIN_BASE0 + 8'(8 * w), 32'hF000_0000 | 32'(w * 7 + c));
        drv.check_reg(CREG_WIN_BASE0 + 8'(8 * w), "WIN_BASE field");
        drv.write_reg(CREG_WIN_SIZE0 + 8'(8 * w), 32'hFFFF_FFFF);
        drv.check_reg(CREG_WIN_SIZE0 + 8'(8 * w), "WIN_SIZE field");
      end
      drv.write_reg(CREG_DESC_PI, 32'hFFFF_1234);
      drv.check_reg(CREG_DESC_PI, "DESC_PI field");
      drv.write_reg(CREG_COMP_CI, 32'hFFFF_4321);
      drv.check_reg(CREG_COMP_CI, "COMP_CI field");
      foreach (readonly[k]) begin
        drv.read_reg(readonly[k], earlier);
        drv.write_reg(readonly[k], ~earlier);
        drv.read_reg(readonly[k], value);
        tb_check(value == earlier, $sformatf(
                 "context %0d RO offset %02h reads %08h after a write, %08h before", c,
                 readonly[k], value, earlier));
      end
      drv.write_reg(CREG_ERROR, 32'hFFFF_FFFF);
      drv.check_reg(CREG_ERROR, "ERROR W1C with nothing set");
      drv.write_reg(CREG_SLOT_REL, 32'd3);
      drv.read_reg(CREG_SLOT_HELD, value);
      tb_check(value == 0, $sformatf("context %0d SLOT_HELD %08h after releasing a free slot", c,
                                     value));
      drv.write_reg(CREG_STAT_MBS, 32'h1234_5678);
      drv.read_reg(CREG_STAT_MBS, value);
      tb_check(value == 0, $sformatf("context %0d STAT_MBS %08h after a write", c, value));
    end

    // An enabled context refuses every configuration register with bit 10
    block = pattern_block_bytes(model.map());
    drv   = ctx_drv[20];
    drv.set_window(WIN_BITSTREAM, 64'h02_0000_0000, 64'h0010_0000);
    drv.set_window(WIN_DESC, 64'h02_0010_0000, 64'h0000_1000);
    drv.set_window(WIN_COMP, 64'h02_0011_0000, 64'h0000_1000);
    drv.set_window(WIN_FRAME, 64'h02_0100_0000, 64'h0080_0000);
    drv.set_window(WIN_WORK, 64'h02_0020_0000, 64'h0004_0000);
    drv.set_window(WIN_OUTPUT, 64'h02_0200_0000, 64'h0040_0000);
    drv.configure(4, 5, 4, 2 * block, 1'b0, 3);
    drv.enable_ctx();
    drv.check_reg(CREG_STATUS, "STATUS enabled");
    cfg = '{CREG_SCHED, CREG_RINGS, CREG_SLOTS, CREG_SLOT_STRIDE};
    for (int w = 0; w < NUM_WIN; w++) begin
      cfg.push_back(CREG_WIN_BASE0 + 8'(8 * w));
      cfg.push_back(CREG_WIN_SIZE0 + 8'(8 * w));
    end
    foreach (cfg[i]) begin
      drv.write_reg(cfg[i], 32'h0000_0FF1 + 32'(i));
      drv.check_reg(cfg[i], $sformatf("configuration offset %02h while active", cfg[i]));
      drv.check_reg(CREG_ERROR, $sformatf("ERROR after offset %02h while active", cfg[i]));
      drv.write_reg(CREG_ERROR, 32'(1) << ERR_CONFIG);
      drv.check_reg(CREG_ERROR, "ERROR bit 10 cleared");
    end
    regs.write(REG_DRAM_MAP, 32'h0010_030C);
    regs.check(REG_DRAM_MAP, "DRAM_MAP while a context is enabled");

    // A halted context takes configuration writes, then comes back. The
    // halt sets its IRQ_STATUS bit, which reaches irq_o once enabled.
    drv.halt();
    drv.read_reg(CREG_CTRL, value);
    tb_check(value[1] == 1'b0, $sformatf("CTRL %08h: HALT does not read 0", value));
    wait_idle(20, 100);
    model.drained(20, 1);
    drv.check_reg(CREG_STATUS, "STATUS halted");
    regs.read(REG_IRQ_STATUS, value);
    tb_check(value == (32'd1 << 20), $sformatf("IRQ_STATUS %08h after the halt of context 20",
                                               value));
    tb_check(irq === 1'b0, "irq_o high with IRQ_ENABLE clear");
    regs.write(REG_IRQ_ENABLE, 32'd1 << 20);
    repeat (4) @(posedge clk);
    tb_check(irq === 1'b1, "irq_o low with IRQ_STATUS and IRQ_ENABLE bit 20 set");
    regs.write(REG_IRQ_STATUS, 32'd1 << 20);
    regs.read(REG_IRQ_STATUS, value);
    tb_check(value == 0, $sformatf("IRQ_STATUS %08h after W1C", value));
    repeat (4) @(posedge clk);
    tb_check(irq === 1'b0, "irq_o high after IRQ_STATUS was cleared");
    regs.write(REG_IRQ_ENABLE, 32'd0);
    drv.write_reg(CREG_SCHED, 32'h0000_00F1);
    drv.check_reg(CREG_SCHED, "SCHED while halted");
    drv.check_reg(CREG_ERROR, "ERROR after a write while halted");
    drv.disable_ctx();
    drv.check_reg(CREG_STATUS, "STATUS after ENABLE 0 on a halted context");
    drv.enable_ctx();
    drv.check_reg(CREG_STATUS, "STATUS enabled again");
    drv.disable_ctx();
    wait_idle(20, 100);
    model.drained(20, 0);
    regs.check(REG_CTX_IDLE, "CTX_IDLE at the end");
  endtask

  // ==========================================================================
  // Reset in mid-traffic on both ports, an access in the first cycle after
  // ==========================================================================

  task automatic test_reset_traffic();
    hv_stream_run first;
    hv_stream_run second;
    int unsigned  delay;
    bit           stop;
    bit           asserted;
    bit           lite_open;
    logic [31:0]  value;
    int unsigned  waited;
    if (!$value$plusargs("reset_delay=%d", delay)) delay = 600;
    first = make_named(1, "cabac_i");
    if (first == null) return;
    first.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    mon_arm(1);
    stop      = 0;
    asserted  = 0;
    lite_open = 0;
    fork
      first.run();
      begin
        // AXI4-Lite traffic of its own, so a transaction is open at the reset
        while (!stop) begin
          logic [31:0] data;
          bit          ok;
          bus.read(REG_ID, data, ok);
          bus.write(REG_SWITCH_N, 32'd16, 4'hF, ok);
        end
      end
      begin
        while (mon_first_late[1] == 0 && !first.done) @(posedge clk);
        repeat (delay) @(posedge clk);

        // Both ports busy: an AXI4-Lite transaction open, bursts in flight
        waited = 0;
        while (!((bus.write_busy || bus.read_busy) &&
                 (u_dram.reads_out != 0 || u_dram.writes_out != 0)) && waited < 100_000) begin
          @(posedge clk);
          waited++;
        end
        tb_check(u_dram.reads_out != 0 || u_dram.writes_out != 0,
                 "no AXI4 master traffic at the reset");
        #3 lite_open = bus.write_busy || bus.read_busy;
        asserted  = 1;
        rst_n     = 1'b0;
        stop = 1;
        first.abort = 1;
      end
    join_any
    disable fork;
    tb_check(asserted, "the reset was not asserted");
    tb_check(lite_open, "no AXI4-Lite transaction open at the reset");
    bus.init();
    repeat (5) @(posedge clk);

    // Release, with a read and a write presented in the first cycle after it
    model.reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      u_dram.store.clear_windows(c);
      ctx_drv[c] = new(c, regs, u_dram.store);
    end
    #1 rst_n = 1'b1;
    axil.araddr  = REG_ID;
    axil.arvalid = 1'b1;
    axil.awaddr  = REG_SWITCH_N;
    axil.awvalid = 1'b1;
    axil.wdata   = 32'd7;
    axil.wstrb   = 4'hF;
    axil.wvalid  = 1'b1;
    waited = 0;
    while ((axil.arvalid || axil.awvalid || axil.wvalid) && waited < 100) begin
      @(posedge clk);
      waited++;
      if (axil.cb.arready === 1'b1) axil.arvalid <= 1'b0;
      if (axil.cb.awready === 1'b1) axil.awvalid <= 1'b0;
      if (axil.cb.wready === 1'b1) axil.wvalid <= 1'b0;
      #1;
    end
    tb_check(waited < 100, "first access after reset not accepted");
    axil.rready = 1'b1;
    axil.bready = 1'b1;
    waited = 0;
    while (axil.rready || axil.bready) begin
      @(posedge clk);
      waited++;
      if (axil.cb.rvalid === 1'b1 && axil.rready) begin
        tb_check(axil.cb.rdata == HV_ID_VALUE, $sformatf("first read after reset: %08h",
                                                         axil.cb.rdata));
        axil.rready <= 1'b0;
      end
      if (axil.cb.bvalid === 1'b1 && axil.bready) axil.bready <= 1'b0;
      if (waited > 100) begin
        tb_fail("no response to the first access after reset");
        break;
      end
      #1;
    end
    bus.init();
    model.write(REG_SWITCH_N, 32'd7);
    regs.check(REG_SWITCH_N, "SWITCH_N written in the first cycle after reset");
    regs.write(REG_SWITCH_N, 32'd16);
    check_reset_values("after reset:");
    tb_check(irq === 1'b0, "irq_o high after reset");

    // A clean decode in a fresh region
    region_base = region_base + 64'h80_0000_0000;
    second = make_named(1, "cabac_i");
    if (second == null) return;
    second.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    second.run();
    check_contained("reset_traffic");
    second.report();
  endtask

  // ==========================================================================
  // Bursts per macroblock against the budget
  // ==========================================================================

  task automatic test_bursts();
    string           name;
    hv_stream_run    run;
    longint unsigned macroblocks;
    real             reads;
    real             writes;
    if (!$value$plusargs("stream=%s", name)) name = "cavlc_i";
    run = make_named(0, name);
    if (run == null) return;
    run.nv12_enable = !$test$plusargs("no_nv12");
    run.setup(model.map());
    u_dram.store.clear_counters();
    regs.write(REG_CTRL, 32'h1);
    run.run();
    macroblocks = (run.mbs_total == 0) ? 1 : run.mbs_total;
    reads  = real'(u_dram.store.read_bursts) / real'(macroblocks);
    writes = real'(u_dram.store.write_bursts) / real'(macroblocks);
    $display("MEASURE bursts %s: %0.1f read bursts per macroblock (budget 48), %0.1f write bursts per macroblock (budget 24), NV12 copy %s, %0d macroblocks",
             name, reads, writes, run.nv12_enable ? "on" : "off", macroblocks);
    tb_check(reads <= 48.0 && writes <= 24.0, $sformatf(
             "%s: %0.1f read and %0.1f write bursts per macroblock, budget 48 and 24", name, reads,
             writes));
    check_contained("bursts");
    run.report();
  endtask

  // ==========================================================================
  // Issuer check self-test
  // ==========================================================================

  // The DRAM model is told that contexts 0 and 1 own each other's output
  // windows. Every NV12 burst then lies inside a registered window, which
  // the plain window check accepts, and the issuer check must report it.
  task automatic test_issuer_selftest();
    hv_stream_run    first;
    hv_stream_run    second;
    hv_stream_run    runs [$];
    longint unsigned base [2];
    longint unsigned size [2];
    first  = make_named(0, "cavlc_i");
    second = make_named(1, "cavlc_i");
    if (first == null || second == null) return;
    first.job_count  = 1;
    second.job_count = 1;
    runs = '{first, second};
    foreach (runs[i]) runs[i].setup(model.map());
    for (int c = 0; c < 2; c++) begin
      base[c] = u_dram.store.win_base[c][WIN_OUTPUT];
      size[c] = u_dram.store.win_size[c][WIN_OUTPUT];
    end
    u_dram.store.set_window(0, WIN_OUTPUT, base[1], size[1]);
    u_dram.store.set_window(1, WIN_OUTPUT, base[0], size[0]);
    u_dram.store.report_only = 1;
    regs.write(REG_CTRL, 32'h1);
    first.run();
    second.run();
    for (int c = 0; c < 2; c++) begin
      tb_check(u_dram.store.requests_outside[c] != 0 && u_dram.store.violations_ctx[c] != 0,
               $sformatf("context %0d: %0d requests and %0d beats outside its windows, expected some",
                         c, u_dram.store.requests_outside[c], u_dram.store.violations_ctx[c]));
    end
    tb_check(u_dram.store.unclaimed == 0, $sformatf("%0d beats matched no request",
                                                    u_dram.store.unclaimed));
    tb_note($sformatf("issuer check reported %0d beats", u_dram.store.violations));
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_containment_test(string name, output bit found);
    found = 1;
    case (name)
      "contain":        test_contain();
      "dpb_no_window":  test_dpb_no_window();
      "sps_refs":       test_sps_refs();
      "filler_latency": test_filler_latency();
      "multi4":         test_multi4();
      "slot_wait":      test_slot_wait();
      "drain_reenable": test_drain_reenable();
      "drain_sweep":    test_drain_sweep();
      "midrow_end":     test_midrow_end();
      "regs":           test_regs();
      "reset_traffic":  test_reset_traffic();
      "bursts":         test_bursts();
      "issuer_selftest": test_issuer_selftest();
      default:          found = 0;
    endcase
  endtask
