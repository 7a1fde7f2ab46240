// ============================================================================
// tb_sched_tests.svh : test bodies of the hv_sched bench
// ============================================================================

localparam int unsigned WIDE_ROW = 120;
localparam int unsigned MB_CYCLES = 300;

// ============================================================================
// Background work
// ============================================================================

bit                        feeder_on = 0;
logic        [NUM_CTX-1:0] feeder_mask;
int unsigned               feeder_mbs = 1200;

task automatic feeder();
  forever begin
    if (feeder_on) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (feeder_mask[c]) keep_backlogged(c, feeder_mbs, 3);
      end
    end
    run_cycles(10000);
  end
endtask

// Longest time a watched context waits between its release and its next grant
int              watch_ctx = -1;
longint unsigned watch_release = 0;
longint unsigned watch_longest = 0;
longint unsigned watch_grants = 0;

always @(posedge clk) begin
  if (rst_n && watch_ctx >= 0) begin
    if (grant_valid && grant_ready && int'(grant.ctx) == watch_ctx) begin
      if (watch_release != 0 && now - watch_release > watch_longest) begin
        watch_longest = now - watch_release;
      end
      watch_grants++;
      watch_release = 0;
    end
    if (switched && u_estage.ctx == watch_ctx) watch_release = now;
  end
end

task automatic start_background(logic [NUM_CTX-1:0] mask, int unsigned mbs);
  feeder_mask   = mask;
  feeder_mbs    = mbs;
  consumer_mask = '1;
  feeder_on     = 1;
  consumer_on   = 1;
  for (int c = 0; c < NUM_CTX; c++) if (mask[c]) keep_backlogged(c, mbs, 3);
endtask

// ============================================================================
// Registers: reset values, read-back, configuration rules
// ============================================================================

task automatic test_config();
  hv_ctx_driver        drv;
  logic         [31:0] first;
  logic         [31:0] second;
  bit                  ok;

  // Reset values, global page first
  regs.check(REG_ID, "ID");
  regs.check(REG_CTRL, "CTRL reset");
  regs.check(REG_SWITCH_N, "SWITCH_N reset");
  regs.check(REG_QUANTUM, "QUANTUM reset");
  regs.check(REG_DRAM_MAP, "DRAM_MAP reset");
  regs.check(REG_IRQ_ENABLE, "IRQ_ENABLE reset");
  regs.check(REG_CTX_IDLE, "CTX_IDLE reset");
  regs.check(16'h0028, "unmapped global");
  regs.check(16'h03FC, "unmapped global top");
  regs.check(16'h2400, "past the last context page");

  drv = ctx_drv[4];
  foreach (drv.win_base[w]) begin
    drv.check_reg(CREG_WIN_BASE0 + 8'(8 * w), "WIN_BASE reset");
    drv.check_reg(CREG_WIN_SIZE0 + 8'(8 * w), "WIN_SIZE reset");
  end
  drv.check_reg(CREG_CTRL, "CTRL reset");
  drv.check_reg(CREG_STATUS, "STATUS reset");
  drv.check_reg(CREG_ERROR, "ERROR reset");
  drv.check_reg(CREG_SCHED, "SCHED reset");
  drv.check_reg(CREG_DESC_PI, "DESC_PI reset");
  drv.check_reg(CREG_COMP_CI, "COMP_CI reset");
  drv.check_reg(CREG_RINGS, "RINGS reset");
  drv.check_reg(CREG_SLOTS, "SLOTS reset");
  drv.check_reg(CREG_SLOT_STRIDE, "SLOT_STRIDE reset");
  drv.check_reg(8'h34, "unmapped context");
  drv.check_reg(8'h98, "unmapped context");

  // Read-back of every configuration register, with random values
  for (int round = 0; round < 4; round++) begin
    drv.write_reg(CREG_SCHED, $urandom);
    drv.write_reg(CREG_RINGS, $urandom);
    drv.write_reg(CREG_SLOTS, $urandom % 33);
    drv.write_reg(CREG_SLOT_STRIDE, $urandom);
    for (int w = 0; w < NUM_WIN; w++) begin
      drv.write_reg(CREG_WIN_BASE0 + 8'(8 * w), $urandom);
      drv.write_reg(CREG_WIN_SIZE0 + 8'(8 * w), $urandom);
    end
    drv.write_reg(CREG_DESC_PI, $urandom);
    drv.write_reg(CREG_COMP_CI, $urandom);
    drv.check_config();
    drv.check_reg(CREG_DESC_PI, "DESC_PI");
    drv.check_reg(CREG_COMP_CI, "COMP_CI");
  end
  drv.write_reg(CREG_DESC_PI, 0);
  drv.write_reg(CREG_COMP_CI, 0);
  drv.write_reg(CREG_SCHED, 32'h01);
  drv.check_reg(CREG_SCHED, "SCHED weight 0");

  // A write without every strobe is ignored
  regs.write(16'(ctx_reg(4, CREG_SLOTS)), 32'd7, 4'b0011);
  drv.check_reg(CREG_SLOTS, "SLOTS after partial strobe");

  // Misaligned frame-store base, then misaligned stride: both refused
  for (int w = 0; w < NUM_WIN; w++) drv.set_window(w, win_origin(4, w), WIN_BYTES[w]);
  drv.set_window(WIN_FRAME, win_origin(4, WIN_FRAME) + 64'h3000, WIN_BYTES[WIN_FRAME] - 64'h10000);
  drv.configure(4, 6, 8, 64'h8_0000, 1'b0, 2);
  drv.enable_ctx();
  drv.check_reg(CREG_CTRL, "CTRL after misaligned base");
  drv.check_reg(CREG_STATUS, "STATUS after misaligned base");
  drv.check_reg(CREG_ERROR, "ERROR after misaligned base");
  regs.check(REG_CTX_IDLE, "CTX_IDLE after refused enable");
  drv.write_reg(CREG_ERROR, 32'hFFFF_FFFF);
  drv.check_reg(CREG_ERROR, "ERROR after W1C");

  drv.set_window(WIN_FRAME, win_origin(4, WIN_FRAME), WIN_BYTES[WIN_FRAME]);
  drv.configure(4, 6, 8, 64'h8_8000, 1'b0, 2);
  drv.enable_ctx();
  drv.check_reg(CREG_CTRL, "CTRL after misaligned stride");
  drv.check_reg(CREG_ERROR, "ERROR after misaligned stride");
  drv.write_reg(CREG_ERROR, 32'hFFFF_FFFF);

  // A smaller pattern block makes the same stride legal
  regs.write(REG_DRAM_MAP, 32'h0010_0007);
  regs.check(REG_DRAM_MAP, "DRAM_MAP with bank_lo 7");
  regs.write(REG_DRAM_MAP, 32'h0010_0000);
  regs.check(REG_DRAM_MAP, "DRAM_MAP with bank_lo 0");
  regs.write(REG_DRAM_MAP, 32'h0010_000C);
  regs.check(REG_DRAM_MAP, "DRAM_MAP while idle");
  drv.enable_ctx();
  drv.check_reg(CREG_CTRL, "CTRL after enable with an 8 KB block");
  drv.check_reg(CREG_STATUS, "STATUS active");
  regs.check(REG_CTX_IDLE, "CTX_IDLE with context 4 active");

  // Not idle: configuration and DRAM_MAP writes are ignored
  regs.write(REG_DRAM_MAP, 32'h0010_020D);
  regs.check(REG_DRAM_MAP, "DRAM_MAP while a context is active");
  drv.write_reg(CREG_SLOTS, 32'd3);
  drv.write_reg(CREG_WIN_BASE0, 32'h1234);
  drv.check_reg(CREG_SLOTS, "SLOTS while active");
  drv.check_reg(CREG_WIN_BASE0, "WIN_BASE0 while active");
  drv.check_reg(CREG_ERROR, "ERROR after writes while active");
  drv.write_reg(CREG_ERROR, 32'h0000_0400);
  drv.check_reg(CREG_ERROR, "ERROR cleared");

  // Software indices stay writable
  drv.write_reg(CREG_COMP_CI, 32'd0);
  drv.check_reg(CREG_COMP_CI, "COMP_CI while active");

  // Disable drains to idle
  drv.disable_ctx();
  wait_idle(32'h10, 20000, ok);
  tb_check(ok, "context 4 did not return to idle after disable");
  model.drained(4, 0);
  drv.check_reg(CREG_STATUS, "STATUS after disable");
  drv.check_reg(CREG_CTRL, "CTRL after disable");
  regs.write(REG_DRAM_MAP, 32'h0010_020D);
  regs.check(REG_DRAM_MAP, "DRAM_MAP restored");

  // Free-running counter and interrupt enable
  regs.read(REG_CYCLES_LO, first);
  run_cycles(100);
  regs.read(REG_CYCLES_LO, second);
  tb_check(second - first >= 100, $sformatf("CYCLES_LO moved %0d in over 100 cycles", second - first
           ));
  regs.write(REG_IRQ_ENABLE, 32'hA5A5_0F0F);
  regs.check(REG_IRQ_ENABLE, "IRQ_ENABLE");
  tb_check(irq === 1'b0, "irq_o high with no status bit");
  regs.write(REG_SWITCH_N, 32'h1FF);
  regs.check(REG_SWITCH_N, "SWITCH_N masked");
  regs.write(REG_QUANTUM, 32'hFFFF_FFFF);
  regs.check(REG_QUANTUM, "QUANTUM masked");
endtask

// ============================================================================
// Fairness: weights 4:2:1:1 over 1 million cycles
// ============================================================================

task automatic test_fairness();
  int unsigned     weights     [4] = '{4, 2, 1, 1};
  longint unsigned base_charged[4];
  longint unsigned delta       [4];
  longint unsigned total;
  hv_wdrr_model    wdrr;
  longint unsigned measure;
  longint unsigned warmup;
  int unsigned     job_mbs;

  if (!$value$plusargs("cycles=%d", measure)) measure = 1_000_000;
  if (!$value$plusargs("warmup=%d", warmup)) warmup = 60000;
  if (!$value$plusargs("job_mbs=%d", job_mbs)) job_mbs = 1200;
  void'($value$plusargs("write_tail=%d", write_tail_max));
  void'($value$plusargs("switch_n=%d", switch_n));
  regs.write(REG_CTRL, 32'h1);
  for (int c = 0; c < 4; c++) setup_ctx(c, 1'b0, weights[c], WIDE_ROW, MB_CYCLES);

  // Two 1920x1080 streams against two of 4x4 macroblocks, whose short jobs
  // end several times in each round, as in the fairness run through hv_top
  if ($test$plusargs("mixed")) begin
    cycles_per_mb[1] = 400;
    width_mbs[2]     = 4;
    width_mbs[3]     = 4;
    cycles_per_mb[3] = 250;
    feeder_mask      = 4'hF;
    feeder_mbs       = 8160;
    consumer_mask    = '1;
    consumer_on      = 1;
    for (int c = 0; c < 2; c++) keep_backlogged(c, 8160, 3);
    for (int c = 2; c < 4; c++) keep_backlogged(c, 16, 12);
    fork
      forever begin
        run_cycles(500);
        for (int c = 2; c < 4; c++) keep_backlogged(c, 16, 12);
      end
    join_none
  end else begin
    fork
      feeder();
    join_none
    start_background(4'hF, job_mbs);
  end
  run_cycles(warmup);

  for (int c = 0; c < 4; c++) base_charged[c] = charged[c];
  run_cycles(measure);
  total = 0;
  for (int c = 0; c < 4; c++) begin
    delta[c] = charged[c] - base_charged[c];
    total += delta[c];
  end

  wdrr = new();
  wdrr.quantum = 2048;
  for (int c = 0; c < 4; c++) begin
    wdrr.weight[c]     = weights[c];
    wdrr.backlogged[c] = 1;
  end
  wdrr.run(measure, 16 * MB_CYCLES + save_cycles + restore_cycles);

  for (int c = 0; c < 4; c++) begin
    real share;
    real target;
    real error;
    real limit;
    share  = real'(delta[c]) / real'(total);
    target = real'(weights[c]) / 8.0;
    error  = (share - target) / target;

    // With switch points at row ends only, a turn can pass its credit by up
    // to one row, which is added to the limit
    limit  = 0.05;
    if (switch_n == 0) begin
      limit += real'(width_mbs[c] * cycles_per_mb[c]) / (target * real'(total));
    end
    $display(
        "fairness: context %0d weight %0d share %6.4f target %6.4f error %6.2f%% limit %5.2f%% (model %6.4f, %0d grants)",
        c, weights[c], share, target, 100.0 * error, 100.0 * limit, wdrr.share(c), grants[c]);
    tb_check(error < limit && error > -limit, $sformatf(
             "context %0d share %6.4f is %5.2f%% off its weight share %6.4f",
             c,
             share,
             100.0 * error,
             target
             ));
  end
  tb_check(total > measure * 9 / 10, $sformatf("E held for only %0d of %0d cycles", total, measure
           ));
endtask

// ============================================================================
// Latency class
// ============================================================================

localparam longint unsigned LATENCY_BOUND = WIDE_ROW * MB_CYCLES + 3000;

task automatic measure_latency(int c, string label, output longint unsigned latency);
  longint unsigned started;
  longint unsigned start;
  started = jobs_started[c];
  start   = now;
  while ((jobs_started[c] == started || first_mb_time[c] == 0) && now - start < 400000) begin
    run_cycles(10);
  end
  if (jobs_started[c] == started || first_mb_time[c] == 0) begin
    tb_fail($sformatf("%s: latency job of context %0d never started", label, c));
    latency = 64'hFFFF_FFFF;
    return;
  end
  latency = latency_of(c);
  $display("latency: %s context %0d doorbell to first macroblock %0d cycles, bound %0d", label, c,
           latency, LATENCY_BOUND);
  tb_check(latency <= LATENCY_BOUND, $sformatf(
           "%s: context %0d started after %0d cycles, bound %0d", label, c, latency, LATENCY_BOUND
           ));
endtask

task automatic latency_setup(logic [NUM_CTX-1:0] latency_mask);
  regs.write(REG_CTRL, 32'h1);
  for (int c = 0; c < 3; c++) setup_ctx(c, 1'b0, 1, WIDE_ROW, MB_CYCLES);
  for (int c = 8; c < 10; c++) begin
    if (latency_mask[c]) setup_ctx(c, 1'b1, 1, 40, MB_CYCLES);
  end
  fork
    feeder();
  join_none
  start_background(3'h7, 1200);
  run_cycles(80000);
endtask

task automatic test_latency_bound();
  longint unsigned latency;
  bit ok;
  latency_setup(32'h100);
  for (int round = 0; round < 5; round++) begin
    post_job(8, 60);
    measure_latency(8, $sformatf("round %0d", round), latency);
    wait_jobs(8, round + 1, 200000, ok);
    tb_check(ok, "latency job did not end");
    run_cycles(urange(20000, 60000));
  end
endtask

// A doorbell as soon as the record of a job that ended in debt is visible
task automatic test_latency_debt();
  longint unsigned        latency;
  logic            [15:0] pi;
  longint unsigned        start;
  latency_setup(32'h100);
  for (int round = 0; round < 3; round++) begin
    post_job(8, 400);
    pi = comp_pi[8];
    start = now;
    while (comp_pi[8] == pi && now - start < 1_000_000) run_cycles(1);
    tb_check(comp_pi[8] != pi, "long latency job never completed");
    post_job(8, 60);
    measure_latency(8, $sformatf("after debt, round %0d", round), latency);
    pi = comp_pi[8];
    start = now;
    while (comp_pi[8] == pi && now - start < 400000) run_cycles(10);
  end
endtask

task automatic test_latency_pair();
  longint unsigned latency;
  bit ok;
  latency_setup(32'h300);
  for (int round = 0; round < 3; round++) begin
    fork
      post_job(8, 40);
      post_job(9, 40);
    join
    fork
      begin
        longint unsigned first;
        measure_latency(8, $sformatf("pair round %0d", round), first);
      end
      begin
        longint unsigned second;
        measure_latency(9, $sformatf("pair round %0d", round), second);
      end
    join
    wait_jobs(8, round + 1, 300000, ok);
    wait_jobs(9, round + 1, 300000, ok);
    run_cycles(urange(20000, 40000));
  end
endtask

// Short latency jobs back to back against one backlogged normal context
task automatic test_latency_stream();
  longint unsigned base_charged;
  longint unsigned start;
  longint unsigned span;
  real             share;
  bit              running;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(0, 1'b0, 1, WIDE_ROW, MB_CYCLES);
  setup_ctx(8, 1'b1, 1, 40, MB_CYCLES);
  setup_ctx(9, 1'b1, 1, 40, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(32'h1, 1200);
  run_cycles(20000);

  watch_ctx     = 0;
  watch_longest = 0;
  watch_grants  = 0;
  base_charged  = charged[0];
  start         = now;
  running       = 1;
  fork
    for (int c = 8; c < 10; c++) begin
      fork
        automatic int lc = c;
        while (running) begin
          logic [15:0] pi;
          longint unsigned posted_at;
          post_job(lc, 20);
          pi = comp_pi[lc];
          posted_at = now;
          while (comp_pi[lc] == pi && running && now - posted_at < 300000) run_cycles(5);
        end
      join_none
    end
  join_none
  run_cycles(600000);
  running = 0;
  span = now - start;
  share = real'(charged[0] - base_charged) / real'(span);
  $display(
      "stream: normal context share %6.4f, %0d grants, longest wait %0d cycles; latency jobs %0d and %0d",
      share, watch_grants, watch_longest, jobs_ended[8], jobs_ended[9]);
  tb_check(watch_grants > 10, $sformatf(
           "normal context had %0d grants in %0d cycles", watch_grants, span));
  tb_check(share > 0.25, $sformatf("normal context held E for a share of %6.4f only", share));
  tb_check(watch_longest < 40000, $sformatf(
           "normal context waited %0d cycles for a grant", watch_longest));
  tb_check(jobs_ended[8] > 5 && jobs_ended[9] > 5, "latency contexts completed too few jobs");
  run_cycles(50000);
endtask

// ============================================================================
// Halt and disable in mid-job, then reconfigure and re-enable at once
// ============================================================================

task automatic test_halt_disable();
  bit                     ok;
  logic            [31:0] value;
  logic            [31:0] ci;
  longint unsigned        ended;
  longint unsigned        ended_other;

  regs.write(REG_CTRL, 32'h1);
  regs.write(REG_IRQ_ENABLE, 32'h0000_0007);
  for (int c = 0; c < 3; c++) setup_ctx(c, 1'b0, 1, 20, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(3'h7, 200);
  run_cycles(100000);

  // Halt context 1 and disable context 2 with jobs running or queued
  feeder_mask = 3'h1;
  halt_intent[1] = 1;
  ctx_drv[1].halt();
  ctx_drv[2].disable_ctx();
  wait_idle(32'h6, 300000, ok);
  tb_check(ok, "contexts 1 and 2 did not drain");
  model.drained(1, 1);
  model.drained(2, 0);
  ctx_drv[1].check_reg(CREG_STATUS, "STATUS after halt");
  ctx_drv[2].check_reg(CREG_STATUS, "STATUS after disable");
  regs.read(REG_IRQ_STATUS, value);
  tb_check(value[1], $sformatf("IRQ_STATUS %h lacks the halted context 1", value));
  tb_check(irq === 1'b1, "irq_o low with an enabled status bit");
  for (int c = 1; c < 3; c++) begin
    ctx_drv[c].read_reg(CREG_DESC_CI, ci);
    tb_check(ci[15:0] == 16'(jobs_started[c]), $sformatf(
             "context %0d DESC_CI %0d after the drain, %0d jobs were started",
             c,
             ci[15:0],
             jobs_started[c]
             ));
  end
  run_cycles(5000);
  tb_check(expected_rec[1].size() == 0 && expected_rec[2].size() == 0,
           "records of the drained jobs were not all written");

  // Reconfigure at once: new windows, queued descriptors dropped, enable again
  for (int c = 1; c < 3; c++) begin
    ctx_drv[c].read_reg(CREG_DESC_CI, ci);
    ctx_drv[c].write_reg(CREG_DESC_PI, ci);
    ctx_drv[c].desc_pi = ci[15:0];
    next_desc_index[c] = ci[15:0];
    expected_desc[c].delete();
    store.clear_windows(c);
    for (int w = 0; w < NUM_WIN; w++) begin
      ctx_drv[c].set_window(w, win_origin(c + 16, w), WIN_BYTES[w]);
    end
    ctx_drv[c].configure(4, 8, 8, 64'h8_0000, 1'b0, 2);
    ctx_drv[c].check_config();
    ctx_drv[c].check_reg(CREG_ERROR, "ERROR after reconfiguration");
  end
  halt_intent[1] = 0;
  ctx_drv[1].disable_ctx();
  ctx_drv[1].enable_ctx();
  ctx_drv[2].enable_ctx();
  ctx_drv[1].check_reg(CREG_STATUS, "STATUS after re-enable");
  ctx_drv[2].check_reg(CREG_STATUS, "STATUS after re-enable");
  regs.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  ended = jobs_ended[1];
  ended_other = jobs_ended[0];
  for (int c = 1; c < 3; c++) for (int j = 0; j < 3; j++) post_job(c, 30);
  wait_jobs(1, ended + 3, 400000, ok);
  tb_check(ok, "context 1 did not complete its jobs after re-enable");
  wait_jobs(2, jobs_ended[2] > 0 ? jobs_ended[2] : 3, 400000, ok);
  run_cycles(20000);
  $display("halt_disable: context 0 completed %0d jobs, %0d after the re-enable", jobs_ended[0],
           jobs_ended[0] - ended_other);
  tb_check(jobs_ended[0] > ended_other, "context 0 stopped completing jobs");
endtask

// ============================================================================
// Completion ring full: no job starts without room for its records
// ============================================================================

task automatic test_comp_full();
  longint unsigned started;
  bit ok;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(3, 1'b0, 1, 20, MB_CYCLES, 5);
  setup_ctx(0, 1'b0, 1, 20, MB_CYCLES);
  outputs_per_job[3] = 2;
  consumer_mask = 32'h1;
  consumer_on = 1;
  fork
    feeder();
  join_none
  feeder_mask = 32'h1;
  feeder_mbs  = 100;
  feeder_on   = 1;

  // 32 entries, 3 records a job, 18 kept free: five jobs fit
  for (int j = 0; j < 12; j++) post_job(3, 10);
  run_cycles(150000);
  started = jobs_started[3];
  $display("comp_full: %0d jobs started with the ring unread", started);
  tb_check(started == 5, $sformatf(
           "%0d jobs started with 32 entries and 3 records a job, expected 5", started));
  tb_check(room_violations == 0, "a job started without room for its records");

  // Room appears as software consumes
  consumer_mask = 32'h9;
  wait_jobs(3, 12, 600000, ok);
  tb_check(ok, $sformatf("context 3 completed %0d of 12 jobs after COMP_CI moved", jobs_ended[3]));
  run_cycles(10000);
endtask

// ============================================================================
// Watchdog: the budget counts charged cycles
// ============================================================================

task automatic test_watchdog();
  bit          ok;
  logic [31:0] value;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(5, 1'b0, 2, 20, MB_CYCLES);
  setup_ctx(6, 1'b0, 1, 20, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(32'h40, 200);

  post_job(5, 500, 32'd20000);
  wait_jobs(5, 1, 400000, ok);
  tb_check(ok, "job with a 20,000-cycle budget did not end");
  run_cycles(5000);
  model.expect_error(5, ERR_TIMEOUT);
  ctx_drv[5].check_reg(CREG_ERROR, "ERROR after timeout");
  tb_check(mbs_done_of(5) < 500, "job with an exhausted budget decoded every macroblock");
  ctx_drv[5].write_reg(CREG_ERROR, 32'hFFFF);
  model.error[5] = 0;

  post_job(5, 10, 32'd1_000_000);
  wait_jobs(5, 2, 200000, ok);
  tb_check(ok, "job after a timeout did not end");
  run_cycles(5000);
  ctx_drv[5].read_reg(CREG_STAT_JOBS, value);
  tb_check(value == 2, $sformatf("STAT_JOBS %0d after two jobs", value));
endtask

// Budgets that run out while E saves the job after a yield. Each job ends
// within 100 charged cycles of its budget, checked with its record.
task automatic test_watchdog_save();
  bit ok;
  save_cycles = 3000;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(5, 1'b0, 2, 20, MB_CYCLES);
  setup_ctx(6, 1'b0, 1, 20, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(32'h40, 200);

  for (int k = 0; k < 8 && saves_cut[5] < 3; k++) begin
    post_job(5, 500, 32'd20000 + 32'd1700 * 32'(k));
    wait_jobs(5, k + 1, 400000, ok);
    tb_check(ok, $sformatf("job %0d with an exhausted budget did not end", k));
    if (!ok) break;
  end
  run_cycles(5000);
  tb_check(saves_cut[5] != 0, "no budget ran out during a save");
  $display("%0d saves cut by a stop", saves_cut[5]);
endtask

// Budgets swept across the last cycles of a job, so that the budget runs
// out in the last macroblock, in the job end and just after it. A job that
// E ends clean with its charged cycles past the budget must have status 2.
task automatic test_watchdog_end();
  bit              ok;
  int unsigned     count;
  longint unsigned natural;
  longint unsigned clean;
  longint unsigned stopped;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(5, 1'b0, 1, 20, MB_CYCLES);

  post_job(5, 12);
  wait_jobs(5, 1, 200000, ok);
  tb_check(ok, "job without a budget limit did not end");
  run_cycles(3000);
  ctx_drv[5].collect(count);
  if (count != 2) begin
    tb_fail($sformatf("%0d records of the first job, expected 2", count));
    return;
  end
  natural = {ctx_drv[5].records[1][5][15:0], ctx_drv[5].records[1][4]};
  ctx_drv[5].records.delete();
  $display("job of 12 macroblocks: %0d charged cycles", natural);

  clean   = 0;
  stopped = 0;
  for (int k = 0; k < 48; k++) begin
    logic [31:0] budget;
    budget = 32'(natural + 4 - k);
    post_job(5, 12, budget);
    wait_jobs(5, 2 + k, 200000, ok);
    tb_check(ok, $sformatf("job with a budget of %0d did not end", budget));
    if (!ok) break;
    run_cycles(3000);
    ctx_drv[5].collect(count);
    while (ctx_drv[5].records.size() != 0) begin
      rec_words_t words;
      words = ctx_drv[5].records.pop_front();
      if (words[0][7:0] != REC_TYPE_JOB) continue;
      if (words[0][11:8] == JOB_TIMEOUT) stopped++;
      else clean++;
    end
  end
  $display("budgets %0d to %0d: %0d jobs clean, %0d timed out, %0d of them ended by E clean",
           natural + 4, natural - 43, clean, stopped, timeouts_at_end[5]);
  tb_check(clean != 0 && stopped != 0, "the sweep did not give both clean and timed-out jobs");
  tb_check(timeouts_at_end[5] != 0, "no budget ran out while E ended a job");
  tb_check(expected_rec[5].size() == 0, "records of the sweep were not all written");
endtask

// Memory errors reported for a context after E ended its job clean, while
// the job's writes are still open. The context halts, and the job record
// has status 4 and the error bit.
task automatic test_late_error();
  bit          ok;
  logic [31:0] value;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(5, 1'b0, 1, 20, MB_CYCLES);
  setup_ctx(6, 1'b0, 1, 20, MB_CYCLES);
  write_tail_max = 3000;
  fork
    feeder();
  join_none
  start_background(32'h40, 200);

  post_job(5, 12);
  for (int wait_cycles = 0; wait_cycles < 200000; wait_cycles++) begin
    if (u_sched.rec_any[5] && data_pending[5]) break;
    run_cycles(1);
  end
  if (!(u_sched.rec_any[5] && data_pending[5])) begin
    tb_fail("context 5 never waited for its writes after its job end");
    return;
  end
  tb_check(expected_rec[5].size() == 2, $sformatf(
           "%0d records expected of the ended job, 2 were", expected_rec[5].size()));
  expected_rec[5][1][0][11:8]          = JOB_HALTED;
  expected_rec[5][1][0][16+ERR_AXI]    = 1'b1;
  halt_intent[5]                       = 1;
  run_cycles(20);
  mem_err_valid <= 1'b1;
  mem_err_ctx   <= CTX_W'(5);
  mem_err_code  <= ERR_W'(1) << ERR_AXI;
  @(posedge clk);
  mem_err_valid <= 1'b0;
  model.state[5] = CTX_DRAINING;
  model.enable_unknown[5] = 1;

  wait_idle(32'h20, 300000, ok);
  tb_check(ok, "context 5 did not halt after a memory error past its job end");
  model.drained(5, 1);
  model.expect_error(5, ERR_AXI);
  ctx_drv[5].check_reg(CREG_STATUS, "STATUS after a late memory error");
  ctx_drv[5].check_reg(CREG_ERROR, "ERROR after a late memory error");
  run_cycles(5000);
  tb_check(expected_rec[5].size() == 0, "the job record of the halted context was not written");
endtask

function automatic int unsigned mbs_done_of(int c);
  return u_estage.mbs_done[c];
endfunction

// ============================================================================
// Reset in mid-traffic, register access in the first cycle after it
// ============================================================================

task automatic test_reset();
  bit ok;
  regs.write(REG_CTRL, 32'h1);
  for (int c = 0; c < 3; c++) setup_ctx(c, 1'b0, 1, 20, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(3'h7, 100);
  run_cycles(80000);

  // Quiet the bus, then reset with jobs, records and fetches in flight
  feeder_on   = 0;
  consumer_on = 0;
  while (bus.write_busy || bus.read_busy) run_cycles(1);
  bus.max_delay = 0;
  @(posedge clk);
  reset_block(3);
  regs.check(REG_ID, "ID right after reset");
  bus.max_delay = 3;
  regs.check(REG_CTRL, "CTRL after reset");
  regs.check(REG_CTX_IDLE, "CTX_IDLE after reset");
  regs.check(REG_SWITCH_N, "SWITCH_N after reset");
  for (int c = 0; c < 3; c++) begin
    ctx_drv[c].check_reg(CREG_CTRL, "CTRL after reset");
    ctx_drv[c].check_reg(CREG_STATUS, "STATUS after reset");
    ctx_drv[c].check_reg(CREG_DESC_PI, "DESC_PI after reset");
    ctx_drv[c].check_reg(CREG_COMP_CI, "COMP_CI after reset");
    ctx_drv[c].check_config();
  end
  tb_check(grant_valid === 1'b0 && drain === '0, "grant or drain active after reset");

  // The block runs again from scratch
  regs.write(REG_CTRL, 32'h1);
  clear_counts();
  setup_ctx(1, 1'b0, 1, 20, MB_CYCLES);
  for (int j = 0; j < 3; j++) post_job(1, 40);
  wait_jobs(1, 3, 300000, ok);
  tb_check(ok, "jobs after reset did not complete");
  run_cycles(10000);
endtask

// ============================================================================
// No free frame slot: no new job, until the picture manager frees one
// ============================================================================

task automatic test_slot_wait();
  bit ok;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(7, 1'b0, 1, 20, MB_CYCLES);
  setup_ctx(0, 1'b0, 1, 20, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(32'h1, 100);

  slot_free[7] = 1'b0;
  for (int j = 0; j < 2; j++) post_job(7, 20);
  run_cycles(100000);
  tb_check(jobs_started[7] == 0, $sformatf(
           "context 7 started %0d jobs without a free slot", jobs_started[7]));
  tb_check(jobs_ended[0] > 0, "context 0 made no progress while context 7 waited");

  slot_free[7] = 1'b1;
  wait_jobs(7, 2, 200000, ok);
  tb_check(ok, "context 7 did not run once a slot was free");
  run_cycles(5000);
endtask

// ============================================================================
// A memory error halts its context alone
// ============================================================================

task automatic test_mem_error();
  bit                     ok;
  logic            [31:0] value;
  longint unsigned        ended;
  regs.write(REG_CTRL, 32'h1);
  for (int c = 0; c < 2; c++) setup_ctx(c, 1'b0, 1, 20, MB_CYCLES);
  fork
    feeder();
  join_none
  start_background(2'h3, 200);
  run_cycles(60000);

  // Window violation reported for context 1
  feeder_mask     = 2'h1;
  halt_intent[1]  = 1;
  drain_errors[1] = ERR_W'(1) << ERR_WINDOW;
  @(posedge clk);
  mem_err_valid <= 1'b1;
  mem_err_ctx   <= CTX_W'(1);
  mem_err_code  <= ERR_W'(1) << ERR_WINDOW;
  @(posedge clk);
  mem_err_valid <= 1'b0;
  model.state[1] = CTX_DRAINING;
  model.enable_unknown[1] = 1;

  wait_idle(32'h2, 300000, ok);
  tb_check(ok, "context 1 did not drain after a memory error");
  model.drained(1, 1);
  model.expect_error(1, ERR_WINDOW);
  ctx_drv[1].check_reg(CREG_STATUS, "STATUS after memory error");
  ctx_drv[1].check_reg(CREG_ERROR, "ERROR after memory error");
  regs.read(REG_IRQ_STATUS, value);
  tb_check(value[1], $sformatf("IRQ_STATUS %h lacks the halted context 1", value));
  run_cycles(5000);
  tb_check(expected_rec[1].size() == 0, "records of the halted job were not all written");

  ended = jobs_ended[0];
  run_cycles(100000);
  tb_check(jobs_ended[0] > ended, "context 0 stopped after context 1 halted");
endtask

// ============================================================================
// Interrupt and statistics
// ============================================================================

task automatic test_irq_stats();
  bit                     ok;
  logic            [31:0] value;
  longint unsigned        start;
  int unsigned            count;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(2, 1'b0, 1, 20, MB_CYCLES);
  regs.write(REG_IRQ_ENABLE, 32'h0000_0004);

  // A job raises IRQ_STATUS bit 2 and irq_o once its records are visible
  post_job(2, 25);
  start = now;
  while (irq !== 1'b1 && now - start < 200000) run_cycles(1);
  tb_check(irq === 1'b1, "irq_o did not rise after the job");
  tb_check(comp_pi[2] == 16'd2, $sformatf("COMP_PI %0d when irq_o rose, expected 2", comp_pi[2]));
  regs.read(REG_IRQ_STATUS, value);
  tb_check(value == 32'h4, $sformatf("IRQ_STATUS %h, expected 00000004", value));

  // Masked, then cleared
  regs.write(REG_IRQ_ENABLE, 32'h0);
  run_cycles(2);
  tb_check(irq === 1'b0, "irq_o high with IRQ_ENABLE clear");
  regs.write(REG_IRQ_ENABLE, 32'h4);
  run_cycles(2);
  tb_check(irq === 1'b1, "irq_o low with the status bit set and enabled");
  regs.write(REG_IRQ_STATUS, 32'h4);
  run_cycles(2);
  tb_check(irq === 1'b0, "irq_o high after the status bit was cleared");
  regs.read(REG_IRQ_STATUS, value);
  tb_check(value == 0, $sformatf("IRQ_STATUS %h after W1C", value));
  ctx_drv[2].collect(count);
  ctx_drv[2].check_job(ctx_drv[2].records[1], ctx_drv[2].posted[0], 16'd0, JOB_OK, "first job");

  // Statistics count the jobs, a read clears its counter and a write is ignored
  post_job(2, 15);
  wait_jobs(2, 2, 200000, ok);
  run_cycles(2000);
  ctx_drv[2].write_reg(CREG_STAT_JOBS, 32'hDEAD);
  ctx_drv[2].read_reg(CREG_STAT_JOBS, value);
  tb_check(value == 2, $sformatf("STAT_JOBS %0d, expected 2", value));
  ctx_drv[2].read_reg(CREG_STAT_JOBS, value);
  tb_check(value == 0, $sformatf("STAT_JOBS %0d after a clearing read", value));
  ctx_drv[2].read_reg(CREG_STAT_MBS, value);
  tb_check(value == 40, $sformatf("STAT_MBS %0d, expected 40", value));
  ctx_drv[2].read_reg(CREG_STAT_CONCEAL, value);
  tb_check(value == 0, $sformatf("STAT_CONCEAL %0d, expected 0", value));
  ctx_drv[2].read_reg(CREG_STAT_ERRORS, value);
  tb_check(value == 0, $sformatf("STAT_ERRORS %0d, expected 0", value));
  ctx_drv[2].read_reg(CREG_STAT_CYC_LO, value);
  tb_check(value >= 40 * MB_CYCLES, $sformatf(
           "STAT_CYC_LO %0d below the %0d cycles of 40 macroblocks", value, 40 * MB_CYCLES));
  ctx_drv[2].read_reg(CREG_STAT_CYC_HI, value);
  tb_check(value == 0, $sformatf("STAT_CYC_HI %0d, expected 0", value));
  ctx_drv[2].read_reg(CREG_STAT_CYC_LO, value);
  tb_check(value == 0, $sformatf("STAT_CYC_LO %0d after a clearing read", value));
  ctx_drv[2].read_reg(CREG_STAT_MBS, value);
  tb_check(value == 0, $sformatf("STAT_MBS %0d after a clearing read", value));

  // Reads while jobs complete lose no count
  begin
    longint unsigned jobs_read;
    longint unsigned mbs_read;
    int unsigned     mbs_posted;
    jobs_read  = 0;
    mbs_read   = 0;
    mbs_posted = 0;
    for (int j = 0; j < 6; j++) begin
      post_job(2, 1 + j);
      mbs_posted += 1 + j;
    end
    start = now;
    while (jobs_ended[2] < 8 && now - start < 400000) begin
      ctx_drv[2].read_reg(CREG_STAT_JOBS, value);
      jobs_read += value;
      ctx_drv[2].read_reg(CREG_STAT_MBS, value);
      mbs_read += value;
    end
    run_cycles(2000);
    ctx_drv[2].read_reg(CREG_STAT_JOBS, value);
    jobs_read += value;
    ctx_drv[2].read_reg(CREG_STAT_MBS, value);
    mbs_read += value;
    tb_check(jobs_ended[2] == 8, $sformatf("%0d jobs ended, expected 8", jobs_ended[2]));
    tb_check(jobs_read == 6, $sformatf("STAT_JOBS reads add up to %0d, expected 6", jobs_read));
    tb_check(mbs_read == mbs_posted, $sformatf("STAT_MBS reads add up to %0d, expected %0d",
                                               mbs_read, mbs_posted));
  end
endtask

// ============================================================================
// Drain races: a disable or halt that meets a descriptor read in flight or a
// grant that E has not taken yet
// ============================================================================

// New jobs granted to the watched context after its disable or halt
int          race_ctx = -1;
bit          race_stopped = 0;
int unsigned race_late_starts = 0;

always @(posedge clk) begin
  if (rst_n && race_ctx >= 0) begin
    if (!ctx_cfg[race_ctx].enable || halt_req[race_ctx]) race_stopped = 1;
    if (grant_valid && grant_ready && grant.new_job && int'(grant.ctx) == race_ctx &&
        race_stopped) begin
      race_late_starts++;
      tb_fail($sformatf("context %0d: job %0d granted at %0d, after the %s", race_ctx,
                        grant.job_seq, now, halt_intent[race_ctx] ? "halt" : "disable"));
    end
  end
end

task automatic drain_race_trial(int c, bit at_grant, bit halt);
  bit              ok;
  logic     [31:0] ci;
  longint unsigned limit;

  while (bus.write_busy || bus.read_busy) run_cycles(1);
  bus.max_delay = 0;
  @(posedge clk);
  reset_block(3);
  bus.max_delay = 3;
  clear_counts();
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(c, 1'b0, 1, 4, 20);
  race_stopped = 0;
  race_ctx     = c;
  for (int j = 0; j < 3; j++) post_job(c, 4);

  // The first job's start, then the second job's descriptor read, which is
  // read ahead, or its grant
  limit = now + 100000;
  while (jobs_started[c] == 0 && now < limit) @(posedge clk);
  tb_check(jobs_started[c] != 0, $sformatf("context %0d started no job", c));
  if (at_grant) begin
    while (!(grant_valid && !grant_ready && grant.new_job && int'(grant.ctx) == c) && now < limit)
      @(posedge clk);
  end else begin
    while (!(desc_req_valid && desc_req_ready && int'(desc_req.ctx) == c) && now < limit)
      @(posedge clk);
  end
  tb_check(now < limit, $sformatf("context %0d: no %s for its second job", c,
                                  at_grant ? "grant" : "descriptor read"));

  halt_intent[c] = halt;
  if (halt) ctx_drv[c].halt();
  else ctx_drv[c].disable_ctx();
  wait_idle(32'(1) << c, 100000, ok);
  tb_check(ok, $sformatf("context %0d did not drain", c));
  model.drained(c, halt);
  ctx_drv[c].check_reg(CREG_STATUS, halt ? "STATUS after a halt" : "STATUS after a disable");
  ctx_drv[c].read_reg(CREG_DESC_CI, ci);
  tb_check(ci[15:0] == 16'(jobs_started[c]), $sformatf(
           "context %0d DESC_CI %0d after the drain, %0d jobs were started", c, ci[15:0],
           jobs_started[c]));
  run_cycles(2000);
  tb_check(expected_rec[c].size() == 0, $sformatf("context %0d: records of started jobs missing",
                                                  c));
  race_ctx = -1;
endtask

task automatic test_drain_race();
  grant_ready_percent = 4;
  for (int k = 0; k < 8; k++) drain_race_trial(2, k >= 4, k[0]);
  $display("drain_race: %0d late starts", race_late_starts);
endtask

// ============================================================================
// Next job while the record before is pending
// ============================================================================

// Time from each job end to the grant of the context's next job
longint unsigned restart_end  [NUM_CTX];
longint unsigned restart_worst[NUM_CTX];
longint unsigned restarts     [NUM_CTX];

always @(posedge clk) begin
  if (rst_n) begin
    if (job_done_valid && job_done_ready) restart_end[job_done.ctx] = now;
    if (grant_valid && grant_ready && grant.new_job && restart_end[grant.ctx] != 0) begin
      if (now - restart_end[grant.ctx] > restart_worst[grant.ctx]) begin
        restart_worst[grant.ctx] = now - restart_end[grant.ctx];
      end
      restarts[grant.ctx]++;
      restart_end[grant.ctx] = 0;
    end
  end
end

// Jobs of 1,600 cycles whose data writes are answered up to 1,000 cycles
// after their last macroblock. Each job starts from a descriptor read ahead,
// and the records still come in ring order after their own job's writes.
task automatic test_record_ahead();
  bit ok;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(4, 1'b0, 1, 10, 40);
  write_tail_max = 1000;
  consumer_mask  = 32'h10;
  consumer_on    = 1;
  for (int j = 0; j < 12; j++) post_job(4, 40);
  wait_jobs(4, 12, 400000, ok);
  tb_check(ok, $sformatf("context 4 completed %0d of 12 jobs", jobs_ended[4]));
  run_cycles(20000);
  $display("record_ahead: %0d jobs started behind a pending record, worst restart %0d cycles",
           early_starts, restart_worst[4]);
  tb_check(early_starts >= 6, $sformatf(
           "%0d of 11 jobs started while the record before was pending, expected 6 or more",
           early_starts));
  tb_check(restart_worst[4] < 200, $sformatf(
           "next job granted %0d cycles after a job end, limit 200", restart_worst[4]));
  tb_check(expected_rec[4].size() == 0, "records of the jobs were not all written");
  tb_check(comp_pi[4] == 16'd24, $sformatf("COMP_PI %0d after 12 jobs, expected 24", comp_pi[4]));
endtask

// A halt and a disable while one job waits for its record and the next one
// runs: both jobs get their records, the running one status 4 or 5
task automatic drain_two_trial(int c, bit halt);
  bit              ok;
  logic     [31:0] ci;
  longint unsigned limit;

  setup_ctx(c, 1'b0, 1, 10, 40);
  for (int j = 0; j < 4; j++) post_job(c, 30);
  limit = now + 200000;
  while (!(u_estage.in_job[c] && (u_estage.fence_queue[c].size() != 0) && jobs_started[c] >= 2) &&
         now < limit) begin
    @(posedge clk);
  end
  tb_check(now < limit, $sformatf("context %0d never ran a job behind a pending record", c));
  tb_check(expected_rec[c].size() != 0, $sformatf("context %0d: no record pending", c));

  halt_intent[c] = halt;
  if (halt) ctx_drv[c].halt();
  else ctx_drv[c].disable_ctx();
  wait_idle(32'(1) << c, 200000, ok);
  tb_check(ok, $sformatf("context %0d did not drain", c));
  model.drained(c, halt);
  ctx_drv[c].check_reg(CREG_STATUS, halt ? "STATUS after a halt" : "STATUS after a disable");
  ctx_drv[c].read_reg(CREG_DESC_CI, ci);
  tb_check(ci[15:0] == 16'(jobs_started[c]), $sformatf(
           "context %0d DESC_CI %0d after the drain, %0d jobs were started", c, ci[15:0],
           jobs_started[c]));
  run_cycles(5000);
  tb_check(expected_rec[c].size() == 0, $sformatf("context %0d: records of started jobs missing",
                                                  c));
  tb_check(comp_pi[c] == 16'(2 * jobs_started[c] - 1), $sformatf(
           "context %0d COMP_PI %0d after %0d jobs", c, comp_pi[c], jobs_started[c]));
endtask

task automatic test_drain_two();
  regs.write(REG_CTRL, 32'h1);
  write_tail_max = 3000;
  consumer_mask  = 32'h30;
  consumer_on    = 1;
  drain_two_trial(4, 1'b1);
  drain_two_trial(5, 1'b0);
endtask

// Back-to-back jobs of one context whose job-end markers wait 300 to 600
// cycles for a place in the E-to-R buffer. The next job must not start
// until the marker is in, or its records could pass the hold at the head.
task automatic test_mark_wait();
  bit ok;
  regs.write(REG_CTRL, 32'h1);
  setup_ctx(4, 1'b0, 1, 10, 40);
  write_tail_max = 1000;
  mark_hold_max  = 600;
  consumer_mask  = 32'h10;
  consumer_on    = 1;
  for (int j = 0; j < 12; j++) post_job(4, 40);
  wait_jobs(4, 12, 400000, ok);
  tb_check(ok, $sformatf("context 4 completed %0d of 12 jobs", jobs_ended[4]));
  run_cycles(20000);
  $display("mark_wait: %0d markers held, %0d jobs started behind a pending record", marks_held,
           early_starts);
  tb_check(marks_held == 12, $sformatf("%0d of 12 job ends held their marker", marks_held));
  tb_check(early_starts >= 4, $sformatf(
           "%0d of 11 jobs started while the record before was pending, expected 4 or more",
           early_starts));
  tb_check(expected_rec[4].size() == 0, "records of the jobs were not all written");
  tb_check(comp_pi[4] == 16'd24, $sformatf("COMP_PI %0d after 12 jobs, expected 24", comp_pi[4]));
endtask
