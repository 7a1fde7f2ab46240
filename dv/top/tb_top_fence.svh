// ============================================================================
// tb_top_fence.svh : job fences of references and records
// ============================================================================

  // ==========================================================================
  // Job starts and enables for the port order checks
  // ==========================================================================

  logic [15:0] fence_axil_addr = '0;

  always @(posedge clk) begin
    if (rst_n && powered) begin
      if (u_dut.u_estage.grant_valid_i && u_dut.u_estage.grant_ready_o &&
          !u_dut.u_estage.grant_i.resume) begin
        u_dram.note_job_start(int'(u_dut.u_estage.grant_i.ctx));
      end

      // ENABLE = 1 starts the context on an empty DPB
      if (axil.awvalid === 1'b1 && axil.awready === 1'b1) fence_axil_addr = axil.awaddr;
      if (axil.wvalid === 1'b1 && axil.wready === 1'b1 && axil.wdata[0] === 1'b1 &&
          fence_axil_addr >= 16'h0400 && fence_axil_addr < 16'h2400 &&
          fence_axil_addr[7:0] == CREG_CTRL) begin
        u_dram.forget_slots(int'((fence_axil_addr - 16'h0400) >> 8));
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Reads and writes answered in 16 to 24 cycles, no backpressure
  function automatic void fence_memory();
    u_dram.latency_low   = 16;
    u_dram.latency_span  = 8;
    u_dram.ready_percent = 100;
    u_dram.gap_percent   = 0;
    u_dram.record_log    = 1;
    u_dram.clear_slow_ranges();
  endfunction

  // Write responses of one area of the first slots of a run held back
  function automatic void fence_slow_area(hv_stream_run run, int slots, longint unsigned offset,
                                          longint unsigned bytes, int unsigned delay);
    for (int s = 0; s < slots; s++) begin
      longint unsigned base;
      base = run.drv.win_base[WIN_FRAME] + longint'(s) * run.slot_stride + offset;
      u_dram.add_slow_writes(longint'(swizzle(AXI_ADDR_W'(base), SLOT_W'(s), model.map())),
                             bytes, delay);
    end
  endfunction

  // ==========================================================================
  // Job records behind co-located writes of a switched-out context
  // ==========================================================================

  // Context 6 decodes 2x1 P pictures whose co-located motion writes are
  // answered 4,000 cycles late, with a free slot for every job so that only
  // the records hold it back. At QUANTUM 512 its turn ends with each job,
  // so context 7 takes E between two of its jobs. The port order checks
  // then see whether each job record of context 6 follows the co-located
  // writes of its job.
  task automatic test_fence_colocated();
    hv_stream_run slow;
    hv_stream_run other;
    hv_stream_run runs [$];
    int unsigned  delay;
    longint unsigned area;
    if (!$value$plusargs("write_delay=%d", delay)) delay = 4000;
    fence_memory();
    regs.write(REG_QUANTUM, 32'd512);
    slow  = make_named(6, "order/p2x1");
    other = make_named(7, "order/p1x1");
    if (slow == null || other == null) return;
    slow.slot_count = slow.stream.dpb_size + 1 + slow.job_count;
    runs = '{slow, other};
    foreach (runs[i]) runs[i].setup(model.map());
    area = 128 * longint'(slow.stream.width_mbs * slow.stream.height_mbs);
    fence_slow_area(slow, slow.slot_count, 3 * area, area, delay);
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    foreach (runs[i]) begin
      tb_check(runs[i].jobs_ended == runs[i].job_count && runs[i].mismatches == 0, $sformatf(
               "context %0d %s: %0d of %0d jobs ended, %0d pictures differ", runs[i].ctx,
               runs[i].stream.name, runs[i].jobs_ended, runs[i].job_count, runs[i].mismatches));
    end
    u_dram.clear_slow_ranges();
    report_all(runs);
  endtask

  task automatic run_fence_test(string name, output bit found);
    found = 1;
    case (name)
      "fence_colocated": test_fence_colocated();
      default:           found = 0;
    endcase
  endtask
