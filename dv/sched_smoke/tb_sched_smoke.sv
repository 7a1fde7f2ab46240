// ============================================================================
// tb_sched_smoke.sv : scheduler and register file smoke bench
// ============================================================================

`timescale 1ns / 1ps

module tb_sched_smoke;

  import hv_pkg::*;

  // ==========================================================================
  // Bench settings
  // ==========================================================================

  localparam int unsigned WATCHDOG    = 3_000_000;
  localparam int unsigned USED_CTX    = 4;
  localparam logic [39:0] DESC_AREA   = 40'h00_0010_0000;
  localparam logic [39:0] COMP_AREA   = 40'h00_0080_0000;
  localparam logic [39:0] CTX_SPAN    = 40'h00_0001_0000;
  localparam int unsigned DESC_LOG2   = 4;
  localparam int unsigned COMP_LOG2   = 6;
  localparam int unsigned MB_CYCLES   = 30;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle;
  string test_name;
  int unsigned passed;
  int unsigned failed;

  always #1 clk = ~clk;

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Wiring between the register file and the scheduler
  // ==========================================================================

  logic [AXIL_ADDR_W-1:0]  awaddr;
  logic                    awvalid;
  logic                    awready;
  logic [31:0]             wdata;
  logic [3:0]              wstrb;
  logic                    wvalid;
  logic                    wready;
  logic [1:0]              bresp;
  logic                    bvalid;
  logic                    bready;
  logic [AXIL_ADDR_W-1:0]  araddr;
  logic                    arvalid;
  logic                    arready;
  logic [31:0]             rdata;
  logic [1:0]              rresp;
  logic                    rvalid;
  logic                    rready;
  logic                    irq;

  ctx_cfg_t [NUM_CTX-1:0]        ctx_cfg;
  logic     [WT_PORTS-1:0] win_re;
  wt_addr_t [WT_PORTS-1:0] win_raddr;
  win_cfg_t [WT_PORTS-1:0] win_rdata;
  glb_cfg_t                      glb_cfg;
  logic                          glb_enable;
  logic [NUM_CTX-1:0][15:0]      desc_pi;
  logic [NUM_CTX-1:0][15:0]      comp_ci;
  logic [NUM_CTX-1:0]            halt_req;
  logic                          slot_rel_valid;
  logic [CTX_W-1:0]              slot_rel_ctx;
  logic [SLOT_W-1:0]             slot_rel_slot;
  ctx_state_e [NUM_CTX-1:0]      ctx_state;
  logic [NUM_CTX-1:0]            job_running;
  logic [NUM_CTX-1:0]            backlogged;
  logic [NUM_CTX-1:0][15:0]      desc_ci;
  logic [NUM_CTX-1:0][15:0]      comp_pi;
  logic [NUM_CTX-1:0]            irq_set;
  logic [NUM_CTX-1:0][ERR_W-1:0] err_set;
  logic                          stat_valid;
  logic [CTX_W-1:0]              stat_ctx;
  logic [MBADDR_W:0]             stat_mbs;
  logic [MBADDR_W:0]             stat_conceal;
  logic [47:0]                   stat_cycles;
  logic                          stat_error;
  logic [NUM_CTX-1:0]            slot_free;
  logic [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held;

  logic [NUM_CTX-1:0]            drain;
  logic [NUM_CTX-1:0]            estage_busy;
  logic [NUM_CTX-1:0]            rstage_busy;
  logic [NUM_CTX-1:0]            wr_pending;
  logic                          mem_err_valid;
  logic [CTX_W-1:0]              mem_err_ctx;
  logic [ERR_W-1:0]              mem_err_code;

  logic                          grant_valid;
  logic                          grant_ready;
  grant_t                        grant;
  logic                          sp_valid;
  sp_req_t                       sp;
  logic                          sp_ack;
  logic                          sp_yield;
  logic                          switched;
  logic                          job_done_valid;
  logic                          fence_valid = 1'b0;
  logic [CTX_W-1:0]              fence_ctx = '0;
  logic                          job_done_ready;
  job_done_t                     job_done;
  logic                          stop;
  logic                          out_valid;
  logic                          out_ready;
  out_rec_t                      out_rec;
  logic [CTX_W-1:0]              out_ctx;

  logic                          desc_req_valid;
  logic                          desc_req_ready;
  mem_req_t                      desc_req;
  logic                          desc_rsp_valid;
  logic                          desc_rsp_ready;
  mem_rsp_t                      desc_rsp;
  logic                          comp_wreq_valid;
  logic                          comp_wreq_ready;
  mem_req_t                      comp_wreq;
  logic                          comp_wdat_valid;
  logic                          comp_wdat_ready;
  mem_wdat_t                     comp_wdat;
  logic                          comp_wrsp_valid;
  logic                          comp_wrsp_ready;
  mem_wrsp_t                     comp_wrsp;

  // Only the scheduler reads the window table here
  assign win_re[WT_ESTAGE:WT_MEM_RD]    = '0;
  assign win_raddr[WT_ESTAGE:WT_MEM_RD] = '0;

  hv_regs u_regs (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awaddr_i  (awaddr),
    .s_axil_awprot_i  (3'd0),
    .s_axil_awvalid_i (awvalid),
    .s_axil_awready_o (awready),
    .s_axil_wdata_i   (wdata),
    .s_axil_wstrb_i   (wstrb),
    .s_axil_wvalid_i  (wvalid),
    .s_axil_wready_o  (wready),
    .s_axil_bresp_o   (bresp),
    .s_axil_bvalid_o  (bvalid),
    .s_axil_bready_i  (bready),
    .s_axil_araddr_i  (araddr),
    .s_axil_arprot_i  (3'd0),
    .s_axil_arvalid_i (arvalid),
    .s_axil_arready_o (arready),
    .s_axil_rdata_o   (rdata),
    .s_axil_rresp_o   (rresp),
    .s_axil_rvalid_o  (rvalid),
    .s_axil_rready_i  (rready),
    .irq_o            (irq),
    .ctx_cfg_o       (ctx_cfg),
    .win_re_i        (win_re),
    .win_raddr_i     (win_raddr),
    .win_rdata_o     (win_rdata),
    .glb_cfg_o        (glb_cfg),
    .glb_enable_o     (glb_enable),
    .desc_pi_o        (desc_pi),
    .comp_ci_o        (comp_ci),
    .halt_req_o       (halt_req),
    .slot_rel_valid_o (slot_rel_valid),
    .slot_rel_ctx_o   (slot_rel_ctx),
    .slot_rel_slot_o  (slot_rel_slot),
    .ctx_state_i      (ctx_state),
    .job_running_i    (job_running),
    .backlogged_i     (backlogged),
    .desc_ci_i        (desc_ci),
    .comp_pi_i        (comp_pi),
    .irq_set_i        (irq_set),
    .err_set_i        (err_set),
    .stat_valid_i     (stat_valid),
    .stat_ctx_i       (stat_ctx),
    .stat_mbs_i       (stat_mbs),
    .stat_conceal_i   (stat_conceal),
    .stat_cycles_i    (stat_cycles),
    .stat_error_i     (stat_error),
    .slot_free_i      (slot_free),
    .slot_held_i      (slot_held)
  );

  hv_sched u_sched (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .ctx_cfg_i        (ctx_cfg),
    .win_re_o         (win_re[WT_SCHED]),
    .win_raddr_o      (win_raddr[WT_SCHED]),
    .win_rdata_i      (win_rdata[WT_SCHED]),
    .glb_cfg_i         (glb_cfg),
    .glb_enable_i      (glb_enable),
    .desc_pi_i         (desc_pi),
    .comp_ci_i         (comp_ci),
    .halt_req_i        (halt_req),
    .ctx_state_o       (ctx_state),
    .job_running_o     (job_running),
    .backlogged_o      (backlogged),
    .desc_ci_o         (desc_ci),
    .comp_pi_o         (comp_pi),
    .irq_set_o         (irq_set),
    .err_set_o         (err_set),
    .stat_valid_o      (stat_valid),
    .stat_ctx_o        (stat_ctx),
    .stat_mbs_o        (stat_mbs),
    .stat_conceal_o    (stat_conceal),
    .stat_cycles_o     (stat_cycles),
    .stat_error_o      (stat_error),
    .drain_o           (drain),
    .estage_busy_i     (estage_busy),
    .rstage_busy_i     (rstage_busy),
    .dstage_busy_i     ('0),
    .mem_busy_i        ('0),
    .wr_pending_i      (wr_pending),
    .mem_err_valid_i   (mem_err_valid),
    .mem_err_ctx_i     (mem_err_ctx),
    .mem_err_code_i    (mem_err_code),
    .late_err_valid_i (1'b0),
    .late_err_ctx_i   ('0),
    .late_err_code_i  ('0),
    .slot_free_i       (slot_free),
    .grant_valid_o     (grant_valid),
    .grant_ready_i     (grant_ready),
    .grant_o           (grant),
    .sp_valid_i        (sp_valid),
    .sp_i              (sp),
    .sp_ack_o          (sp_ack),
    .sp_yield_o        (sp_yield),
    .switched_i        (switched),
    .job_done_valid_i  (job_done_valid),
    .job_done_ready_o  (job_done_ready),
    .job_done_i        (job_done),
    .fence_valid_i     (fence_valid),
    .fence_ctx_i       (fence_ctx),
    .mark_wait_i       ('0),
    .stop_o            (stop),
    .out_valid_i       (out_valid),
    .out_ready_o       (out_ready),
    .out_i             (out_rec),
    .out_ctx_i         (out_ctx),
    .desc_req_valid_o  (desc_req_valid),
    .desc_req_ready_i  (desc_req_ready),
    .desc_req_o        (desc_req),
    .desc_rsp_valid_i  (desc_rsp_valid),
    .desc_rsp_ready_o  (desc_rsp_ready),
    .desc_rsp_i        (desc_rsp),
    .comp_wreq_valid_o (comp_wreq_valid),
    .comp_wreq_ready_i (comp_wreq_ready),
    .comp_wreq_o       (comp_wreq),
    .comp_wdat_valid_o (comp_wdat_valid),
    .comp_wdat_ready_i (comp_wdat_ready),
    .comp_wdat_o       (comp_wdat),
    .comp_wrsp_valid_i (comp_wrsp_valid),
    .comp_wrsp_ready_o (comp_wrsp_ready),
    .comp_wrsp_i       (comp_wrsp)
  );

  assign slot_held = '0;

  // ==========================================================================
  // Memory: descriptor reads and record writes, random latency
  // ==========================================================================

  logic [127:0] mem [logic [35:0]];

  function automatic logic [127:0] mem_read(input logic [39:0] addr);
    return mem.exists(addr[39:4]) ? mem[addr[39:4]] : '0;
  endfunction

  typedef struct {
    mem_req_t        req;
    longint unsigned due;
  } pend_t;

  pend_t    rd_queue[$];
  pend_t    wr_queue[$];
  mem_wdat_t wdat_queue[$];
  pend_t    wrsp_queue[$];
  int       rd_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready  <= 1'b0;
      desc_rsp_valid  <= 1'b0;
      comp_wreq_ready <= 1'b0;
      comp_wdat_ready <= 1'b0;
      comp_wrsp_valid <= 1'b0;
      rd_beat = 0;
      rd_queue.delete();
      wr_queue.delete();
      wdat_queue.delete();
      wrsp_queue.delete();
    end else begin
      // Requests
      if (desc_req_valid && desc_req_ready) begin
        rd_queue.push_back('{req: desc_req, due: cycle + 10 + $urandom_range(0, 60)});
      end
      if (comp_wreq_valid && comp_wreq_ready) begin
        wr_queue.push_back('{req: comp_wreq, due: 0});
      end
      if (comp_wdat_valid && comp_wdat_ready) begin
        wdat_queue.push_back(comp_wdat);
      end
      desc_req_ready  <= ($urandom_range(0, 3) != 0);
      comp_wreq_ready <= ($urandom_range(0, 3) != 0);
      comp_wdat_ready <= ($urandom_range(0, 3) != 0);

      // Read beats, zeros and an error for a draining context
      if (desc_rsp_valid && desc_rsp_ready) begin
        desc_rsp_valid <= 1'b0;
        if (desc_rsp.last) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat = 1;
        end
      end else if (!desc_rsp_valid && rd_queue.size() != 0 && rd_queue[0].due <= cycle) begin
        mem_req_t req;
        req = rd_queue[0].req;
        desc_rsp_valid <= 1'b1;
        desc_rsp.tag   <= req.tag;
        desc_rsp.last  <= (rd_beat == 1);
        desc_rsp.err   <= drain[req.ctx];
        desc_rsp.data  <= drain[req.ctx] ? '0 : mem_read(req.addr + 40'(16 * rd_beat));
        check(req.win == WIN_DESC && req.len == 8'd1, "descriptor request shape");
      end

      // Writes complete once the request has both beats
      if (wr_queue.size() != 0 && wdat_queue.size() >= 2) begin
        mem_req_t req;
        mem_wdat_t beat0;
        mem_wdat_t beat1;
        req   = wr_queue[0].req;
        beat0 = wdat_queue.pop_front();
        beat1 = wdat_queue.pop_front();
        void'(wr_queue.pop_front());
        check(req.win == WIN_COMP && req.len == 8'd1 && !beat0.last && beat1.last,
              "record write shape");
        mem[req.addr[39:4]]        = beat0.data;
        mem[req.addr[39:4] + 36'd1] = beat1.data;
        wrsp_queue.push_back('{req: req, due: cycle + 5 + $urandom_range(0, 40)});
      end
      if (comp_wrsp_valid && comp_wrsp_ready) begin
        comp_wrsp_valid <= 1'b0;
      end else if (!comp_wrsp_valid && wrsp_queue.size() != 0 && wrsp_queue[0].due <= cycle) begin
        pend_t done;
        done = wrsp_queue.pop_front();
        comp_wrsp_valid <= 1'b1;
        comp_wrsp.tag   <= done.req.tag;
        comp_wrsp.err   <= 1'b0;
      end
    end
  end

  // Write responses still owed per context, as hv_mem reports them
  always_comb begin
    wr_pending = '0;
    foreach (wr_queue[i]) wr_pending[wr_queue[i].req.ctx] = 1'b1;
    foreach (wrsp_queue[i]) wr_pending[wrsp_queue[i].req.ctx] = 1'b1;
  end

  // ==========================================================================
  // E stage stub
  // ==========================================================================

  int unsigned     job_left[NUM_CTX];
  int unsigned     job_done_mbs[NUM_CTX];
  int unsigned     job_outputs[NUM_CTX];
  logic [31:0]     job_tag[NUM_CTX];
  logic [15:0]     job_seq[NUM_CTX];
  longint unsigned charged[NUM_CTX];
  longint unsigned granted_at[NUM_CTX];
  int unsigned     grants[NUM_CTX];
  int unsigned     yields;
  int unsigned     continues;
  longint unsigned busy_until[NUM_CTX];
  int              holder;

  always @(posedge clk) begin
    if (rst_n && holder >= 0) begin
      charged[holder]++;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      rstage_busy[c] <= (busy_until[c] > cycle);
    end
  end

  task automatic e_sp(input int c, input sp_kind_e kind, output bit yield);
    sp_valid <= 1'b1;
    sp       <= '{ctx: CTX_W'(c), kind: kind};
    do @(posedge clk); while (!sp_ack);
    yield    = sp_yield;
    sp_valid <= 1'b0;
    if (yield) yields++; else continues++;
  endtask

  task automatic e_done(input int c, input job_status_e status, input logic [ERR_W-1:0] errors);
    job_done_valid <= 1'b1;
    job_done       <= '0;
    job_done.ctx   <= CTX_W'(c);
    job_done.result.status        <= status;
    job_done.result.errors        <= errors;
    job_done.result.mbs_decoded   <= (MBADDR_W + 1)'(job_done_mbs[c]);
    job_done.result.mbs_concealed <= (MBADDR_W + 1)'(job_done_mbs[c] / 8);
    do @(posedge clk); while (!job_done_ready);
    job_done_valid <= 1'b0;
    busy_until[c]  = cycle + 20 + $urandom_range(0, 80);
  endtask

  task automatic e_outputs(input int c);
    for (int i = 0; i < int'(job_outputs[c]); i++) begin
      out_valid      <= 1'b1;
      out_ctx        <= CTX_W'(c);
      out_rec        <= '0;
      out_rec.slot   <= SLOT_W'(i);
      out_rec.poc    <= 32'(100 + i);
      out_rec.crop_w <= 13'd320;
      out_rec.crop_h <= 13'd240;
      out_rec.tag    <= job_tag[c];
      do @(posedge clk); while (!out_ready);
      out_valid <= 1'b0;
    end
    job_outputs[c] = 0;
  endtask

  // One grant: run macroblocks to a yield, a job end, a stop or a drain
  task automatic e_hold(input grant_t g);
    int  c;
    bit  yield;
    int unsigned since;
    c = int'(g.ctx);
    if (g.new_job) begin
      job_seq[c]      = g.job_seq;
      job_left[c]     = g.desc.length;
      job_done_mbs[c] = 0;
      job_tag[c]      = g.desc.tag;
      job_outputs[c]  = g.desc.tag[1:0];
    end else begin
      check(g.resume, "grant is either a new job or a resume");
      check(g.job_seq == job_seq[c], "resume names the job's descriptor index");
    end
    holder = c;
    granted_at[c] = cycle;
    grants[c]++;
    estage_busy[c] <= 1'b1;
    repeat (4) @(posedge clk);
    since = 0;
    forever begin
      if (stop) begin
        e_done(c, JOB_TIMEOUT, ERR_W'(1) << ERR_TIMEOUT);
        break;
      end
      if (drain[c]) begin
        e_done(c, JOB_ABORTED, '0);
        break;
      end
      if (job_left[c] == 0) begin
        e_sp(c, SP_JOB_END, yield);
        check(yield, "job end point yields");
        e_outputs(c);
        e_done(c, JOB_OK, '0);
        break;
      end
      repeat (MB_CYCLES + $urandom_range(0, 10)) begin
        @(posedge clk);
        if (stop || drain[c]) break;
      end
      if (stop || drain[c]) continue;
      job_left[c]--;
      job_done_mbs[c]++;
      since++;
      if (job_done_mbs[c] == 1) begin
        e_outputs(c);
      end
      if (job_left[c] != 0 && since >= int'(glb_cfg.switch_n) && glb_cfg.switch_n != 0) begin
        since = 0;
        e_sp(c, SP_INTERVAL, yield);
        if (yield) begin
          repeat (6) @(posedge clk);
          switched <= 1'b1;
          @(posedge clk);
          switched <= 1'b0;
          break;
        end
      end
    end
    estage_busy[c] <= 1'b0;
    holder = -1;
  endtask

  initial begin
    holder         = -1;
    grant_ready    = 1'b0;
    sp_valid       = 1'b0;
    sp             = '0;
    switched       = 1'b0;
    job_done_valid = 1'b0;
    job_done       = '0;
    out_valid      = 1'b0;
    out_rec        = '0;
    out_ctx        = '0;
    estage_busy    = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      charged[c]    = 0;
      grants[c]     = 0;
      busy_until[c] = 0;
    end
    @(posedge rst_n);
    forever begin
      grant_t g;
      @(posedge clk);
      if (grant_valid) begin
        repeat ($urandom_range(0, 2)) @(posedge clk);
        grant_ready <= 1'b1;
        @(posedge clk);
        g = grant;
        grant_ready <= 1'b0;
        e_hold(g);
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strobe;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == 2'b00, "write response OKAY");
    bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check(rresp == 2'b00, "read response OKAY");
    rready <= 1'b0;
  endtask

  function automatic logic [15:0] creg(input int c, input logic [7:0] ofs);
    return CTX_PAGE_BASE + 16'(c * 256) + 16'(ofs);
  endfunction

  task automatic ctx_setup(input int c, input bit latency, input int unsigned weight);
    logic [39:0] desc_base;
    logic [39:0] comp_base;
    desc_base = DESC_AREA + 40'(c) * CTX_SPAN;
    comp_base = COMP_AREA + 40'(c) * CTX_SPAN;
    reg_write(creg(c, CREG_SCHED), {24'd0, 4'(weight), 3'd0, latency});
    reg_write(creg(c, CREG_RINGS), 32'((COMP_LOG2 << 8) | DESC_LOG2));
    reg_write(creg(c, CREG_WIN_BASE0 + 8'(8 * WIN_BITSTREAM)), 32'h0001_0000);
    reg_write(creg(c, CREG_WIN_SIZE0 + 8'(8 * WIN_BITSTREAM)), 32'd16);
    reg_write(creg(c, CREG_WIN_BASE0 + 8'(8 * WIN_DESC)), 32'(desc_base >> 12));
    reg_write(creg(c, CREG_WIN_SIZE0 + 8'(8 * WIN_DESC)), 32'd16);
    reg_write(creg(c, CREG_WIN_BASE0 + 8'(8 * WIN_COMP)), 32'(comp_base >> 12));
    reg_write(creg(c, CREG_WIN_SIZE0 + 8'(8 * WIN_COMP)), 32'd16);
    reg_write(creg(c, CREG_CTRL), 32'd1);
  endtask

  // ==========================================================================
  // Jobs posted and records expected
  // ==========================================================================

  typedef struct {
    logic [31:0] tag;
    int unsigned mbs;
    job_status_e status;
    logic [15:0] index;
    logic [15:0] errors;
  } job_t;

  job_t        posted[NUM_CTX][$];
  logic [15:0] sw_pi[NUM_CTX];
  logic [15:0] sw_ci[NUM_CTX];
  int unsigned jobs_checked;

  task automatic post_job(input int c, input int unsigned mbs, input logic [31:0] budget,
                          input job_status_e status, input logic [31:0] stream = 32'h1000_0000);
    logic [39:0]  addr;
    logic [31:0]  tag;
    tag  = {8'(c), 8'(sw_pi[c]), 16'($urandom)};
    addr = DESC_AREA + 40'(c) * CTX_SPAN + 40'(32 * (sw_pi[c] % (1 << DESC_LOG2)));
    mem[addr[39:4]]        = {budget, 32'(mbs), 32'd0, stream + 32'(c)};
    mem[addr[39:4] + 36'd1] = {32'd0, 32'd0, 32'd0, tag};
    posted[c].push_back('{tag: tag, mbs: mbs, status: status, index: sw_pi[c],
                          errors: (status == JOB_TIMEOUT) ? 16'(1 << ERR_TIMEOUT) :
                                  (status == JOB_FAILED) ? 16'(1 << ERR_DESC) : 16'd0});
    sw_pi[c]++;
    reg_write(creg(c, CREG_DESC_PI), 32'(sw_pi[c]));
  endtask

  // Check every record between software's CI and the block's PI
  task automatic consume(input int c);
    logic [31:0] pi;
    reg_read(creg(c, CREG_COMP_PI), pi);
    while (sw_ci[c] != pi[15:0]) begin
      logic [39:0]  addr;
      logic [255:0] rec;
      job_t         job;
      addr = COMP_AREA + 40'(c) * CTX_SPAN + 40'(32 * (sw_ci[c] % (1 << COMP_LOG2)));
      rec  = {mem_read(addr + 40'd16), mem_read(addr)};
      check(posted[c].size() != 0, $sformatf("context %0d record without a posted job", c));
      if (posted[c].size() == 0) break;
      job = posted[c][0];
      if (rec[7:0] == REC_TYPE_OUTPUT) begin
        check(rec[159:128] == job.tag, $sformatf("context %0d output record tag", c));
        check(rec[111:96] == 16'd320, "output record crop width");
      end else begin
        check(rec[7:0] == REC_TYPE_JOB, $sformatf("context %0d record type %0h", c, rec[7:0]));
        check(rec[11:8] == 4'(job.status),
              $sformatf("context %0d job %0d status %0d, expected %0d", c, job.index, rec[11:8],
                        job.status));
        check(rec[63:32] == job.tag, $sformatf("context %0d job tag", c));
        if (job.status == JOB_OK) begin
          check(rec[95:64] == 32'(job.mbs), $sformatf("context %0d macroblocks decoded", c));
          check(rec[127:96] == 32'(job.mbs / 8), $sformatf("context %0d macroblocks concealed", c));
        end
        check((rec[159:128] != 0) == (job.status != JOB_FAILED),
              $sformatf("context %0d charged cycles", c));
        check(rec[207:192] == job.index, $sformatf("context %0d descriptor index", c));
        check(rec[31:16] == job.errors,
              $sformatf("context %0d job error bits %0h, expected %0h", c, rec[31:16], job.errors));
        void'(posted[c].pop_front());
        jobs_checked++;
      end
      sw_ci[c]++;
    end
    reg_write(creg(c, CREG_COMP_CI), 32'(sw_ci[c]));
  endtask

  task automatic wait_jobs(input int unsigned first, input int unsigned last,
                           input int unsigned limit);
    longint unsigned stop_at;
    bit              pending;
    stop_at = cycle + limit;
    do begin
      repeat (200) @(posedge clk);
      pending = 0;
      for (int c = int'(first); c <= int'(last); c++) begin
        consume(c);
        if (posted[c].size() != 0) pending = 1;
      end
    end while (pending && cycle < stop_at);
    check(!pending, "every posted job completed");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_basic();
    logic [31:0] value;
    reg_write(REG_SWITCH_N, 32'd4);
    reg_write(REG_IRQ_ENABLE, 32'hF);
    for (int c = 0; c < 3; c++) ctx_setup(c, 1'b0, 1);
    reg_write(REG_CTRL, 32'd1);
    for (int j = 0; j < 4; j++) begin
      for (int c = 0; c < 3; c++) post_job(c, 10 + $urandom_range(0, 30), 32'hFFFF_FFFF, JOB_OK);
    end
    wait_jobs(0, 2, 400_000);
    check(yields != 0 && continues != 0, "switch points both yield and continue");
    reg_read(REG_IRQ_STATUS, value);
    check(value[2:0] == 3'b111, "interrupt status of each context");
    check(irq, "interrupt line asserted");
    reg_write(REG_IRQ_STATUS, 32'h7);
    repeat (3) @(posedge clk);
    check(!irq, "interrupt line clear after W1C");
    reg_read(creg(1, CREG_STAT_JOBS), value);
    check(value == 32'd4, $sformatf("job counter %0d", value));
    reg_read(creg(1, CREG_DESC_CI), value);
    check(value == 32'd4, "descriptor consumer index");
  endtask

  task automatic test_watchdog();
    logic [31:0] value;
    reg_write(REG_SWITCH_N, 32'd8);
    for (int c = 0; c < 2; c++) ctx_setup(c, 1'b0, 1);
    reg_write(REG_CTRL, 32'd1);
    post_job(0, 2000, 32'd3000, JOB_TIMEOUT);
    post_job(0, 20, 32'hFFFF_FFFF, JOB_FAILED, 32'h2000_0000);
    post_job(0, 20, 32'hFFFF_FFFF, JOB_OK);
    for (int j = 0; j < 3; j++) post_job(1, 40, 32'hFFFF_FFFF, JOB_OK);
    wait_jobs(0, 1, 400_000);
    reg_read(creg(0, CREG_ERROR), value);
    check(value[ERR_TIMEOUT] && value[ERR_DESC], "timeout and descriptor errors in ERROR");
  endtask

  task automatic test_fairness();
    int unsigned weight[4] = '{4, 2, 1, 1};
    longint unsigned base[4];
    longint unsigned total;
    reg_write(REG_SWITCH_N, 32'd16);
    for (int c = 0; c < 4; c++) ctx_setup(c, 1'b0, weight[c]);
    reg_write(REG_CTRL, 32'd1);
    for (int c = 0; c < 4; c++) begin
      for (int j = 0; j < 3; j++) post_job(c, 20000, 32'hFFFF_FFFF, JOB_OK);
    end
    repeat (100_000) @(posedge clk);
    for (int c = 0; c < 4; c++) base[c] = charged[c];
    repeat (1_000_000) @(posedge clk);
    total = 0;
    for (int c = 0; c < 4; c++) total += charged[c] - base[c];
    for (int c = 0; c < 4; c++) begin
      real share;
      real target;
      share  = real'(charged[c] - base[c]) / real'(total);
      target = real'(weight[c]) / 8.0;
      $display("context %0d share %0.4f target %0.4f", c, share, target);
      check((share > target * 0.95) && (share < target * 1.05),
            $sformatf("context %0d share %0.4f within 5%% of %0.4f", c, share, target));
    end
  endtask

  task automatic test_latency();
    longint unsigned rung;
    longint unsigned bound;
    reg_write(REG_SWITCH_N, 32'd16);
    for (int c = 0; c < 3; c++) ctx_setup(c, 1'b0, 1);
    ctx_setup(3, 1'b1, 1);
    reg_write(REG_CTRL, 32'd1);
    for (int c = 0; c < 3; c++) post_job(c, 20000, 32'hFFFF_FFFF, JOB_OK);
    bound = 16 * (MB_CYCLES + 10) + 3000;
    repeat (30_000) @(posedge clk);
    for (int round = 0; round < 3; round++) begin
      int unsigned grants_before;
      grants_before = grants[3];
      rung   = cycle;
      post_job(3, 200, 32'hFFFF_FFFF, JOB_OK);
      while (grants[3] == grants_before && cycle < rung + 100_000) @(posedge clk);
      $display("latency job %0d granted after %0d cycles", round, cycle - rung);
      check(cycle - rung <= bound, $sformatf("latency grant within %0d cycles", bound));
      while (posted[3].size() != 0 && cycle < rung + 400_000) begin
        repeat (100) @(posedge clk);
        consume(3);
      end
    end
  endtask

  task automatic test_halt();
    logic [31:0] value;
    reg_write(REG_SWITCH_N, 32'd4);
    for (int c = 0; c < 3; c++) ctx_setup(c, 1'b0, 1);
    reg_write(REG_CTRL, 32'd1);
    post_job(0, 3000, 32'hFFFF_FFFF, JOB_HALTED);
    post_job(2, 3000, 32'hFFFF_FFFF, JOB_HALTED);
    // A drain from the memory unit leaves its error bit in the job record
    posted[2][$].errors = 16'(1 << ERR_WINDOW);
    for (int j = 0; j < 4; j++) post_job(1, 30, 32'hFFFF_FFFF, JOB_OK);
    repeat (5000) @(posedge clk);
    reg_write(creg(0, CREG_CTRL), 32'd3);
    @(posedge clk);
    mem_err_valid <= 1'b1;
    mem_err_ctx   <= 5'd2;
    mem_err_code  <= ERR_W'(1) << ERR_WINDOW;
    @(posedge clk);
    mem_err_valid <= 1'b0;
    wait_jobs(0, 2, 400_000);
    reg_read(creg(0, CREG_STATUS), value);
    check(value[1:0] == CTX_HALTED, $sformatf("context 0 halted, status %0h", value));
    reg_read(creg(2, CREG_ERROR), value);
    check(value[ERR_WINDOW], "window error recorded");

    // Configuration is refused while enabled and accepted while halted
    reg_write(creg(1, CREG_SLOTS), 32'd7);
    reg_read(creg(1, CREG_ERROR), value);
    check(value[ERR_CONFIG], "configuration write refused while enabled");
    reg_read(creg(1, CREG_SLOTS), value);
    check(value == 0, "refused write left the register");
    reg_write(creg(0, CREG_SLOTS), 32'd7);
    reg_read(creg(0, CREG_SLOTS), value);
    check(value == 7, "configuration write taken while halted");

    // Disable, enable again and run a job
    reg_write(creg(0, CREG_CTRL), 32'd0);
    repeat (10) @(posedge clk);
    reg_read(creg(0, CREG_STATUS), value);
    check(value[1:0] == CTX_IDLE, "halted context idle after disable");
    reg_write(creg(0, CREG_CTRL), 32'd1);
    post_job(0, 25, 32'hFFFF_FFFF, JOB_OK);
    wait_jobs(0, 1, 200_000);
  endtask

  task automatic test_regs();
    logic [31:0] value;
    reg_read(REG_ID, value);
    check(value == HV_ID_VALUE, "ID register");
    reg_read(REG_SWITCH_N, value);
    check(value == 32'd16, "SWITCH_N reset value");
    reg_read(REG_QUANTUM, value);
    check(value == 32'd2048, "QUANTUM reset value");
    reg_read(REG_DRAM_MAP, value);
    check(value == 32'h0010_020D, $sformatf("DRAM_MAP reset value %h", value));
    reg_read(16'h3000, value);
    check(value == 0, "unmapped read returns zero");
    reg_read(creg(5, CREG_SCHED), value);
    check(value == 32'h10, "weight resets to one");

    // Frame-store base off the bank pattern block refuses the enable
    reg_write(creg(5, CREG_WIN_BASE0 + 8'(8 * WIN_FRAME)), 32'h101);
    reg_write(creg(5, CREG_CTRL), 32'd1);
    reg_read(creg(5, CREG_CTRL), value);
    check(value[0] == 1'b0, "misaligned frame store refused");
    reg_read(creg(5, CREG_ERROR), value);
    check(value[ERR_CONFIG], "misaligned enable sets the configuration error");
    reg_write(creg(5, CREG_ERROR), 32'hFFFF);
    reg_read(creg(5, CREG_ERROR), value);
    check(value == 0, "error register clears by W1C");
    reg_write(creg(5, CREG_WIN_BASE0 + 8'(8 * WIN_FRAME)), 32'h100);
    reg_write(creg(5, CREG_CTRL), 32'd1);
    reg_read(creg(5, CREG_CTRL), value);
    check(value[0] == 1'b1, "aligned frame store enabled");

    // DRAM map is held while a context is enabled
    reg_write(REG_DRAM_MAP, 32'h0011_0110);
    reg_read(REG_DRAM_MAP, value);
    check(value == 32'h0010_020D, "DRAM_MAP write ignored while a context is enabled");
    reg_read(REG_CTX_IDLE, value);
    check(value == ~(32'd1 << 5), $sformatf("idle bitmap %h", value));

    // Slot release strobe
    fork
      reg_write(creg(9, CREG_SLOT_REL), 32'd17);
      begin
        while (!slot_rel_valid) @(posedge clk);
        check(slot_rel_ctx == 5'd9 && slot_rel_slot == 5'd17, "slot release strobe");
      end
    join

    // Cycle counter halves
    reg_read(REG_CYCLES_LO, value);
    check(value != 0, "cycle counter runs");

    // A partial strobe leaves the register, a full one writes it
    reg_write(REG_QUANTUM, 32'h0000_0100, 4'h1);
    reg_read(REG_QUANTUM, value);
    check(value == 32'd2048, "partial-strobe write ignored");

    // A read taken with a write returns the written value
    fork
      reg_write(REG_QUANTUM, 32'h0000_0777);
      reg_read(REG_QUANTUM, value);
    join
    check(value == 32'h777, $sformatf("read beside a write returns %h", value));
  endtask

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always @(posedge clk) cycle <= cycle + 1;

  // The bench has no R or D, so a job's boundary follows its job end
  always @(posedge clk) begin
    fence_valid <= rst_n && job_done_valid && job_done_ready;
    fence_ctx   <= job_done.ctx;
  end

  initial begin
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    jobs_checked  = 0;
    yields        = 0;
    continues     = 0;
    rst_n         = 1'b0;
    awaddr        = '0;
    awvalid       = 1'b0;
    wdata         = '0;
    wstrb         = '0;
    wvalid        = 1'b0;
    bready        = 1'b0;
    araddr        = '0;
    arvalid       = 1'b0;
    rready        = 1'b0;
    mem_err_valid = 1'b0;
    mem_err_ctx   = '0;
    mem_err_code  = '0;
    slot_free     = '1;
    for (int c = 0; c < NUM_CTX; c++) begin
      sw_pi[c] = 0;
      sw_ci[c] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "basic":    test_basic();
      "watchdog": test_watchdog();
      "fairness": test_fairness();
      "latency":  test_latency();
      "halt":     test_halt();
      "regs":     test_regs();
      default:    check(0, {"unknown test ", test_name});
    endcase

    $display("jobs checked %0d, yields %0d, continues %0d", jobs_checked, yields, continues);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("FAIL: watchdog expired at cycle %0d", cycle);
    $display("RESULT: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
