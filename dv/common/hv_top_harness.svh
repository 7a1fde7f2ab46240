// ============================================================================
// hv_top_harness.svh : hv_top with its DRAM model and port checks
// ============================================================================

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

  always @(posedge clk) `HV_HARNESS_CYCLE++;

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
  // Register agents
  // ==========================================================================

  hv_axil_driver bus;
  hv_reg_model   model;
  hv_reg_agent   regs;
  hv_ctx_driver  ctx_drv[NUM_CTX];

  task automatic harness_init();
    bus   = new(axil);
    model = new();
    regs  = new(bus, model);
    for (int c = 0; c < NUM_CTX; c++) ctx_drv[c] = new(c, regs, u_dram.store);
    bus.init();
    u_dram.store.check_windows = 1;
  endtask

  task automatic harness_release();
    repeat (10) @(posedge clk);
    #1 rst_n = 1'b1;
    model.reset();
  endtask

