// ============================================================================
// tb_perf.sv : throughput, stage profile and scheduling bench for hv_top
// ============================================================================

module tb_perf;

  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_perf_pkg::*;

  localparam longint unsigned WATCHDOG_DEFAULT = 64'd400_000_000;
  localparam longint unsigned FAIR_CYCLES      = 64'd1_000_000;
  localparam int unsigned     LATENCY_EXTRA    = 3000;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset falls at time 1, so every asynchronous reset acts before the first clock edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always @(posedge clk) perf_cycle++;

  // ==========================================================================
  // AXI4 master wires
  // ==========================================================================

  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  hv_axil_if axil (.clk_i(clk));

  // ==========================================================================
  // Design and DRAM model
  // ==========================================================================

  hv_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awlock_o  (awlock),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awqos_o   (awqos),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arlock_o  (arlock),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arqos_o   (arqos),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .s_axil_awaddr_i (axil.awaddr),
      .s_axil_awprot_i (axil.awprot),
      .s_axil_awvalid_i(axil.awvalid),
      .s_axil_awready_o(axil.awready),
      .s_axil_wdata_i  (axil.wdata),
      .s_axil_wstrb_i  (axil.wstrb),
      .s_axil_wvalid_i (axil.wvalid),
      .s_axil_wready_o (axil.wready),
      .s_axil_bresp_o  (axil.bresp),
      .s_axil_bvalid_o (axil.bvalid),
      .s_axil_bready_i (axil.bready),
      .s_axil_araddr_i (axil.araddr),
      .s_axil_arprot_i (axil.arprot),
      .s_axil_arvalid_i(axil.arvalid),
      .s_axil_arready_o(axil.arready),
      .s_axil_rdata_o  (axil.rdata),
      .s_axil_rresp_o  (axil.rresp),
      .s_axil_rvalid_o (axil.rvalid),
      .s_axil_rready_i (axil.rready),
      .irq_o           (irq)
  );

  hv_axi_dram u_dram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  `define HV_PROFILE_NOW perf_cycle
  `include "hv_stage_profile.svh"

  // A macroblock out of E is progress for the stall check
  always @(posedge clk) begin
    if (rst_n && e_out_fire && e_out.hdr.kind == REC_MB) perf_activity = perf_cycle;
  end

  // E holder, from the grant to the switch or job end that releases it
  int              hold_ctx = -1;
  longint unsigned held_cycles [NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_ctx = -1;
    end else begin
      if (hold_ctx >= 0) held_cycles[hold_ctx]++;
      if (grant_fire) begin
        hold_ctx = int'(grant_now.ctx);
      end else if (u_dut.u_estage.switched_o ||
                   (done_fire && int'(u_dut.u_estage.job_done_o.ctx) == hold_ctx)) begin
        hold_ctx = -1;
      end
    end
  end

  // Charged cycles of the longest row of each context in the window, taken
  // between the row ends of its records out of E
  longint unsigned row_mark       [NUM_CTX];
  longint unsigned row_charged_max[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n && e_out_fire && e_out.hdr.kind == REC_MB) begin
      automatic int c = int'(e_out.hdr.ctx);
      if (e_out.hdr.first_in_pic) begin
        row_mark[c] = held_cycles[c];
      end
      if (e_out.hdr.row_end) begin
        if (fair_on && held_cycles[c] - row_mark[c] > row_charged_max[c]) begin
          row_charged_max[c] = held_cycles[c] - row_mark[c];
        end
        row_mark[c] = held_cycles[c];
      end
    end
  end

  // Cycles a context spends outside E, by what keeps it out. Counted only
  // while fair_on is set, so the warm-up is left out.
  bit              fair_on = 0;
  longint unsigned wait_idle     [NUM_CTX];
  longint unsigned wait_record   [NUM_CTX];
  longint unsigned wait_slot     [NUM_CTX];
  longint unsigned wait_desc     [NUM_CTX];
  longint unsigned wait_runnable [NUM_CTX];

  always @(posedge clk) begin
    if (rst_n && fair_on) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_dut.u_sched.active[c] && !u_dut.u_sched.in_e[c]) begin
          if (!u_dut.u_sched.backlogged[c]) begin
            wait_idle[c]++;
          end else if (u_dut.u_sched.ready_now[c]) begin
            wait_runnable[c]++;
          end else if (u_dut.u_sched.rec_two[c]) begin
            wait_record[c]++;
          end else if (!u_dut.u_sched.slot_free_i[c]) begin
            wait_slot[c]++;
          end else begin
            wait_desc[c]++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Test body
  // ==========================================================================

  hv_axil_driver bus;
  hv_reg_model   model;
  hv_reg_agent   regs;
  hv_ctx_driver  ctx_drv[NUM_CTX];

  longint unsigned region_base = 64'h10_0000_0000;

  function automatic hv_perf_stream load_plan(string plusarg);
    hv_perf_stream stream;
    string         plan;
    if (!$value$plusargs({plusarg, "=%s"}, plan)) begin
      tb_fail($sformatf("+%s= not given", plusarg));
      return null;
    end
    stream = new();
    if (!stream.load(plan)) return null;
    tb_note($sformatf("%s: %0dx%0d macroblocks, DPB %0d, %0d access units, %0d bytes",
                      stream.name, stream.width_mbs, stream.height_mbs, stream.dpb_size,
                      stream.au_offset.size(), stream.data.size()));
    return stream;
  endfunction

  // Every context gets its own 4 GB region
  function automatic hv_perf_run make_run(int ctx, hv_perf_stream stream);
    hv_perf_run run;
    run = new(ctx, stream, ctx_drv[ctx], regs, u_dram.store, axil,
              region_base + 64'h1_0000_0000 * ctx);
    return run;
  endfunction

  task automatic traffic_report(longint unsigned macroblocks);
    hv_dram_store store;
    store = u_dram.store;
    $display("PERF traffic read_bursts %0d write_bursts %0d read_beats %0d write_beats %0d activations %0d",
             store.read_bursts, store.write_bursts, store.read_beats, store.write_beats,
             store.activations);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // One stream in one context, pictures dumped for the MD5 step
  task automatic test_decode();
    hv_perf_stream stream;
    hv_perf_run    run;
    string         out_path;
    stream = load_plan("plan");
    if (stream == null) return;
    run = make_run(0, stream);
    if ($value$plusargs("out=%s", out_path)) run.out_path = out_path;
    run.setup(model.map());
    u_dram.store.clear_counters();
    profile_clear();
    cabad_requests       = 0;
    cabad_responses      = 0;
    cabad_element_cycles = 0;
    cabad_init_cycles    = 0;
    regs.write(REG_CTRL, 32'h1);
    profile_on = 1;
    run.run();
    profile_on = 0;

    tb_check(run.outputs_seen == stream.frames, $sformatf(
             "%s: %0d pictures output, expected %0d", stream.name, run.outputs_seen,
             stream.frames));
    tb_check(run.nv12_errors == 0, $sformatf("%s: %0d NV12 samples differ from the slot",
                                             stream.name, run.nv12_errors));
    $display("PERF stream %s jobs %0d of %0d mbs %0d cycles %0d charged %0d outputs %0d stalled %0d",
             stream.name, run.jobs_ended, run.job_count, run.mbs_total,
             (run.last_output_cycle > run.doorbell_cycle) ?
                 run.last_output_cycle - run.doorbell_cycle : 0,
             run.charged_total, run.outputs_seen, run.stalled);
    profile_report(stream.name, run.mbs_total);
    fixed_report();
    $display("PERF cabad requests %0d responses %0d element_cycles %0d init_cycles %0d",
             cabad_requests, cabad_responses, cabad_element_cycles, cabad_init_cycles);
    traffic_report(run.mbs_total);
  endtask

  // Four backlogged contexts weighted 4:2:1:1, charged cycles over 1 million cycles
  task automatic test_fair();
    hv_perf_stream   streams[4];
    hv_perf_run      runs   [4];
    int              ctx    [4] = '{1, 6, 17, 30};
    int unsigned     weight [4] = '{4, 2, 1, 1};
    longint unsigned charged_start [4];
    longint unsigned charged_end  [4];
    longint unsigned total;
    longint unsigned window;
    int unsigned     switch_n;
    window = FAIR_CYCLES;
    void'($value$plusargs("window=%d", window));
    if ($value$plusargs("switch_n=%d", switch_n)) regs.write(REG_SWITCH_N, 32'(switch_n));
    for (int i = 0; i < 4; i++) begin
      streams[i] = load_plan($sformatf("plan%0d", i));
      if (streams[i] == null) return;
      runs[i]             = make_run(ctx[i], streams[i]);
      runs[i].weight      = weight[i];
      runs[i].repeat_jobs = 1;
      // A display holds one picture while the next is decoded
      runs[i].display_slots = 1;
      runs[i].setup(model.map());
    end
    regs.write(REG_CTRL, 32'h1);
    fork
      runs[0].run();
      runs[1].run();
      runs[2].run();
      runs[3].run();
    join_none

    // Warm up until every context has decoded a macroblock
    for (int wait_cycles = 0; wait_cycles < 2_000_000; wait_cycles += 1000) begin
      if (mbs_out[ctx[0]] != 0 && mbs_out[ctx[1]] != 0 && mbs_out[ctx[2]] != 0 &&
          mbs_out[ctx[3]] != 0) break;
      repeat (1000) @(posedge clk);
    end

    // The statistics registers count only completed jobs, so the shares
    // are taken from the E holder seen at the grant port
    for (int i = 0; i < 4; i++) charged_start[i] = held_cycles[ctx[i]];
    fair_on = 1;
    repeat (window) @(posedge clk);
    fair_on = 0;
    total = 0;
    for (int i = 0; i < 4; i++) begin
      charged_end[i] = held_cycles[ctx[i]];
      total += charged_end[i] - charged_start[i];
    end
    for (int i = 0; i < 4; i++) begin
      $display("PERF fair ctx %0d stream %s weight %0d charged %0d mbs %0d jobs %0d stalled %0d",
               ctx[i], streams[i].name, weight[i], charged_end[i] - charged_start[i], mbs_out[ctx[i]],
               runs[i].jobs_ended, runs[i].stalled);
      tb_check(!runs[i].stalled && mbs_out[ctx[i]] != 0, $sformatf(
               "context %0d did not decode throughout the window", ctx[i]));
    end
    for (int i = 0; i < 4; i++) begin
      $display("PERF fairwait ctx %0d idle %0d record %0d slot %0d desc %0d runnable %0d row %0d",
               ctx[i], wait_idle[ctx[i]], wait_record[ctx[i]], wait_slot[ctx[i]],
               wait_desc[ctx[i]], wait_runnable[ctx[i]], row_charged_max[ctx[i]]);
      tb_check(wait_idle[ctx[i]] == 0 && wait_slot[ctx[i]] == 0, $sformatf(
               "context %0d was not backlogged throughout the window: %0d cycles with an empty ring, %0d waiting for a slot",
               ctx[i], wait_idle[ctx[i]], wait_slot[ctx[i]]));
    end
    $display("PERF fair window %0d total %0d", window, total);
    for (int i = 0; i < 4; i++) runs[i].stop = 1;
  endtask

  // A latency-class job posted while a normal context decodes a large intra picture
  task automatic test_latency();
    hv_perf_stream   long_stream;
    hv_perf_stream   short_stream;
    hv_perf_run      normal;
    hv_perf_run      urgent;
    int unsigned     switch_n;
    longint unsigned doorbell;
    longint unsigned bound;
    longint unsigned row_before;
    longint unsigned row_mean;
    int unsigned     rows_before;
    int              wait_mbs;
    long_stream   = load_plan("plan");
    short_stream = load_plan("lplan");
    if (long_stream == null || short_stream == null) return;
    if ($value$plusargs("switch_n=%d", switch_n)) regs.write(REG_SWITCH_N, 32'(switch_n));
    normal         = make_run(2, long_stream);
    urgent         = make_run(9, short_stream);
    urgent.latency = 1;
    normal.setup(model.map());
    urgent.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    fork
      normal.run();
    join_none

    // Doorbell in the middle of the third row
    wait_mbs = 2 * long_stream.width_mbs + long_stream.width_mbs / 2;
    while (mbs_out[2] < wait_mbs && !normal.done) @(posedge clk);

    // Row times of the preempted stream before the doorbell only
    rows_before = rows_done[2];
    row_before  = row_longest[2];
    row_mean    = (rows_before != 0) ? row_total[2] / rows_before : 0;
    watch_ctx   = 9;
    watch_seen  = 0;
    doorbell    = perf_cycle;
    fork
      urgent.run();
    join_none
    while (!watch_seen && perf_cycle - doorbell < 2_000_000) @(posedge clk);
    while (!urgent.done) @(posedge clk);
    normal.stop = 1;

    bound = row_before + LATENCY_EXTRA;
    $display("PERF latency doorbell %0d first_mb %0d start %0d row_longest %0d rows %0d row_mean %0d bound %0d seen %0d",
             doorbell, watch_first_mb, watch_first_mb - doorbell, row_before, rows_before,
             row_mean, bound, watch_seen);
    tb_check(rows_before >= 2, "the normal context finished fewer than two rows before the doorbell");
    tb_check_named(watch_seen && watch_first_mb - doorbell <= bound, "latency_bound", $sformatf(
             "latency-class start %0d cycles, bound %0d", watch_first_mb - doorbell, bound));
    tb_check(urgent.jobs_ended == urgent.job_count && urgent.bad_jobs == 0,
             "latency-class job did not end with status 0");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test_name;
    bus   = new(axil);
    model = new();
    regs  = new(bus, model);
    for (int c = 0; c < NUM_CTX; c++) ctx_drv[c] = new(c, regs, u_dram.store);
    bus.init();
    u_dram.store.check_windows = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "decode";

    repeat (10) @(posedge clk);
    #1 rst_n = 1'b1;
    model.reset();

    case (test_name)
      "decode":  test_decode();
      "fair":    test_fair();
      "latency": test_latency();
      default:   tb_fail($sformatf("unknown test %s", test_name));
    endcase

    tb_check(u_dram.store.violations == 0, "a burst left the registered windows");
    repeat (10) @(posedge clk);
    tb_report();
    $finish;
  end

  // Heartbeat for long runs, with the profile so far of a decode
  always @(posedge clk) begin
    if (perf_cycle % 64'd2_000_000 == 0 && perf_cycle != 0) begin
      longint unsigned total;
      total = 0;
      for (int c = 0; c < NUM_CTX; c++) total += mbs_out[c];
      tb_note($sformatf("cycle %0d: %0d macroblock records out of E", perf_cycle, total));
      if (profile_on) begin
        $display("PERF partial cycles %0d mbs %0d", profile_cycles, total);
        for (int u = 0; u < NUM_UNITS; u++) begin
          $display("PERF punit partial %s busy %0d starved %0d blocked %0d", UNIT_NAME[u],
                   count_busy[u], count_starved[u], count_blocked[u]);
        end
      end
    end
  end

  initial begin
    longint unsigned watchdog;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    repeat (watchdog) @(posedge clk);
    tb_fail("watchdog expired");
    tb_report();
    $finish;
  end

endmodule
