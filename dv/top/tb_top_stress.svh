// ============================================================================
// tb_top_stress.svh : seeded multi-context stress decode
// ============================================================================

  // ==========================================================================
  // Plan of one run
  // ==========================================================================

  localparam int STRESS_POOL_SIZE = 15;
  localparam string STRESS_POOL[STRESS_POOL_SIZE] = '{
      "cavlc_i", "cabac_i", "cavlc_i8x8", "cabac_i8x8", "cavlc_p", "cabac_p", "weighted",
      "slices", "slices_cabac", "b_spatial", "b_temporal", "b_pyramid", "cavlc_p_qcif",
      "cabac_p_qcif", "b_pyramid_qcif"};

  localparam int STRESS_MAX_CTX = 6;

  typedef enum int {
    STRESS_NONE,
    STRESS_CORRUPT,
    STRESS_HALT,
    STRESS_DISABLE,
    STRESS_DRAIN
  } stress_special_e;

  typedef struct {
    int          ctx;
    string       name;
    int          jobs;
    int unsigned weight;
    bit          latency;
    int unsigned start_delay;
    int unsigned post_batch;
    int unsigned poll_gap;
  } stress_ctx_t;

  typedef struct {
    int unsigned     seed;
    int unsigned     switch_n;
    int unsigned     quantum;
    int unsigned     dram_latency;
    int              dram_ready;
    int              dram_gap;
    int unsigned     write_delay;
    int              bus_delay;
    int              bus_ready;
    stress_special_e special;
    int              victim;
    int              stop_job;
    int unsigned     stop_delay;
    string           damage_kind;
    int              damage_job;
    int unsigned     damage_seed;
  } stress_plan_t;

  stress_plan_t stress_plan;
  stress_ctx_t  stress_ctx [$];
  int unsigned  stress_state;
  hv_stream_run stress_again;
  bit           stress_stopped;

  function automatic int unsigned stress_draw(int unsigned range);
    stress_state ^= stress_state << 13;
    stress_state ^= stress_state >> 17;
    stress_state ^= stress_state << 5;
    return (range == 0) ? 0 : stress_state % range;
  endfunction

  function automatic int stress_between(int low, int high);
    return low + int'(stress_draw(32'(high - low + 1)));
  endfunction

  function automatic int stress_stream_jobs(string name, output int macroblocks);
    hv_stream stream;
    stream = load_stream(name);
    if (stream == null) begin
      macroblocks = 0;
      return 0;
    end
    macroblocks = stream.width_mbs * stream.height_mbs;
    return stream.au_offset.size();
  endfunction

  // ==========================================================================
  // Draw
  // ==========================================================================

  // Every value comes from the seed alone, so a run is replayed by its seed.
  // Contexts are drawn first and dropped afterwards by +keep, which leaves
  // the rest of the draw unchanged when a failure is reduced.
  function automatic void stress_draw_plan(int unsigned seed);
    int unsigned  mb_budget;
    int unsigned  mb_left;
    int           count;
    int unsigned  keep;
    int           latency_count;
    int unsigned  switch_choices [8] = '{1, 1, 2, 3, 4, 8, 16, 0};
    int unsigned  quantum_choices[5] = '{32, 128, 512, 2048, 8192};
    string        kinds          [4] = '{"flip", "truncate", "insert", "delete"};
    stress_ctx_t  drawn          [$];
    bit           used           [NUM_CTX];
    int           special_pick;

    if (!$value$plusargs("mb_budget=%d", mb_budget)) mb_budget = 500;
    stress_state = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    if (stress_state == 0) stress_state = 1;
    void'(stress_draw(1));
    void'(stress_draw(1));

    stress_plan.seed         = seed;
    stress_plan.switch_n     = switch_choices[stress_draw(8)];
    stress_plan.quantum      = quantum_choices[stress_draw(5)];
    stress_plan.dram_latency = 32'(stress_between(20, 300));
    stress_plan.dram_ready   = stress_between(30, 100);
    stress_plan.dram_gap     = stress_between(0, 50);
    stress_plan.write_delay  = (stress_draw(4) == 0) ? 32'(stress_between(50, 400)) : 0;
    stress_plan.bus_delay    = stress_between(0, 5);
    stress_plan.bus_ready    = stress_between(30, 100);

    // Contexts, with the macroblocks of all jobs kept under the budget
    count         = stress_between(3, STRESS_MAX_CTX);
    mb_left       = mb_budget;
    latency_count = 0;
    foreach (used[c]) used[c] = 0;
    for (int i = 0; i < count; i++) begin
      stress_ctx_t entry;
      int          total;
      int          macroblocks;
      int          fit;
      do entry.ctx = int'(stress_draw(NUM_CTX)); while (used[entry.ctx]);
      used[entry.ctx]   = 1;
      entry.name        = STRESS_POOL[stress_draw(STRESS_POOL_SIZE)];
      total             = stress_stream_jobs(entry.name, macroblocks);
      fit               = (macroblocks == 0) ? 1 : int'(mb_left / (count - i)) / macroblocks;
      if (fit < 1) fit = 1;
      if (fit > total) fit = total;
      entry.jobs        = stress_between(1, fit);
      entry.weight      = 32'(stress_between(1, 15));
      entry.latency     = (latency_count < 2 && stress_draw(5) == 0);
      entry.start_delay = (stress_draw(3) == 0) ? 0 : 32'(stress_between(1, 40_000));
      entry.post_batch  = 32'(stress_between(0, 3));
      entry.poll_gap    = 32'(stress_between(100, 800));
      if (entry.latency) latency_count++;
      mb_left -= (macroblocks * entry.jobs < int'(mb_left)) ? 32'(macroblocks * entry.jobs) :
                                                            mb_left;
      drawn.push_back(entry);
    end

    // One context may be stopped and enabled again, or damaged
    special_pick            = int'(stress_draw(10));
    stress_plan.special     = (special_pick < 4) ? STRESS_NONE :
                              (special_pick < 6) ? STRESS_CORRUPT :
                              (special_pick < 8) ? STRESS_HALT : STRESS_DISABLE;
    stress_plan.victim      = int'(stress_draw(32'(count)));
    stress_plan.stop_delay  = 32'(stress_between(0, 20_000));
    stress_plan.damage_kind = kinds[stress_draw(4)];
    stress_plan.damage_job  = int'(stress_draw(32'(drawn[stress_plan.victim].jobs)));
    stress_plan.damage_seed = stress_draw(32'h7FFF_FFFF) + 1;
    stress_plan.stop_job    = int'(stress_draw(32'(drawn[stress_plan.victim].jobs)));

    // Reduction: +keep is a mask over the drawn contexts
    if (!$value$plusargs("keep=%h", keep)) keep = '1;
    stress_ctx.delete();
    foreach (drawn[i]) begin
      if (!keep[i]) begin
        if (stress_plan.victim == i) stress_plan.special = STRESS_NONE;
        continue;
      end
      if (stress_plan.victim == i) stress_plan.victim = stress_ctx.size();
      stress_ctx.push_back(drawn[i]);
    end
  endfunction

  // Fixed plans for named cases, on the same runner
  function automatic void stress_fixed_plan(string name);
    stress_ctx_t entry;
    stress_plan = '{seed: 0, switch_n: 1, quantum: 512, dram_latency: 150, dram_ready: 70,
                    dram_gap: 20, write_delay: 0, bus_delay: 3, bus_ready: 60,
                    special: STRESS_NONE, victim: 0, stop_job: 0, stop_delay: 200,
                    damage_kind: "flip",
                    damage_job: 0, damage_seed: 1};
    stress_ctx.delete();
    entry = '{ctx: 0, name: "", jobs: 0, weight: 1, latency: 0, start_delay: 0, post_batch: 0,
              poll_gap: 300};
    case (name)

      // b_pyramid twice with equal slots and line coordinates, and an intra
      // stream that starts while both are in their B pictures
      "pyramid_pair": begin
        entry.ctx  = 4;
        entry.name = "b_pyramid";
        entry.jobs = 9;
        entry.weight = 2;
        stress_ctx.push_back(entry);
        entry.ctx  = 19;
        entry.weight = 3;
        stress_ctx.push_back(entry);
        entry.ctx         = 27;
        entry.name        = "cabac_i8x8";
        entry.jobs        = 2;
        entry.weight      = 1;
        entry.start_delay = 40_000;
        stress_ctx.push_back(entry);
      end

      // A P stream stopped with traffic in flight beside three others
      "drain4": begin
        entry.ctx  = 3;
        entry.name = "cabac_p";
        entry.jobs = 6;
        stress_ctx.push_back(entry);
        entry.ctx  = 16;
        entry.name = "cavlc_i";
        entry.jobs = 2;
        entry.weight = 4;
        stress_ctx.push_back(entry);
        entry.ctx  = 27;
        entry.name = "cabac_i8x8";
        entry.weight = 2;
        stress_ctx.push_back(entry);
        entry.ctx  = 9;
        entry.name = "b_spatial";
        entry.jobs = 8;
        entry.weight = 1;
        stress_ctx.push_back(entry);
        stress_plan.switch_n = 4;
        stress_plan.special  = STRESS_HALT;
        stress_plan.victim   = 0;
      end

      default: tb_fail($sformatf("unknown stress plan %s", name));
    endcase
  endfunction

  function automatic string stress_special_text();
    stress_ctx_t victim;
    if (stress_plan.special == STRESS_NONE) return "none";
    victim = stress_ctx[stress_plan.victim];
    case (stress_plan.special)
      STRESS_CORRUPT:
      return $sformatf("context %0d damaged (%s in job %0d, damage seed %0d)", victim.ctx,
                       stress_plan.damage_kind, stress_plan.damage_job, stress_plan.damage_seed);
      STRESS_HALT:
      return $sformatf("context %0d halted %0d cycles after its first R or D request of job %0d",
                       victim.ctx, stress_plan.stop_delay, stress_plan.stop_job);
      default:
      return $sformatf("context %0d disabled %0d cycles after its first R or D request of job %0d",
                       victim.ctx, stress_plan.stop_delay, stress_plan.stop_job);
    endcase
  endfunction

  function automatic void stress_print();
    string class_name;
    $display("STRESS seed %0d: %0d contexts, SWITCH_N %0d, QUANTUM %0d, DRAM latency %0d, ready %0d%%, gap %0d%%, write delay %0d, AXI4-Lite delay %0d, ready %0d%%, special %s",
             stress_plan.seed, stress_ctx.size(), stress_plan.switch_n, stress_plan.quantum,
             stress_plan.dram_latency, stress_plan.dram_ready, stress_plan.dram_gap,
             stress_plan.write_delay, stress_plan.bus_delay, stress_plan.bus_ready,
             stress_special_text());
    foreach (stress_ctx[i]) begin
      if (stress_ctx[i].latency) class_name = "latency";
      else class_name = "normal";
      $display("STRESS   [%0d] context %0d %s: jobs %0d, weight %0d, %s class, start %0d, batch %0d, poll %0d",
               i, stress_ctx[i].ctx, stress_ctx[i].name, stress_ctx[i].jobs,
               stress_ctx[i].weight, class_name, stress_ctx[i].start_delay,
               stress_ctx[i].post_batch, stress_ctx[i].poll_gap);
    end
  endfunction

  // ==========================================================================
  // Stop and enable again
  // ==========================================================================

  // The victim is halted or disabled once its R or D stage has requests in
  // flight. A stop that finds no job running leaves no drained record, so
  // the run is ended by the bench once the context is idle. With
  // then_disable the halt is followed by a disable during the drain, which
  // leaves the context idle.
  task automatic stress_stop(hv_stream_run victim, bit halt, int job, int unsigned delay,
                             output bit stopped, input bit then_disable = 0);
    int          ctx;
    int unsigned waited;
    logic [31:0] desc_ci;
    ctx     = victim.ctx;
    stopped = 0;
    while (victim.jobs_ended < job && !victim.done) @(posedge clk);
    mon_arm(ctx);
    while (mon_first_late[ctx] == 0 && !victim.done) @(posedge clk);
    waited = 0;
    while (waited < delay && !victim.done) begin
      @(posedge clk);
      waited++;
    end
    if (victim.done) return;

    stopped = 1;
    if (halt) ctx_drv[ctx].halt();
    else ctx_drv[ctx].disable_ctx();
    // The action is not held in a string local, because Verilator 5.052
    // shares string locals between concurrent calls of a task
    tb_note($sformatf("context %0d %s after %0d of %0d jobs ended", ctx,
                      halt ? "halted" : "disabled", victim.jobs_ended, victim.job_count));
    if (then_disable) begin
      repeat (1 + delay % 64) @(posedge clk);
      ctx_drv[ctx].disable_ctx();
      tb_note($sformatf("context %0d disabled during its drain", ctx));
    end
    wait_idle(ctx, 400);
    repeat (4 * victim.poll_gap + 2000) @(posedge clk);
    victim.abort = 1;
    while (!victim.done) @(posedge clk);
    victim.drv.collect(waited);
    while (victim.drv.records.size() != 0) begin
      victim.record_index = victim.drv.comp_ci - 16'(victim.drv.records.size());
      victim.take_record(victim.drv.records.pop_front());
    end

    model.drained(ctx, halt && !then_disable);
    ctx_drv[ctx].check_reg(CREG_STATUS, (halt && !then_disable) ? "STATUS halted" :
                                                                "STATUS idle after disable");
    ctx_drv[ctx].read_reg(CREG_DESC_CI, desc_ci);
    tb_check(desc_ci[15:0] == victim.desc_first + 16'(victim.jobs_ended), $sformatf(
             "context %0d: DESC_CI %0d after %0d job records from %0d", ctx, desc_ci[15:0],
             victim.jobs_ended, victim.desc_first));
  endtask

  // Records of the stopped victim: the model's status up to the drained job
  // A drain that meets a job while the record of the job before it is pending
  // gives that job the drain's status too when R or D still held some of its
  // macroblocks (Interface Specification, section 4.5), so the record before
  // a last drained record may carry it as well. Whether R or D held any is
  // not seen here.
  task automatic stress_check_stopped(hv_stream_run victim, bit halt);
    job_status_e drained;
    bit          last_drained;
    int          last;
    drained      = halt ? JOB_HALTED : JOB_ABORTED;
    last         = victim.job_result.size() - 1;
    last_drained = last >= 0 && job_status_e'(victim.job_result[last][11:8]) == drained;
    foreach (victim.job_result[i]) begin
      job_status_e status;
      status = job_status_e'(victim.job_result[i][11:8]);
      if (i == last && status == drained) begin
        continue;
      end
      if (i == last - 1 && last_drained && status == drained) begin
        tb_note($sformatf("context %0d %s job %0d drained with the job after it", victim.ctx,
                          victim.stream.name, i));
        continue;
      end
      tb_check(status.name() == victim.stream.job_status[i], $sformatf(
               "context %0d %s job %0d before the stop: record %08h, model %s", victim.ctx,
               victim.stream.name, i, victim.job_result[i], victim.stream.job_status[i]));
    end
  endtask

  // Windows moved (or kept with +same_windows), rings withdrawn, the same jobs
  // decoded again from the start
  task automatic stress_reenable(hv_stream_run victim, bit halt, output hv_stream_run again);
    int              ctx;
    logic     [31:0] desc_ci;
    logic     [31:0] comp_pi;
    longint unsigned saved_base;
    ctx   = victim.ctx;
    again = null;
    ctx_drv[ctx].read_reg(CREG_DESC_CI, desc_ci);
    ctx_drv[ctx].read_reg(CREG_COMP_PI, comp_pi);
    ctx_drv[ctx].write_reg(CREG_DESC_PI, desc_ci);
    ctx_drv[ctx]         = new(ctx, regs, u_dram.store);
    ctx_drv[ctx].desc_pi = desc_ci[15:0];
    ctx_drv[ctx].comp_ci = comp_pi[15:0];
    ctx_drv[ctx].write_reg(CREG_COMP_CI, comp_pi);
    saved_base = region_base;
    if (!$test$plusargs("same_windows")) region_base = region_base + 64'h40_0000_0000;
    again       = make_named(ctx, victim.stream.name);
    region_base = saved_base;
    if (again == null) return;
    again.job_count       = victim.job_count;
    again.weight          = victim.weight;
    again.latency         = victim.latency;
    again.poll_gap        = victim.poll_gap;
    again.max_cycles      = victim.max_cycles;
    again.check_stat_jobs = 0;
    again.setup(model.map());
    if (halt) begin
      ctx_drv[ctx].disable_ctx();
      ctx_drv[ctx].enable_ctx();
    end
    ctx_drv[ctx].check_reg(CREG_CTRL, "CTRL after re-enable");
    again.run();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic stress_execute();
    hv_stream_run runs   [$];
    hv_stream_run others [$];
    hv_stream_run victim;
    bit           halt;
    int           victim_index;

    stress_print();
    regs.write(REG_SWITCH_N, 32'(stress_plan.switch_n));
    regs.write(REG_QUANTUM, 32'(stress_plan.quantum));
    u_dram.mean_latency  = stress_plan.dram_latency;
    u_dram.ready_percent = stress_plan.dram_ready;
    u_dram.gap_percent   = stress_plan.dram_gap;
    u_dram.write_delay   = stress_plan.write_delay;
    bus.max_delay        = stress_plan.bus_delay;
    bus.ready_percent    = stress_plan.bus_ready;

    victim_index = (stress_plan.special == STRESS_NONE) ? -1 : stress_plan.victim;
    halt         = (stress_plan.special == STRESS_HALT);
    foreach (stress_ctx[i]) begin
      hv_stream_run run;
      run = make_named(stress_ctx[i].ctx, stress_ctx[i].name);
      if (run == null) return;
      run.job_count       = stress_ctx[i].jobs;
      run.weight          = stress_ctx[i].weight;
      run.latency         = stress_ctx[i].latency;
      run.start_delay     = stress_ctx[i].start_delay;
      run.post_batch      = stress_ctx[i].post_batch;
      run.poll_gap        = stress_ctx[i].poll_gap;
      run.max_cycles      = 64'd6_000_000;
      run.check_stat_jobs = 0;
      if (i == victim_index) begin
        victim      = run;
        victim.mode = EXPECT_ANY;
        if (stress_plan.special == STRESS_CORRUPT) begin
          victim.budget = 64'(3000 * victim.stream.width_mbs * victim.stream.height_mbs);
          victim.damage(stress_plan.damage_kind, stress_plan.damage_job,
                        stress_plan.damage_seed);
        end
      end
      runs.push_back(run);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) begin
      mon_arm(runs[i].ctx);
      runs[i].setup(model.map());
    end
    regs.write(REG_CTRL, 32'h1);

    // Every context at once; a stopped victim is enabled again at once
    stress_stopped = 0;
    stress_again   = null;
    foreach (runs[i]) begin
      if (i == victim_index && stress_plan.special inside {STRESS_HALT, STRESS_DISABLE}) continue;
      others.push_back(runs[i]);
    end
    fork
      run_together(others);
      if (victim != null && stress_plan.special inside {STRESS_HALT, STRESS_DISABLE}) begin
        fork
          victim.run();
          stress_stop(victim, halt, stress_plan.stop_job, stress_plan.stop_delay,
                      stress_stopped);
        join
        if (stress_stopped) begin
          stress_check_stopped(victim, halt);
          stress_reenable(victim, halt, stress_again);
        end
      end
    join

    // Records, counters and errors of each context
    foreach (runs[i]) begin
      if (i == victim_index) continue;
      check_stats_against(runs[i].ctx, runs[i], 1'b0, $sformatf("context %0d %s:", runs[i].ctx,
                                                               runs[i].stream.name));
      check_error_bits(runs[i].ctx, 32'h0, "clean context");
    end
    if (victim != null && stress_plan.special == STRESS_CORRUPT) begin
      tb_check(victim.jobs_ended == victim.job_count, $sformatf(
               "damaged context %0d: %0d of %0d job records", victim.ctx, victim.jobs_ended,
               victim.job_count));
      foreach (victim.job_result[i]) begin
        tb_check(!(victim.job_result[i][11:8] inside {JOB_HALTED, JOB_ABORTED}), $sformatf(
                 "damaged context %0d job %0d: status %0d on a bitstream error", victim.ctx, i,
                 victim.job_result[i][11:8]));
      end
    end
    if (victim != null && stress_plan.special != STRESS_NONE) begin
      check_no_request_outside(victim.ctx, "stress victim");
    end
    if (stress_stopped && stress_again == null) tb_fail("stopped context was not enabled again");
    check_contained($sformatf("stress seed %0d", stress_plan.seed));
    if (stress_again != null) runs.push_back(stress_again);
    report_all(runs);
  endtask

  // ==========================================================================
  // Full draw: up to eight contexts, damaged streams, budgets, several stops
  // ==========================================================================

  localparam int STRESS_DAMAGED_SIZE = 14;
  localparam string STRESS_DAMAGED[STRESS_DAMAGED_SIZE] = '{
      "conceal/p_truncated", "conceal/p_ref_idx", "conceal/p_skip_run", "conceal/p_mvd",
      "conceal/p_truncated_res", "conceal/p_slice_dropped", "conceal/b_truncated_cabac",
      "conceal/b_cbp", "conceal/i_after_refs", "conceal_slices", "slice/cavlc_flip",
      "slice/cabac_cut", "errors_cavlc", "errors_cabac"};

  localparam int STRESS_FULL_MAX_CTX = 8;
  localparam int STRESS_FULL_MAX_STOPS = 3;

  typedef struct {
    stress_special_e special;
    int              stop_job;
    int unsigned     stop_delay;
    longint unsigned budget;
    bit              hold_slots;
    int unsigned     release_gap;
    int unsigned     release_seed;
  } stress_extra_t;

  stress_extra_t stress_extra[$];
  int unsigned   stress_tail_permille;
  int unsigned   stress_tail_latency;
  int            stress_full_done;

  // Drawn from its own salt, so the seeds of the three-to-six draw keep
  // their plans
  function automatic void stress_draw_full(int unsigned seed);
    int unsigned   mb_budget;
    int unsigned   mb_left;
    int            count;
    int unsigned   keep;
    int            latency_count;
    int            stop_count;
    int unsigned   switch_choices [8] = '{0, 0, 1, 2, 4, 8, 16, 3};
    int unsigned   quantum_choices[5] = '{32, 128, 512, 2048, 8192};
    stress_ctx_t   drawn          [$];
    stress_extra_t drawn_extra    [$];
    bit            used           [NUM_CTX];

    if (!$value$plusargs("mb_budget=%d", mb_budget)) mb_budget = 600;
    stress_state = 32'h6A09_E667 ^ (seed * 32'h9E37_79B9);
    if (stress_state == 0) stress_state = 1;
    void'(stress_draw(1));
    void'(stress_draw(1));

    stress_plan = '{seed: seed, switch_n: 1, quantum: 512, dram_latency: 150, dram_ready: 70,
                    dram_gap: 20, write_delay: 0, bus_delay: 3, bus_ready: 60,
                    special: STRESS_NONE, victim: 0, stop_job: 0, stop_delay: 0,
                    damage_kind: "flip", damage_job: 0, damage_seed: 1};
    stress_plan.switch_n     = switch_choices[stress_draw(8)];
    stress_plan.quantum      = quantum_choices[stress_draw(5)];
    stress_plan.dram_latency = 32'(stress_between(20, 300));
    stress_plan.dram_ready   = stress_between(30, 100);
    stress_plan.dram_gap     = stress_between(0, 50);
    stress_plan.write_delay  = (stress_draw(4) == 0) ? 32'(stress_between(50, 400)) : 0;
    stress_plan.bus_delay    = stress_between(0, 5);
    stress_plan.bus_ready    = stress_between(30, 100);
    stress_tail_permille     = 32'(stress_between(0, 40));
    stress_tail_latency      = 32'(stress_between(500, 6000));

    count         = stress_between(3, STRESS_FULL_MAX_CTX);
    mb_left       = mb_budget;
    latency_count = 0;
    stop_count    = 0;
    foreach (used[c]) used[c] = 0;
    for (int i = 0; i < count; i++) begin
      stress_ctx_t   entry;
      stress_extra_t extra;
      int            total;
      int            macroblocks;
      int            fit;
      int            pick;
      bit            damaged;
      do entry.ctx = int'(stress_draw(NUM_CTX)); while (used[entry.ctx]);
      used[entry.ctx] = 1;
      damaged         = (stress_draw(4) == 0);
      if (damaged) entry.name = STRESS_DAMAGED[stress_draw(STRESS_DAMAGED_SIZE)];
      else entry.name = STRESS_POOL[stress_draw(STRESS_POOL_SIZE)];
      total = stress_stream_jobs(entry.name, macroblocks);
      fit   = (macroblocks == 0) ? 1 : int'(mb_left / (count - i)) / macroblocks;
      if (fit < 1) fit = 1;
      if (fit > total) fit = total;
      entry.jobs        = stress_between(1, fit);
      entry.weight      = 32'(stress_between(1, 15));
      entry.latency     = (latency_count < 2 && stress_draw(5) == 0);
      entry.start_delay = (stress_draw(3) == 0) ? 0 : 32'(stress_between(1, 40_000));
      entry.post_batch  = 32'(stress_between(0, 3));
      entry.poll_gap    = 32'(stress_between(100, 800));
      if (entry.latency) latency_count++;
      mb_left -= (macroblocks * entry.jobs < int'(mb_left)) ? 32'(macroblocks * entry.jobs) :
                                                            mb_left;

      // Stop, budget and slot release of this context
      pick               = int'(stress_draw(12));
      extra.special      = (stop_count >= STRESS_FULL_MAX_STOPS) ? STRESS_NONE :
                           (pick < 2) ? STRESS_HALT :
                           (pick < 3) ? STRESS_DISABLE :
                           (pick < 4) ? STRESS_DRAIN : STRESS_NONE;
      extra.stop_job     = int'(stress_draw(32'(entry.jobs)));
      extra.stop_delay   = 32'(stress_between(0, 20_000));
      extra.budget       = 0;
      if (extra.special == STRESS_NONE && !damaged && stress_draw(4) == 0) begin
        extra.budget = longint'(macroblocks) * longint'(stress_between(40, 400));
      end
      extra.hold_slots   = (extra.special == STRESS_NONE && stress_draw(3) == 0);
      extra.release_gap  = 32'(stress_between(200, 20_000));
      extra.release_seed = stress_draw(32'h7FFF_FFFF) + 1;
      if (extra.special != STRESS_NONE) stop_count++;
      drawn.push_back(entry);
      drawn_extra.push_back(extra);
    end

    if (!$value$plusargs("keep=%h", keep)) keep = '1;
    stress_ctx.delete();
    stress_extra.delete();
    foreach (drawn[i]) begin
      if (!keep[i]) continue;
      stress_ctx.push_back(drawn[i]);
      stress_extra.push_back(drawn_extra[i]);
    end
  endfunction

  function automatic string stress_extra_text(stress_extra_t extra);
    string text;
    case (extra.special)
      STRESS_HALT:    text = "halted";
      STRESS_DISABLE: text = "disabled";
      STRESS_DRAIN:   text = "halted then disabled";
      default:        text = "";
    endcase
    if (text != "") begin
      text = $sformatf("%s %0d cycles after its first R or D request of job %0d", text,
                       extra.stop_delay, extra.stop_job);
    end else if (extra.budget != 0) begin
      text = $sformatf("budget %0d", extra.budget);
    end else begin
      text = "full budget";
    end
    if (extra.hold_slots) text = $sformatf("%s, slots released within %0d cycles", text,
                                           extra.release_gap);
    return text;
  endfunction

  function automatic void stress_full_print();
    stress_print();
    $display("STRESS   long tail: %0d per mille of bursts up to %0d cycles later",
             stress_tail_permille, stress_tail_latency);
    foreach (stress_ctx[i]) begin
      $display("STRESS   [%0d] context %0d: %s", i, stress_ctx[i].ctx,
               stress_extra_text(stress_extra[i]));
      if (trace_on) begin
        $display("TRACE    [%0d] stop draw: job %0d, delay %0d", i, stress_extra[i].stop_job,
                 stress_extra[i].stop_delay);
      end
    end
  endfunction

  // ==========================================================================
  // Helpers of the full draw
  // ==========================================================================

  // Held slots given back in random order at random times, with releases of
  // slot numbers beyond SLOTS in between, which must be ignored
  task automatic stress_release(hv_stream_run run, int unsigned gap, int unsigned seed);
    int unsigned state;
    state = seed;
    while (!run.done) begin
      repeat (1 + run.draw(state, gap)) @(posedge clk);
      if (run.held_slots.size() != 0) begin
        int index;
        int slot;
        index = int'(run.draw(state, 32'(run.held_slots.size())));
        slot  = run.held_slots[index];
        run.held_slots.delete(index);
        run.drv.write_reg(CREG_SLOT_REL, 32'(slot));
      end else if (run.slot_count < 32 && run.draw(state, 4) == 0) begin
        run.drv.write_reg(CREG_SLOT_REL, 32'(run.slot_count) +
                          run.draw(state, 32'(32 - run.slot_count)));
      end
    end
    run.release_held(run.held_slots.size());
  endtask

  // A context is watched while it has a posted job and software holds none
  // of its slots
  task automatic stress_watch(hv_stream_run run);
    while (!run.done) begin
      sched_watch_set(run.ctx, run.jobs_posted > run.jobs_ended && run.held_slots.size() == 0);
      repeat (16) @(posedge clk);
    end
    sched_watch_set(run.ctx, 1'b0);
  endtask

  // Records of a context with a short budget: the model's records up to the
  // first timeout, and after it no status that a bitstream cannot cause
  task automatic stress_check_budget(hv_stream_run run);
    bit          timed_out;
    logic [31:0] errors;
    timed_out = 0;
    errors    = '0;
    foreach (run.job_result[i]) begin
      job_status_e status;
      status = job_status_e'(run.job_result[i][11:8]);
      errors |= 32'(run.job_result[i][31:16]);
      if (status == JOB_TIMEOUT) timed_out = 1;
      if (!timed_out) begin
        tb_check(status.name() == run.stream.job_status[i] &&
                 run.job_result[i][31:16] == 16'(run.stream.job_errors[i]), $sformatf(
                 "context %0d %s job %0d before any timeout: record %08h, model %s errors %04h",
                 run.ctx, run.stream.name, i, run.job_result[i], run.stream.job_status[i],
                 run.stream.job_errors[i]));
      end else begin
        tb_check(!(status inside {JOB_HALTED, JOB_ABORTED}), $sformatf(
                 "context %0d %s job %0d after a timeout: status %0d", run.ctx,
                 run.stream.name, i, status));
      end
    end
    tb_check(run.jobs_ended == run.job_count, $sformatf(
             "context %0d %s: %0d of %0d job records with a budget of %0d", run.ctx,
             run.stream.name, run.jobs_ended, run.job_count, run.budget));
    check_error_bits(run.ctx, errors, "budget context");
  endtask

  // Counts and error bits of a stopped context: the model's before the stop,
  // and in the drained job only the bits of its slices so far
  task automatic stress_check_drained(hv_stream_run run);
    foreach (run.job_result[i]) begin
      job_status_e status;
      logic [15:0] errors;
      logic [15:0] model_errors;
      status       = job_status_e'(run.job_result[i][11:8]);
      errors       = run.job_result[i][31:16];
      model_errors = 16'(run.stream.job_errors[i]);
      if (status inside {JOB_HALTED, JOB_ABORTED}) begin
        tb_check((errors & ~model_errors) == 0, $sformatf(
                 "context %0d %s job %0d drained by software: error bits %04h, the model's %04h",
                 run.ctx, run.stream.name, i, errors, model_errors));
      end else begin
        tb_check(errors == model_errors, $sformatf(
                 "context %0d %s job %0d before the stop: error bits %04h, model %04h", run.ctx,
                 run.stream.name, i, errors, model_errors));
      end
    end
  endtask

  // ==========================================================================
  // Run of the full draw
  // ==========================================================================

  // The locals of a module task that holds a fork are shared between
  // concurrent calls in this simulator, so the processes of each context
  // are forked from the single call of stress_full_execute and the tasks
  // they run hold no fork.
  hv_stream_run  stress_full_runs   [$];
  bit            stress_stop_done   [STRESS_FULL_MAX_CTX];
  bit            stress_stopped_k   [STRESS_FULL_MAX_CTX];
  hv_stream_run  stress_again_k     [STRESS_FULL_MAX_CTX];
  bit            stress_restart_done[STRESS_FULL_MAX_CTX];
  int            stress_side_left   [STRESS_FULL_MAX_CTX];

  // Records of a stopped context once both its run and its stop have ended,
  // then the same jobs on new windows
  task automatic stress_full_restart(int k);
    hv_stream_run  run;
    stress_extra_t extra;
    bit            halt;
    run   = stress_full_runs[k];
    extra = stress_extra[k];
    halt  = (extra.special != STRESS_DISABLE);
    while (!(run.done && stress_stop_done[k])) @(posedge clk);
    stress_check_stopped(run, halt);
    stress_check_drained(run);
    if (stress_stopped_k[k]) begin
      stress_reenable(run, halt && extra.special != STRESS_DRAIN, stress_again_k[k]);
    end
    stress_restart_done[k] = 1;
  endtask

  task automatic stress_full_execute();
    hv_stream_run runs   [$];
    hv_stream_run agains [$];
    bit           stopped[STRESS_FULL_MAX_CTX];
    hv_stream_run again  [STRESS_FULL_MAX_CTX];
    int unsigned  bound;
    int unsigned  count;

    stress_full_print();
    count = stress_ctx.size();
    bound = 4 * count * count + 8 * count;
    sched_contexts = count;
    sched_quantum  = stress_plan.quantum;
    regs.write(REG_SWITCH_N, 32'(stress_plan.switch_n));
    regs.write(REG_QUANTUM, 32'(stress_plan.quantum));
    u_dram.mean_latency  = stress_plan.dram_latency;
    u_dram.ready_percent = stress_plan.dram_ready;
    u_dram.gap_percent   = stress_plan.dram_gap;
    u_dram.write_delay   = stress_plan.write_delay;
    u_dram.tail_permille = stress_tail_permille;
    u_dram.tail_latency  = stress_tail_latency;
    bus.max_delay        = stress_plan.bus_delay;
    bus.ready_percent    = stress_plan.bus_ready;

    foreach (stress_ctx[i]) begin
      hv_stream_run  run;
      stress_extra_t extra;
      extra = stress_extra[i];
      run   = make_named(stress_ctx[i].ctx, stress_ctx[i].name);
      if (run == null) return;
      run.job_count       = stress_ctx[i].jobs;
      run.weight          = stress_ctx[i].weight;
      run.latency         = stress_ctx[i].latency;
      run.start_delay     = stress_ctx[i].start_delay;
      run.post_batch      = stress_ctx[i].post_batch;
      run.poll_gap        = stress_ctx[i].poll_gap;
      run.max_cycles      = 64'd8_000_000;
      run.check_stat_jobs = 0;
      if (extra.special != STRESS_NONE || extra.budget != 0) run.mode = EXPECT_ANY;
      if (extra.budget != 0) run.budget = extra.budget;
      if (extra.hold_slots) begin
        run.hold_slots = 1;
        run.keep_held  = 1;
      end
      sched_arm(run.ctx);
      sched_weight[run.ctx] = run.weight;
      stopped[i] = 0;
      again[i]   = null;
      runs.push_back(run);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) begin
      mon_arm(runs[i].ctx);
      runs[i].setup(model.map());
    end
    regs.write(REG_CTRL, 32'h1);

    // Every context at once, a stopped one enabled again once it is drained
    // Forked blocks index the draw by k, because Verilator 5.052 shares a
    // struct declared in the loop between the copies of a fork
    stress_full_runs = runs;
    foreach (runs[i]) begin
      automatic int            k     = i;
      automatic stress_extra_t extra = stress_extra[i];
      stress_stop_done[k]    = (extra.special == STRESS_NONE);
      stress_stopped_k[k]    = 0;
      stress_again_k[k]      = null;
      stress_restart_done[k] = (extra.special == STRESS_NONE);
      stress_side_left[k]    = 0;
      fork
        runs[k].run();
      join_none
      if (extra.special == STRESS_NONE) begin
        stress_side_left[k]++;
        fork
          begin
            stress_watch(runs[k]);
            stress_side_left[k]--;
          end
        join_none
        if (extra.hold_slots) begin
          stress_side_left[k]++;
          fork
            begin
              stress_release(runs[k], stress_extra[k].release_gap, stress_extra[k].release_seed);
              stress_side_left[k]--;
            end
          join_none
        end
      end else begin
        fork
          begin
            stress_stop(runs[k], stress_extra[k].special != STRESS_DISABLE,
                        stress_extra[k].stop_job, stress_extra[k].stop_delay,
                        stress_stopped_k[k], stress_extra[k].special == STRESS_DRAIN);
            stress_stop_done[k] = 1;
          end
          stress_full_restart(k);
        join_none
      end
    end
    stress_full_done = 0;
    while (stress_full_done < runs.size()) begin
      repeat (64) @(posedge clk);
      stress_full_done = 0;
      foreach (runs[i]) begin
        if (runs[i].done && stress_restart_done[i] && stress_side_left[i] == 0) begin
          stress_full_done++;
        end
      end
    end
    foreach (runs[i]) begin
      stopped[i] = stress_stopped_k[i];
      again[i]   = stress_again_k[i];
    end

    // Records, counters, errors, slots and waits of each context
    foreach (runs[i]) begin
      stress_extra_t extra;
      string         label;
      extra = stress_extra[i];
      label = $sformatf("context %0d %s:", runs[i].ctx, runs[i].stream.name);
      if (extra.special == STRESS_NONE) begin
        logic [31:0] expected;
        logic [31:0] held;
        check_stats_against(runs[i].ctx, runs[i], 1'b0, label);
        if (extra.budget != 0) begin
          stress_check_budget(runs[i]);
        end else begin
          expected = '0;
          for (int j = 0; j < runs[i].job_count; j++) begin
            expected |= 32'(runs[i].stream.job_errors[j]);
          end
          check_error_bits(runs[i].ctx, expected, label);
        end
        if (extra.hold_slots) begin
          runs[i].drv.read_reg(CREG_SLOT_HELD, held);
          tb_check(held == 0, $sformatf("%s SLOT_HELD %08h after every release", label, held));
        end
        tb_check(sched_wait_max[runs[i].ctx] <= bound, $sformatf(
                 "%s %0d grants to other contexts beyond its debt while it waited (cycle %0d), bound %0d",
                 label, sched_wait_max[runs[i].ctx], sched_wait_at[runs[i].ctx], bound));
        $display("MEASURE stress wait ctx %0d: %0d grants to others beyond its debt at most, bound %0d",
                 runs[i].ctx, sched_wait_max[runs[i].ctx], bound);
      end else if (stopped[i] && again[i] == null) begin
        tb_fail($sformatf("%s stopped context was not enabled again", label));
      end
      check_no_request_outside(runs[i].ctx, label);
      if (again[i] != null) agains.push_back(again[i]);
    end
    $display("MEASURE dbf flush other: %0d cycles", dbf_flush_other_cycles);
    if ($test$plusargs("want_flush_other")) begin
      tb_check(dbf_flush_other_cycles != 0,
               "D never wrote a held macroblock before another context's record");
    end
    check_contained($sformatf("stress seed %0d", stress_plan.seed));
    foreach (agains[i]) runs.push_back(agains[i]);
    report_all(runs);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  task automatic test_stress();
    int unsigned seed;
    string       fixed;
    int unsigned switch_n;
    int unsigned value;
    string       how;
    if ($test$plusargs("full")) begin
      if (!$value$plusargs("stress_seed=%d", seed)) seed = 1;
      stress_draw_full(seed);
      if ($value$plusargs("switch_n=%d", switch_n)) stress_plan.switch_n = switch_n;
      if ($value$plusargs("quantum=%d", value)) stress_plan.quantum = value;
      if ($value$plusargs("write_delay=%d", value)) stress_plan.write_delay = value;
      if ($value$plusargs("tail_permille=%d", value)) stress_tail_permille = value;
      if ($value$plusargs("stop_job=%d", value)) begin
        foreach (stress_extra[i]) stress_extra[i].stop_job = int'(value);
      end
      if ($value$plusargs("stop_delay=%d", value)) begin
        foreach (stress_extra[i]) stress_extra[i].stop_delay = value;
      end
      if ($value$plusargs("how=%s", how)) begin
        foreach (stress_extra[i]) begin
          if (stress_extra[i].special == STRESS_NONE) continue;
          case (how)
            "halt":    stress_extra[i].special = STRESS_HALT;
            "disable": stress_extra[i].special = STRESS_DISABLE;
            "drain":   stress_extra[i].special = STRESS_DRAIN;
            default:   tb_fail($sformatf("unknown +how=%s", how));
          endcase
        end
      end
      stress_full_execute();
      return;
    end
    if ($value$plusargs("fixed=%s", fixed)) begin
      stress_fixed_plan(fixed);
    end else begin
      if (!$value$plusargs("stress_seed=%d", seed)) seed = 1;
      stress_draw_plan(seed);
    end
    if ($value$plusargs("switch_n=%d", switch_n)) stress_plan.switch_n = switch_n;
    if ($value$plusargs("how=%s", how)) begin
      case (how)
        "halt":    stress_plan.special = STRESS_HALT;
        "disable": stress_plan.special = STRESS_DISABLE;
        "corrupt": stress_plan.special = STRESS_CORRUPT;
        "none":    stress_plan.special = STRESS_NONE;
        default:   tb_fail($sformatf("unknown +how=%s", how));
      endcase
    end
    stress_execute();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_stress_test(string name, output bit found);
    found = 1;
    case (name)
      "stress": test_stress();
      default:  found = 0;
    endcase
  endtask
