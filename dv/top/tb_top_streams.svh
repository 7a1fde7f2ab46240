// ============================================================================
// tb_top_streams.svh : budgets, parameter sets, restarts and arbitration
// ============================================================================

  localparam int          STREAM_ERR_HEADER  = 4;
  localparam int unsigned STOP_SLACK         = 100;
  localparam longint      WORK_TABLE_BYTES   = 64'h0001_2000;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // SPS and PPS tables of a context's work window, before it is enabled.
  // The work window sits at its region + 2 MB (hv_stream_run setup).
  task automatic fill_work_tables(hv_stream_run run, string fill, int unsigned seed);
    longint unsigned       base;
    logic [AXI_DATA_W-1:0] beat;
    int unsigned           state;
    base  = run.region + 64'h0020_0000;
    state = 32'h1234_5678 ^ seed;
    for (longint unsigned offset = 0; offset < WORK_TABLE_BYTES; offset += 16) begin
      if (fill == "random") begin
        for (int w = 0; w < AXI_DATA_W / 32; w++) begin
          state ^= state << 13;
          state ^= state >> 17;
          state ^= state << 5;
          beat[32*w+:32] = state;
        end
      end else begin
        beat = '1;
      end
      u_dram.store.write_beat(AXI_ADDR_W'(base + offset), beat);
    end
    tb_note($sformatf("context %0d: SPS and PPS tables of the work window filled with %s bytes",
                      run.ctx, fill));
  endtask

  function automatic longint unsigned charged_of(rec_words_t words);
    return {words[5][15:0], words[4]};
  endfunction

  // ==========================================================================
  // Jobs with their own budgets, posted one at a time
  // ==========================================================================

  // Expected outcome of a budgeted job
  typedef enum int {
    BUDGET_ENDS,
    BUDGET_STOPS,
    BUDGET_EITHER
  } budget_expect_e;

  localparam longint unsigned NO_BUDGET = 64'd40_000_000;

  // Every job is posted after the record of the one before. With relative
  // set, a budget other than NO_BUDGET is a percentage of the charge of job
  // 1, which must run without one. A picture of a job that ended on its own
  // matches the model, a picture of a stopped job is output as damaged unless
  // every macroblock of it was decoded, and a job stopped at budget 0 has no
  // picture.
  task automatic budget_drive(hv_stream_run run, longint unsigned budgets[$],
                              budget_expect_e expects[$], bit relative, output int stops);
    hv_stream        stream;
    int              pic_of_job [int];
    int              outputs    [int];
    bit              stopped    [int];
    longint unsigned used       [$];
    longint unsigned first_charge;
    stream       = run.stream;
    stops        = 0;
    first_charge = 0;
    foreach (stream.pic_job[pic]) pic_of_job[stream.pic_job[pic]] = pic;

    for (int job = 0; job < budgets.size(); job++) begin
      job_desc_t  desc;
      rec_words_t held [$];
      bit         ended;
      int         polls;
      used.push_back((relative && budgets[job] != NO_BUDGET) ?
                     first_charge * budgets[job] / 100 : budgets[job]);
      desc             = '0;
      desc.addr        = AXI_ADDR_W'(run.drv.win_base[WIN_BITSTREAM] + stream.au_offset[job]);
      desc.length      = stream.au_length[job];
      desc.budget      = 32'(used[job]);
      desc.tag         = run.job_tag(job);
      desc.eos         = (job == budgets.size() - 1);
      desc.nv12_en     = 1'b1;
      desc.nv12_addr   = AXI_ADDR_W'(run.nv12_addr(job));
      desc.nv12_stride = 16'(run.nv12_stride);
      run.drv.post(desc);
      run.jobs_posted = job + 1;

      // Output records wait for the job record that follows them
      ended = 0;
      polls = 0;
      while (!ended) begin
        int unsigned count;
        repeat (100) @(posedge clk);
        run.drv.collect(count);
        while (run.drv.records.size() != 0 && !ended) begin
          rec_words_t words;
          words = run.drv.records.pop_front();
          if (words[0][7:0] == REC_TYPE_OUTPUT) begin
            held.push_back(words);
          end else begin
            budget_job_record(run, words, job, used[job], expects[job], stopped, stops);
            if (job == 1) first_charge = charged_of(words);
            ended = 1;
          end
        end
        polls++;
        if (polls > 2000) begin
          tb_fail($sformatf("context %0d %s job %0d: no job record in 200,000 cycles", run.ctx,
                            stream.name, job));
          return;
        end
      end
      foreach (held[i]) budget_output_record(run, held[i], job, pic_of_job, stopped, outputs);
      tb_check(run.drv.records.size() == 0, $sformatf(
               "context %0d %s job %0d: records after the job record of a lone job", run.ctx,
               stream.name, job));
    end

    // One picture for each job that ended on its own, none after a stop at 0
    for (int job = 0; job < budgets.size(); job++) begin
      int seen;
      seen = outputs.exists(job) ? outputs[job] : 0;
      if (!stopped[job]) begin
        tb_check(seen == 1, $sformatf("context %0d %s job %0d: %0d output records, expected 1",
                                      run.ctx, stream.name, job, seen));
      end else if (used[job] == 0) begin
        tb_check(seen == 0, $sformatf(
                 "context %0d %s job %0d: stopped at budget 0, yet %0d output records", run.ctx,
                 stream.name, job, seen));
      end
    end
  endtask

  // Stopped jobs whose macroblocks were all decoded, by context and job
  bit budget_whole_stop[int];

  task automatic budget_job_record(hv_stream_run run, rec_words_t words, int job,
                                   longint unsigned budget, budget_expect_e expect_now,
                                   ref bit stopped[int], ref int stops);
    longint unsigned charged;
    int              status;
    logic     [15:0] errors;
    string           label;
    charged = charged_of(words);
    status  = int'(words[0][11:8]);
    errors  = words[0][31:16];
    label   = $sformatf("context %0d %s job %0d", run.ctx, run.stream.name, job);
    tb_check(words[0][7:0] == REC_TYPE_JOB && words[1] == run.job_tag(job), $sformatf(
             "%s: record %08h %08h where its job record was due", label, words[0], words[1]));
    tb_note($sformatf("%s: status %0d, errors %04h, %0d decoded, %0d concealed, %0d charged, budget %0d",
                      label, status, errors, words[2], words[3], charged, budget));
    stopped[job] = (status == JOB_TIMEOUT);
    budget_whole_stop[run.ctx * 65536 + job] = (status == JOB_TIMEOUT) &&
                                               words[2] == run.stream.job_decoded[job];
    if (status == JOB_TIMEOUT) begin
      stops++;
      tb_check(expect_now != BUDGET_ENDS, $sformatf(
               "%s: timed out with %0d charged, budget %0d, expected to end", label, charged,
               budget));
      tb_check(errors[ERR_TIMEOUT] && (errors & ~16'h1080) == 0, $sformatf(
               "%s: timeout with errors %04h, expected bit 7", label, errors));
      tb_check_named(charged >= budget && charged <= budget + STOP_SLACK, "budget_bound", $sformatf(
               "%s: timed out after %0d charged cycles, budget %0d, bound %0d", label, charged,
               budget, budget + STOP_SLACK));
    end else begin
      tb_check(expect_now != BUDGET_STOPS, $sformatf(
               "%s: status %0d, errors %04h, %0d charged for a budget of %0d, expected status 2",
               label, status, errors, charged, budget));
      tb_check(status == JOB_OK && errors == 0, $sformatf(
               "%s: status %0d, errors %04h, expected status 0 and no error", label, status,
               errors));
      tb_check(words[2] == run.stream.job_decoded[job] && words[3] == 0, $sformatf(
               "%s: %0d decoded, %0d concealed, model %0d decoded", label, words[2], words[3],
               run.stream.job_decoded[job]));
      tb_check(charged <= budget, $sformatf("%s: %0d charged cycles over a budget of %0d", label,
                                            charged, budget));
    end
  endtask

  task automatic budget_output_record(hv_stream_run run, rec_words_t words, int job,
                                      int pic_of_job[int], bit stopped[int], ref int outputs[int]);
    int    owner;
    int    slot;
    string label;
    owner = int'(words[4][15:0]);
    slot  = int'(words[0][12:8]);
    label = $sformatf("%s picture of job %0d (slot %0d)", run.stream.name, owner, slot);
    outputs[owner] = outputs.exists(owner) ? outputs[owner] + 1 : 1;
    if (owner > job || !stopped.exists(owner)) begin
      tb_fail($sformatf("context %0d %s: output record of a job without a job record", run.ctx,
                        label));
    end else if (stopped[owner]) begin
      // Interface Specification, section 4.4: a budget that ran out after
      // the picture's last macroblock left the entropy stage leaves it clean
      tb_check(words[0][16] == !budget_whole_stop[run.ctx * 65536 + owner], $sformatf(
               "context %0d %s: damaged flag %0d on the picture of a stopped job, every macroblock decoded %0d",
               run.ctx, label, words[0][16], budget_whole_stop[run.ctx * 65536 + owner]));
    end else if (pic_of_job.exists(owner)) begin
      int pic;
      int errors;
      pic = pic_of_job[owner];
      tb_check(!words[0][16], $sformatf("context %0d %s: damaged flag on a clean picture",
                                        run.ctx, label));
      tb_check(words[1] == 32'(run.stream.pic_poc[pic]), $sformatf(
               "context %0d %s: POC %0d, model %0d", run.ctx, label, $signed(words[1]),
               run.stream.pic_poc[pic]));
      errors = run.compare_picture(run.stream.pic_frame[pic], slot, owner, label);
      tb_check(errors == 0, $sformatf("context %0d %s: %0d samples differ from the model",
                                      run.ctx, label, errors));
    end else begin
      tb_fail($sformatf("context %0d %s: output record, the model has no picture", run.ctx,
                        label));
    end
    run.drv.write_reg(CREG_SLOT_REL, 32'(slot));
  endtask

  // Each P job follows an IDR job without a budget. Job 1 runs without a
  // budget and gives the charge C, the P jobs after it get 0 to 130 percent
  // of C in steps of 10 percent, and the last one runs without a budget.
  task automatic test_budget_sweep();
    string names [3] = '{"streams/budget_2x1", "streams/budget_3x2", "streams/budget_4x3"};
    int    ctx   [3] = '{4, 5, 6};
    int    total_stops;
    total_stops = 0;
    regs.write(REG_CTRL, 32'h1);
    foreach (names[n]) begin
      hv_stream_run    run;
      longint unsigned budgets [$];
      budget_expect_e  expects [$];
      int              stops;
      run = make_named(ctx[n], names[n]);
      if (run == null) return;
      run.setup(model.map());
      for (int job = 0; job < run.job_count; job++) begin
        int percent;
        percent = 10 * (job / 2 - 1);
        if (job % 2 == 0 || job == 1 || job == run.job_count - 1) begin
          budgets.push_back(NO_BUDGET);
          expects.push_back(BUDGET_ENDS);
        end else begin
          budgets.push_back(longint'(percent));
          expects.push_back((percent < 80) ? BUDGET_STOPS :
                            (percent > 120) ? BUDGET_ENDS : BUDGET_EITHER);
        end
      end
      budget_drive(run, budgets, expects, 1'b1, stops);
      total_stops += stops;
      $display("MEASURE budget sweep: %s, %0d of %0d budgeted jobs timed out", names[n], stops,
               run.job_count / 2 - 2);
    end
    tb_check(total_stops >= 20, $sformatf("only %0d jobs timed out", total_stops));
    check_contained("budget sweep");
  endtask

  // ==========================================================================
  // Budgets of 200 to 2,500 cycles beside a context without one
  // ==========================================================================

  task automatic test_budget_three();
    hv_stream_run    victims [2];
    hv_stream_run    clean;
    string           names   [2] = '{"streams/budget_3x2", "streams/budget_2x1"};
    int              ctx     [2] = '{15, 16};
    int unsigned     seed;
    int              stops   [2];
    int              finished;
    if (!$value$plusargs("budget_seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    regs.write(REG_QUANTUM, 32'd256);
    foreach (victims[i]) begin
      victims[i] = make_named(ctx[i], names[i]);
      if (victims[i] == null) return;
      victims[i].setup(model.map());
    end
    clean = make_named(20, "streams/arb_3x2");
    if (clean == null) return;
    clean.job_count = 40;
    clean.setup(model.map());
    regs.write(REG_CTRL, 32'h1);

    finished = 0;
    fork
      begin
        clean.run();
        finished++;
      end
    join_none
    foreach (victims[i]) begin
      automatic int k = i;
      fork
        begin
          longint unsigned budgets [$];
          budget_expect_e  expects [$];
          for (int job = 0; job < victims[k].job_count; job++) begin
            if (job % 2 == 0) begin
              budgets.push_back(NO_BUDGET);
              expects.push_back(BUDGET_ENDS);
            end else begin
              budgets.push_back(64'd200 + 64'($urandom_range(2300)));
              expects.push_back(BUDGET_EITHER);
            end
          end
          budget_drive(victims[k], budgets, expects, 1'b0, stops[k]);
          finished++;
        end
      join_none
    end
    while (finished < 3) @(posedge clk);
    $display("MEASURE budget three: %0d and %0d budgeted jobs timed out", stops[0], stops[1]);
    tb_check(stops[0] + stops[1] >= 8, $sformatf("only %0d budgeted jobs timed out",
                                                 stops[0] + stops[1]));
    check_error_bits(20, 32'd0, "budget three, clean context");
    check_contained("budget three");
    clean.report();
  endtask

  // ==========================================================================
  // Undefined PPS and undecodable SPS over filled tables
  // ==========================================================================

  task automatic test_undefined_pps();
    hv_stream_run run;
    string        fill;
    logic  [31:0] value;
    if (!$value$plusargs("fill=%s", fill)) fill = "ones";
    run = make_named(9, "streams/undefined_pps");
    if (run == null) return;
    fill_work_tables(run, fill, 38);
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run.run();
    ctx_drv[9].read_reg(CREG_ERROR, value);
    tb_check(value[STREAM_ERR_HEADER] && !value[ERR_WINDOW], $sformatf(
             "context 9 ERROR %08h, expected bit 4 and no bit 8", value));
    check_contained("undefined PPS");
    run.report();
  endtask

  // SPS 0 of a fresh context is one the block does not decode
  task automatic test_sps_unsupported();
    hv_stream_run runs  [$];
    string        names [3] = '{"streams/sps_high422", "streams/sps_depth10", "streams/sps_bypass"};
    string        fill;
    if (!$value$plusargs("fill=%s", fill)) fill = "ones";
    foreach (names[i]) begin
      hv_stream_run run;
      run = make_named(10 + i, names[i]);
      if (run == null) return;
      fill_work_tables(run, fill, 380 + i);
      run.setup(model.map());
      runs.push_back(run);
    end
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    foreach (runs[i]) begin
      logic [31:0] value;
      ctx_drv[10+i].read_reg(CREG_ERROR, value);
      tb_check(value[STREAM_ERR_HEADER] && !value[ERR_SPS_LIMIT], $sformatf(
               "context %0d %s: ERROR %08h, expected bit 4 without bit 6", 10 + i, names[i],
               value));
    end
    check_contained("unsupported SPS");
    report_all(runs);
  endtask

  // ==========================================================================
  // Restart with a new stream in the same frame-store window
  // ==========================================================================

  task automatic test_colocated_restart();
    hv_stream_run    first;
    hv_stream_run    second;
    logic     [31:0] desc_ci;
    logic     [31:0] comp_pi;
    logic     [31:0] held;
    int unsigned     delay;
    int              stop_after;
    if (!$value$plusargs("delay=%d", delay)) delay = 1500;
    if (!$value$plusargs("stop_after=%d", stop_after)) stop_after = 8;
    first = make_named(5, "streams/colocated_restart_a");
    if (first == null) return;
    first.mode = EXPECT_ANY;
    first.setup(model.map());
    regs.write(REG_CTRL, 32'h1);

    // Disable in mid-job, once the first B pictures have read their slots
    fork
      first.run();
      begin
        while (first.jobs_ended < stop_after && !first.done) @(posedge clk);
        repeat (delay) @(posedge clk);
        ctx_drv[5].disable_ctx();
        wait_idle(5, 400);
        first.abort = 1;
      end
    join
    model.drained(5, 0);
    tb_note($sformatf("context 5: disabled after %0d job records", first.jobs_ended));

    // Withdraw the rest, release the slots of the records left unread and
    // decode a new stream in the same windows
    ctx_drv[5].read_reg(CREG_SLOT_HELD, held);
    for (int slot = 0; slot < 32; slot++) begin
      if (held[slot]) ctx_drv[5].write_reg(CREG_SLOT_REL, 32'(slot));
    end
    ctx_drv[5].read_reg(CREG_DESC_CI, desc_ci);
    ctx_drv[5].read_reg(CREG_COMP_PI, comp_pi);
    ctx_drv[5].write_reg(CREG_DESC_PI, desc_ci);
    ctx_drv[5] = new(5, regs, u_dram.store);
    ctx_drv[5].desc_pi = desc_ci[15:0];
    ctx_drv[5].comp_ci = comp_pi[15:0];
    ctx_drv[5].write_reg(CREG_COMP_CI, comp_pi);
    second = make_named(5, "streams/colocated_restart_b");
    if (second == null) return;
    second.check_stat_jobs = 0;
    second.setup(model.map());
    second.run();
    check_contained("restart");
    first.report();
    second.report();
  endtask

  // ==========================================================================
  // Weighted shares of four backlogged contexts
  // ==========================================================================

  // Shares are taken from the job records collected between the time every
  // context has two records and the end of the window.
  task automatic test_arb_shares();
    hv_stream_run    runs    [$];
    int              ctx     [4] = '{3, 11, 19, 27};
    int unsigned     weight  [4] = '{4, 2, 1, 1};
    longint unsigned at_start[4];
    longint unsigned window;
    longint unsigned started;
    longint unsigned total;
    longint unsigned weights;
    real             worst;
    bit              ready;
    if (!$value$plusargs("window=%d", window)) window = 64'd600_000;
    u_dram.latency_low  = 140;
    u_dram.latency_span = 20;
    regs.write(REG_SWITCH_N, 32'd16);
    regs.write(REG_QUANTUM, 32'd2048);
    foreach (ctx[i]) begin
      hv_stream_run run;
      run = make_named(ctx[i], "streams/arb_3x2");
      if (run == null) return;
      run.weight     = weight[i];
      run.poll_gap   = 50;
      run.max_cycles = window + 64'd400_000;
      runs.push_back(run);
    end
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    foreach (runs[i]) begin
      automatic int k = i;
      fork
        runs[k].run();
      join_none
    end

    // Window
    ready = 0;
    while (!ready) begin
      @(posedge clk);
      ready = 1;
      foreach (runs[i]) if (runs[i].jobs_ended < 2) ready = 0;
    end
    foreach (runs[i]) at_start[i] = runs[i].charged_total;
    started = top_cycle;
    while (top_cycle - started < window && ready) begin
      @(posedge clk);
      foreach (runs[i]) if (runs[i].jobs_ended >= runs[i].job_count) ready = 0;
    end
    tb_check(ready, "a context ran out of jobs inside the window");

    // Shares
    total   = 0;
    weights = 0;
    foreach (runs[i]) begin
      total   += runs[i].charged_total - at_start[i];
      weights += weight[i];
    end
    worst = 0.0;
    foreach (runs[i]) begin
      real share;
      real target;
      real error;
      share  = real'(runs[i].charged_total - at_start[i]) / real'(total);
      target = real'(weight[i]) / real'(weights);
      error  = (share - target) / target;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      $display("MEASURE shares: context %0d weight %0d, %0d charged cycles, share %0.2f%%, target %0.2f%%, error %0.1f%%",
               runs[i].ctx, weight[i], runs[i].charged_total - at_start[i], 100.0 * share,
               100.0 * target, 100.0 * error);
      tb_check_named(error <= 0.05 && error >= -0.05, "share", $sformatf(
               "context %0d weight %0d: share %0.2f%% of %0d charged cycles, target %0.2f%%, error %0.1f%% beyond 5%%",
               runs[i].ctx, weight[i], 100.0 * share, total, 100.0 * target, 100.0 * error));
    end
    $display("MEASURE shares: window %0d cycles, %0d charged, worst error %0.1f%%", window, total,
             100.0 * worst);
    foreach (runs[i]) runs[i].abort = 1;
    repeat (2000) @(posedge clk);
    check_contained("shares");
  endtask

  // ==========================================================================
  // Small QUANTUM values
  // ==========================================================================

  // Gaps between the records of a context, and the time of its last record
  longint unsigned gap_log  [3][$];
  longint unsigned gap_open [3];

  task automatic record_gaps(hv_stream_run run, int index);
    int seen;
    seen = 0;
    gap_log[index].delete();
    gap_open[index] = 0;
    while (!run.done) begin
      @(posedge clk);
      if (gap_open[index] == 0 && run.doorbell_cycle != 0) gap_open[index] = run.doorbell_cycle;
      if (run.jobs_ended != seen) begin
        gap_log[index].push_back(top_cycle - gap_open[index]);
        gap_open[index] = top_cycle;
        seen = run.jobs_ended;
      end
    end
  endtask

  // A lone context first gives the time of one job alone, the largest gap
  // between two of its records at the reset QUANTUM. At the QUANTUM under
  // test, two backlogged contexts (or one with +alone) must then give each
  // record within 4 times that (2 times alone), because each job shares E
  // with one other job and its switch costs.
  // The contexts under test are judged at a deadline of 12 jobs at the
  // bound each, so a context that is never granted fails there.
  task automatic test_arb_quantum();
    hv_stream_run    lone;
    hv_stream_run    runs [$];
    longint unsigned alone_time;
    longint unsigned bound;
    longint unsigned deadline;
    int unsigned     quantum;
    int              count;
    bit              single;
    bit              all_done;
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 1;
    single = $test$plusargs("alone");
    count  = single ? 1 : 2;

    // Time of one job alone
    lone = make_named(30, "streams/arb_2x2");
    if (lone == null) return;
    lone.job_count = 6;
    lone.poll_gap  = 50;
    lone.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    fork
      lone.run();
      record_gaps(lone, 2);
    join
    alone_time = 0;
    foreach (gap_log[2][i]) if (gap_log[2][i] > alone_time) alone_time = gap_log[2][i];
    bound = (single ? 64'd2 : 64'd4) * alone_time;
    $display("MEASURE quantum: one 2x2 P job alone takes up to %0d cycles, bound %0d", alone_time,
             bound);

    // The contexts under test
    regs.write(REG_QUANTUM, 32'(quantum));
    for (int i = 0; i < count; i++) begin
      hv_stream_run run;
      run = make_named(6 + i, "streams/arb_2x2");
      if (run == null) return;
      run.job_count  = 12;
      run.poll_gap   = 50;
      run.max_cycles = 64'd100_000_000;
      run.setup(model.map());
      runs.push_back(run);
    end
    foreach (runs[i]) begin
      automatic int k = i;
      fork
        runs[k].run();
        record_gaps(runs[k], k);
      join_none
    end
    deadline = top_cycle + 12 * bound;
    all_done = 0;
    while (!all_done && top_cycle < deadline) begin
      @(posedge clk);
      all_done = 1;
      foreach (runs[i]) if (!runs[i].done) all_done = 0;
    end

    // Every record within the bound, and every job ended by the deadline
    foreach (runs[i]) begin
      foreach (gap_log[i][j]) begin
        tb_check(gap_log[i][j] <= bound, $sformatf(
                 "QUANTUM %0d: context %0d job %0d took %0d cycles from the record before, bound %0d",
                 quantum, runs[i].ctx, j, gap_log[i][j], bound));
      end
      if (!runs[i].done) begin
        tb_check(top_cycle - gap_open[i] <= bound, $sformatf(
                 "QUANTUM %0d: context %0d waits for job %0d %0d cycles after its record before, bound %0d",
                 quantum, runs[i].ctx, runs[i].jobs_ended, top_cycle - gap_open[i], bound));
      end
      tb_check(runs[i].jobs_ended == runs[i].job_count, $sformatf(
               "QUANTUM %0d: context %0d ended %0d of %0d jobs in %0d cycles", quantum,
               runs[i].ctx, runs[i].jobs_ended, runs[i].job_count, 12 * bound));
      runs[i].abort = 1;
    end
    repeat (2000) @(posedge clk);
    check_contained("quantum");
    report_all(runs);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_streams_test(string name, output bit found);
    found = 1;
    case (name)
      "budget_sweep":      test_budget_sweep();
      "budget_three":      test_budget_three();
      "undefined_pps":     test_undefined_pps();
      "sps_unsupported":   test_sps_unsupported();
      "colocated_restart": test_colocated_restart();
      "arb_shares":        test_arb_shares();
      "arb_quantum":       test_arb_quantum();
      default:             found = 0;
    endcase
  endtask
