// ============================================================================
// tb_top_jobs.svh : shares and back-to-back jobs of one context
// ============================================================================

  // ==========================================================================
  // Port monitors
  // ==========================================================================

  // Context whose access units and frame-slot writes are timed, and the
  // spacing of its units in the bitstream window (see order_spread_units)
  int              jobs_watch_ctx     = -1;
  longint unsigned jobs_unit_spacing  = 0;
  longint unsigned jobs_first_read    [int];
  int              jobs_latency_ctx   = -1;
  longint unsigned jobs_first_slot_write;

  always @(posedge clk) begin
    if (rst_n && powered && jobs_watch_ctx >= 0 && arvalid === 1'b1 && arready === 1'b1 &&
        jobs_unit_spacing != 0) begin
      longint unsigned base;
      longint unsigned unit;
      base = ctx_drv[jobs_watch_ctx].win_base[WIN_BITSTREAM];
      if (araddr >= base && araddr < base + ctx_drv[jobs_watch_ctx].win_size[WIN_BITSTREAM]) begin
        unit = (araddr - base) / jobs_unit_spacing;
        if (!jobs_first_read.exists(int'(unit))) jobs_first_read[int'(unit)] = top_cycle;
      end
    end
    if (rst_n && powered && jobs_latency_ctx >= 0 && awvalid === 1'b1 && awready === 1'b1 &&
        jobs_first_slot_write == 0) begin
      int win;
      if (u_dram.store.find_owner(awaddr, 16 * (int'(awlen) + 1), 1'b1, win) == jobs_latency_ctx &&
          win == WIN_FRAME) begin
        jobs_first_slot_write = top_cycle;
      end
    end
  end

  function automatic void jobs_clear_monitors();
    jobs_first_read.delete();
    jobs_first_slot_write = 0;
  endfunction

  // ==========================================================================
  // Memory timing
  // ==========================================================================

  // Bursts answered 140 to 160 cycles after issue. +write_delay holds every
  // write response longer, so that a job's record waits while the next job
  // of the context runs.
  function automatic void jobs_memory();
    int unsigned delay;
    u_dram.latency_low  = 140;
    u_dram.latency_span = 20;
    if ($value$plusargs("write_delay=%d", delay)) u_dram.write_delay = delay;
  endfunction

  // ==========================================================================
  // Model output order
  // ==========================================================================

  // Job of the model that outputs each picture, from the OUT lines inside
  // its JOB block of the slice file
  function automatic void jobs_out_jobs(string name, ref int out_job[int]);
    int    handle;
    string line;
    string keyword;
    int    job;
    int    field[4];
    out_job.delete();
    handle = $fopen($sformatf("%s/%s.slice.txt", CASE_DIR, name), "r");
    if (handle == 0) begin
      tb_fail($sformatf("cannot open the slice file of %s", name));
      return;
    end
    job = -1;
    while ($fgets(line, handle) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", keyword));
      if (keyword == "JOB") begin
        void'($sscanf(line, "JOB %d", job));
      end else if (keyword == "OUT") begin
        void'($sscanf(line, "OUT %d %d %d %d", field[0], field[1], field[2], field[3]));
        out_job[field[1]] = job;
      end
    end
    $fclose(handle);
  endfunction

  // ==========================================================================
  // Record order and final pixels
  // ==========================================================================

  // Records of a run in ring order: the output records that a job gives
  // come after the record of the job before it and ahead of its own job
  // record. The streams hold one picture a job, so an output record's tag
  // names its picture, and the last job posted outputs every picture left
  // because it ends the stream. After a timed-out, halted or aborted job
  // only the tags are judged.
  task automatic jobs_check_order(hv_stream_run run, ref int out_job[int], input string label);
    int next_job;
    int bad;
    bit drained;
    next_job = 0;
    bad      = 0;
    drained  = 0;
    foreach (run.taken[i]) begin
      rec_words_t words;
      words = run.taken[i];
      if (words[0][7:0] == REC_TYPE_JOB) begin
        if (words[6][15:0] != run.desc_first + 16'(next_job)) bad++;
        if (next_job < run.stream.job_status.size() &&
            job_status_e'(words[0][11:8]) inside {JOB_TIMEOUT, JOB_HALTED, JOB_ABORTED}) drained = 1;
        next_job++;
      end else if (words[0][7:0] == REC_TYPE_OUTPUT) begin
        int pic;
        int due;
        pic = int'(words[4][15:0]);
        due = out_job.exists(pic) ? out_job[pic] : -1;
        if (due >= run.job_count) due = run.job_count - 1;
        if (!drained && due >= 0 && due != next_job) begin
          bad++;
          if (bad <= 4) begin
            tb_note($sformatf("%s: output record %0d (ring index %0d) of picture %0d follows %0d job records, the model outputs it in job %0d",
                              label, i, run.taken_index[i], pic, next_job, due));
          end
        end
        if (int'(words[4][15:0]) > next_job) bad++;
      end
    end
    tb_check_named(bad == 0, "record_order", $sformatf(
                   "%s: %0d of %0d records out of the order of their jobs", label, bad,
                   run.taken.size()));
  endtask

  // Samples of frame f against the NV12 copy of a job, and optionally a slot
  function automatic int jobs_nv12_errors(hv_stream_run run, int frame, int job);
    int              errors;
    longint unsigned nv12_base;
    hv_stream        stream;
    stream    = run.stream;
    nv12_base = run.nv12_addr(job);
    errors    = 0;
    for (int plane = 0; plane < 3; plane++) begin
      int width;
      int height;
      width  = (plane == 0) ? stream.crop_w : stream.crop_w / 2;
      height = (plane == 0) ? stream.crop_h : stream.crop_h / 2;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          byte unsigned linear;
          if (plane == 0) linear = run.read_byte(nv12_base + longint'(y) * run.nv12_stride + x);
          else linear = run.read_byte(nv12_base + longint'(run.nv12_stride) * stream.crop_h +
                                      longint'(y) * run.nv12_stride + 2 * x + plane - 1);
          if (linear != stream.ref_sample(frame, plane, x, y)) errors++;
        end
      end
    end
    return errors;
  endfunction

  function automatic int jobs_slot_errors(hv_stream_run run, int frame, int slot);
    int              errors;
    longint unsigned slot_base;
    hv_stream        stream;
    stream    = run.stream;
    slot_base = run.drv.win_base[WIN_FRAME] + longint'(slot) * run.slot_stride;
    errors    = 0;
    for (int plane = 0; plane < 3; plane++) begin
      int width;
      int height;
      width  = (plane == 0) ? stream.crop_w : stream.crop_w / 2;
      height = (plane == 0) ? stream.crop_h : stream.crop_h / 2;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          longint unsigned addr;
          int              px;
          int              py;
          px   = x + ((plane == 0) ? stream.crop_x : stream.crop_x / 2);
          py   = y + ((plane == 0) ? stream.crop_y : stream.crop_y / 2);
          addr = swizzle(AXI_ADDR_W'(slot_base + run.tile_offset(plane, px, py)), SLOT_W'(slot),
                         model.map());
          if (run.read_byte(addr) != stream.ref_sample(frame, plane, x, y)) errors++;
        end
      end
    end
    return errors;
  endfunction

  // Every record of the context, at the cycle its data reaches the DRAM
  // model, against the pixels in memory. An output record needs its slot
  // and the NV12 copy of the job that decoded it, a job record with the
  // model's status needs the copy of its own picture and a slot holding it.
  // The n-th job record is job n and the n-th output record picture n,
  // because the streams output in decoding order.
  int jobs_final_bad;
  int jobs_final_seen;

  task automatic jobs_watch_final(hv_stream_run run, ref bit stop);
    int cursor;
    int jobs;
    int outputs;
    int frame_of_job[int];
    cursor          = u_dram.records.size();
    jobs            = 0;
    outputs         = 0;
    jobs_final_bad  = 0;
    jobs_final_seen = 0;
    foreach (run.stream.pic_job[pic]) begin
      if (run.stream.pic_frame.exists(pic)) frame_of_job[run.stream.pic_job[pic]] = run.stream.pic_frame[pic];
    end
    while (!stop) begin
      @(posedge clk);
      while (cursor < u_dram.records.size()) begin
        dram_record_t entry;
        entry = u_dram.records[cursor];
        cursor++;
        if (entry.ctx != run.ctx) continue;
        if (entry.word0[7:0] == REC_TYPE_OUTPUT) begin
          int slot;
          slot = int'(entry.word0[12:8]);
          if (!entry.word0[16] && run.stream.pic_frame.exists(outputs) &&
              run.stream.pic_job.exists(outputs)) begin
            int errors;
            errors = jobs_slot_errors(run, run.stream.pic_frame[outputs], slot) +
                     (run.nv12_on(run.stream.pic_job[outputs]) ? jobs_nv12_errors(run, run.stream.pic_frame[outputs],
                                                         run.stream.pic_job[outputs]) : 0);
            jobs_final_seen++;
            if (errors != 0) begin
              jobs_final_bad++;
              tb_note($sformatf("context %0d: output record of picture %0d written at cycle %0d while %0d samples of slot %0d or its NV12 copy differ",
                                run.ctx, outputs, top_cycle, errors, slot));
            end
          end
          outputs++;
        end else if (entry.word0[7:0] == REC_TYPE_JOB) begin
          job_status_e status;
          status = job_status_e'(entry.word0[11:8]);
          if (jobs < run.stream.job_status.size() && frame_of_job.exists(jobs) &&
              status.name() == run.stream.job_status[jobs]) begin
            bit held;
            int errors;
            held   = 0;
            errors = run.nv12_on(jobs) ? jobs_nv12_errors(run, frame_of_job[jobs], jobs) : 0;
            for (int slot = 0; slot < run.slot_count && !held; slot++) begin
              held = (jobs_slot_errors(run, frame_of_job[jobs], slot) == 0);
            end
            jobs_final_seen++;
            if (errors != 0 || !held) begin
              jobs_final_bad++;
              tb_note($sformatf("context %0d: job record %0d written at cycle %0d with %0d NV12 samples differing, picture %0s in a slot",
                                run.ctx, jobs, top_cycle, errors, held ? "final" : "not final"));
            end
          end
          jobs++;
        end
      end
    end
  endtask

  function automatic void jobs_final_check(string label);
    $display("MEASURE %s: %0d records checked against memory when written, %0d early", label,
             jobs_final_seen, jobs_final_bad);
    tb_check_named(jobs_final_bad == 0, "record_final", $sformatf(
                   "%s: %0d records written before the pixels they describe were final", label,
                   jobs_final_bad));
    tb_check(jobs_final_seen != 0, $sformatf("%s: no record checked against memory", label));
  endfunction

  // Every NV12 copy at the end of a run, so that no later job of the
  // context wrote into the copy of an earlier one, and no byte of the area
  // of a job whose descriptor leaves the copy off
  function automatic void jobs_nv12_check(hv_stream_run run, int jobs, string label);
    int bad;
    int stray;
    bad   = 0;
    stray = 0;
    foreach (run.stream.pic_job[pic]) begin
      int job;
      job = run.stream.pic_job[pic];
      if (job < jobs && run.stream.pic_frame.exists(pic) && run.nv12_on(job)) begin
        if (jobs_nv12_errors(run, run.stream.pic_frame[pic], job) != 0) begin
          bad++;
          if (bad <= 4) tb_note($sformatf("%s: NV12 copy of job %0d differs at the end", label, job));
        end
      end
    end
    for (int job = 0; job < jobs; job++) begin
      if (!run.nv12_on(job)) begin
        int written;
        written = 0;
        for (longint unsigned addr = run.nv12_addr(job); addr < run.nv12_addr(job + 1); addr += 16) begin
          if (u_dram.store.beats.exists(addr[AXI_ADDR_W-1:4])) written++;
        end
        if (written != 0) begin
          stray++;
          if (stray <= 4) tb_note($sformatf("%s: %0d beats written in the NV12 area of job %0d, whose copy is off",
                                            label, written, job));
        end
      end
    end
    tb_check_named(bad == 0 && stray == 0, "nv12_copy", $sformatf(
                   "%s: %0d NV12 copies of %0d jobs differ at the end of the run, %0d areas of jobs without a copy written",
                   label, bad, jobs, stray));
  endfunction

  // ==========================================================================
  // Completion ring room at every job start
  // ==========================================================================

  // COMP_CI written by software, sampled every cycle, and the start of each
  // job from the first read of its access unit
  longint unsigned jobs_comp_ci_log[$];
  bit              jobs_comp_ci_on = 0;

  always @(posedge clk) begin
    if (jobs_comp_ci_on && jobs_watch_ctx >= 0) jobs_comp_ci_log.push_back(64'(ctx_drv[jobs_watch_ctx].comp_ci));
  end

  // A job starts only when the ring has room for its job record and 17
  // output records beyond every record of the jobs before it. The software
  // index is sampled ahead of its register write, which only widens the room.
  function automatic void jobs_room_check(hv_stream_run run, longint unsigned log_start,
                                          string label);
    int          bad;
    int          least;
    int unsigned entries;
    logic [15:0] next_free;
    entries = 1 << run.comp_log2;
    bad     = 0;
    least   = int'(entries);
    if (run.taken_index.size() == 0) return;
    next_free = run.taken_index[0];
    for (int job = 0; job < run.jobs_ended; job++) begin
      if (jobs_first_read.exists(job) && jobs_first_read[job] >= log_start &&
          jobs_first_read[job] - log_start < jobs_comp_ci_log.size()) begin
        logic [15:0] consumed;
        int          room;
        consumed = 16'(jobs_comp_ci_log[jobs_first_read[job] - log_start]);
        room     = int'(16'(consumed + 16'(entries) - next_free));
        if (room < least) least = room;
        if (room < 18) begin
          bad++;
          if (bad <= 4) begin
            tb_note($sformatf("%s: job %0d read its access unit at cycle %0d with room for %0d records (COMP_CI %0d, next record %0d)",
                              label, job, jobs_first_read[job], room, consumed, next_free));
          end
        end
      end
      foreach (run.taken[i]) begin
        if (run.taken[i][0][7:0] == REC_TYPE_JOB && run.taken[i][6][15:0] == run.desc_first + 16'(job)) begin
          next_free = run.taken_index[i] + 16'd1;
        end
      end
    end
    $display("MEASURE %s: least completion-ring room at a job start %0d records of %0d", label,
             least, entries);
    tb_check_named(bad == 0, "ring_room", $sformatf(
                   "%s: %0d jobs started without room for 18 records in the completion ring",
                   label, bad));
  endfunction

  // Jobs whose first bitstream read came before the job record of the job
  // ahead of them was issued
  function automatic void jobs_pair_count(hv_stream_run run, string label);
    longint unsigned record_issue[$];
    longint unsigned offset;
    int              pairs;
    offset = top_cycle - u_dram.cycle;
    foreach (u_dram.records[i]) begin
      if (u_dram.records[i].ctx == run.ctx && u_dram.records[i].word0[7:0] == REC_TYPE_JOB) begin
        record_issue.push_back(u_dram.records[i].aw_time + offset);
      end
    end
    pairs = 0;
    for (int job = 1; job < record_issue.size(); job++) begin
      if (jobs_first_read.exists(job) && jobs_first_read[job] < record_issue[job-1]) pairs++;
    end
    $display("MEASURE %s: %0d of %0d jobs read their access unit before the record of the job ahead",
             label, pairs, record_issue.size() - 1);
  endfunction

  // ==========================================================================
  // Weighted shares with short jobs
  // ==========================================================================

  // Four backlogged contexts weighted 4:2:1:1 decode 3x2 P pictures of
  // about 1,300 charged cycles, each ring holding exactly four posted
  // descriptors and each context two frame slots beyond its DPB. The shares
  // are read from STAT_CYC, cleared at the window start.
  task automatic test_jobs_shares();
    hv_stream_run    runs   [$];
    int              ctx    [4] = '{2, 9, 17, 26};
    int unsigned     weight [4] = '{4, 2, 1, 1};
    string           names  [4] = '{"jobs/p3x2_cavlc", "jobs/p3x2_cabac", "jobs/p3x2_cavlc",
                                    "jobs/p3x2_cabac"};
    longint unsigned charged[4];
    longint unsigned window;
    longint unsigned started;
    longint unsigned stopped;
    longint unsigned total;
    real             worst;
    real             fraction;
    int              times;
    bit              ready;

    if (!$value$plusargs("window=%d", window)) window = 64'd80_000;
    times = 1 + int'(window / 64'd200_000);
    jobs_memory();
    regs.write(REG_SWITCH_N, 32'd16);
    regs.write(REG_QUANTUM, 32'd2048);
    foreach (ctx[i]) begin
      hv_stream_run run;
      hv_stream     stream;
      stream = share_repeat(names[i], times);
      if (stream == null) return;
      run            = make_run(ctx[i], stream);
      run.weight     = weight[i];
      run.desc_log2  = 2;
      run.slot_count = stream.dpb_size + 2;
      run.poll_gap   = 40;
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

    // Window start after two jobs of every context
    ready = 0;
    while (!ready) begin
      @(posedge clk);
      ready = 1;
      foreach (runs[i]) if (runs[i].jobs_ended < 2) ready = 0;
    end
    foreach (runs[i]) begin
      logic [31:0] value;
      runs[i].drv.read_reg(CREG_STAT_CYC_LO, value);
      runs[i].drv.read_reg(CREG_STAT_CYC_HI, value);
    end
    started = top_cycle;

    // Window end
    while (top_cycle - started < window && ready) begin
      @(posedge clk);
      foreach (runs[i]) if (runs[i].jobs_ended >= runs[i].job_count) ready = 0;
    end
    foreach (runs[i]) begin
      logic [31:0] low;
      logic [31:0] high;
      runs[i].drv.read_reg(CREG_STAT_CYC_LO, low);
      runs[i].drv.read_reg(CREG_STAT_CYC_HI, high);
      charged[i] = {high, low};
    end
    stopped = top_cycle;
    tb_check(ready, "a context ran out of jobs inside the window");

    // Shares of the charged cycles
    total = 0;
    foreach (runs[i]) total += charged[i];
    worst = 0.0;
    foreach (runs[i]) begin
      real share;
      real target;
      real error;
      share  = (total == 0) ? 0.0 : real'(charged[i]) / real'(total);
      target = real'(weight[i]) / 8.0;
      error  = (share - target) / target;
      if (error > worst) worst = error;
      if (-error > worst) worst = -error;
      $display("MEASURE job shares: context %0d %s weight %0d, %0d charged cycles, share %0.2f%%, target %0.2f%%, error %0.1f%%",
               ctx[i], names[i], weight[i], charged[i], 100.0 * share, 100.0 * target,
               100.0 * error);
      tb_check_named(error <= SHARE_TOLERANCE && error >= -SHARE_TOLERANCE, "share", $sformatf(
                     "context %0d weight %0d: share %0.2f%% of %0d charged cycles, target %0.2f%%, error %0.1f%% beyond 5%%",
                     ctx[i], weight[i], 100.0 * share, total, 100.0 * target, 100.0 * error));
    end
    // The counts may sum to more than the window, because a job's cycles
    // before the window can be counted when it ends inside it
    fraction = real'(total) / real'(stopped - started);
    $display("MEASURE job shares: window %0d cycles, %0d charged (%0.1f%%), worst error %0.1f%%",
             stopped - started, total, 100.0 * fraction, 100.0 * worst);
    tb_check_named(fraction > 0.9, "charged", $sformatf(
                   "only %0.1f%% of the %0d window cycles were charged, more than 90%% needed",
                   100.0 * fraction, stopped - started));
    foreach (runs[i]) runs[i].abort = 1;
    repeat (2000) @(posedge clk);
    check_contained("job shares");
  endtask

  // ==========================================================================
  // Back-to-back jobs of one context
  // ==========================================================================

  // One context with its descriptor ring kept full. Checks the order of its
  // records, the pixels behind every record when it is written, the room
  // of the completion ring at every job start and every NV12 copy at the
  // end. With +comp_log2=5, a slow poll and slots enough for several
  // pictures held, the ring is nearly full at most job starts. With
  // +nv12_every=2 every other descriptor leaves its copy off.
  task automatic test_jobs_order();
    hv_stream_run    run;
    hv_stream_run    other;
    string           name;
    int              out_job[int];
    int unsigned     comp_log2;
    int unsigned     poll;
    int              jobs;
    longint unsigned log_start;
    bit              stop;

    if (!$value$plusargs("stream=%s", name)) name = "jobs/p3x2_cavlc";
    if (!$value$plusargs("comp_log2=%d", comp_log2)) comp_log2 = 6;
    if (!$value$plusargs("poll=%d", poll)) poll = 60;
    jobs_memory();
    u_dram.record_log   = 1;
    jobs_out_jobs(name, out_job);
    run = make_named(5, name);
    if (run == null) return;
    if ($value$plusargs("jobs=%d", jobs)) run.job_count = jobs;
    void'($value$plusargs("nv12_every=%d", run.nv12_every));
    run.slot_count = run.stream.dpb_size + 2;
    void'($value$plusargs("slots=%d", run.slot_count));
    order_spread_units(run.stream);
    run.bitstream_size = ((64'(run.stream.data.size()) + 64'hFFFFF) / 64'h100000) * 64'h100000;
    run.comp_log2      = comp_log2;
    run.poll_gap       = poll;
    run.max_cycles     = 64'd2_000_000;
    run.setup(model.map());
    jobs_unit_spacing = 64'(run.stream.au_offset[1]);
    jobs_watch_ctx    = run.ctx;
    jobs_clear_monitors();

    // A weight-1 neighbour with +neighbour, so the turns pass between jobs
    if ($test$plusargs("neighbour")) begin
      other = make_named(20, "jobs/p3x2_cabac");
      if (other == null) return;
      other.job_count = 24;
      other.setup(model.map());
    end
    regs.write(REG_CTRL, 32'h1);
    stop = 0;
    log_start = top_cycle + 1;
    jobs_comp_ci_log.delete();
    jobs_comp_ci_on = 1;
    fork
      jobs_watch_final(run, stop);
      begin
        fork
          run.run();
          if (other != null) other.run();
        join
        repeat (20) @(posedge clk);
        stop = 1;
      end
    join
    jobs_comp_ci_on = 0;

    jobs_pair_count(run, "job order");
    jobs_check_order(run, out_job, "job order");
    jobs_final_check("job order");
    jobs_room_check(run, log_start, "job order");
    jobs_nv12_check(run, run.jobs_ended, "job order");
    run.report();
    if (other != null) other.report();
    check_contained("job order");
  endtask

  // ==========================================================================
  // Halt or disable while a record waits
  // ==========================================================================

  // Passes of one context decoding 4x3 P pictures back to back, each
  // stopped by a halt or a disable a random number of cycles after the
  // first read of a job's access unit, while the job before it may still
  // wait for its records. Every job whose unit was read needs a record, the
  // last one status 4 or 5 unless its macroblocks were all written, the
  // ones before it the model's status, and DESC_CI must stay at the first
  // job without a record. A job whose records were pending at the stop
  // keeps its status unless its picture is short in memory. With
  // +how=slverr a write of that job's NV12 copy is answered with SLVERR
  // instead. It and any job after it get status 4 and ERROR bit 9, the job
  // before it the model's status or, when its records were pending, status
  // 4 and bit 9, and earlier jobs the model's status and error bits.
  task automatic test_jobs_drain();
    string           how;
    int              passes;
    int              span;
    int              out_job[int];
    job_status_e     stop_status;

    if (!$value$plusargs("how=%s", how)) how = "halt";
    if (!$value$plusargs("passes=%d", passes)) passes = 4;
    if (!$value$plusargs("span=%d", span)) span = 1500;
    stop_status = (how == "halt") ? JOB_HALTED : JOB_ABORTED;
    jobs_out_jobs("jobs/p4x3_cavlc", out_job);

    for (int pass = 0; pass < passes; pass++) begin
      hv_stream_run    run;
      int              trigger_job;
      int              delay;
      int unsigned     records;
      longint unsigned stop_cycle;
      longint unsigned record_cycle;
      longint unsigned dram_offset;
      int              seen;
      int              last;
      logic     [31:0] value;
      string           label;
      bit              stop;

      if (pass != 0) order_reset();
      jobs_memory();
      u_dram.record_log   = 1;
      trigger_job = 2 + $urandom_range(0, 5);
      delay       = $urandom_range(0, span);
      label       = $sformatf("%s pass %0d", how, pass);
      run = make_named(6, "jobs/p4x3_cavlc");
      if (run == null) return;
      order_spread_units(run.stream);
      run.mode       = EXPECT_ANY;
      run.poll_gap   = 60;
      run.max_cycles = 64'd1_000_000;
      run.slot_count = run.stream.dpb_size + 2;
      run.setup(model.map());
      jobs_unit_spacing = 64'(run.stream.au_offset[1]);
      jobs_watch_ctx    = run.ctx;
      jobs_clear_monitors();
      regs.write(REG_CTRL, 32'h1);
      tb_note($sformatf("%s: %s %0d cycles after the first read of job %0d", label, how, delay,
                        trigger_job));

      stop = 0;
      fork
        jobs_watch_final(run, stop);
        begin
          fork
            run.run();
            begin
              while (!jobs_first_read.exists(trigger_job) && !run.done) @(posedge clk);
              repeat (delay) @(posedge clk);
              stop_cycle  = top_cycle;
              dram_offset = top_cycle - u_dram.cycle;
              if (how == "halt") run.drv.halt();
              else if (how == "disable") run.drv.disable_ctx();
              else u_dram.store.arm_write_error(run.nv12_addr(trigger_job), run.nv12_bytes);
              wait_idle(run.ctx, 2000);
              run.abort = 1;
            end
          join
          run.drv.collect(records);
          while (run.drv.records.size() != 0) begin
            run.record_index = run.drv.comp_ci - 16'(run.drv.records.size());
            run.take_record(run.drv.records.pop_front());
          end
          repeat (20) @(posedge clk);
          stop = 1;
        end
      join

      // Statuses
      last = run.jobs_ended - 1;
      tb_check(last >= trigger_job - 1, $sformatf("%s: only %0d job records", label,
                                                  run.jobs_ended));
      foreach (run.job_result[j]) begin
        job_status_e status;
        bit          own;
        status = job_status_e'(run.job_result[j][11:8]);
        own    = status.name() == run.stream.job_status[j] &&
                 run.job_result[j][31:16] == 16'(run.stream.job_errors[j]);
        if (how == "slverr") begin
          if (j < trigger_job - 1) begin
            tb_check_named(own, "job_status", $sformatf(
                           "%s: job %0d ahead of the failed write has record word 0 %08h, model %s with errors %04h",
                           label, j, run.job_result[j], run.stream.job_status[j],
                           run.stream.job_errors[j]));
          end else if (j == trigger_job - 1) begin
            // The error may arrive while this job's records are pending
            tb_check_named(own || (status == JOB_HALTED && run.job_result[j][16+ERR_AXI]),
                           "job_status", $sformatf(
                           "%s: job %0d before the failed write has record word 0 %08h, expected the model's or status 4 and bit 9",
                           label, j, run.job_result[j]));
          end else begin
            tb_check_named(status == JOB_HALTED && run.job_result[j][16+ERR_AXI], "job_status",
                           $sformatf("%s: job %0d at or after the failed write has record word 0 %08h, expected status 4 and bit 9",
                                     label, j, run.job_result[j]));
          end
        end else if (j < last - 1) begin
          tb_check_named(status.name() == run.stream.job_status[j], "job_status", $sformatf(
                         "%s: job %0d ahead of the stop has status %s, model %s", label, j,
                         status.name(), run.stream.job_status[j]));
        end else if (j == last - 1) begin
          // A job whose records were pending keeps its own status unless
          // the drain dropped some of its macroblocks, which leaves its
          // picture short in memory
          bit whole;
          whole = 0;
          if (run.stream.pic_frame.exists(j)) begin
            whole = (jobs_nv12_errors(run, run.stream.pic_frame[j], j) == 0);
            if (whole) begin
              bit held;
              held = 0;
              for (int slot = 0; slot < run.slot_count && !held; slot++) begin
                held = (jobs_slot_errors(run, run.stream.pic_frame[j], slot) == 0);
              end
              whole = held;
            end
          end
          tb_check_named(status.name() == run.stream.job_status[j] ||
                         (status == stop_status && !whole), "job_status", $sformatf(
                         "%s: job %0d before the last has status %s with its picture %0s in memory, model %s",
                         label, j, status.name(), whole ? "whole" : "short",
                         run.stream.job_status[j]));
        end else begin
          tb_check_named(status == stop_status || status.name() == run.stream.job_status[j],
                         "job_status", $sformatf("%s: last job %0d has status %s, expected %s or %s",
                                                 label, j, status.name(), stop_status.name(),
                                                 run.stream.job_status[j]));
          tb_check(run.job_result[j][16+ERR_WINDOW] == 0 && run.job_result[j][16+ERR_AXI] == 0 &&
                   run.job_result[j][16+ERR_TIMEOUT] == 0, $sformatf(
                   "%s: last job %0d has error bits %04h", label, j, run.job_result[j][31:16]));
        end
      end

      if (how == "slverr") begin
        tb_check(!u_dram.store.error_write_armed && last >= trigger_job, $sformatf(
                 "%s: the write error armed on the NV12 copy of job %0d was %0s, %0d job records",
                 label, trigger_job, u_dram.store.error_write_armed ? "never taken" : "taken",
                 run.jobs_ended));
        u_dram.store.error_write_armed = 0;
      end

      // Started jobs and DESC_CI
      foreach (jobs_first_read[job]) begin
        tb_check_named(job <= last, "job_start", $sformatf(
                       "%s: job %0d read its access unit at cycle %0d and has no record (%0d job records)",
                       label, job, jobs_first_read[job], run.jobs_ended));
      end
      run.drv.read_reg(CREG_DESC_CI, value);
      tb_check_named(value[15:0] == run.desc_first + 16'(run.jobs_ended), "desc_ci", $sformatf(
                     "%s: DESC_CI %0d after the stop, %0d job records from %0d", label,
                     value[15:0], run.jobs_ended, run.desc_first));
      run.drv.read_reg(CREG_STATUS, value);
      tb_check(value[1:0] == ((how == "disable") ? 2'd0 : CTX_HALTED), $sformatf(
               "%s: STATUS %08h after the stop", label, value));
      // Whether the stop met a job waiting for its record, in testbench
      // cycles
      record_cycle = 0;
      seen         = 0;
      foreach (u_dram.records[i]) begin
        if (u_dram.records[i].ctx == run.ctx && u_dram.records[i].word0[7:0] == REC_TYPE_JOB) begin
          if (seen == trigger_job - 1) record_cycle = u_dram.records[i].aw_time + dram_offset;
          seen++;
        end
      end
      $display("MEASURE %s: stop at cycle %0d, job %0d read its unit at %0d, record of job %0d issued at %0d%s",
               label, stop_cycle, trigger_job, jobs_first_read.exists(trigger_job) ?
               jobs_first_read[trigger_job] : 0, trigger_job - 1, record_cycle,
               (record_cycle > stop_cycle) ? ", after the stop" : "");

      jobs_check_order(run, out_job, label);
      jobs_final_check(label);
      check_contained(label);
    end
  endtask

  // ==========================================================================
  // Budget stop of the next job
  // ==========================================================================

  // The last job of a run of 4x3 P pictures has a budget far below its
  // cycles, so it stops while the record of the job before may be pending.
  // The jobs before keep the model's status and pixels, the last one has
  // status 2 within 100 cycles past its budget, and the order holds.
  task automatic test_jobs_budget();
    hv_stream_run run;
    int           out_job[int];
    int           jobs;
    int unsigned  budget;
    bit           stop;

    if (!$value$plusargs("jobs=%d", jobs)) jobs = 6;
    if (!$value$plusargs("budget=%d", budget)) budget = 400;
    jobs_memory();
    u_dram.record_log   = 1;
    jobs_out_jobs("jobs/p4x3_cavlc", out_job);
    run = make_named(7, "jobs/p4x3_cavlc");
    if (run == null) return;
    run.job_count = jobs;
    run.mode      = EXPECT_ANY;
    for (int j = 0; j < jobs; j++) run.budgets.push_back((j == jobs - 1) ? 64'(budget) : 64'd400_000);
    run.poll_gap   = 60;
    run.slot_count = run.stream.dpb_size + 2;
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    stop = 0;
    fork
      jobs_watch_final(run, stop);
      begin
        run.run();
        repeat (20) @(posedge clk);
        stop = 1;
      end
    join

    tb_check(run.jobs_ended == jobs, $sformatf("budget: %0d of %0d job records", run.jobs_ended,
                                               jobs));
    foreach (run.job_result[j]) begin
      job_status_e status;
      status = job_status_e'(run.job_result[j][11:8]);
      if (j < jobs - 1) begin
        tb_check_named(status.name() == run.stream.job_status[j], "job_status", $sformatf(
                       "budget: job %0d has status %s, model %s", j, status.name(),
                       run.stream.job_status[j]));
      end else begin
        tb_check_named(status == JOB_TIMEOUT && run.job_result[j][16+ERR_TIMEOUT], "job_status",
                       $sformatf("budget: job %0d with a budget of %0d has record word 0 %08h, expected status 2 and bit 7",
                                 j, budget, run.job_result[j]));
      end
    end
    jobs_check_order(run, out_job, "budget");
    jobs_final_check("budget");
    jobs_nv12_check(run, jobs - 1, "budget");
    run.report();
    check_contained("budget");
  endtask

  // ==========================================================================
  // Latency-class job during a pair of jobs
  // ==========================================================================

  // The first job of a latency-class context alone gives its time from the
  // DESC_PI write to its first frame-slot write. Each pass then posts that
  // job a random number of cycles after a job of a normal-class context
  // first reads its access unit. The job must reach its first frame-slot
  // write within one row of the preempted 4x3 stream plus 3,000 cycles more
  // than alone.
  task automatic test_jobs_latency();
    hv_stream_run    lone;
    longint unsigned alone_time;
    longint unsigned row_time;
    longint unsigned worst;
    int              passes;
    int              span;
    int              bad;

    if (!$value$plusargs("passes=%d", passes)) passes = 3;
    if (!$value$plusargs("span=%d", span)) span = 1500;
    jobs_memory();

    // Alone
    lone = make_named(12, "jobs/p3x2_cabac");
    if (lone == null) return;
    lone.job_count = 1;
    lone.latency   = 1;
    lone.setup(model.map());
    jobs_latency_ctx = lone.ctx;
    jobs_clear_monitors();
    regs.write(REG_CTRL, 32'h1);
    lone.run();
    alone_time = jobs_first_slot_write - lone.doorbell_cycle;
    $display("MEASURE job latency: alone %0d cycles from the doorbell to the first frame-slot write",
             alone_time);

    bad   = 0;
    worst = 0;
    for (int pass = 0; pass < passes; pass++) begin
      hv_stream_run    normal;
      hv_stream_run    urgent;
      int              trigger_job;
      int              delay;
      longint unsigned taken;
      longint unsigned bound;
      bit              stop;

      order_reset();
      jobs_memory();
      trigger_job = 2 + $urandom_range(0, 5);
      delay       = $urandom_range(0, span);
      normal = make_named(6, "jobs/p4x3_cavlc");
      urgent = make_named(12, "jobs/p3x2_cabac");
      if (normal == null || urgent == null) return;
      order_spread_units(normal.stream);
      u_dram.record_log = 1;
      normal.poll_gap  = 60;
      urgent.job_count = 1;
      urgent.latency   = 1;
      normal.slot_count = normal.stream.dpb_size + 2;
      normal.setup(model.map());
      urgent.setup(model.map());
      jobs_unit_spacing = 64'(normal.stream.au_offset[1]);
      jobs_watch_ctx    = normal.ctx;
      jobs_latency_ctx  = urgent.ctx;
      jobs_clear_monitors();
      regs.write(REG_CTRL, 32'h1);
      fork
        normal.run();
        begin
          while (!jobs_first_read.exists(trigger_job) && !normal.done) @(posedge clk);
          repeat (delay) @(posedge clk);
          urgent.run();
        end
      join

      // One row of the preempted stream, from its charged cycles a macroblock
      row_time = 0;
      if (normal.mbs_total != 0) begin
        row_time = (normal.charged_total * 64'(normal.stream.width_mbs) + normal.mbs_total - 1) /
                   normal.mbs_total;
      end
      taken = jobs_first_slot_write - urgent.doorbell_cycle;
      bound = alone_time + row_time + 64'd3000;
      if (taken > worst) worst = taken;
      $display("MEASURE job latency pass %0d: posted %0d cycles after the first read of job %0d, %0d cycles to the first frame-slot write, bound %0d (row %0d)",
               pass, delay, trigger_job, taken, bound, row_time);
      if (jobs_first_slot_write == 0 || taken > bound) bad++;
      tb_check_named(jobs_first_slot_write != 0 && taken <= bound, "start_bound", $sformatf(
                     "latency pass %0d: %0d cycles from the doorbell to the first frame-slot write, bound %0d",
                     pass, taken, bound));
      jobs_pair_count(normal, $sformatf("latency pass %0d", pass));
      normal.report();
      urgent.report();
      check_contained($sformatf("latency pass %0d", pass));
    end
    jobs_latency_ctx = -1;
    $display("MEASURE job latency: worst %0d cycles over %0d passes, %0d beyond the bound", worst,
             passes, bad);
  endtask

  task automatic run_jobs_test(string name, output bit found);
    found = 1;
    case (name)
      "jobs_shares":  test_jobs_shares();
      "jobs_order":   test_jobs_order();
      "jobs_drain":   test_jobs_drain();
      "jobs_budget":  test_jobs_budget();
      "jobs_latency": test_jobs_latency();
      default:        found = 0;
    endcase
  endtask
