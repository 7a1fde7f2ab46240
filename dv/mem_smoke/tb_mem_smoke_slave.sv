// ============================================================================
// tb_mem_smoke_slave.sv : AXI4 memory with random latency and errors
// ============================================================================

module tb_mem_smoke_slave
  import hv_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic [AXI_ID_W-1:0]   awid_i,
  input  logic [AXI_ADDR_W-1:0] awaddr_i,
  input  logic [AXI_LEN_W-1:0]  awlen_i,
  input  logic [2:0]            awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [AXI_DATA_W-1:0] wdata_i,
  input  logic [AXI_STRB_W-1:0] wstrb_i,
  input  logic                  wlast_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  output logic [AXI_ID_W-1:0]   bid_o,
  output logic [1:0]            bresp_o,
  output logic                  bvalid_o,
  input  logic                  bready_i,

  input  logic [AXI_ID_W-1:0]   arid_i,
  input  logic [AXI_ADDR_W-1:0] araddr_i,
  input  logic [AXI_LEN_W-1:0]  arlen_i,
  input  logic [2:0]            arsize_i,
  input  logic [1:0]            arburst_i,
  input  logic                  arvalid_i,
  output logic                  arready_o,
  output logic [AXI_ID_W-1:0]   rid_o,
  output logic [AXI_DATA_W-1:0] rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic                  rvalid_o,
  input  logic                  rready_i
);

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       due;
  } burst_t;

  // ==========================================================================
  // Knobs and bookkeeping, set by the testbench
  // ==========================================================================

  logic [AXI_DATA_W-1:0]  mem [logic [AXI_ADDR_W-1:0]];
  logic [AXI_ADDR_W-1:0]  err_page = '1;
  logic [AXI_ADDR_W-1:0]  win_lo [$];
  logic [AXI_ADDR_W-1:0]  win_hi [$];
  int unsigned            ready_pct = 70;
  int unsigned            lat_min = 20;
  int unsigned            lat_max = 160;
  int unsigned            rd_extra = 0;
  bit                     check_war = 0;
  int unsigned            errors = 0;
  int unsigned            ar_count = 0;
  int unsigned            aw_count = 0;
  longint unsigned        now = 0;

  burst_t                 rd_q [$];
  burst_t                 aw_q [$];
  burst_t                 b_q [$];
  logic [AXI_DATA_W-1:0]  w_data_q [$];
  logic [AXI_STRB_W-1:0]  w_strb_q [$];
  logic                   w_last_q [$];
  bit                     rd_busy [64];
  bit                     wr_busy [64];

  burst_t                 r_cur;
  bit                     r_active = 0;
  int unsigned            r_beat;

  function automatic void fail(string msg);
    errors++;
    $display("SLAVE ERROR at %0d: %s", now, msg);
  endfunction

  function automatic bit in_window(logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi);
    foreach (win_lo[i]) begin
      if (lo >= win_lo[i] && hi <= win_hi[i]) return 1;
    end
    return 0;
  endfunction

  function automatic void check_burst(string kind, logic [AXI_ADDR_W-1:0] addr,
                                      logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    logic [AXI_ADDR_W-1:0] last;
    last = addr + ((AXI_ADDR_W'(len) + 1) << 4) - 1;
    if (size != 3'd4 || burst != 2'b01) fail($sformatf("%s size %0d burst %0d", kind, size, burst));
    if (addr[3:0] != 0) fail($sformatf("%s address %h unaligned", kind, addr));
    if (addr[AXI_ADDR_W-1:12] != last[AXI_ADDR_W-1:12]) fail($sformatf("%s %h crosses 4 KB", kind, addr));
    if (!in_window(addr, last + 1)) fail($sformatf("%s %h..%h outside every window", kind, addr, last));
  endfunction

  function automatic bit bursts_meet(logic [AXI_ADDR_W-1:0] a, int unsigned a_beats,
                                     logic [AXI_ADDR_W-1:0] b, int unsigned b_beats);
    return (a < b + AXI_ADDR_W'(16 * b_beats)) && (b < a + AXI_ADDR_W'(16 * a_beats));
  endfunction

  function automatic longint unsigned due_time();
    return now + lat_min + longint'($urandom_range(lat_max - lat_min));
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      r_active = 0;
      for (int i = 0; i < 64; i++) begin
        rd_busy[i] = 0;
        wr_busy[i] = 0;
      end
    end else begin
      now++;

      // Read address
      if (arvalid_i && arready_o) begin
        burst_t b;
        check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i);
        if (rd_busy[arid_i]) fail($sformatf("read ID %0d reused while busy", arid_i));
        rd_busy[arid_i] = 1;
        b.id    = arid_i;
        b.addr  = araddr_i;
        b.beats = int'(arlen_i) + 1;
        b.due   = due_time() + rd_extra;
        rd_q.push_back(b);
        ar_count++;
      end
      arready_o <= ($urandom_range(99) < ready_pct);

      // Read data, any due burst first, whole bursts
      if (rvalid_o && rready_i) begin
        r_beat++;
        if (rlast_o) begin
          rd_busy[rid_o] = 0;
          r_active = 0;
        end
      end
      if (!rvalid_o || rready_i) begin
        rvalid_o <= 1'b0;
        if (!r_active && rd_q.size() != 0) begin
          automatic int pick[$];
          foreach (rd_q[i]) if (rd_q[i].due <= now) pick.push_back(i);
          if (pick.size() != 0) begin
            automatic int k;
            k = pick[$urandom_range(pick.size() - 1)];
            r_cur = rd_q[k];
            rd_q.delete(k);
            r_active = 1;
            r_beat = 0;
          end
        end
        if (r_active && ($urandom_range(99) < ready_pct)) begin
          logic [AXI_ADDR_W-1:0] a;
          a = r_cur.addr + AXI_ADDR_W'(r_beat << 4);
          rvalid_o <= 1'b1;
          rid_o    <= r_cur.id;
          rdata_o  <= mem.exists(a) ? mem[a] : {AXI_DATA_W/32{32'hDEAD_BEEF}};
          rresp_o  <= (a[AXI_ADDR_W-1:12] == err_page[AXI_ADDR_W-1:12]) ? 2'b10 : 2'b00;
          rlast_o  <= (r_beat == r_cur.beats - 1);
        end
      end

      // Write address and data; data may lead its address
      if (awvalid_i && awready_o) begin
        burst_t b;
        check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i);
        // A write must not pass a read of its bytes that has not returned
        if (check_war) begin
          foreach (rd_q[i]) begin
            if (bursts_meet(awaddr_i, int'(awlen_i) + 1, rd_q[i].addr, rd_q[i].beats))
              fail($sformatf("AW %h over the read at %h before its data", awaddr_i, rd_q[i].addr));
          end
          if (r_active && bursts_meet(awaddr_i, int'(awlen_i) + 1, r_cur.addr, r_cur.beats))
            fail($sformatf("AW %h over the read at %h while its data returns", awaddr_i, r_cur.addr));
        end
        if (wr_busy[awid_i]) fail($sformatf("write ID %0d reused while busy", awid_i));
        wr_busy[awid_i] = 1;
        b.id    = awid_i;
        b.addr  = awaddr_i;
        b.beats = int'(awlen_i) + 1;
        aw_q.push_back(b);
        aw_count++;
      end
      awready_o <= ($urandom_range(99) < ready_pct);
      if (wvalid_i && wready_o) begin
        w_data_q.push_back(wdata_i);
        w_strb_q.push_back(wstrb_i);
        w_last_q.push_back(wlast_i);
      end
      wready_o <= ($urandom_range(99) < ready_pct);
      if (aw_q.size() != 0 && w_data_q.size() >= aw_q[0].beats) begin
        burst_t b;
        bit     bad;
        b = aw_q.pop_front();
        bad = (b.addr[AXI_ADDR_W-1:12] == err_page[AXI_ADDR_W-1:12]);
        for (int i = 0; i < b.beats; i++) begin
          logic [AXI_ADDR_W-1:0] a;
          logic [AXI_DATA_W-1:0] d;
          logic [AXI_DATA_W-1:0] s;
          logic                  l;
          a = b.addr + AXI_ADDR_W'(i << 4);
          d = w_data_q.pop_front();
          s = '0;
          for (int j = 0; j < AXI_STRB_W; j++) s[8*j +: 8] = {8{w_strb_q[0][j]}};
          void'(w_strb_q.pop_front());
          l = w_last_q.pop_front();
          if (l != (i == b.beats - 1)) fail($sformatf("WLAST wrong on beat %0d of %h", i, b.addr));
          if (!bad) mem[a] = ((mem.exists(a) ? mem[a] : {AXI_DATA_W/32{32'hDEAD_BEEF}}) & ~s) | (d & s);
        end
        b.due = due_time();
        b_q.push_back(b);
      end

      // Write response, any due burst first
      if (bvalid_o && bready_i) begin
        wr_busy[bid_o] = 0;
        bvalid_o <= 1'b0;
      end
      if ((!bvalid_o || bready_i) && b_q.size() != 0 && ($urandom_range(99) < ready_pct)) begin
        automatic int pick[$];
        foreach (b_q[i]) if (b_q[i].due <= now) pick.push_back(i);
        if (pick.size() != 0) begin
          automatic int k;
          k = pick[$urandom_range(pick.size() - 1)];
          bvalid_o <= 1'b1;
          bid_o    <= b_q[k].id;
          bresp_o  <= (b_q[k].addr[AXI_ADDR_W-1:12] == err_page[AXI_ADDR_W-1:12]) ? 2'b10 : 2'b00;
          b_q.delete(k);
        end
      end
    end
  end



  // R and B must never be held off by the unit
  always @(posedge clk_i) begin
    if (rst_ni && rvalid_o && !rready_i && now > 4) fail("R channel held off");
    if (rst_ni && bvalid_o && !bready_i && now > 4) fail("B channel held off");
  end

endmodule
