// ============================================================================
// tb_top.sv : top-level harness for hv_top
// ============================================================================

module tb_top;

  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_top_pkg::*;

  localparam int unsigned WATCHDOG_DEFAULT = 1_500_000;

  // ==========================================================================
  // Clock, reset, interrupt
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The clock runs for three edges with rst_n high before the first reset,
  // so a synchronized reset net that starts low from the random initial
  // state still sees a falling edge. Assertions, the DRAM model and the port
  // checks wait for that reset.
  logic powered;
  logic dram_rst_n;

  assign dram_rst_n = rst_n & powered;

  initial begin
    powered = 1'b0;
    rst_n   = 1'b1;
    $assertoff;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b0;
    powered = 1'b1;
    $asserton;
  end

  always @(posedge clk) top_cycle++;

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
      .rst_ni   (dram_rst_n),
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

  // ==========================================================================
  // Port rules that hold in every test
  // ==========================================================================

  bit reset_reported = 0;
  bit sideband_reported = 0;

  always @(posedge clk) begin
    if (!rst_n && !reset_reported) begin
      if (awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0 || irq !== 1'b0 ||
          axil.bvalid !== 1'b0 || axil.rvalid !== 1'b0) begin
        tb_fail($sformatf("a valid or irq_o is not low in reset: awvalid %b wvalid %b arvalid %b irq %b, AXI4-Lite bvalid %b rvalid %b",
                          awvalid, wvalid, arvalid, irq, axil.bvalid, axil.rvalid));
        reset_reported = 1;
      end
    end
    if (rst_n && powered && !sideband_reported) begin
      if (arvalid === 1'b1 && (arlock !== 1'b0 || arcache !== 4'b0011 || arprot !== 3'b000 ||
                               arqos !== 4'd0)) begin
        tb_fail("AR side-band fields differ from 0, 4'b0011, 0, 0");
        sideband_reported = 1;
      end
      if (awvalid === 1'b1 && (awlock !== 1'b0 || awcache !== 4'b0011 || awprot !== 3'b000 ||
                               awqos !== 4'd0)) begin
        tb_fail("AW side-band fields differ from 0, 4'b0011, 0, 0");
        sideband_reported = 1;
      end
    end
  end

  // No AXI4-Lite channel is ready in the two synchronizer cycles after release
  int unsigned since_reset = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      if (powered && since_reset < 2 && (axil.awready === 1'b1 || axil.wready === 1'b1 ||
                              axil.arready === 1'b1)) begin
        tb_fail($sformatf("AXI4-Lite ready %0d cycles after reset release", since_reset + 1));
      end
      if (since_reset < 100) since_reset <= since_reset + 1;
    end
  end

  // ==========================================================================
  // Test body
  // ==========================================================================

  hv_axil_driver bus;
  hv_reg_model   model;
  hv_reg_agent   regs;
  hv_ctx_driver  ctx_drv[NUM_CTX];

  `include "tb_top_mem_monitor.svh"
  `include "tb_top_sched_monitor.svh"
  `include "tb_top_switch_cost.svh"
  `include "tb_top_mb_trace.svh"
  `include "tb_top_drain_trace.svh"
  `include "tb_top_mb_dump.svh"

  `define HV_PROFILE_NOW top_cycle
  `include "hv_stage_profile.svh"

  // Reset values and read-back of the global page
  task automatic test_reg_smoke();
    logic [31:0] value;
    hv_ctx_driver drv;
    dram_map_t    map;
    longint unsigned block;

    // First access in the cycle after reset ends
    regs.check(REG_ID, "ID");
    regs.check(REG_CTRL, "CTRL reset");
    regs.check(REG_SWITCH_N, "SWITCH_N reset");
    regs.check(REG_QUANTUM, "QUANTUM reset");
    regs.check(REG_DRAM_MAP, "DRAM_MAP reset");
    regs.check(REG_IRQ_ENABLE, "IRQ_ENABLE reset");
    regs.check(REG_CTX_IDLE, "CTX_IDLE reset");
    regs.check(16'h0030, "unmapped global");
    regs.check(16'hF000, "unmapped high");

    regs.write(REG_SWITCH_N, 32'd8);
    regs.write(REG_QUANTUM, 32'h12345);
    regs.write(REG_IRQ_ENABLE, 32'h8000_0001);
    regs.check(REG_SWITCH_N, "SWITCH_N");
    regs.check(REG_QUANTUM, "QUANTUM");
    regs.check(REG_IRQ_ENABLE, "IRQ_ENABLE");

    // Context 3 with the default 64 KB pattern block
    map   = model.map();
    block = pattern_block_bytes(map);
    drv   = ctx_drv[3];
    drv.set_window(WIN_BITSTREAM, 64'h01_0000_0000, 64'h0010_0000);
    drv.set_window(WIN_DESC, 64'h01_0010_0000, 64'h0000_1000);
    drv.set_window(WIN_COMP, 64'h01_0011_0000, 64'h0000_1000);
    drv.set_window(WIN_FRAME, 64'h01_0100_0000 + block / 2, 64'h0080_0000);
    drv.set_window(WIN_WORK, 64'h01_0020_0000, 64'h0004_0000);
    drv.set_window(WIN_OUTPUT, 64'h01_0200_0000, 64'h0040_0000);
    drv.configure(4, 5, 4, 2 * block, 1'b1, 5);
    drv.check_config();
    drv.check_reg(CREG_CTRL, "CTRL reset");
    drv.check_reg(CREG_STATUS, "STATUS idle");
    drv.check_reg(CREG_ERROR, "ERROR reset");

    // Misaligned frame-store base: refused with ERR_CONFIG
    drv.enable_ctx();
    drv.check_reg(CREG_CTRL, "CTRL after refused enable");
    drv.check_reg(CREG_STATUS, "STATUS after refused enable");
    drv.check_reg(CREG_ERROR, "ERROR after refused enable");
    regs.check(REG_CTX_IDLE, "CTX_IDLE after refused enable");
    drv.write_reg(CREG_ERROR, 32'hFFFF_FFFF);
    drv.check_reg(CREG_ERROR, "ERROR cleared");

    // Aligned base, misaligned stride: refused
    drv.set_window(WIN_FRAME, 64'h01_0100_0000, 64'h0080_0000);
    drv.configure(4, 5, 4, 2 * block + 64'h1000, 1'b1, 5);
    drv.enable_ctx();
    drv.check_reg(CREG_CTRL, "CTRL after misaligned stride");
    drv.check_reg(CREG_ERROR, "ERROR after misaligned stride");
    drv.write_reg(CREG_ERROR, 32'hFFFF_FFFF);

    // Aligned: the enable is taken, then a configuration write is refused
    drv.configure(4, 5, 4, 2 * block, 1'b1, 5);
    drv.enable_ctx();
    drv.check_reg(CREG_CTRL, "CTRL enabled");
    drv.check_reg(CREG_STATUS, "STATUS active");
    drv.write_reg(CREG_SLOTS, 32'd9);
    drv.check_reg(CREG_SLOTS, "SLOTS write while active");
    drv.check_reg(CREG_ERROR, "ERROR after write while active");

    // Disable with nothing posted drains at once
    drv.disable_ctx();
    value = 0;
    for (int i = 0; i < 100 && !value[3]; i++) regs.read(REG_CTX_IDLE, value);
    tb_check(value[3], "context 3 did not return to idle after disable");
    model.drained(3, 0);
    drv.check_reg(CREG_STATUS, "STATUS idle after disable");
    tb_check(irq === 1'b0, "irq_o high with no job posted");
  endtask

  // ==========================================================================
  // Stream decode helpers
  // ==========================================================================

  longint unsigned region_base = 64'h10_0000_0000;

  function automatic hv_stream load_stream(string name);
    hv_stream stream;
    stream = new(name);
    if (!stream.load()) begin
      tb_fail($sformatf("stream %s did not load", name));
      return null;
    end
    tb_note($sformatf("%s: %0dx%0d macroblocks, DPB %0d, %0d access units, %0d bytes", name,
                      stream.width_mbs, stream.height_mbs, stream.dpb_size,
                      stream.au_offset.size(), stream.data.size()));
    return stream;
  endfunction

  function automatic string neighbour_name();
    string name;
    if (!$value$plusargs("other=%s", name)) name = "cavlc_i8x8";
    return name;
  endfunction

  // Every context gets its own 4 GB region
  function automatic hv_stream_run make_run(int ctx, hv_stream stream);
    hv_stream_run run;
    run = new(ctx, stream, ctx_drv[ctx], regs, u_dram.store, axil,
              region_base + 64'h1_0000_0000 * ctx);
    mc_track(run);
    return run;
  endfunction

  task automatic traffic_report(longint unsigned macroblocks);
    hv_dram_store store;
    store = u_dram.store;
    if (macroblocks == 0) macroblocks = 1;
    $display("PROFILE traffic: %0d read bursts (%0.1f/MB), %0d write bursts (%0.1f/MB), %0d read beats, %0d write beats, %0d row activations (%0.1f/MB)",
             store.read_bursts, real'(store.read_bursts) / real'(macroblocks),
             store.write_bursts, real'(store.write_bursts) / real'(macroblocks),
             store.read_beats, store.write_beats, store.activations,
             real'(store.activations) / real'(macroblocks));
  endtask

  task automatic wait_idle(int ctx, int polls);
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < polls && !value[ctx]; i++) begin
      repeat (50) @(posedge clk);
      regs.read(REG_CTX_IDLE, value);
    end
    tb_check(value[ctx], $sformatf("context %0d not idle in CTX_IDLE", ctx));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // One stream, optionally only its first access units
  task automatic test_stream();
    string        name;
    int           jobs;
    hv_stream     stream;
    hv_stream_run run;
    if (!$value$plusargs("stream=%s", name)) name = "cavlc_i";
    stream = load_stream(name);
    if (stream == null) return;
    run = make_run(0, stream);
    if ($value$plusargs("jobs=%d", jobs)) run.job_count = jobs;
    u_dram.store.clear_counters();
    run.setup(model.map());
    profile_clear();
    regs.write(REG_CTRL, 32'h1);
    profile_on = $test$plusargs("profile");
    run.run();
    profile_on = 0;
    run.report();
    traffic_report(run.mbs_total);
    if ($test$plusargs("profile")) profile_summary(name, run.mbs_total);
  endtask

  // Three intra streams with a switch point at every macroblock
  task automatic test_multi();
    hv_stream     streams [3];
    hv_stream_run runs    [3];
    int           ctx     [3] = '{0, 13, 31};
    int           weight  [3] = '{1, 4, 15};
    string        names   [3] = '{"cavlc_i", "cavlc_i8x8", "slices"};
    int           jobs    [3] = '{0, 0, 1};
    longint unsigned macroblocks;
    int unsigned  switch_n;
    if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = 1;
    void'($value$plusargs("s0=%s", names[0]));
    void'($value$plusargs("s1=%s", names[1]));
    void'($value$plusargs("s2=%s", names[2]));
    void'($value$plusargs("j0=%d", jobs[0]));
    void'($value$plusargs("j1=%d", jobs[1]));
    void'($value$plusargs("j2=%d", jobs[2]));
    regs.write(REG_SWITCH_N, 32'(switch_n));
    regs.write(REG_QUANTUM, 32'd512);
    u_dram.store.clear_counters();
    for (int i = 0; i < 3; i++) begin
      streams[i] = load_stream(names[i]);
      if (streams[i] == null) return;
      runs[i]        = make_run(ctx[i], streams[i]);
      runs[i].weight = weight[i];
      if (jobs[i] != 0) runs[i].job_count = jobs[i];
      runs[i].setup(model.map());
    end
    profile_clear();
    regs.write(REG_CTRL, 32'h1);
    profile_on = $test$plusargs("profile");

    // One after another with +serial, which keeps the engine from switching
    if ($test$plusargs("serial")) begin
      for (int i = 0; i < 3; i++) runs[i].run();
    end else begin
      fork
        runs[0].run();
        runs[1].run();
        runs[2].run();
      join
    end
    profile_on = 0;
    macroblocks = 0;
    for (int i = 0; i < 3; i++) begin
      runs[i].report();
      macroblocks += runs[i].mbs_total;
    end
    traffic_report(macroblocks);
    if ($test$plusargs("profile")) profile_summary("multi", macroblocks);
  endtask

  // A context whose output window cannot hold its NV12 copy halts, the other decodes
  task automatic test_window();
    hv_stream     bad_stream;
    hv_stream     good_stream;
    hv_stream_run bad;
    hv_stream_run good;
    logic [31:0]  value;
    bad_stream  = load_stream("cavlc_i");
    good_stream = load_stream(neighbour_name());
    if (bad_stream == null || good_stream == null) return;
    bad              = make_run(2, bad_stream);
    bad.mode         = EXPECT_HALT;
    bad.output_size  = 64'h1000;
    good             = make_run(7, good_stream);
    bad.setup(model.map());
    good.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    fork
      bad.run();
      good.run();
    join
    tb_check(bad.halt_seen == 1, "context 2 ended without a job record of status 4");
    wait_idle(2, 200);
    ctx_drv[2].read_reg(CREG_STATUS, value);
    tb_check(value[1:0] == CTX_HALTED, $sformatf("context 2 STATUS %08h, expected halted", value));
    ctx_drv[2].read_reg(CREG_ERROR, value);
    tb_check(value[ERR_WINDOW], $sformatf("context 2 ERROR %08h without bit 8", value));
    tb_check(u_dram.store.violations == 0, "a burst left the registered windows");
    bad.report();
    good.report();
  endtask

  // Frame store one pattern block short of the slots: the job fails on the SPS limits
  task automatic test_frame_small();
    hv_stream     stream;
    hv_stream_run run;
    logic [31:0]  value;
    stream = load_stream("cavlc_i");
    if (stream == null) return;
    run      = make_run(4, stream);
    run.mode = EXPECT_ANY;
    run.plan(model.map());
    run.frame_size = run.frame_size - pattern_block_bytes(model.map());
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run.run();
    foreach (run.job_result[i]) begin
      tb_check(run.job_result[i][11:8] == JOB_FAILED && run.job_result[i][16+ERR_SPS_LIMIT],
               $sformatf("context 4 job %0d: record word 0 %08h, expected status 3 and bit 6", i,
                         run.job_result[i]));
    end
    tb_check(run.outputs_seen == 0, $sformatf("context 4: %0d pictures output from a frame store that is too small",
                                              run.outputs_seen));
    ctx_drv[4].read_reg(CREG_ERROR, value);
    tb_check(value[ERR_SPS_LIMIT], $sformatf("context 4 ERROR %08h without bit 6", value));
    run.report();
  endtask

  // Bytes flipped in one picture of a copy; the neighbour stays exact
  task automatic test_corrupt();
    hv_stream     bad_stream;
    hv_stream     good_stream;
    hv_stream_run bad;
    hv_stream_run good;
    string        name;
    bit           alone;
    alone = $test$plusargs("alone");
    if (!$value$plusargs("stream=%s", name)) name = "cavlc_i";
    bad_stream = load_stream(name);
    if (bad_stream == null) return;
    bad        = make_run(3, bad_stream);
    bad.mode   = EXPECT_ANY;
    bad.budget = 64'd400_000;
    bad.corrupt(1, 6);
    bad.setup(model.map());
    if (!alone) begin
      good_stream = load_stream(neighbour_name());
      if (good_stream == null) return;
      good = make_run(12, good_stream);
      good.setup(model.map());
    end
    regs.write(REG_CTRL, 32'h1);
    fork
      bad.run();
      if (!alone) good.run();
    join
    tb_check(bad.jobs_ended == bad.job_count, $sformatf(
             "corrupted context: %0d of %0d job records", bad.jobs_ended, bad.job_count));
    tb_check(u_dram.store.violations == 0, "a burst left the registered windows");
    bad.report();
    if (!alone) good.report();
  endtask

  // Error stream against the model's concealment, next to a clean context
  task automatic test_errors();
    hv_stream     bad_stream;
    hv_stream     good_stream;
    hv_stream_run bad;
    hv_stream_run good;
    string        name;
    if (!$value$plusargs("stream=%s", name)) name = "errors_cavlc";
    bad_stream  = load_stream(name);
    good_stream = load_stream(neighbour_name());
    if (bad_stream == null || good_stream == null) return;
    bad        = make_run(20, bad_stream);
    bad.budget = 64'd2_000_000;
    good       = make_run(21, good_stream);
    bad.setup(model.map());
    good.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    fork
      bad.run();
      good.run();
    join
    bad.report();
    good.report();
  endtask

  // Reset in mid-decode, a register access at once, then a clean decode
  task automatic test_reset();
    hv_stream     stream;
    hv_stream_run first;
    hv_stream_run second;
    int unsigned  reset_delay;
    string        name;
    if (!$value$plusargs("reset_delay=%d", reset_delay)) reset_delay = 400;
    if (!$value$plusargs("stream=%s", name)) name = "cavlc_i";
    stream = load_stream(name);
    if (stream == null) return;
    first = make_run(1, stream);
    first.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    fork
      first.run();
    join_none

    // Reset while the second picture is in the engine. Polled rather than
    // waited on, because Verilator evaluates a wait on a class member even
    // in tests that never create the object.
    while (first.jobs_ended < 1 && !first.done) @(posedge clk);
    repeat (reset_delay) @(posedge clk);
    tb_check_named(first.jobs_ended < first.job_count, "reset_place", "decode ended before the reset");
    first.abort = 1;
    while (!first.done) @(posedge clk);
    @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    bus.max_delay = 0;
    model.reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      u_dram.store.clear_windows(c);
      ctx_drv[c] = new(c, regs, u_dram.store);
    end
    regs.check(REG_ID, "ID after reset");
    bus.max_delay = 3;
    regs.check(REG_CTRL, "CTRL after reset");
    regs.check(REG_CTX_IDLE, "CTX_IDLE after reset");
    regs.check(REG_IRQ_STATUS, "IRQ_STATUS after reset");
    ctx_drv[1].check_reg(CREG_CTRL, "CTRL after reset");
    ctx_drv[1].check_reg(CREG_STATUS, "STATUS after reset");
    ctx_drv[1].check_reg(CREG_DESC_CI, "DESC_CI after reset");
    ctx_drv[1].check_reg(CREG_COMP_PI, "COMP_PI after reset");
    tb_check(irq === 1'b0, "irq_o high after reset");

    // Clean decode in a fresh region of the same context
    region_base = region_base + 64'h80_0000_0000;
    second = make_run(1, stream);
    second.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    second.run();
    second.report();
  endtask

  `include "tb_top_containment.svh"
  `include "tb_top_mc.svh"
  `include "tb_top_stats.svh"
  `include "tb_top_errors.svh"
  `include "tb_top_stress.svh"
  `include "tb_top_boundary.svh"
  `include "tb_top_picstart.svh"
  `include "tb_top_budget.svh"
  `include "tb_top_drain_race.svh"
  `include "tb_top_order.svh"
  `include "tb_top_psets.svh"
  `include "tb_top_colmotion.svh"
  `include "tb_top_shares.svh"
  `include "tb_top_front_stop.svh"
  `include "tb_top_streams.svh"
  `include "tb_top_budget_bound.svh"
  `include "tb_top_waw.svh"
  `include "tb_top_jobs.svh"
  `include "tb_top_fence.svh"
  `include "tb_top_ps_stop.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test_name;
    bit    found;
    bus   = new(axil);
    model = new();
    regs  = new(bus, model);
    for (int c = 0; c < NUM_CTX; c++) ctx_drv[c] = new(c, regs, u_dram.store);
    bus.init();
    u_dram.store.check_windows = 1;
    u_dram.store.check_issuer  = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_smoke";

    // Port order checks, in every test unless +no_order_check
    u_dram.check_order = !$test$plusargs("no_order_check");
    u_dram.check_war   = !$test$plusargs("no_order_check");

    // Writes over unanswered writes of another ID, in every test
    u_dram.check_waw = 1;

    repeat (10) @(posedge clk);
    #1 rst_n = 1'b1;
    model.reset();

    run_error_test(test_name, found);
    if (!found) run_containment_test(test_name, found);
    if (!found) run_mc_test(test_name, found);
    if (!found) run_stress_test(test_name, found);
    if (!found) run_boundary_test(test_name, found);
    if (!found) run_picstart_test(test_name, found);
    if (!found) run_budget_test(test_name, found);
    if (!found) run_drain_race_test(test_name, found);
    if (!found) run_order_test(test_name, found);
    if (!found) run_psets_test(test_name, found);
    if (!found) run_colmotion_test(test_name, found);
    if (!found) run_shares_test(test_name, found);
    if (!found) run_front_stop_test(test_name, found);
    if (!found) run_streams_test(test_name, found);
    if (!found) run_budget_bound_test(test_name, found);
    if (!found) run_waw_test(test_name, found);
    if (!found) run_jobs_test(test_name, found);
    if (!found) run_fence_test(test_name, found);
    if (!found) run_ps_stop_test(test_name, found);
    if (!found)
    case (test_name)
      "reg_smoke":   test_reg_smoke();
      "stream":      test_stream();
      "multi":       test_multi();
      "window":      test_window();
      "frame_small": test_frame_small();
      "corrupt":     test_corrupt();
      "errors":      test_errors();
      "reset":       test_reset();
      default:     tb_fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    mc_report();
    switch_cost_report();
    tb_report();
    $finish;
  end

  initial begin
    int unsigned watchdog;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    repeat (watchdog) @(posedge clk);
    tb_fail("watchdog expired");
    mc_report();
    tb_report();
    $finish;
  end

endmodule
