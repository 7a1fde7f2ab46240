// ============================================================================
// tb_top_order.svh : write-out, record order and drain timing tests
// ============================================================================

  // ==========================================================================
  // Port timing and passes
  // ==========================================================================

  // DRAM-model cycle of the last AXI4-Lite write data handshake. The signals
  // are stable at the falling edge, and the handshake completes at the next
  // rising edge, one DRAM-model cycle later.
  longint unsigned order_write_cycle = 0;

  always @(negedge clk) begin
    if (axil.wvalid === 1'b1 && axil.wready === 1'b1) order_write_cycle = u_dram.cycle + 1;
  end

  localparam int ORDER_JOBS = 8;

  typedef struct {
    longint unsigned doorbell;
    longint unsigned stop;
    int              records;
    longint unsigned job_record[ORDER_JOBS];
    longint unsigned job_read[ORDER_JOBS];
  } order_times_t;

  // Fresh block, DRAM and register model for the next pass of a sweep
  task automatic order_reset();
    @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    model.reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      u_dram.store.clear_windows(c);
      ctx_drv[c] = new(c, regs, u_dram.store);
    end
    u_dram.store.beats.delete();
    u_dram.store.log.delete();
    u_dram.records.delete();
    u_dram.error_responses = 0;
    repeat (4) @(posedge clk);
  endtask

  // Same timing in every pass: fixed latency, no gaps, oldest burst first
  // and a register bus without random delay
  function automatic void order_fixed_memory(int unsigned latency);
    u_dram.fixed_latency = 1;
    u_dram.oldest_first  = 1;
    u_dram.mean_latency  = latency;
    u_dram.ready_percent = 100;
    u_dram.gap_percent   = 0;
    u_dram.record_log    = 1;
    u_dram.store.log_enable = 1;
    bus.max_delay = 0;
  endfunction

  // Port times of a pass: job record writes of the context and the first
  // bitstream read inside each access unit
  function automatic order_times_t order_port_times(hv_stream_run run, order_times_t times);
    times.records = 0;
    for (int job = 0; job < ORDER_JOBS; job++) begin
      times.job_record[job] = 0;
      times.job_read[job]   = 0;
    end
    foreach (u_dram.records[i]) begin
      if (u_dram.records[i].ctx == run.ctx && u_dram.records[i].word0[7:0] == REC_TYPE_JOB &&
          times.records < ORDER_JOBS) begin
        times.job_record[times.records] = u_dram.records[i].aw_time;
        times.records++;
      end
    end
    for (int job = 0; job < run.job_count && job < ORDER_JOBS; job++) begin
      longint unsigned first;
      longint unsigned au_base;
      first   = 0;
      au_base = run.drv.win_base[WIN_BITSTREAM] + run.stream.au_offset[job];
      foreach (u_dram.store.log[i]) begin
        dram_access_t entry;
        entry = u_dram.store.log[i];
        if (!entry.write && longint'(entry.addr) + 16 * entry.beats > au_base &&
            longint'(entry.addr) < au_base + run.stream.au_length[job]) begin
          if (first == 0 || entry.issue_time < first) first = entry.issue_time;
        end
      end
      times.job_read[job] = first;
    end
    return times;
  endfunction

  // Access units placed a 4 KB page or more apart, so that the bitstream
  // reads of one unit never touch the next and name the job that made them
  function automatic void order_spread_units(hv_stream stream);
    byte unsigned    data[$];
    longint unsigned spacing;
    spacing = 0;
    foreach (stream.au_length[u]) if (stream.au_length[u] > spacing) spacing = stream.au_length[u];
    spacing = ((spacing + 4095) / 4096) * 4096 + 4096;
    foreach (stream.au_offset[u]) begin
      while (data.size() < spacing * u) data.push_back(8'h00);
      for (int unsigned i = 0; i < stream.au_length[u]; i++) begin
        data.push_back(stream.data[stream.au_offset[u]+i]);
      end
    end
    foreach (stream.au_offset[u]) stream.au_offset[u] = int'(spacing) * u;
    stream.data = data;
  endfunction

  // Cycles from the call of a register write to its data handshake
  task automatic order_write_latency(output longint unsigned latency);
    longint unsigned start;
    logic [31:0] value;
    regs.read(REG_SWITCH_N, value);
    start = u_dram.cycle;
    regs.write(REG_SWITCH_N, value);
    latency = order_write_cycle - start;
  endtask

  task automatic order_wait_until(longint unsigned dram_cycle);
    while (u_dram.cycle + 1 < dram_cycle) @(posedge clk);
  endtask

  // Job record of job index seen at the port, or all jobs ended
  task automatic order_wait_records(hv_stream_run run, int count, longint unsigned limit);
    longint unsigned start;
    int              seen;
    start = u_dram.cycle;
    seen  = 0;
    while (seen < count && u_dram.cycle - start < limit) begin
      repeat (20) @(posedge clk);
      seen = 0;
      foreach (u_dram.records[i]) begin
        if (u_dram.records[i].ctx == run.ctx && u_dram.records[i].word0[7:0] == REC_TYPE_JOB &&
            u_dram.records[i].done_time != 0) begin
          seen++;
        end
      end
    end
  endtask

  // Reads STATUS back to back until the context is idle or halted
  task automatic order_wait_stopped(int ctx, int polls, output logic [31:0] status);
    status = 32'h1;
    for (int i = 0; i < polls; i++) begin
      ctx_drv[ctx].read_reg(CREG_STATUS, status);
      if (status[1:0] == CTX_IDLE || status[1:0] == CTX_HALTED) break;
      repeat (10) @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Records against the port
  // ==========================================================================

  // Every record that COMP_PI counts was written in this pass and answered
  // before the read of COMP_PI that counted it (Interface Specification,
  // section 4.5). The ring is filled with a marker first, so a stale entry
  // cannot pass for a record.
  function automatic void order_mark_ring(hv_ctx_driver drv);
    for (int i = 0; i < (1 << drv.comp_log2); i++) begin
      for (int w = 0; w < 8; w++) begin
        u_dram.store.write_word(AXI_ADDR_W'(drv.comp_addr(16'(i)) + 4 * w), 32'hDEAD_0000 | 32'(i));
      end
    end
  endfunction

  task automatic order_collect(hv_ctx_driver drv, string label, ref rec_words_t taken[$]);
    int unsigned     count;
    logic     [15:0] first;
    longint unsigned counted;
    first = drv.comp_ci;
    drv.collect(count);
    counted = u_dram.cycle;
    for (int unsigned k = 0; k < count; k++) begin
      logic     [15:0] index;
      rec_words_t      words;
      longint unsigned answered;
      longint unsigned addr;
      index    = first + 16'(k);
      words    = drv.records.pop_front();
      addr     = drv.comp_addr(index);
      answered = 0;
      foreach (u_dram.records[i]) begin
        if (longint'(u_dram.records[i].addr) == addr && u_dram.records[i].done_time != 0) begin
          answered = u_dram.records[i].done_time;
        end
      end
      tb_check(answered != 0 && answered <= counted, $sformatf(
               "context %0d %s: COMP_PI counts record %0d (word 0 %08h), whose write %s", drv.ctx,
               label, index, words[0], (answered == 0) ? "was never answered at the port" :
               $sformatf("was answered at cycle %0d, after COMP_PI was read at %0d", answered,
                         counted)));
      tb_check(words[0][7:0] inside {REC_TYPE_JOB, REC_TYPE_OUTPUT}, $sformatf(
               "context %0d %s: ring entry %0d holds %08h, not a record", drv.ctx, label, index,
               words[0]));
      taken.push_back(words);
    end
  endtask

  // A frame slot holds its picture from the decode until software releases
  // it after the output record, so every write of the context into that
  // slot between the job record of the picture's job and its output record
  // is a write of the picture issued after its job record (Interface
  // Specification, section 4.5)
  function automatic void order_check_late_writes(hv_stream_run run);
    longint unsigned job_written[$];
    longint unsigned output_written[$];
    int              pics[$];
    int              reported;
    foreach (u_dram.records[i]) begin
      if (u_dram.records[i].ctx != run.ctx) continue;
      if (u_dram.records[i].word0[7:0] == REC_TYPE_JOB) begin
        job_written.push_back(u_dram.records[i].aw_time);
      end else if (u_dram.records[i].word0[7:0] == REC_TYPE_OUTPUT) begin
        output_written.push_back(u_dram.records[i].aw_time);
      end
    end

    // Output order of the model
    foreach (run.stream.pic_job[pic]) begin
      if (run.stream.pic_job[pic] < run.job_count && run.stream.pic_frame.exists(pic)) begin
        pics.push_back(pic);
      end
    end
    pics.sort() with (run.stream.pic_frame[item]);

    reported = 0;
    for (int k = 0; k < pics.size() && k < output_written.size() && k < run.output_slot.size();
         k++) begin
      int job;
      int slot;
      job  = run.stream.pic_job[pics[k]];
      slot = run.output_slot[k];
      if (job >= job_written.size()) continue;
      foreach (u_dram.store.log[i]) begin
        dram_access_t entry;
        entry = u_dram.store.log[i];
        if (!entry.write || u_dram.store.slot_of(run.ctx, entry.addr) != slot) continue;
        if (entry.issue_time > job_written[job] && entry.issue_time < output_written[k]) begin
          reported++;
          if (reported <= 4) begin
            tb_fail($sformatf(
                    "context %0d %s: write at 0x%010h into slot %0d issued at cycle %0d, after the job record of job %0d (cycle %0d) and before its output record (cycle %0d)",
                    run.ctx, run.stream.name, entry.addr, slot, entry.issue_time, job,
                    job_written[job], output_written[k]));
          end
        end
      end
    end
    tb_check(reported == 0, $sformatf("context %0d %s: %0d picture writes after their job record",
                                      run.ctx, run.stream.name, reported));
  endfunction

  // Checks common to a stopped pass: ring, status, ERROR bit 9 and DESC_CI
  task automatic order_check_stopped(hv_stream_run run, bit halted, string label,
                                     ref rec_words_t taken[$]);
    logic [31:0] status;
    logic [31:0] value;
    int          job_records;
    order_wait_stopped(run.ctx, 2000, status);
    tb_check(status[1:0] == (halted ? CTX_HALTED : CTX_IDLE), $sformatf(
             "context %0d %s: STATUS %08h, expected state %0d", run.ctx, label, status,
             halted ? CTX_HALTED : CTX_IDLE));
    repeat (200) @(posedge clk);
    order_collect(run.drv, label, taken);

    job_records = 0;
    foreach (taken[i]) begin
      if (taken[i][0][7:0] != REC_TYPE_JOB) continue;
      tb_check(taken[i][1] == run.job_tag(job_records) && taken[i][6][15:0] == 16'(job_records),
               $sformatf("context %0d %s: job record %0d has tag %08h and index %0d", run.ctx,
                         label, job_records, taken[i][1], taken[i][6][15:0]));
      if (u_dram.error_responses == 0) begin
        tb_check(!taken[i][0][16+ERR_AXI], $sformatf(
                 "context %0d %s: job record %0d has ERROR bit 9 (%04h) with every response OKAY",
                 run.ctx, label, job_records, taken[i][0][31:16]));
      end
      job_records++;
    end
    tb_check(job_records != 0, $sformatf("context %0d %s: no job record for the running job",
                                         run.ctx, label));
    run.drv.read_reg(CREG_ERROR, value);
    if (u_dram.error_responses == 0) begin
      tb_check(!value[ERR_AXI], $sformatf(
               "context %0d %s: ERROR %08h has bit 9 with every response OKAY", run.ctx, label,
               value));
    end

    // Jobs not started keep DESC_CI at the first of them
    run.drv.read_reg(CREG_DESC_CI, value);
    tb_check(value[15:0] == 16'(job_records), $sformatf(
             "context %0d %s: DESC_CI %0d with %0d job records", run.ctx, label, value[15:0],
             job_records));
  endtask

  // ==========================================================================
  // Deblocking write-out with late write responses
  // ==========================================================================

  // Four contexts of small P pictures at a switch point every macroblock,
  // every write response 600 cycles late and no NV12 copy, so the row-end
  // write-outs wait on the memory unit while other contexts pass through D
  task automatic test_order_writeout();
    string        names [4] = '{"order/p3x2", "order/p2x1", "order/p3x2", "order/p2x1"};
    int           ctx   [4] = '{8, 15, 23, 2};
    hv_stream_run runs  [$];
    int unsigned  write_delay;
    int unsigned  switch_n;
    int unsigned  quantum;
    if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 600;
    if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = 1;
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 16;
    u_dram.write_delay      = write_delay;
    u_dram.record_log       = 1;
    u_dram.store.log_enable = 1;
    regs.write(REG_SWITCH_N, 32'(switch_n));
    regs.write(REG_QUANTUM, 32'(quantum));
    for (int i = 0; i < 4; i++) begin
      hv_stream_run run;
      run = make_named(ctx[i], names[i]);
      if (run == null) return;
      run.nv12_enable = $test$plusargs("nv12");
      run.poll_gap    = 100;
      runs.push_back(run);
    end
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    foreach (runs[i]) begin
      tb_check(runs[i].jobs_ended == runs[i].job_count && runs[i].mismatches == 0, $sformatf(
               "context %0d %s: %0d of %0d jobs ended, %0d pictures differ", runs[i].ctx,
               runs[i].stream.name, runs[i].jobs_ended, runs[i].job_count, runs[i].mismatches));
    end
    tb_check(u_dram.store.violations == 0, "a burst left the windows of its context");
    foreach (runs[i]) order_check_late_writes(runs[i]);
    report_all(runs);
  endtask

  // ==========================================================================
  // Records and references behind slow reference reads
  // ==========================================================================

  // Context 5 decodes a 2x2 P picture whose reference reads are answered
  // 4,000 cycles late. Context 9 posts its 1x1 pictures once the IDR job of
  // context 5 has ended, so they pass E while context 5 waits in R. Pixels
  // are compared when each output record is read.
  task automatic test_order_records();
    hv_stream_run slow;
    hv_stream_run fast;
    hv_stream_run runs [$];
    int unsigned  switch_n;
    int unsigned  read_delay;
    if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = 1;
    if (!$value$plusargs("read_delay=%d", read_delay)) read_delay = 4000;
    slow = make_named(5, "order/p2x2");
    fast = make_named(9, "order/p1x1");
    if (slow == null || fast == null) return;
    u_dram.mean_latency     = 40;
    u_dram.record_log       = 1;
    u_dram.store.log_enable = 1;
    regs.write(REG_SWITCH_N, 32'(switch_n));
    regs.write(REG_QUANTUM, 32'd64);
    slow.poll_gap = 40;
    fast.poll_gap = 40;
    runs = '{slow, fast};
    foreach (runs[i]) runs[i].setup(model.map());
    u_dram.add_slow_reads(slow.drv.win_base[WIN_FRAME], slow.drv.win_size[WIN_FRAME],
                          read_delay);
    regs.write(REG_CTRL, 32'h1);
    fork
      slow.run();
      begin
        while (slow.jobs_ended < 1 && !slow.done) @(posedge clk);
        fast.run();
      end
    join
    foreach (runs[i]) begin
      tb_check(runs[i].jobs_ended == runs[i].job_count && runs[i].mismatches == 0, $sformatf(
               "context %0d %s: %0d of %0d jobs ended, %0d pictures differ", runs[i].ctx,
               runs[i].stream.name, runs[i].jobs_ended, runs[i].job_count, runs[i].mismatches));
    end
    foreach (runs[i]) order_check_late_writes(runs[i]);
    u_dram.slow_reads.delete();
    report_all(runs);
  endtask

  // ==========================================================================
  // Stops timed against the record write
  // ==========================================================================

  // One pass of a timed stop. A reference pass (stop_at 0) runs every job
  // without register traffic between the doorbell and the job records. With
  // stop_at set, CTRL is written so that its data handshake falls at that
  // DRAM-model cycle.
  task automatic order_timed_pass(string name, int ctx, int jobs, longint unsigned stop_at,
                                  string how, output hv_stream_run run,
                                  output order_times_t times);
    longint unsigned latency;
    order_reset();
    run = make_named(ctx, name);
    if (run == null) return;
    run.job_count  = jobs;
    run.slot_count = run.stream.dpb_size + 1 + jobs;
    order_spread_units(run.stream);
    run.setup(model.map());
    order_mark_ring(run.drv);
    order_write_latency(latency);
    regs.write(REG_CTRL, 32'h1);
    run.post_more();
    times.doorbell = order_write_cycle;
    times.stop     = 0;
    if (stop_at != 0) begin
      order_wait_until(times.doorbell + stop_at - latency);
      if (how == "disable") run.drv.disable_ctx();
      else run.drv.halt();
      times.stop = order_write_cycle - times.doorbell;
      if (how == "disable") model.drained(ctx, 1'b0);
    end else begin
      order_wait_records(run, jobs, 64'd400_000);
    end
    times = order_port_times(run, times);
  endtask

  function automatic string order_times_text(order_times_t times);
    string text;
    text = "";
    for (int i = 0; i < times.records; i++) begin
      text = {text, $sformatf(" record %0d at %0d", i, times.job_record[i] - times.doorbell)};
    end
    for (int i = 0; i < ORDER_JOBS; i++) begin
      if (times.job_read[i] != 0) begin
        text = {text, $sformatf(" job %0d read at %0d", i, times.job_read[i] - times.doorbell)};
      end
    end
    return text;
  endfunction

  // A disable or halt a few cycles before the first job record's write
  // (+how=disable or halt), or an SLVERR on the job's last NV12 write
  // (+how=slverr). Stream order/p1x1, three jobs, memory at 40 cycles.
  task automatic test_order_record_stop();
    string           how;
    int              lead_max;
    int              lead_min;
    hv_stream_run    run;
    order_times_t    base_times;
    order_times_t    times;
    longint unsigned record_at;
    if (!$value$plusargs("how=%s", how)) how = "disable";
    if (!$value$plusargs("lead_max=%d", lead_max)) lead_max = 24;
    if (!$value$plusargs("lead_min=%d", lead_min)) lead_min = 0;
    order_fixed_memory(40);

    order_timed_pass("order/p1x1", 6, 3, 0, how, run, base_times);
    if (run == null) return;
    tb_note($sformatf("reference pass:%s", order_times_text(base_times)));
    if (base_times.records != 3) begin
      tb_fail($sformatf("reference pass wrote %0d job records, expected 3",
                        base_times.records));
      return;
    end
    record_at = base_times.job_record[0] - base_times.doorbell;

    if (how == "slverr") begin
      rec_words_t      taken[$];
      longint unsigned chroma_row;
      order_reset();
      run = make_named(6, "order/p1x1");
      run.job_count  = 3;
      run.slot_count = run.stream.dpb_size + 4;
      order_spread_units(run.stream);
      run.setup(model.map());
      order_mark_ring(run.drv);

      // Last chroma row of the NV12 copy of job 0, answered 400 cycles
      // after the other writes of the job
      chroma_row = run.nv12_addr(0) + longint'(run.nv12_stride) * run.stream.crop_h +
                   longint'(run.nv12_stride) * (run.stream.crop_h / 2 - 1);
      u_dram.store.arm_write_error(chroma_row, run.nv12_stride);
      u_dram.error_write_delay = 400;
      regs.write(REG_CTRL, 32'h1);
      run.post_more();
      order_check_stopped(run, 1'b1, "SLVERR on the last NV12 row", taken);
      tb_check(u_dram.store.error_write_time != 0, "the armed NV12 write was never issued");
      tb_check(taken.size() != 0 && taken[taken.size()-1][0][11:8] == JOB_HALTED &&
               taken[taken.size()-1][0][16+ERR_AXI], $sformatf(
               "context 6: last record %08h after the SLVERR, expected a job record of status 4 with ERROR bit 9",
               (taken.size() != 0) ? taken[taken.size()-1][0] : 32'h0));
      u_dram.error_write_delay = 0;
      return;
    end

    for (int lead = lead_max; lead >= lead_min; lead--) begin
      rec_words_t taken[$];
      string      label;
      order_timed_pass("order/p1x1", 6, 3, record_at - lead, how, run, times);
      label = $sformatf("%s %0d cycles before the record write (handshake at %0d)", how,
                        lead, times.stop);
      order_check_stopped(run, how == "halt", label, taken);
      foreach (taken[i]) begin
        if (taken[i][0][7:0] == REC_TYPE_JOB) begin
          tb_check(taken[i][0][11:8] == JOB_OK ||
                   taken[i][0][11:8] == ((how == "halt") ? JOB_HALTED : JOB_ABORTED),
                   $sformatf("context 6 %s: job record %08h, expected status 0 or %0d", label,
                             taken[i][0], (how == "halt") ? JOB_HALTED : JOB_ABORTED));
        end
      end
      times = order_port_times(run, times);
      tb_note($sformatf("%s:%s, %0d records", label, order_times_text(times), taken.size()));
    end
  endtask

  // A disable or halt 20 to 900 cycles before the job record of a 4x3
  // picture, after E has parsed it. A job record of status 0 or 1 needs
  // every macroblock of its slot written.
  task automatic test_order_late_stop();
    string           how;
    int              lead_max;
    int              lead_min;
    int              step;
    hv_stream_run    run;
    order_times_t    base_times;
    order_times_t    times;
    longint unsigned record_at;
    if (!$value$plusargs("how=%s", how)) how = "disable";
    if (!$value$plusargs("lead_max=%d", lead_max)) lead_max = 900;
    if (!$value$plusargs("lead_min=%d", lead_min)) lead_min = 20;
    if (!$value$plusargs("step=%d", step)) step = 40;
    order_fixed_memory(40);

    order_timed_pass("order/p4x3", 7, 2, 0, how, run, base_times);
    if (run == null) return;
    tb_note($sformatf("reference pass:%s", order_times_text(base_times)));
    if (base_times.records != 2) begin
      tb_fail($sformatf("reference pass wrote %0d job records, expected 2",
                        base_times.records));
      return;
    end
    record_at = base_times.job_record[1] - base_times.doorbell;

    for (int lead = lead_max; lead >= lead_min; lead -= step) begin
      rec_words_t taken[$];
      string      label;
      int         slot;
      int         status;
      order_timed_pass("order/p4x3", 7, 2, record_at - lead, how, run, times);
      label = $sformatf("%s %0d cycles before the job 1 record (handshake at %0d)", how, lead,
                        times.stop);
      order_check_stopped(run, how == "halt", label, taken);
      slot   = -1;
      status = -1;
      foreach (taken[i]) begin
        if (taken[i][0][7:0] == REC_TYPE_OUTPUT && taken[i][4] == run.job_tag(1)) begin
          slot = int'(taken[i][0][12:8]);
        end
        if (taken[i][0][7:0] == REC_TYPE_JOB && taken[i][1] == run.job_tag(1)) begin
          status = int'(taken[i][0][11:8]);
        end
      end
      if (status == JOB_OK || status == JOB_CONCEALED) begin
        int errors;
        tb_check(slot >= 0, $sformatf("context 7 %s: job 1 ended with status %0d and no output record",
                                      label, status));
        if (slot >= 0) begin
          errors = run.compare_picture(run.stream.pic_frame[1], slot, 1, label);
          tb_check(errors == 0, $sformatf(
                   "context 7 %s: job record status %0d, but %0d samples of slot %0d differ from the model",
                   label, status, errors, slot));
        end
      end else if (status >= 0) begin
        tb_check(status == ((how == "halt") ? JOB_HALTED : JOB_ABORTED), $sformatf(
                 "context 7 %s: job 1 status %0d", label, status));
      end
      tb_note($sformatf("%s: job 1 status %0d, slot %0d", label, status, slot));
    end
  endtask

  // ==========================================================================
  // Stops between jobs
  // ==========================================================================

  // Three 1x1 jobs at a fixed 150 cycles. The stop falls at +from to +to
  // cycles after the first job record's write (+anchor=record) or before
  // the second job's first bitstream read (+anchor=read). A job counts as
  // started once a read of its access unit has been issued before the stop.
  task automatic test_order_between();
    string           how;
    string           anchor;
    int              from;
    int              to;
    int              step;
    hv_stream_run    run;
    order_times_t    base_times;
    order_times_t    times;
    longint unsigned anchor_at;
    if (!$value$plusargs("how=%s", how)) how = "disable";
    if (!$value$plusargs("anchor=%s", anchor)) anchor = "record";
    if (!$value$plusargs("from=%d", from)) from = 150;
    if (!$value$plusargs("to=%d", to)) to = 360;
    if (!$value$plusargs("step=%d", step)) step = 15;
    order_fixed_memory(150);

    order_timed_pass("order/p1x1", 10, 3, 0, how, run, base_times);
    if (run == null) return;
    tb_note($sformatf("reference pass:%s", order_times_text(base_times)));
    if (base_times.records != 3 || base_times.job_read[1] == 0) begin
      tb_fail("reference pass did not decode its three jobs");
      return;
    end
    anchor_at = (anchor == "read") ? base_times.job_read[1] - base_times.doorbell :
                                     base_times.job_record[0] - base_times.doorbell;

    for (int offset = from; offset <= to; offset += step) begin
      rec_words_t      taken[$];
      string           label;
      longint unsigned stop;
      int              started;
      int              job_records;
      stop = (anchor == "read") ? anchor_at - offset : anchor_at + offset;
      order_timed_pass("order/p1x1", 10, 3, stop, how, run, times);
      if (anchor == "read") begin
        label = $sformatf("%s %0d cycles before the second job's first read (handshake at %0d)",
                          how, offset, times.stop);
      end else begin
        label = $sformatf("%s %0d cycles after the first job record (handshake at %0d)", how,
                          offset, times.stop);
      end
      order_check_stopped(run, how == "halt", label, taken);
      times = order_port_times(run, times);
      tb_note($sformatf("%s:%s, %0d records", label, order_times_text(times), taken.size()));

      // No access unit read, record or DESC_CI move for a job not started
      started = 0;
      for (int job = 0; job < 3; job++) begin
        if (times.job_read[job] != 0 && times.job_read[job] < times.doorbell + times.stop) begin
          started = job + 1;
        end
      end
      for (int job = started; job < 3; job++) begin
        tb_check_named(times.job_read[job] == 0, "job_start", $sformatf(
                 "context 10 %s: job %0d started after the stop, its access unit read at %0d",
                 label, job, times.job_read[job] - times.doorbell));
      end
      job_records = 0;
      foreach (taken[i]) if (taken[i][0][7:0] == REC_TYPE_JOB) job_records++;
      tb_check_named(job_records <= started, "job_start", $sformatf(
               "context 10 %s: %0d job records for %0d jobs started before the stop", label,
               job_records, started));
      run.drv.check_reg(CREG_ERROR, label);
    end
  endtask

  // Four jobs of small pictures posted together, reads and writes answered 200 to 600
  // cycles after their address, and a disable at a random moment. Once
  // STATUS reads idle, no transaction of the context is outstanding at the
  // port or issued later.
  task automatic test_order_idle();
    int    passes;
    string name;
    if (!$value$plusargs("passes=%d", passes)) passes = 16;
    if (!$value$plusargs("stream=%s", name)) name = "order/p3x2";
    for (int pass = 0; pass < passes; pass++) begin
      hv_stream_run    run;
      rec_words_t      taken[$];
      logic     [31:0] status;
      longint unsigned idle_at;
      int unsigned     delay;
      int unsigned     left;
      string           label;
      order_reset();
      u_dram.mean_latency  = 400;
      u_dram.ready_percent = 70;
      u_dram.gap_percent   = 20;
      u_dram.record_log    = 1;
      run = make_named(12, name);
      if (run == null) return;
      run.job_count  = 4;
      run.slot_count = run.stream.dpb_size + 5;
      run.setup(model.map());
      order_mark_ring(run.drv);
      regs.write(REG_CTRL, 32'h1);
      run.post_more();
      delay = 500 + $urandom % 12_000;
      label = $sformatf("pass %0d, disable %0d cycles after the doorbell", pass, delay);
      repeat (delay) @(posedge clk);
      run.drv.disable_ctx();
      model.drained(12, 1'b0);

      status = 32'h1;
      left   = 0;
      for (int i = 0; i < 4000; i++) begin
        run.drv.read_reg(CREG_STATUS, status);
        if (status[1:0] == CTX_IDLE || status[1:0] == CTX_HALTED) begin
          left    = u_dram.outstanding(12);
          idle_at = u_dram.cycle;
          break;
        end
      end
      tb_check(status[1:0] == CTX_IDLE, $sformatf("context 12 %s: STATUS %08h", label, status));
      tb_check(left == 0, $sformatf(
               "context 12 %s: STATUS %08h at cycle %0d with %0d of its transactions outstanding at the port",
               label, status, idle_at, left));
      repeat (3000) @(posedge clk);
      tb_check(u_dram.last_issue[12] <= idle_at, $sformatf(
               "context 12 %s: a burst issued at cycle %0d, after STATUS read idle at %0d", label,
               u_dram.last_issue[12], idle_at));
      order_collect(run.drv, label, taken);
      tb_note($sformatf("context 12 %s: idle at %0d, %0d records", label, idle_at, taken.size()));
    end
  endtask

  // ==========================================================================
  // Reads and writes of the same bytes
  // ==========================================================================

  // A P stream with concealment, three slices a picture and 4 macroblocks a
  // row, with the read address channel rarely ready, so reads wait in the
  // memory unit while writes of the same state pass them
  task automatic test_order_overtake();
    hv_stream_run run;
    string        name;
    int           percent;
    if (!$value$plusargs("stream=%s", name)) name = "order/p4x3_errors";
    if (!$value$plusargs("read_ready=%d", percent)) percent = 10;
    u_dram.read_ready_percent = percent;
    u_dram.record_log         = 1;
    u_dram.store.log_enable   = 1;
    run = make_named(3, name);
    if (run == null) return;
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run.run();
    order_check_late_writes(run);
    tb_check(run.jobs_ended == run.job_count && run.mismatches == 0, $sformatf(
             "context 3 %s: %0d of %0d jobs ended, %0d pictures differ", name, run.jobs_ended,
             run.job_count, run.mismatches));
    u_dram.read_ready_percent = -1;
    run.report();
  endtask

  task automatic run_order_test(string name, output bit found);
    found = 1;
    case (name)
      "order_writeout":    test_order_writeout();
      "order_records":     test_order_records();
      "order_record_stop": test_order_record_stop();
      "order_late_stop":   test_order_late_stop();
      "order_between":     test_order_between();
      "order_idle":        test_order_idle();
      "order_overtake":    test_order_overtake();
      default:             found = 0;
    endcase
  endtask
