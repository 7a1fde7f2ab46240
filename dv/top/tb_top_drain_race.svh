// ============================================================================
// tb_top_drain_race.svh : job records and drains against work in flight
// ============================================================================

  // ==========================================================================
  // AXI transactions of one context
  // ==========================================================================

  int              race_ctx = -1;
  int              race_reads_open;
  int              race_writes_open;
  int              race_late_reads;
  bit              race_finish_seen;
  bit              race_rd_mine [int][$];
  bit              race_wr_mine [int][$];

  function automatic bit race_owns(int ctx, logic [AXI_ADDR_W-1:0] addr);
    for (int w = 0; w < NUM_WIN; w++) begin
      if (u_dram.store.inside_window(ctx, w, longint'(addr), 16)) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && powered && race_ctx >= 0) begin
      automatic hv_sched_pkg::ctx_fsm_e state = u_dut.u_sched.u_ctx.cstate_q[race_ctx];
      if (state == hv_sched_pkg::CS_FINISH) race_finish_seen = 1;
      if (arvalid && arready) begin
        automatic bit mine = race_owns(race_ctx, araddr);
        race_rd_mine[int'(arid)].push_back(mine);
        if (mine) begin
          race_reads_open++;
          if (race_finish_seen) begin
            race_late_reads++;
            tb_fail($sformatf("context %0d: read at 0x%010h issued at %0d in state %s, after its drain",
                              race_ctx, araddr, top_cycle, state.name()));
          end
        end
      end
      if (rvalid && rready && rlast && race_rd_mine.exists(int'(rid)) &&
          race_rd_mine[int'(rid)].size() != 0) begin
        if (race_rd_mine[int'(rid)].pop_front()) race_reads_open--;
      end
      if (awvalid && awready) begin
        automatic bit mine = race_owns(race_ctx, awaddr);
        race_wr_mine[int'(awid)].push_back(mine);
        if (mine) race_writes_open++;
      end
      if (bvalid && bready && race_wr_mine.exists(int'(bid)) &&
          race_wr_mine[int'(bid)].size() != 0) begin
        if (race_wr_mine[int'(bid)].pop_front()) race_writes_open--;
      end
    end
  end

  function automatic void race_watch(int ctx);
    race_ctx         = ctx;
    race_reads_open  = 0;
    race_writes_open = 0;
    race_late_reads  = 0;
    race_finish_seen = 0;
    race_rd_mine.delete();
    race_wr_mine.delete();
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Shuts R's input once the next record offered to R is the first
  // macroblock of the last row of the context's picture. The records behind
  // it then wait in the E-to-R buffer.
  task automatic race_stall_last_row(int ctx, int height);
    forever begin
      @(negedge clk);
      if (u_dut.r_mb_valid && int'(u_dut.r_mb.hdr.ctx) == ctx && u_dut.r_mb.hdr.kind == REC_MB &&
          int'(u_dut.r_mb.hdr.mb_y) == height - 1 && u_dut.r_mb.hdr.mb_x == '0) begin
        break;
      end
    end
    force u_dut.r_mb_valid = 1'b0;
    force u_dut.r_mb_ready = 1'b0;
    tb_note($sformatf("R input held at %0d, E-to-R records of context %0d: first of the last row",
                      top_cycle, ctx));
  endtask

  task automatic race_release();
    release u_dut.r_mb_valid;
    release u_dut.r_mb_ready;
    tb_note($sformatf("R input released at %0d", top_cycle));
  endtask

  task automatic race_wait_job_done(int ctx);
    while (sched_job_done[ctx] == 0) @(posedge clk);
  endtask

  // ==========================================================================
  // Job record after macroblocks that wait in the E-to-R buffer
  // ==========================================================================

  task automatic test_e2r_order();
    hv_stream_run run;
    int           ctx;
    ctx = 5;
    run = make_named(ctx, "slices");
    if (run == null) return;
    run.job_count = 1;
    u_dram.store.log_enable = 1;
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    sched_arm(ctx);
    fork
      run.run();
      begin
        race_stall_last_row(ctx, int'(run.stream.height_mbs));
        race_wait_job_done(ctx);
        repeat (4000) @(posedge clk);
        race_release();
      end
    join

    // The writes of the held row follow the release
    repeat (8000) @(posedge clk);
    check_record_order(ctx, "E-to-R wait");
    check_contained("E-to-R wait");
    run.report();
  endtask

  // ==========================================================================
  // Drain after E has ended the job, while R and D still work on it
  // ==========================================================================

  task automatic test_drain_after_end();
    string        how;
    bit           halt;
    hv_stream_run run;
    int           ctx;
    if (!$value$plusargs("how=%s", how)) how = "disable";
    halt = (how == "halt");
    ctx  = 6;
    u_dram.mean_latency = 400;
    run  = make_named(ctx, "slices");
    if (run == null) return;
    run.job_count       = 1;
    run.mode            = EXPECT_ANY;
    run.check_stat_jobs = 0;
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    sched_arm(ctx);
    fork
      run.run();
      begin
        race_wait_job_done(ctx);
        repeat (20) @(posedge clk);
        tb_check(u_dut.u_sched.rec_any[ctx] && !u_dut.u_sched.job_active[ctx] &&
                 (u_dut.rstage_busy[ctx] || u_dut.dstage_busy[ctx]), $sformatf(
                 "context %0d: R and D not working on the ended job at the %s", ctx, how));
        if (halt) ctx_drv[ctx].halt();
        else ctx_drv[ctx].disable_ctx();
      end
    join
    tb_check(run.job_result.size() == 1, $sformatf("context %0d: %0d job records", ctx,
                                                   run.job_result.size()));
    if (run.job_result.size() != 0) begin
      tb_check(run.job_result[0][11:8] == (halt ? JOB_HALTED : JOB_ABORTED), $sformatf(
               "context %0d: job record %08h after a %s that left the last row unwritten, expected status %0d",
               ctx, run.job_result[0], how, halt ? JOB_HALTED : JOB_ABORTED));
    end
    wait_idle(ctx, 400);
    model.drained(ctx, halt);
    ctx_drv[ctx].check_reg(CREG_STATUS, halt ? "STATUS halted" : "STATUS idle after disable");
    check_contained("drain after the job end");
  endtask

  // ==========================================================================
  // Drain with the read ahead of D: nothing is read for a drained context
  // ==========================================================================

  task automatic test_drain_idle_reads();
    string           how;
    bit              halt;
    hv_stream_run    run;
    int              ctx;
    logic     [31:0] status;
    longint unsigned limit;
    if (!$value$plusargs("how=%s", how)) how = "disable";
    halt = (how == "halt");
    ctx  = 7;
    run  = make_named(ctx, "cavlc_i");
    if (run == null) return;
    run.mode            = EXPECT_ANY;
    run.check_stat_jobs = 0;
    run.max_cycles      = 64'd400_000;
    u_dram.mean_latency = 400;
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    race_watch(ctx);
    fork
      run.run();
      begin
        // Drain once D has taken the first macroblock of the third row
        forever begin
          @(posedge clk);
          if (u_dut.rd_hdr_valid && u_dut.rd_hdr_ready && int'(u_dut.rd_hdr.hdr.ctx) == ctx &&
              u_dut.rd_hdr.hdr.kind == REC_MB && u_dut.rd_hdr.hdr.mb_y == 2 &&
              u_dut.rd_hdr.hdr.mb_x == '0) begin
            break;
          end
        end
        if (halt) ctx_drv[ctx].halt();
        else ctx_drv[ctx].disable_ctx();

        // STATUS back to back until the drain has ended
        limit = top_cycle + 200000;
        do begin
          ctx_drv[ctx].read_reg(CREG_STATUS, status);
        end while (status[1:0] == CTX_DRAINING && top_cycle < limit);
        tb_check(status[1:0] == (halt ? CTX_HALTED : CTX_IDLE), $sformatf(
                 "context %0d: STATUS %08h after the %s", ctx, status, how));
        tb_check(race_reads_open == 0 && race_writes_open == 0, $sformatf(
                 "context %0d: STATUS %08h with %0d reads and %0d writes unanswered", ctx, status,
                 race_reads_open, race_writes_open));
        run.abort = 1;
      end
    join
    repeat (3000) @(posedge clk);
    tb_check(race_late_reads == 0, $sformatf("context %0d: %0d reads issued after its drain", ctx,
                                             race_late_reads));
    tb_check(race_reads_open == 0 && race_writes_open == 0, $sformatf(
             "context %0d: %0d reads and %0d writes unanswered 3,000 cycles after its drain", ctx,
             race_reads_open, race_writes_open));
    race_ctx = -1;
    check_contained("drain with the read ahead");
  endtask

  task automatic run_drain_race_test(string name, output bit found);
    found = 1;
    case (name)
      "e2r_order":        test_e2r_order();
      "drain_after_end":  test_drain_after_end();
      "drain_idle_reads": test_drain_idle_reads();
      default:            found = 0;
    endcase
  endtask
