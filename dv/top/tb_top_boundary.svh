// ============================================================================
// tb_top_boundary.svh : slice, job and switch boundary cases
// ============================================================================

  // ==========================================================================
  // Damaged slice followed by a clean slice of the same picture
  // ==========================================================================

  task automatic test_slice_damage();
    string        name;
    hv_stream_run bad;
    hv_stream_run runs    [$];
    logic  [31:0] expected;
    int           ctx     [3] = '{3, 17, 28};
    int           weight  [3] = '{2, 5, 9};
    string        names   [3] = '{"cavlc_p", "cabac_i8x8", "cavlc_i"};
    if (!$value$plusargs("stream=%s", name)) name = "slice/cavlc_flip";
    regs.write(REG_SWITCH_N, 32'd2);
    regs.write(REG_QUANTUM, 32'd256);

    bad = make_named(9, name);
    if (bad == null) return;
    bad.budget          = 64'd200_000;
    bad.weight          = 3;
    bad.max_cycles      = 64'd1_500_000;
    bad.check_stat_jobs = 0;
    runs.push_back(bad);
    for (int i = 0; i < 3; i++) begin
      hv_stream_run good;
      good = make_named(ctx[i], names[i]);
      if (good == null) return;
      good.weight          = weight[i];
      good.max_cycles      = 64'd1_500_000;
      good.check_stat_jobs = 0;
      runs.push_back(good);
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);

    // Records and pixels are checked by the runners against the model
    tb_check(bad.jobs_ended == bad.job_count, $sformatf(
             "%s: %0d of %0d job records", name, bad.jobs_ended, bad.job_count));
    expected = '0;
    foreach (bad.stream.job_errors[i]) expected |= 32'(bad.stream.job_errors[i]);
    check_error_bits(9, expected, name);
    check_stats_against(9, bad, 1'b0, {name, ":"});
    for (int i = 0; i < 3; i++) begin
      check_error_bits(ctx[i], 32'h0, names[i]);
      check_stats_against(ctx[i], runs[i+1], 1'b0, {names[i], ":"});
    end
    check_no_request_outside(9, name);
    check_contained(name);
    report_all(runs);
  endtask

  // ==========================================================================
  // SLVERR on a work-window write while the context is switched out
  // ==========================================================================

  task automatic test_save_slverr();
    hv_stream_run    victim;
    hv_stream_run    runs [$];
    logic     [31:0] value;
    longint unsigned work_base;
    longint unsigned yield_cycle;
    longint unsigned resume_cycle;
    longint unsigned error_cycle;
    int unsigned     grants_at_yield;
    bit              armed;
    int              last;
    regs.write(REG_SWITCH_N, 32'd1);
    regs.write(REG_QUANTUM, 32'd32);

    victim = make_named(7, "cabac_p");
    if (victim == null) return;
    victim.mode       = EXPECT_HALT;
    victim.halt_bit   = ERR_AXI;
    victim.max_cycles = 64'd2_000_000;
    runs.push_back(victim);
    runs.push_back(make_named(15, "cavlc_p"));
    runs.push_back(make_named(24, "cabac_i8x8"));
    foreach (runs[i]) begin
      if (runs[i] == null) return;
      runs[i].max_cycles = 64'd2_000_000;
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    work_base = ctx_drv[7].win_base[WIN_WORK];
    sched_arm(7);
    regs.write(REG_CTRL, 32'h1);

    // After its first job record, the first yield of context 7 at a switch
    // point inside a row arms one SLVERR for a write to its picture or save
    // records (work window 0x13000 to 0x17FFF). A grant of context 7 before
    // that write withdraws it until the next yield.
    yield_cycle  = 0;
    resume_cycle = 0;
    error_cycle  = 0;
    armed        = 0;
    fork
      run_together(runs);
      begin
        while (!victim.done && u_dram.store.error_write_time == 0) begin
          @(posedge clk);
          if (!armed && victim.jobs_ended >= 1 && u_dut.u_estage.sp_valid_o &&
              u_dut.u_estage.sp_ack_i && u_dut.u_estage.sp_yield_i &&
              int'(u_dut.u_estage.sp_o.ctx) == 7 && u_dut.u_estage.sp_o.kind == SP_INTERVAL) begin
            u_dram.store.arm_write_error(work_base + 64'h1_3000, 64'h0_5000);
            armed           = 1;
            yield_cycle     = top_cycle;
            grants_at_yield = sched_grants[7];
          end else if (armed && sched_grants[7] != grants_at_yield) begin
            u_dram.store.error_write_armed = 0;
            armed = 0;
          end
        end
        if (u_dram.store.error_write_time != 0) begin
          error_cycle = top_cycle;
          while (!victim.done && sched_grants[7] == grants_at_yield) @(posedge clk);
          if (sched_grants[7] != grants_at_yield) resume_cycle = top_cycle;
        end
      end
    join
    u_dram.store.error_write_armed = 0;

    tb_check(u_dram.store.error_write_time != 0,
             "no save write of context 7 was issued while it was switched out mid-row");
    if (u_dram.store.error_write_time == 0) return;
    $display("MEASURE save SLVERR: context 7 yielded at a mid-row switch point at cycle %0d, its write at work-window offset 0x%05h was taken with SLVERR by cycle %0d, next grant at %0d (0 for none)",
             yield_cycle, u_dram.store.error_write_addr - work_base, error_cycle, resume_cycle);

    // The job in flight halts with the AXI bit alone, the earlier jobs as the model
    tb_check(victim.halt_seen == 1, "context 7: no job record of status 4 after the SLVERR");
    last = victim.job_result.size() - 1;
    for (int i = 0; i < last; i++) begin
      job_status_e status;
      status = job_status_e'(victim.job_result[i][11:8]);
      tb_check(status.name() == victim.stream.job_status[i] &&
               victim.job_result[i][31:16] == 16'(victim.stream.job_errors[i]), $sformatf(
               "context 7 job %0d before the SLVERR: record %08h, model %s errors %04h", i,
               victim.job_result[i], victim.stream.job_status[i], victim.stream.job_errors[i]));
    end
    if (last >= 0) begin
      tb_check(victim.job_result[last][11:8] == JOB_HALTED &&
               victim.job_result[last][31:16] == 16'(32'd1 << ERR_AXI), $sformatf(
               "context 7 job %0d: record %08h, expected status 4 and errors %04h", last,
               victim.job_result[last], 16'(32'd1 << ERR_AXI)));
    end
    wait_idle(7, 400);
    model.drained(7, 1'b1);
    ctx_drv[7].read_reg(CREG_STATUS, value);
    tb_check(value[1:0] == CTX_HALTED, $sformatf("context 7 STATUS %08h, expected halted", value));
    check_error_bits(7, 32'd1 << ERR_AXI, "SLVERR on a save write");
    ctx_drv[7].read_reg(CREG_DESC_CI, value);
    tb_check(value[15:0] == victim.desc_first + 16'(victim.jobs_ended), $sformatf(
             "context 7: DESC_CI %0d after %0d started jobs from %0d", value[15:0],
             victim.jobs_ended, victim.desc_first));
    tb_check(resume_cycle == 0 || resume_cycle > error_cycle, $sformatf(
             "context 7 resumed at cycle %0d, before the SLVERR write at %0d", resume_cycle,
             error_cycle));

    check_error_bits(15, 32'h0, "cavlc_p");
    check_error_bits(24, 32'h0, "cabac_i8x8");
    check_no_request_outside(7, "SLVERR context");
    check_contained("save SLVERR");
    report_all(runs);
  endtask

  // ==========================================================================
  // Disable and drain between two jobs, then a new job on the same windows
  // ==========================================================================

  task automatic test_stop_between_jobs();
    hv_stream_run first;
    hv_stream_run again;
    hv_stream_run neighbour;
    logic  [31:0] value;
    logic  [15:0] comp_pi;
    first     = make_named(11, "cavlc_p");
    again     = make_named(11, "cavlc_p");
    neighbour = make_named(20, "cabac_p");
    if (first == null || again == null || neighbour == null) return;
    first.job_count           = 1;
    again.job_count           = 2;
    first.poll_gap            = 20;
    neighbour.max_cycles      = 64'd2_500_000;
    neighbour.check_stat_jobs = 0;
    first.setup(model.map());
    neighbour.setup(model.map());
    regs.write(REG_SWITCH_N, 32'd2);
    regs.write(REG_QUANTUM, 32'd256);
    regs.write(REG_CTRL, 32'h1);

    fork
      neighbour.run();
      begin
        first.run();

        // Stopped with its job record written and no doorbell pending
        comp_pi = ctx_drv[11].comp_ci;
        tb_note($sformatf("context 11 disabled %0d cycles after its job record was collected",
                          top_cycle - first.end_cycle));
        ctx_drv[11].disable_ctx();
        wait_idle(11, 400);
        model.drained(11, 1'b0);
        ctx_drv[11].check_reg(CREG_STATUS, "STATUS idle after a disable between jobs");
        ctx_drv[11].read_reg(CREG_COMP_PI, value);
        tb_check(value[15:0] == comp_pi, $sformatf(
                 "context 11: COMP_PI %0d after a disable between jobs, %0d before", value[15:0],
                 comp_pi));
        ctx_drv[11].read_reg(CREG_DESC_CI, value);
        tb_check(value[15:0] == 16'd1, $sformatf("context 11: DESC_CI %0d after one job",
                                                 value[15:0]));
        check_error_bits(11, 32'h0, "disable between jobs");

        // Same windows, a new run of the stream from its IDR picture
        again.setup(model.map());
        ctx_drv[11].check_reg(CREG_STATUS, "STATUS enabled again");
        again.run();
      end
    join
    check_error_bits(11, 32'h0, "new job after the disable");
    check_error_bits(20, 32'h0, "cabac_p");
    check_no_request_outside(11, "context stopped between jobs");
    check_contained("stop between jobs");
    again.report();
    neighbour.report();
  endtask

  // ==========================================================================
  // Job end without a switch, then a picture that starts after a gap
  // ==========================================================================

  // Context 5 decodes picture 0 of slices alone and keeps the engine to its
  // job end. Context 6 posts the same picture with its first slice dropped
  // while 5 runs, so its first slice has first_mb_in_slice 4 and the slot
  // and POC of the picture that context 5 has just finished.
  task automatic test_open_picture();
    hv_stream_run first;
    hv_stream_run second;
    hv_stream_run runs [$];
    logic  [31:0] value;
    int           errors;
    first  = make_named(5, "slices");
    second = make_named(6, "slice/drop_first");
    if (first == null || second == null) return;
    first.job_count  = 1;
    first.weight     = 15;
    first.hold_slots = 1;
    first.keep_held  = 1;
    second.weight    = 1;
    runs = '{first, second};
    regs.write(REG_QUANTUM, 32'hF_FFFF);
    foreach (runs[i]) runs[i].setup(model.map());
    sched_arm(5);
    sched_arm(6);
    regs.write(REG_CTRL, 32'h1);

    fork
      first.run();
      begin
        while (sched_first_mb[5] == 0 && !first.done) @(posedge clk);
        second.run();
      end
    join

    // The case needs context 5 to end its job holding E, context 6 to be
    // granted next, and the two pictures to share slot and POC
    $display("MEASURE open picture: context 5 granted %0d times, %0d yields, job end at cycle %0d; context 6 doorbell at %0d, first grant at %0d",
             sched_grants[5], sched_yields[5], sched_job_done[5], second.doorbell_cycle,
             sched_first_grant[6]);
    tb_check(sched_grants[5] == 1 && sched_yields[5] == 0, $sformatf(
             "context 5 was switched during its job: %0d grants, %0d yields", sched_grants[5],
             sched_yields[5]));
    tb_check(second.doorbell_cycle < sched_job_done[5] &&
             sched_first_grant[6] >= sched_job_done[5], $sformatf(
             "context 6 posted at %0d and first granted at %0d, context 5 job end at %0d",
             second.doorbell_cycle, sched_first_grant[6], sched_job_done[5]));
    tb_check(first.output_slot.size() != 0 && second.output_slot.size() != 0,
             "no output record to compare slots");
    if (first.output_slot.size() != 0 && second.output_slot.size() != 0) begin
      tb_check(first.output_slot[0] == second.output_slot[0] &&
               first.output_poc[0] == second.output_poc[0], $sformatf(
               "context 5 slot %0d POC %0d, context 6 slot %0d POC %0d, the case needs both equal",
               first.output_slot[0], first.output_poc[0], second.output_slot[0],
               second.output_poc[0]));

      // Picture of context 5 again, its slot still held
      errors = first.compare_picture(first.stream.pic_frame[0], first.output_slot[0], 0,
                                     "slices picture 0 after context 6");
      tb_check(errors == 0, $sformatf(
               "context 5: %0d samples of its held picture changed while context 6 decoded",
               errors));
    end
    first.release_held(first.held_slots.size());
    ctx_drv[5].read_reg(CREG_SLOT_HELD, value);
    tb_check(value == 0, $sformatf("context 5: SLOT_HELD %08h after the release", value));
    check_error_bits(5, 32'h0, "slices");
    check_no_request_outside(6, "slice/drop_first");
    check_contained("open picture");
    report_all(runs);
  endtask

  // ==========================================================================
  // Error response to a write of the R stage
  // ==========================================================================

  // One SLVERR is armed for the first write into the R stage's part of the
  // work window after the victim's first job record, its above-row state
  // (+area=above) or its save record (+area=save, with a switch at every
  // switch point)
  task automatic test_rstage_write_error();
    hv_stream_run    victim;
    hv_stream_run    again;
    hv_stream_run    runs [$];
    logic     [31:0] value;
    longint unsigned work_base;
    longint unsigned area_offset;
    longint unsigned area_size;
    string           area;
    string           name;
    int              last;
    if (!$value$plusargs("area=%s", area)) area = "above";
    if (!$value$plusargs("stream=%s", name)) name = "cabac_p";
    case (area)
      "above": begin
        area_offset = 64'h1_C000;
        area_size   = 64'h0_4000;
        regs.write(REG_SWITCH_N, 32'd16);
        regs.write(REG_QUANTUM, 32'd2048);
      end
      "save": begin
        area_offset = 64'h1_6000;
        area_size   = 64'h0_1000;
        regs.write(REG_SWITCH_N, 32'd1);
        regs.write(REG_QUANTUM, 32'd32);
      end
      default: begin
        tb_fail($sformatf("unknown +area=%s", area));
        return;
      end
    endcase
    u_dram.write_delay = 100;

    victim = make_named(11, name);
    if (victim == null) return;
    victim.mode       = EXPECT_HALT;
    victim.halt_bit   = ERR_AXI;
    victim.job_count  = 3;
    runs.push_back(victim);
    runs.push_back(make_named(18, "cavlc_p"));
    runs.push_back(make_named(29, "cabac_i8x8"));
    foreach (runs[i]) begin
      if (runs[i] == null) return;
      runs[i].max_cycles = 64'd2_000_000;
      if (i != 0) runs[i].job_count = 2;
    end
    u_dram.store.clear_counters();
    foreach (runs[i]) runs[i].setup(model.map());
    work_base = ctx_drv[11].win_base[WIN_WORK];
    regs.write(REG_CTRL, 32'h1);

    fork
      run_together(runs);
      begin
        while (!victim.done && victim.jobs_ended < 1) @(posedge clk);
        if (!victim.done) u_dram.store.arm_write_error(work_base + area_offset, area_size);
      end
    join
    u_dram.store.error_write_armed = 0;

    tb_check(u_dram.store.error_write_time != 0, $sformatf(
             "no write of context 11 into work-window offsets 0x%05h to 0x%05h after its first job",
             area_offset, area_offset + area_size - 1));
    if (u_dram.store.error_write_time == 0) return;
    $display("MEASURE R-stage write error: context 11 write at work-window offset 0x%05h answered with an error at cycle %0d",
             u_dram.store.error_write_addr - work_base, u_dram.store.error_write_time);

    // Earlier jobs as the model, the job in flight halted with the AXI bit alone
    tb_check(victim.halt_seen == 1, "context 11: no job record of status 4 after the error");
    last = victim.job_result.size() - 1;
    for (int i = 0; i < last; i++) begin
      job_status_e status;
      status = job_status_e'(victim.job_result[i][11:8]);
      tb_check(status.name() == victim.stream.job_status[i] &&
               victim.job_result[i][31:16] == 16'(victim.stream.job_errors[i]), $sformatf(
               "context 11 job %0d before the error: record %08h, model %s errors %04h", i,
               victim.job_result[i], victim.stream.job_status[i], victim.stream.job_errors[i]));
    end
    if (last >= 0) begin
      tb_check(victim.job_result[last][11:8] == JOB_HALTED &&
               victim.job_result[last][31:16] == 16'(32'd1 << ERR_AXI), $sformatf(
               "context 11 job %0d: record %08h, expected status 4 and errors %04h", last,
               victim.job_result[last], 16'(32'd1 << ERR_AXI)));
    end
    wait_idle(11, 400);
    model.drained(11, 1'b1);
    ctx_drv[11].read_reg(CREG_STATUS, value);
    tb_check(value[1:0] == CTX_HALTED, $sformatf("context 11 STATUS %08h, expected halted", value));
    check_error_bits(11, 32'd1 << ERR_AXI, "error on an R-stage write");
    ctx_drv[11].read_reg(CREG_DESC_CI, value);
    tb_check(value[15:0] == victim.desc_first + 16'(victim.jobs_ended), $sformatf(
             "context 11: DESC_CI %0d after %0d started jobs from %0d", value[15:0],
             victim.jobs_ended, victim.desc_first));
    check_error_bits(18, 32'h0, "cavlc_p");
    check_error_bits(29, 32'h0, "cabac_i8x8");
    check_no_request_outside(11, "R-stage error context");

    // Enabled again on new windows, the stream decodes from its start
    ctx_drv[11].write_reg(CREG_ERROR, 32'hFFFF_FFFF);
    stress_reenable(victim, 1'b1, again);
    tb_check(again != null, "context 11 was not enabled again");
    check_contained("R-stage write error");
    if (again != null) runs.push_back(again);
    report_all(runs);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_boundary_test(string name, output bit found);
    found = 1;
    case (name)
      "slice_damage":      test_slice_damage();
      "save_slverr":       test_save_slverr();
      "stop_between_jobs": test_stop_between_jobs();
      "open_picture":      test_open_picture();
      "rstage_write_error": test_rstage_write_error();
      default:             found = 0;
    endcase
  endtask
