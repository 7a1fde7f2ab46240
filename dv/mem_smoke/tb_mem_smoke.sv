// ============================================================================
// tb_mem_smoke.sv : quick self-checking bench of hv_mem
// ============================================================================

`timescale 1ns / 1ps

module tb_mem_smoke;

  import hv_pkg::*;
  import hv_tb_cfg_pkg::*;

  localparam int unsigned NR       = NUM_RD_CLIENTS;
  localparam int unsigned NW       = NUM_WR_CLIENTS;
  localparam longint      WATCHDOG = 400_000;

  // Window w of context x starts at page WIN_PAGE * (x + 1) + WIN_GAP * w
  localparam int unsigned WIN_PAGE  = 'h400;
  localparam int unsigned WIN_GAP   = 'h20;
  localparam int unsigned WIN_PAGES = 'h10;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] data_t;

  // Expected outcome of one request
  typedef struct {
    int unsigned beats;
    data_t       data [$];
    bit          must_err;
    bit          may_err;
    bit          ordered;
  } expect_t;

  typedef struct {
    mem_req_t    req;
    data_t       data [$];
    logic [AXI_STRB_W-1:0] strb [$];
  } wjob_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  tb_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  logic [1:0]             win_re;
  wt_addr_t [1:0]         win_raddr;
  win_cfg_t [1:0]         win_rdata;
  glb_cfg_t               glb_cfg;
  logic [NUM_CTX-1:0]     drain;

  // Context x: enabled, window w at its own pages
  function automatic tb_ctx_cfg_t cfg_of(int x);
    tb_ctx_cfg_t cfg;
    cfg        = '0;
    cfg.enable = 1'b1;
    for (int w = 0; w < NUM_WIN; w++) begin
      cfg.win[w].base = PAGE_W'(WIN_PAGE * (x + 1) + WIN_GAP * w);
      cfg.win[w].size = PAGE_W'(WIN_PAGES);
    end
    return cfg;
  endfunction

  for (genvar x = 0; x < NUM_CTX; x++) begin : g_cfg
    assign ctx_cfg[x] = cfg_of(x);
  end

  logic [NR-1:0]          rd_req_valid;
  logic [NR-1:0]          rd_req_ready;
  mem_req_t [NR-1:0]      rd_req;
  logic [NR-1:0]          rd_rsp_valid;
  logic [NR-1:0]          rd_rsp_ready;
  mem_rsp_t [NR-1:0]      rd_rsp;

  logic [NW-1:0]          wreq_valid;
  logic [NW-1:0]          wreq_ready;
  mem_req_t [NW-1:0]      wreq;
  logic [NW-1:0]          wdat_valid;
  logic [NW-1:0]          wdat_ready;
  mem_wdat_t [NW-1:0]     wdat;
  logic [NW-1:0]          wrsp_valid;
  logic [NW-1:0]          wrsp_ready;
  mem_wrsp_t [NW-1:0]     wrsp;

  logic [NUM_CTX-1:0]     busy;
  logic [NUM_CTX-1:0]     wr_pending;
  logic                   err_valid;
  logic [CTX_W-1:0]       err_ctx;
  logic [ERR_W-1:0]       err_code;

  logic [AXI_ID_W-1:0]    awid;
  logic [AXI_ADDR_W-1:0]  awaddr;
  logic [AXI_LEN_W-1:0]   awlen;
  logic [2:0]             awsize;
  logic [1:0]             awburst;
  logic                   awvalid;
  logic                   awready;
  logic [AXI_DATA_W-1:0]  wdata;
  logic [AXI_STRB_W-1:0]  wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  logic [AXI_ID_W-1:0]    bid;
  logic [1:0]             bresp;
  logic                   bvalid;
  logic                   bready;
  logic [AXI_ID_W-1:0]    arid;
  logic [AXI_ADDR_W-1:0]  araddr;
  logic [AXI_LEN_W-1:0]   arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic                   arvalid;
  logic                   arready;
  logic [AXI_ID_W-1:0]    rid;
  logic [AXI_DATA_W-1:0]  rdata;
  logic [1:0]             rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;

  hv_tb_win_table #(
    .PORTS(2)
  ) u_win_table (
    .clk_i  (clk),
    .cfg_i  (ctx_cfg),
    .re_i   (win_re),
    .raddr_i(win_raddr),
    .rdata_o(win_rdata)
  );

  hv_mem u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .glb_cfg_i       (glb_cfg),
    .win_re_o        (win_re),
    .win_raddr_o     (win_raddr),
    .win_rdata_i     (win_rdata),
    .drain_i         (drain),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        (rd_req),
    .rd_rsp_valid_o  (rd_rsp_valid),
    .rd_rsp_ready_i  (rd_rsp_ready),
    .rd_rsp_o        (rd_rsp),
    .wreq_valid_i    (wreq_valid),
    .wreq_ready_o    (wreq_ready),
    .wreq_i          (wreq),
    .wdat_valid_i    (wdat_valid),
    .wdat_ready_o    (wdat_ready),
    .wdat_i          (wdat),
    .wrsp_valid_o    (wrsp_valid),
    .wrsp_ready_i    (wrsp_ready),
    .wrsp_o          (wrsp),
    .busy_o          (busy),
    .wr_pending_o    (wr_pending),
    .err_valid_o     (err_valid),
    .err_ctx_o       (err_ctx),
    .err_code_o      (err_code),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_awlock_o  (),
    .m_axi_awcache_o (),
    .m_axi_awprot_o  (),
    .m_axi_awqos_o   (),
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
    .m_axi_arlock_o  (),
    .m_axi_arcache_o (),
    .m_axi_arprot_o  (),
    .m_axi_arqos_o   (),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_rid_i     (rid),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready)
  );

  tb_mem_smoke_slave u_slave (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .awid_i    (awid),
    .awaddr_i  (awaddr),
    .awlen_i   (awlen),
    .awsize_i  (awsize),
    .awburst_i (awburst),
    .awvalid_i (awvalid),
    .awready_o (awready),
    .wdata_i   (wdata),
    .wstrb_i   (wstrb),
    .wlast_i   (wlast),
    .wvalid_i  (wvalid),
    .wready_o  (wready),
    .bid_o     (bid),
    .bresp_o   (bresp),
    .bvalid_o  (bvalid),
    .bready_i  (bready),
    .arid_i    (arid),
    .araddr_i  (araddr),
    .arlen_i   (arlen),
    .arsize_i  (arsize),
    .arburst_i (arburst),
    .arvalid_i (arvalid),
    .arready_o (arready),
    .rid_o     (rid),
    .rdata_o   (rdata),
    .rresp_o   (rresp),
    .rlast_o   (rlast),
    .rvalid_o  (rvalid),
    .rready_i  (rready)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  data_t        shadow [addr_t];
  mem_req_t     rd_todo [NR][$];
  int unsigned  rd_gap [NR];
  expect_t      rd_exp [NR][int unsigned];
  int unsigned  rd_beat [NR];
  wjob_t        wr_todo [NW][$];
  mem_wdat_t    wd_todo [NW][$];
  expect_t      wr_exp [NW][int unsigned];
  int unsigned  wr_order [NW][$];
  int unsigned  rd_tag [NR];
  int unsigned  wr_tag [NW];

  int unsigned  failures = 0;
  int unsigned  checks = 0;
  int unsigned  rd_reqs = 0;
  int unsigned  err_reports [NUM_CTX];
  logic [ERR_W-1:0] err_codes [NUM_CTX];
  bit           auto_drain = 1'b0;
  bit           hold [NR];
  longint       cycle = 0;
  int unsigned  rd_taken [NR];
  int unsigned  wr_taken [NW];
  int unsigned  wr_taken_ctx [NUM_CTX];
  longint       rd_taken_at [NR];
  longint       wr_taken_at [NW];
  bit           lockstep = 1'b0;

  // Port events of the record under test: its read and its write
  addr_t        watch_lo = '1;
  addr_t        watch_hi = '0;
  logic [AXI_ID_W-1:0] watch_id;
  longint       watch_ar_at;
  longint       watch_r_at;
  longint       watch_aw_at;

  function automatic void fail(string msg);
    failures++;
    $display("FAIL at cycle %0d: %s", cycle, msg);
  endfunction

  function automatic addr_t win_base(int x, win_e w);
    return addr_t'(WIN_PAGE * (x + 1) + WIN_GAP * int'(w)) << PAGE_SHIFT;
  endfunction

  // Final address of beat i: the slot pattern XORed into the bank bits
  function automatic addr_t beat_addr(mem_req_t r, int i);
    logic [3:0] mask;
    addr_t      a;
    mask = 4'((5'd1 << (3'(glb_cfg.dram_map.bank_w_m1) + 3'd1)) - 5'd1);
    a    = r.addr + addr_t'(i << 4);
    if (!r.swz) return a;
    return a ^ (addr_t'(4'(r.slot) & mask) << glb_cfg.dram_map.bank_lo);
  endfunction

  // A swizzled burst must lie in pattern blocks that are inside the window
  function automatic bit inside_window(mem_req_t r);
    addr_t lo;
    addr_t hi;
    addr_t first;
    addr_t last;
    addr_t block;
    lo    = win_base(r.ctx, r.win);
    hi    = lo + (addr_t'(WIN_PAGES) << PAGE_SHIFT);
    block = addr_t'(1) << (glb_cfg.dram_map.bank_lo + glb_cfg.dram_map.bank_w_m1 + 1);
    first = r.addr;
    last  = r.addr + ((addr_t'(r.len) + 1) << 4);
    if (r.swz && beat_addr(r, 0) != r.addr) begin
      first = first & ~(block - 1);
      last  = (last + block - 1) & ~(block - 1);
    end
    return (first >= lo) && (last <= hi);
  endfunction

  function automatic data_t beat_at(addr_t a);
    return shadow.exists(a) ? shadow[a] : {AXI_DATA_W/32{32'hDEAD_BEEF}};
  endfunction

  // ==========================================================================
  // Request builders
  // ==========================================================================

  function automatic mem_req_t make_req(int x, win_e w, int unsigned ofs, int unsigned beats,
                                        bit swz, int unsigned slot, bit ref_fetch);
    mem_req_t r;
    r           = '0;
    r.ctx       = CTX_W'(x);
    r.win       = w;
    r.addr      = win_base(x, w) + addr_t'(ofs);
    r.len       = AXI_LEN_W'(beats - 1);
    r.swz       = swz;
    r.slot      = SLOT_W'(slot);
    r.ref_fetch = ref_fetch;
    return r;
  endfunction

  task automatic post_read(int c, mem_req_t r, bit must_err, bit may_err);
    expect_t e;
    addr_t   a;
    r.tag = MEM_TAG_W'(rd_tag[c]);
    rd_tag[c]++;
    e.beats    = int'(r.len) + 1;
    e.must_err = must_err || !inside_window(r);
    e.may_err  = may_err;
    e.ordered  = !r.ref_fetch;
    for (int i = 0; i < e.beats; i++) e.data.push_back(beat_at(beat_addr(r, i)));
    if (rd_exp[c].exists(int'(r.tag))) fail($sformatf("read tag %0d of client %0d reused", r.tag, c));
    rd_exp[c][int'(r.tag)] = e;
    rd_todo[c].push_back(r);
    rd_reqs++;
  endtask

  task automatic post_write(int c, mem_req_t r, bit must_err, bit may_err, bit update);
    wjob_t   j;
    expect_t e;
    addr_t   a;
    r.tag = MEM_TAG_W'(wr_tag[c]);
    wr_tag[c]++;
    e.beats    = int'(r.len) + 1;
    e.must_err = must_err || !inside_window(r);
    e.may_err  = may_err;
    e.ordered  = 1'b1;
    j.req      = r;
    for (int i = 0; i < e.beats; i++) begin
      data_t                 d;
      logic [AXI_STRB_W-1:0] s;
      a = beat_addr(r, i);
      d = {$urandom, $urandom, $urandom, $urandom};
      s = ($urandom_range(3) == 0) ? AXI_STRB_W'({$urandom}) : '1;
      j.data.push_back(d);
      j.strb.push_back(s);
      if (update && !e.must_err) begin
        data_t old;
        old = beat_at(a);
        for (int b = 0; b < AXI_STRB_W; b++) if (s[b]) old[8*b +: 8] = d[8*b +: 8];
        shadow[a] = old;
      end
    end
    wr_exp[c][int'(r.tag)] = e;
    wr_todo[c].push_back(j);
  endtask

  // ==========================================================================
  // Client drivers
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      wreq_valid   <= '0;
      wdat_valid   <= '0;
      rd_rsp_ready <= '0;
      wrsp_ready   <= '0;
    end else begin
      for (int c = 0; c < NR; c++) begin
        if (!rd_req_valid[c] || rd_req_ready[c]) begin
          rd_req_valid[c] <= 1'b0;
          if (rd_todo[c].size() != 0 && $urandom_range(99) >= rd_gap[c]) begin
            rd_req[c]       <= rd_todo[c].pop_front();
            rd_req_valid[c] <= 1'b1;
          end
        end
        rd_rsp_ready[c] <= !hold[c] && ($urandom_range(99) < 75);
      end
      for (int c = 0; c < NW; c++) begin
        if (!wreq_valid[c] || wreq_ready[c]) begin
          wreq_valid[c] <= 1'b0;
          if (wr_todo[c].size() != 0 && (lockstep || $urandom_range(3) != 0)) begin
            wjob_t j;
            j = wr_todo[c].pop_front();
            wreq[c]       <= j.req;
            wreq_valid[c] <= 1'b1;
            foreach (j.data[i]) begin
              mem_wdat_t d;
              d.data = j.data[i];
              d.strb = j.strb[i];
              d.last = (i == j.data.size() - 1);
              wd_todo[c].push_back(d);
            end
          end
        end
        if (!wdat_valid[c] || wdat_ready[c]) begin
          wdat_valid[c] <= 1'b0;
          if (wd_todo[c].size() != 0 && (lockstep || $urandom_range(3) != 0)) begin
            wdat[c]       <= wd_todo[c].pop_front();
            wdat_valid[c] <= 1'b1;
          end
        end
        wrsp_ready[c] <= ($urandom_range(99) < 75);
      end
    end
  end

  // ==========================================================================
  // Response checks
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int c = 0; c < NR; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_taken[c]++;
          rd_taken_at[c] = cycle;
        end
      end
      for (int c = 0; c < NW; c++) begin
        if (wreq_valid[c] && wreq_ready[c]) begin
          wr_taken[c]++;
          wr_taken_at[c] = cycle;
          wr_taken_ctx[wreq[c].ctx]++;
        end
      end
      for (int c = 0; c < NR; c++) begin
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          int unsigned t;
          t = int'(rd_rsp[c].tag);
          checks++;
          if (!rd_exp[c].exists(t)) begin
            fail($sformatf("read client %0d: response with unknown tag %0d", c, t));
          end else begin
            expect_t e;
            e = rd_exp[c][t];
            if (rd_beat[c] == 0 && e.ordered) begin
              // Plain reads come back in request order: no older plain tag may remain
              foreach (rd_exp[c][k]) begin
                if (rd_exp[c][k].ordered && k != t && ((t - k) & 8'hFF) < 128 && ((t - k) & 8'hFF) != 0) begin
                  fail($sformatf("read client %0d: tag %0d overtook tag %0d", c, t, k));
                end
              end
            end
            if (rd_rsp[c].err) begin
              if (!e.must_err && !e.may_err) fail($sformatf("read client %0d tag %0d: unexpected err", c, t));
              if (rd_rsp[c].data != '0) fail($sformatf("read client %0d tag %0d: err beat not zero", c, t));
            end else begin
              if (e.must_err) fail($sformatf("read client %0d tag %0d: missing err", c, t));
              else if (rd_rsp[c].data != e.data[rd_beat[c]])
                fail($sformatf("read client %0d tag %0d beat %0d: data %h, expected %h",
                               c, t, rd_beat[c], rd_rsp[c].data, e.data[rd_beat[c]]));
            end
            if (rd_rsp[c].last != (rd_beat[c] == e.beats - 1))
              fail($sformatf("read client %0d tag %0d: last on beat %0d of %0d", c, t, rd_beat[c], e.beats));
            if (rd_rsp[c].last) begin
              rd_exp[c].delete(t);
              rd_beat[c] = 0;
            end else begin
              rd_beat[c]++;
            end
          end
        end
      end
      for (int c = 0; c < NW; c++) begin
        if (wrsp_valid[c] && wrsp_ready[c]) begin
          int unsigned t;
          t = int'(wrsp[c].tag);
          checks++;
          if (!wr_exp[c].exists(t)) begin
            fail($sformatf("write client %0d: response with unknown tag %0d", c, t));
          end else begin
            if (wrsp[c].err && !wr_exp[c][t].must_err && !wr_exp[c][t].may_err)
              fail($sformatf("write client %0d tag %0d: unexpected err", c, t));
            if (!wrsp[c].err && wr_exp[c][t].must_err)
              fail($sformatf("write client %0d tag %0d: missing err", c, t));
            wr_exp[c].delete(t);
          end
        end
      end
      if (arvalid && arready && araddr < watch_hi && araddr + 16 * (arlen + 1) > watch_lo) begin
        watch_id    = arid;
        watch_ar_at = cycle;
      end
      if (rvalid && rready && rlast && watch_ar_at >= 0 && rid == watch_id) watch_r_at = cycle;
      if (awvalid && awready && awaddr < watch_hi && awaddr + 16 * (awlen + 1) > watch_lo)
        watch_aw_at = cycle;
      if (err_valid) begin
        err_reports[err_ctx]++;
        err_codes[err_ctx] |= err_code;
      end
      if (u_slave.errors != 0) begin
        fail("slave check");
        u_slave.errors = 0;
      end
    end
  end

  // Scheduler stand-in: an error report drains its context until it is idle
  always @(posedge clk) begin
    if (!rst_n) begin
      drain <= '0;
    end else if (auto_drain) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (err_valid && err_ctx == CTX_W'(x)) drain[x] <= 1'b1;
        else if (drain[x] && !busy[x]) drain[x] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  function automatic bit all_done();
    for (int c = 0; c < NR; c++) if (rd_todo[c].size() != 0 || rd_exp[c].size() != 0) return 0;
    for (int c = 0; c < NW; c++) begin
      if (wr_todo[c].size() != 0 || wd_todo[c].size() != 0 || wr_exp[c].size() != 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_done(string phase);
    longint start;
    start = cycle;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("watchdog in phase %s", phase));
        finish_test();
      end
    end
    repeat (20) @(posedge clk);
    for (int x = 0; x < NUM_CTX; x++) begin
      if (busy[x] && !drain[x]) fail($sformatf("phase %s: context %0d still busy", phase, x));
    end
  endtask

  task automatic finish_test();
    $display("checks %0d, read requests %0d, AR bursts %0d, AW bursts %0d",
             checks, rd_reqs, u_slave.ar_count, u_slave.aw_count);
    if (checks == 0) fail("no response checked");
    $display("RESULT: %0d passed, %0d failed", failures == 0 ? checks : 0, failures);
    $finish;
  endtask

  // Region of write client c: its own 8 KB in every window
  function automatic int unsigned region(int c);
    return c * 'h2000;
  endfunction

  // Writes from every client into its own region. Frame writes of one phase
  // share one slot, so the bank pattern moves regions without overlap.
  task automatic traffic(int x, int unsigned n, int unsigned max_beats, bit may_err);
    int unsigned slot;
    slot = $urandom_range(31);
    for (int c = 0; c < NW; c++) begin
      for (int i = 0; i < n; i++) begin
        int unsigned beats;
        int unsigned ofs;
        win_e        w;
        beats = 1 + $urandom_range(max_beats - 1);
        if (may_err) w = WIN_OUTPUT;
        else w = ($urandom_range(1) == 0) ? WIN_WORK : WIN_FRAME;
        ofs = region(c) + ($urandom_range(('h2000 - beats * 16) >> 4) << 4);
        post_write(c, make_req(x, w, ofs, beats, w == WIN_FRAME, slot, 1'b0), 1'b0, may_err,
                   !may_err);
      end
    end
  endtask

  task automatic reads(int x, int unsigned n, int unsigned max_beats, bit may_err);
    for (int c = 0; c < NR; c++) begin
      for (int i = 0; i < n; i++) begin
        int unsigned beats;
        int unsigned ofs;
        win_e        w;
        bit          swz;
        bit          rf;
        if (hold[c]) continue;
        beats = 1 + $urandom_range(max_beats - 1);
        rf    = (c == RD_MC);
        w     = (rf || $urandom_range(1)) ? WIN_FRAME : WIN_WORK;
        swz   = (w == WIN_FRAME) && (rf || $urandom_range(1));
        // Swizzled bursts stay inside one 8 KB bank block, or the pattern
        // could push their tail past the window end
        ofs   = ($urandom_range(WIN_PAGES / 2 - 1) << 13)
              + ($urandom_range(('h2000 - beats * 16) >> 4) << 4);
        post_read(c, make_req(x, w, ofs, beats, swz, $urandom_range(31), rf), 1'b0, may_err);
      end
    end
  endtask

  // Runs of contiguous one-beat fetches, as reference cache misses arrive
  task automatic merge_runs(int x, int unsigned runs);
    for (int i = 0; i < runs; i++) begin
      int unsigned ofs;
      int unsigned slot;
      slot = $urandom_range(31);
      ofs  = $urandom_range(WIN_PAGES * 16 - 1) << 8;
      for (int b = 0; b < 8; b++) begin
        post_read(RD_MC, make_req(x, WIN_FRAME, ofs + b * 16, 1, 1'b1, slot, 1'b1), 1'b0, 1'b0);
      end
    end
  endtask

  // Reads of work-window records, each followed by a write of the same
  // bytes once the unit has taken the read. The read must still return the
  // data from before the write. Each pair has its own record, so no read
  // meets an earlier write that is still open.
  task automatic write_after_read(int x, int unsigned n);
    int unsigned pairs[6][2] = '{
      '{RD_MVP, WR_MVP},
      '{RD_DBF, WR_DBF},
      '{RD_INTRA, WR_INTRA},
      '{RD_PICMGR, WR_PICMGR},
      '{RD_ESAVE, WR_ESAVE},
      '{RD_PICMGR, WR_BSFE}
    };
    for (int i = 0; i < n; i++) begin
      int unsigned rc;
      int unsigned wc;
      int unsigned ofs;
      int unsigned taken;
      int unsigned first;
      rc  = pairs[i % 6][0];
      wc  = pairs[i % 6][1];
      ofs = 'h8000 + (i << 6);
      taken = rd_taken[rc] + 1;
      post_read(rc, make_req(x, WIN_WORK, ofs, 4, 1'b0, 0, 1'b0), 1'b0, 1'b0);
      while (rd_taken[rc] < taken) @(posedge clk);
      first = $urandom_range(3);
      post_write(wc, make_req(x, WIN_WORK, ofs + 16 * first, 1 + $urandom_range(3 - first), 1'b0, 0,
                              1'b0), 1'b0, 1'b0, 1'b1);
      repeat ($urandom_range(12)) @(posedge clk);
    end
  endtask

  // A read and a write of the same work-window bytes, taken in one cycle
  // from different clients, with the read answered 300 cycles late. The
  // write must reach the port only after the read's data, and the read must
  // return the data from before the write.
  task automatic same_cycle(int x, int unsigned n);
    int unsigned pairs[6][2] = '{
      '{RD_MVP, WR_MVP},
      '{RD_DBF, WR_DBF},
      '{RD_INTRA, WR_INTRA},
      '{RD_PICMGR, WR_PICMGR},
      '{RD_ESAVE, WR_ESAVE},
      '{RD_PICMGR, WR_BSFE}
    };
    lockstep = 1'b1;
    u_slave.check_war = 1'b1;
    u_slave.rd_extra = 300;
    for (int i = 0; i < n; i++) begin
      int unsigned rc;
      int unsigned wc;
      int unsigned ofs;
      int unsigned first;
      int unsigned rd_next;
      int unsigned wr_next;
      rc      = pairs[i % 6][0];
      wc      = pairs[i % 6][1];
      ofs     = 'h9000 + (i << 6);
      first   = $urandom_range(3);
      rd_gap[rc] = 0;
      rd_next = rd_taken[rc] + 1;
      wr_next = wr_taken[wc] + 1;
      watch_lo    = win_base(x, WIN_WORK) + addr_t'(ofs);
      watch_hi    = watch_lo + 64;
      watch_ar_at = -1;
      watch_r_at  = -1;
      watch_aw_at = -1;
      post_read(rc, make_req(x, WIN_WORK, ofs, 4, 1'b0, 0, 1'b0), 1'b0, 1'b0);
      post_write(wc, make_req(x, WIN_WORK, ofs + 16 * first, 1 + $urandom_range(3 - first), 1'b0, 0,
                              1'b0), 1'b0, 1'b0, 1'b1);
      while (rd_taken[rc] < rd_next || wr_taken[wc] < wr_next) @(posedge clk);
      if (rd_taken_at[rc] != wr_taken_at[wc])
        fail($sformatf("pair %0d: read taken at cycle %0d, write at cycle %0d", i,
                       rd_taken_at[rc], wr_taken_at[wc]));
      wait_done("same_cycle");
      if (watch_aw_at < 0 || watch_r_at < 0 || watch_aw_at <= watch_r_at)
        fail($sformatf("pair %0d: write issued at cycle %0d, read data back at cycle %0d", i,
                       watch_aw_at, watch_r_at));
    end
    watch_lo = '1;
    watch_hi = '0;
    u_slave.rd_extra = 0;
    lockstep = 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  typedef enum {
    S_WRITE,
    S_READ,
    S_MERGE,
    S_WAIT,
    S_DRAIN_ON,
    S_DRAIN_OFF,
    S_BAD_READ,
    S_BAD_WRITE,
    S_ERR_PAGE,
    S_SLVERR_READ,
    S_DRAINED_READS,
    S_STALE_READ,
    S_RESET,
    S_HOLD,
    S_SCATTER,
    S_WAIT_OTHERS,
    S_IDLE_CHECK,
    S_DRAIN_MID,
    S_WAR,
    S_SAME_CYCLE
  } step_e;

  typedef struct {
    step_e       kind;
    int          x;
    int unsigned n;
    int unsigned beats;
    bit          may_err;
  } step_t;

  step_t steps [$];

  function automatic void add(step_e kind, int x = 0, int unsigned n = 0,
                              int unsigned beats = 1, bit may_err = 1'b0);
    step_t st;
    st.kind    = kind;
    st.x       = x;
    st.n       = n;
    st.beats   = beats;
    st.may_err = may_err;
    steps.push_back(st);
  endfunction

  // Every step kind has one call site, which keeps the build small
  task automatic run_step(step_t st);
    case (st.kind)
      S_WRITE:     traffic(st.x, st.n, st.beats, st.may_err);
      S_READ:      reads(st.x, st.n, st.beats, st.may_err);
      S_MERGE:     begin
        rd_gap[RD_MC] = 0;
        merge_runs(st.x, st.n);
      end
      S_WAIT:      wait_done(st.kind.name());
      S_DRAIN_ON:  begin
        drain[st.x] <= 1'b1;
        repeat (2) @(posedge clk);
      end
      S_DRAIN_OFF: begin
        if (busy[st.x]) fail($sformatf("context %0d still busy after its drain", st.x));
        drain[st.x] <= 1'b0;
        repeat (2) @(posedge clk);
      end
      S_BAD_READ:  post_read(RD_BSFE, make_req(st.x, WIN_BITSTREAM, WIN_PAGES * 4096 - 32, 4,
                                               1'b0, 0, 1'b0), 1'b1, 1'b1);
      S_BAD_WRITE: post_write(WR_DBF, make_req(st.x, WIN_OUTPUT, WIN_PAGES * 4096 + 4096, 2,
                                               1'b0, 0, 1'b0), 1'b1, 1'b1, 1'b0);
      S_ERR_PAGE:  u_slave.err_page = win_base(st.x, WIN_WORK) + 'h3000;
      S_SLVERR_READ: post_read(RD_DBF, make_req(st.x, WIN_WORK, 'h3000, 4, 1'b0, 0, 1'b0),
                               1'b1, 1'b1);
      S_DRAINED_READS: begin
        for (int c = 0; c < NR; c++) begin
          post_read(c, make_req(st.x, WIN_WORK, 'h100, 2, 1'b0, 0, 1'b0), 1'b1, 1'b1);
        end
      end
      // A read after a dropped write of its context must not see old data,
      // even before any drain starts
      S_STALE_READ: begin
        post_read(RD_BSFE, make_req(st.x, WIN_WORK, 'h200, 2, 1'b0, 0, 1'b0), 1'b1, 1'b0);
      end
      // Reset in mid-traffic. Writes for the next phase are queued during
      // reset, so the first requests arrive in the first cycle after it.
      S_RESET: begin
        if (busy == '0) fail("no traffic in flight at the reset");
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        for (int c = 0; c < NR; c++) begin
          rd_todo[c].delete();
          rd_exp[c].delete();
          rd_beat[c] = 0;
          rd_tag[c]  = 0;
          rd_gap[c]  = 0;
        end
        for (int c = 0; c < NW; c++) begin
          wr_todo[c].delete();
          wd_todo[c].delete();
          wr_exp[c].delete();
          wr_tag[c] = 0;
        end
        traffic(st.x, st.n, st.beats, 1'b0);
        @(negedge clk);
        rst_n = 1'b1;
      end
      S_HOLD: hold[st.x] = (st.n != 0);

      // Four-beat fetches in separate blocks, so none of them merge
      S_SCATTER: begin
        for (int i = 0; i < st.n; i++) begin
          post_read(RD_MC, make_req(st.x, WIN_FRAME, ($urandom_range(WIN_PAGES * 16 - 1) << 8) + 'h40,
                                    4, 1'b1, $urandom_range(31), 1'b1), 1'b0, 1'b0);
        end
      end

      // Every client but the held one must finish
      S_WAIT_OTHERS: begin
        longint start;
        bit     open;
        start = cycle;
        do begin
          @(posedge clk);
          open = 1'b0;
          for (int c = 0; c < NR; c++) begin
            if (c != st.x && (rd_todo[c].size() != 0 || rd_exp[c].size() != 0)) open = 1'b1;
          end
          if (cycle - start > WATCHDOG) begin
            fail("reads of other clients held behind a stalled client");
            finish_test();
          end
        end while (open);
      end

      S_IDLE_CHECK: repeat (st.n) @(posedge clk);

      // Drain once the first writes of the context are taken, while the
      // rest are still queued
      S_DRAIN_MID: begin
        while (wr_taken_ctx[st.x] < st.n) @(posedge clk);
        drain[st.x] <= 1'b1;
        repeat (2) @(posedge clk);
      end

      S_WAR: write_after_read(st.x, st.n);
      S_SAME_CYCLE: same_cycle(st.x, st.n);
      default: ;
    endcase
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    for (int x = 0; x < NUM_CTX; x++) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        u_slave.win_lo.push_back(win_base(x, win_e'(w)));
        u_slave.win_hi.push_back(win_base(x, win_e'(w)) + (addr_t'(WIN_PAGES) << PAGE_SHIFT));
      end
      err_reports[x] = 0;
      err_codes[x] = '0;
    end
    glb_cfg = '0;
    glb_cfg.dram_map.bank_lo   = 5'd13;
    glb_cfg.dram_map.bank_w_m1 = 2'd2;
    glb_cfg.dram_map.row_lo    = 5'd16;
    for (int c = 0; c < NR; c++) begin
      hold[c] = 1'b0;
      rd_gap[c] = 40;
      rd_tag[c] = 0;
      rd_beat[c] = 0;
    end
    for (int c = 0; c < NW; c++) wr_tag[c] = 0;
    for (int c = 0; c < NR; c++) rd_taken[c] = 0;
    for (int c = 0; c < NW; c++) wr_taken[c] = 0;
    for (int x = 0; x < NUM_CTX; x++) wr_taken_ctx[x] = 0;

    case (test)
      "basic": begin
        add(S_WRITE, 1, 10, 24);
        add(S_WRITE, 2, 6, 24);
        add(S_WAIT);
        add(S_READ, 1, 12, 32);
        add(S_READ, 2, 8, 32);
        add(S_WAIT);
      end
      "split": begin
        add(S_WRITE, 1, 4, 256);
        add(S_WAIT);
        add(S_READ, 1, 6, 256);
        add(S_WAIT);
      end
      "merge": begin
        add(S_WRITE, 1, 8, 16);
        add(S_WAIT);
        add(S_MERGE, 1, 30);
        add(S_WAIT);
      end
      "window": begin
        auto_drain = 1'b1;
        add(S_WRITE, 1, 6, 16);
        add(S_WAIT);
        add(S_READ, 1, 6, 16);
        add(S_READ, 2, 6, 16, 1'b1);
        add(S_BAD_READ, 2);
        add(S_BAD_WRITE, 2);
        add(S_WAIT);
      end
      "axierr": begin
        auto_drain = 1'b1;
        add(S_WRITE, 1, 6, 16);
        add(S_WAIT);
        add(S_ERR_PAGE, 2);
        add(S_READ, 1, 6, 16);
        add(S_READ, 2, 4, 16, 1'b1);
        add(S_SLVERR_READ, 2);
        add(S_WAIT);
      end
      "drain": begin
        add(S_WRITE, 1, 6, 16);
        add(S_WRITE, 3, 6, 16, 1'b1);
        add(S_READ, 3, 6, 16, 1'b1);
        add(S_IDLE_CHECK, 0, 60);
        add(S_DRAIN_ON, 3);
        add(S_DRAINED_READS, 3);
        add(S_WAIT);
        add(S_DRAIN_OFF, 3);
        add(S_WRITE, 3, 4, 16);
        add(S_WAIT);
        add(S_READ, 3, 6, 16);
        add(S_READ, 1, 6, 16);
        add(S_WAIT);
      end
      "stale": begin
        add(S_WRITE, 1, 4, 16);
        add(S_WAIT);
        add(S_BAD_WRITE, 2);
        add(S_WAIT);
        add(S_STALE_READ, 2);
        add(S_READ, 1, 4, 16);
        add(S_WAIT);
      end
      "reset": begin
        add(S_WRITE, 3, 6, 32, 1'b1);
        add(S_READ, 3, 8, 32, 1'b1);
        add(S_IDLE_CHECK, 0, 300);
        add(S_RESET, 1, 6, 24);
        add(S_WAIT);
        add(S_READ, 1, 8, 32);
        add(S_WAIT);
      end
      "stall": begin
        add(S_WRITE, 1, 6, 16);
        add(S_WAIT);
        add(S_HOLD, RD_MC, 1);
        add(S_SCATTER, 1, 40);
        add(S_IDLE_CHECK, 0, 400);
        add(S_READ, 1, 10, 32);
        add(S_WAIT_OTHERS, RD_MC);
        add(S_HOLD, RD_MC, 0);
        add(S_WAIT);
      end
      // Writes taken before a drain or halt complete without err
      "drain_writes": begin
        add(S_WRITE, 1, 8, 16);
        add(S_DRAIN_MID, 1, 4);
        add(S_WAIT);
        add(S_DRAIN_OFF, 1);
        add(S_READ, 1, 12, 32);
        add(S_WAIT);
      end
      "halt_writes": begin
        auto_drain = 1'b1;
        add(S_WRITE, 2, 2, 16);
        add(S_WAIT);
        add(S_BAD_WRITE, 2);
        add(S_WRITE, 2, 8, 16);
        add(S_WAIT);
        add(S_IDLE_CHECK, 0, 40);
        add(S_READ, 2, 12, 32);
        add(S_WAIT);
      end
      "write_after_read": begin
        add(S_WAR, 1, 120);
        add(S_WAIT);
        add(S_READ, 1, 12, 32);
        add(S_WAIT);
      end
      "read_write_same_cycle": begin
        add(S_WRITE, 1, 4, 16);
        add(S_WAIT);
        add(S_SAME_CYCLE, 1, 24);
        add(S_READ, 1, 8, 16);
        add(S_WAIT);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    foreach (steps[i]) run_step(steps[i]);

    if (test == "merge" && u_slave.ar_count >= rd_reqs) fail("no reference fetches were merged");
    if (test == "window" && (err_reports[2] == 0 || !err_codes[2][ERR_WINDOW]))
      fail("no window error reported for context 2");
    if (test == "axierr" && !err_codes[2][ERR_AXI]) fail("no AXI error reported for context 2");
    if (err_reports[1] != 0) fail("error reported for context 1");
    if (busy != '0) fail($sformatf("busy %h at the end", busy));
    if (wr_pending != '0) fail($sformatf("wr_pending %h at the end", wr_pending));
    finish_test();
  end

endmodule
