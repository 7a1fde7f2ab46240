// ============================================================================
// tb_top_waw.svh : write order under different AXI IDs
// ============================================================================

  // ==========================================================================
  // Narrow P pictures against out-of-order write responses
  // ==========================================================================

  // Reads answered in 40 to 200 cycles, write responses 10 to 1,500 cycles
  // after the last data beat, and write data landing only at the response
  function automatic void waw_memory();
    int unsigned write_high;
    if (!$value$plusargs("write_high=%d", write_high)) write_high = 1500;
    u_dram.latency_low    = 40;
    u_dram.latency_span   = 160;
    u_dram.write_low      = 10;
    u_dram.write_high     = write_high;
    u_dram.write_stats    = 1;
  endfunction

  // One context, or up to three sharing E at SWITCH_N 1 or 2 with a small
  // QUANTUM so that every switch point can move E to another context
  task automatic test_waw();
    string        names [3];
    int           ctx   [3] = '{0, 17, 29};
    hv_stream_run runs  [$];
    int unsigned  switch_n;
    int unsigned  quantum;
    if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = 1;
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 64;
    if (!$value$plusargs("s0=%s", names[0])) names[0] = "waw/p1x4_cavlc";
    if (!$value$plusargs("s1=%s", names[1])) names[1] = "";
    if (!$value$plusargs("s2=%s", names[2])) names[2] = "";
    waw_memory();
    regs.write(REG_SWITCH_N, 32'(switch_n));
    regs.write(REG_QUANTUM, 32'(quantum));

    foreach (names[i]) begin
      hv_stream_run run;
      if (names[i] == "") continue;
      run = make_named(ctx[i], names[i]);
      if (run == null) return;
      run.poll_gap = 100;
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
    check_contained("write order");
    tb_check_named(u_dram.stale_reads == 0, "stale_read", $sformatf(
                   "%0d read bursts returned data of a write that a later write of the same bytes should have replaced",
                   u_dram.stale_reads));
    tb_note($sformatf("DRAM: %0d write bursts over beats last written under another AXI ID, %0d write order failures",
                      u_dram.rewrite_count, u_dram.waw_count));
    report_all(runs);
  endtask

  task automatic run_waw_test(string name, output bit found);
    found = 1;
    case (name)
      "waw":   test_waw();
      default: found = 0;
    endcase
  endtask
