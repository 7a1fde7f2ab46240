// ============================================================================
// hv_axil_driver.svh : AXI4-Lite master with random delays
// ============================================================================

class hv_axil_driver;

  virtual hv_axil_if vif;
  int                max_delay      = 3;
  int                ready_percent  = 60;
  int                timeout_cycles = 20000;
  bit                write_busy;
  bit                read_busy;
  int unsigned       writes_done;
  int unsigned       reads_done;

  function new(virtual hv_axil_if vif);
    this.vif = vif;
  endfunction

  // Idle levels, driven directly so they hold from time zero and in reset
  function void init();
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.awvalid = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    write_busy  = 0;
    read_busy   = 0;
  endfunction

  // ==========================================================================
  // Write
  // ==========================================================================

  task automatic write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       output bit ok);
    int unsigned waited;
    bit          ready_now;
    bit          aw_ok;
    bit          w_ok;
    while (write_busy) @(vif.cb);
    write_busy = 1;
    aw_ok = 0;
    w_ok = 0;

    fork
      begin
        repeat (1 + urange(0, max_delay)) @(vif.cb);
        vif.awaddr  <= addr;
        vif.awprot  <= 3'b000;
        vif.awvalid <= 1'b1;
        waited = 0;
        do begin
          @(vif.cb);
          waited++;
        end while (vif.cb.awready !== 1'b1 && waited < timeout_cycles);
        vif.awvalid <= 1'b0;
        aw_ok = (waited < timeout_cycles);
      end
      begin
        int unsigned w_waited;
        repeat (1 + urange(0, max_delay)) @(vif.cb);
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        vif.wvalid <= 1'b1;
        w_waited = 0;
        do begin
          @(vif.cb);
          w_waited++;
        end while (vif.cb.wready !== 1'b1 && w_waited < timeout_cycles);
        vif.wvalid <= 1'b0;
        w_ok = (w_waited < timeout_cycles);
      end
    join

    ok = aw_ok && w_ok;
    if (ok) begin
      waited = 0;
      do begin
        ready_now = chance(ready_percent);
        vif.bready <= ready_now;
        @(vif.cb);
        waited++;
      end while (!(vif.cb.bvalid === 1'b1 && ready_now) && waited < timeout_cycles);
      vif.bready <= 1'b0;
      ok = (waited < timeout_cycles);
      if (ok && vif.cb.bresp !== 2'b00) begin
        tb_fail($sformatf("AXI4-Lite write 0x%04h: BRESP %b, expected OKAY", addr, vif.cb.bresp));
      end
    end
    if (!ok) tb_fail($sformatf("AXI4-Lite write 0x%04h timed out", addr));
    writes_done++;
    write_busy = 0;
  endtask

  // ==========================================================================
  // Read
  // ==========================================================================

  task automatic read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output bit ok);
    int unsigned waited;
    bit          ready_now;
    while (read_busy) @(vif.cb);
    read_busy = 1;
    data = 'x;

    repeat (1 + urange(0, max_delay)) @(vif.cb);
    vif.araddr  <= addr;
    vif.arprot  <= 3'b000;
    vif.arvalid <= 1'b1;
    waited = 0;
    do begin
      @(vif.cb);
      waited++;
    end while (vif.cb.arready !== 1'b1 && waited < timeout_cycles);
    vif.arvalid <= 1'b0;
    ok = (waited < timeout_cycles);

    if (ok) begin
      waited = 0;
      do begin
        ready_now = chance(ready_percent);
        vif.rready <= ready_now;
        @(vif.cb);
        waited++;
      end while (!(vif.cb.rvalid === 1'b1 && ready_now) && waited < timeout_cycles);
      vif.rready <= 1'b0;
      ok = (waited < timeout_cycles);
      if (ok) begin
        data = vif.cb.rdata;
        if (vif.cb.rresp !== 2'b00) begin
          tb_fail($sformatf("AXI4-Lite read 0x%04h: RRESP %b, expected OKAY", addr, vif.cb.rresp));
        end
      end
    end
    if (!ok) tb_fail($sformatf("AXI4-Lite read 0x%04h timed out", addr));
    reads_done++;
    read_busy = 0;
  endtask

endclass
