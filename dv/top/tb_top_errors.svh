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

  localparam logic [7:0] STAT_OFFSETS[6] = '{CREG_STAT_JOBS, CREG_STAT_MBS, CREG_STAT_CONCEAL,
      CREG_STAT_ERRORS, CREG_STAT_CYC_LO, CREG_STAT_CYC_HI};

  // Job completions of one context and the counter reads that meet them
  int              stat_watch_ctx = -1;
  int unsigned     stat_done;
  int unsigned     stat_presented;
  int unsigned     stat_accepted;
  longint unsigned stat_done_cycles [$];
  longint unsigned stat_read_cycles [$];

  // Write responses to the watched context's completion ring. A completion
  // follows the last one of its job by a few cycles, measured on the first
  // job, so later reads can be aimed at the completion cycle.
  bit              ring_write [1 << AXI_ID_W][$];
  int unsigned     ring_responses;
  longint unsigned ring_response_cycle;
  longint          ring_lead [$];

  function automatic bit stat_read_of(int ctx);
    return axil.arvalid === 1'b1 && axil.araddr[15:8] == 8'(4 + ctx) &&
           axil.araddr[7:0] >= CREG_STAT_JOBS && axil.araddr[7:0] <= CREG_STAT_ERRORS;
  endfunction

  function automatic bit in_ring(int ctx, logic [AXI_ADDR_W-1:0] addr);
    return longint'(addr) >= ctx_drv[ctx].win_base[WIN_COMP] &&
           longint'(addr) < ctx_drv[ctx].win_base[WIN_COMP] + ctx_drv[ctx].win_size[WIN_COMP];
  endfunction

  always @(posedge clk) begin
    if (rst_n && stat_watch_ctx >= 0) begin
      if (u_dut.u_regs.stat_valid_i === 1'b1 &&
          u_dut.u_regs.stat_ctx_i == CTX_W'(stat_watch_ctx)) begin
        stat_done++;
        stat_done_cycles.push_back(top_cycle);
        ring_lead.push_back(longint'(top_cycle) - longint'(ring_response_cycle));
        if (stat_read_of(stat_watch_ctx)) begin
          stat_presented++;
          if (axil.arready === 1'b1) stat_accepted++;
        end
      end
      if (stat_read_of(stat_watch_ctx) && axil.arready === 1'b1) begin
        stat_read_cycles.push_back(top_cycle);
      end
      if (awvalid === 1'b1 && awready === 1'b1) begin
        ring_write[awid].push_back(in_ring(stat_watch_ctx, awaddr));
      end
      if (bvalid === 1'b1 && bready === 1'b1 && ring_write[bid].size() != 0) begin
        if (ring_write[bid].pop_front()) begin
          ring_responses++;
          ring_response_cycle = top_cycle;
        end
      end
    end
  end

  typedef struct {
    longint unsigned jobs;
    longint unsigned decoded;
    longint unsigned concealed;
    longint unsigned errors;
    longint unsigned charged;
  } stat_sums_t;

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
    logic     [31:0] high;
    bit              stop;
    int unsigned     near;
    int unsigned     aimed;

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

    // Every counter read over and over while a second stream decodes beside
    // a neighbour. The values read add up to the records, whatever cycle a
    // read met a job completion in.
    if (!$value$plusargs("stream=%s", name)) name = "conceal/b_cbp";
    second    = make_named(9, name);
    neighbour = make_named(8, "cavlc_p");
    if (second == null || neighbour == null) return;
    second.mode               = EXPECT_ANY;
    second.check_stat_jobs    = 0;
    neighbour.check_stat_jobs = 0;
    runs = '{second, neighbour};
    foreach (runs[i]) runs[i].setup(model.map());

    stat_done      = 0;
    stat_presented = 0;
    stat_accepted  = 0;
    ring_responses = 0;
    aimed          = 0;
    stat_done_cycles.delete();
    stat_read_cycles.delete();
    ring_lead.delete();
    foreach (ring_write[id]) ring_write[id].delete();
    stat_watch_ctx = 9;
    polled = '{default: 0};
    stop = 0;
    bus.ready_percent = 100;
    fork
      begin
        run_together(runs);
        stop = 1;
      end
      begin
        int unsigned turn;
        int unsigned seen;
        longint      lead;
        turn = 0;
        seen = 0;
        while (!stop) begin

          // After a ring response, a read aimed at the completion cycle
          // that the first job showed, swept over five cycles
          if (ring_responses != seen) begin
            seen = ring_responses;
            if (ring_lead.size() != 0) begin
              lead = longint'(ring_response_cycle) + ring_lead[0] + longint'(aimed % 5) - 4 -
                     longint'(top_cycle);
              if (lead > 0) repeat (lead) @(posedge clk);
              bus.max_delay = 0;
              ctx_drv[9].read_reg(CREG_STAT_JOBS, value);
              bus.max_delay = 3;
              polled.jobs += value;
              aimed++;
            end
          end

          // Otherwise every counter in turn
          ctx_drv[9].read_reg(STAT_OFFSETS[turn % 6], value);
          case (STAT_OFFSETS[turn % 6])
            CREG_STAT_JOBS:    polled.jobs      += value;
            CREG_STAT_MBS:     polled.decoded   += value;
            CREG_STAT_CONCEAL: polled.concealed += value;
            CREG_STAT_ERRORS:  polled.errors    += value;
            CREG_STAT_CYC_LO: begin
              ctx_drv[9].read_reg(CREG_STAT_CYC_HI, high);
              polled.charged += {high, value};
              turn++;
            end
            default: ;
          endcase
          turn++;
          repeat (turn % 3) @(posedge clk);
        end
      end
    join
    stat_watch_ctx    = -1;
    bus.ready_percent = 60;
    read_stats(9, counted);
    polled.jobs      += counted.jobs;
    polled.decoded   += counted.decoded;
    polled.concealed += counted.concealed;
    polled.errors    += counted.errors;
    polled.charged   += counted.charged;
    compare_sums(polled, record_sums(second), 1'b1, {name, " polled, records:"});
    check_error_status(second);

    // Aim: a read presented in the cycle of one of the context's completions
    near = 0;
    foreach (stat_read_cycles[r]) begin
      foreach (stat_done_cycles[d]) begin
        longint delta;
        delta = longint'(stat_read_cycles[r]) - longint'(stat_done_cycles[d]);
        if (delta >= -1 && delta <= 1) near++;
      end
    end
    $display("MEASURE stats: %0d counter reads (%0d aimed), %0d job completions, a read presented in the cycle of %0d of them and accepted in %0d, %0d reads accepted within one cycle of one, completions %p cycles after the last ring response",
             stat_read_cycles.size(), aimed, stat_done, stat_presented, stat_accepted, near,
             ring_lead);
    tb_check(stat_done == second.jobs_ended, $sformatf(
             "%0d completions seen on the statistics port, %0d job records", stat_done,
             second.jobs_ended));
    tb_check(stat_presented != 0, "no counter read was presented in the cycle of a job completion");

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
  // Dispatch
  // ==========================================================================

  task automatic run_error_test(string name, output bit found);
    found = 1;
    case (name)
      "conceal":   test_conceal();
      "stats":     test_stats();
      "regs_busy": test_regs_busy();
      default:     found = 0;
    endcase
  endtask
