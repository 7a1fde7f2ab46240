// ============================================================================
// tb_sched.sv : unit testbench of hv_sched with hv_regs
// ============================================================================

module tb_sched;

  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_sched_pkg::*;

  localparam int unsigned IDX_BITS = 16;
  localparam int unsigned OUT_ROOM = 1 + MAX_OUT_PER_JOB;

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

  // ==========================================================================
  // Wires between the register file, the scheduler and the models
  // ==========================================================================

  ctx_cfg_t   [NUM_CTX-1:0]                ctx_cfg;
  logic       [WT_PORTS-1:0]               win_re;
  wt_addr_t   [WT_PORTS-1:0]               win_raddr;
  win_cfg_t   [WT_PORTS-1:0]               win_rdata;
  glb_cfg_t                                glb_cfg;
  logic                                    glb_enable;
  logic       [NUM_CTX-1:0][ IDX_BITS-1:0] desc_pi;
  logic       [NUM_CTX-1:0][ IDX_BITS-1:0] comp_ci;
  logic       [NUM_CTX-1:0]                halt_req;
  logic                                    slot_rel_valid;
  logic       [  CTX_W-1:0]                slot_rel_ctx;
  logic       [ SLOT_W-1:0]                slot_rel_slot;

  ctx_state_e [NUM_CTX-1:0]                ctx_state;
  logic       [NUM_CTX-1:0]                job_running;
  logic       [NUM_CTX-1:0]                backlogged;
  logic       [NUM_CTX-1:0][ IDX_BITS-1:0] desc_ci;
  logic       [NUM_CTX-1:0][ IDX_BITS-1:0] comp_pi;
  logic       [NUM_CTX-1:0]                irq_set;
  logic       [NUM_CTX-1:0][    ERR_W-1:0] err_set;
  logic                                    stat_valid;
  logic       [  CTX_W-1:0]                stat_ctx;
  logic       [ MBADDR_W:0]                stat_mbs;
  logic       [ MBADDR_W:0]                stat_conceal;
  logic       [       47:0]                stat_cycles;
  logic                                    stat_error;

  logic       [NUM_CTX-1:0]                slot_free;
  logic       [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held;
  logic       [NUM_CTX-1:0]                drain;
  logic       [NUM_CTX-1:0]                estage_busy;
  logic       [NUM_CTX-1:0]                mem_busy;
  logic       [NUM_CTX-1:0]                wr_pending;
  logic                                    mem_err_valid;
  logic       [  CTX_W-1:0]                mem_err_ctx;
  logic       [  ERR_W-1:0]                mem_err_code;

  logic                                    grant_valid;
  logic                                    grant_ready;
  grant_t                                  grant;
  logic                                    sp_valid;
  sp_req_t                                 sp;
  logic                                    sp_ack;
  logic                                    sp_yield;
  logic                                    switched;
  logic                                    job_done_valid;
  logic                                    job_done_ready;
  job_done_t                               job_done;
  logic                                    fence_valid;
  logic       [  CTX_W-1:0]                fence_ctx;
  logic       [NUM_CTX-1:0]                mark_wait;
  logic                                    stop;
  logic                                    out_valid;
  logic                                    out_ready;
  out_rec_t                                out_rec;
  logic       [  CTX_W-1:0]                out_ctx;

  logic                                    desc_req_valid;
  logic                                    desc_req_ready;
  mem_req_t                                desc_req;
  logic                                    desc_rsp_valid;
  logic                                    desc_rsp_ready;
  mem_rsp_t                                desc_rsp;
  logic                                    comp_wreq_valid;
  logic                                    comp_wreq_ready;
  mem_req_t                                comp_wreq;
  logic                                    comp_wdat_valid;
  logic                                    comp_wdat_ready;
  mem_wdat_t                               comp_wdat;
  logic                                    comp_wrsp_valid;
  logic                                    comp_wrsp_ready;
  mem_wrsp_t                               comp_wrsp;

  hv_axil_if axil (.clk_i(clk));

  // ==========================================================================
  // Register file and scheduler
  // ==========================================================================

  // Only the scheduler reads the window table here
  assign win_re[WT_ESTAGE:WT_MEM_RD]    = '0;
  assign win_raddr[WT_ESTAGE:WT_MEM_RD] = '0;

  hv_regs u_regs (
      .clk_i           (clk),
      .rst_ni          (rst_n),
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
      .irq_o           (irq),
      .ctx_cfg_o       (ctx_cfg),
      .win_re_i        (win_re),
      .win_raddr_i     (win_raddr),
      .win_rdata_o     (win_rdata),
      .glb_cfg_o       (glb_cfg),
      .glb_enable_o    (glb_enable),
      .desc_pi_o       (desc_pi),
      .comp_ci_o       (comp_ci),
      .halt_req_o      (halt_req),
      .slot_rel_valid_o(slot_rel_valid),
      .slot_rel_ctx_o  (slot_rel_ctx),
      .slot_rel_slot_o (slot_rel_slot),
      .ctx_state_i     (ctx_state),
      .job_running_i   (job_running),
      .backlogged_i    (backlogged),
      .desc_ci_i       (desc_ci),
      .comp_pi_i       (comp_pi),
      .irq_set_i       (irq_set),
      .err_set_i       (err_set),
      .stat_valid_i    (stat_valid),
      .stat_ctx_i      (stat_ctx),
      .stat_mbs_i      (stat_mbs),
      .stat_conceal_i  (stat_conceal),
      .stat_cycles_i   (stat_cycles),
      .stat_error_i    (stat_error),
      .slot_free_i     (slot_free),
      .slot_held_i     (slot_held)
  );

  hv_sched u_sched (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctx_cfg_i        (ctx_cfg),
      .win_re_o         (win_re[WT_SCHED]),
      .win_raddr_o      (win_raddr[WT_SCHED]),
      .win_rdata_i      (win_rdata[WT_SCHED]),
      .glb_cfg_i        (glb_cfg),
      .glb_enable_i     (glb_enable),
      .desc_pi_i        (desc_pi),
      .comp_ci_i        (comp_ci),
      .halt_req_i       (halt_req),
      .ctx_state_o      (ctx_state),
      .job_running_o    (job_running),
      .backlogged_o     (backlogged),
      .desc_ci_o        (desc_ci),
      .comp_pi_o        (comp_pi),
      .irq_set_o        (irq_set),
      .err_set_o        (err_set),
      .stat_valid_o     (stat_valid),
      .stat_ctx_o       (stat_ctx),
      .stat_mbs_o       (stat_mbs),
      .stat_conceal_o   (stat_conceal),
      .stat_cycles_o    (stat_cycles),
      .stat_error_o     (stat_error),
      .drain_o          (drain),
      .estage_busy_i    (estage_busy),
      .rstage_busy_i    ('0),
      .dstage_busy_i    ('0),
      .mem_busy_i       (mem_busy),
      .wr_pending_i     (wr_pending),
      .mem_err_valid_i  (mem_err_valid),
      .mem_err_ctx_i    (mem_err_ctx),
      .mem_err_code_i   (mem_err_code),
      .late_err_valid_i (1'b0),
      .late_err_ctx_i   ('0),
      .late_err_code_i  ('0),
      .slot_free_i      (slot_free),
      .grant_valid_o    (grant_valid),
      .grant_ready_i    (grant_ready),
      .grant_o          (grant),
      .sp_valid_i       (sp_valid),
      .sp_i             (sp),
      .sp_ack_o         (sp_ack),
      .sp_yield_o       (sp_yield),
      .switched_i       (switched),
      .job_done_valid_i (job_done_valid && (mark_wait == '0)),
      .job_done_ready_o (job_done_ready),
      .job_done_i       (job_done),
      .fence_valid_i    (fence_valid),
      .fence_ctx_i      (fence_ctx),
      .mark_wait_i      (mark_wait),
      .stop_o           (stop),
      .out_valid_i      (out_valid),
      .out_ready_o      (out_ready),
      .out_i            (out_rec),
      .out_ctx_i        (out_ctx),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready),
      .desc_req_o       (desc_req),
      .desc_rsp_valid_i (desc_rsp_valid),
      .desc_rsp_ready_o (desc_rsp_ready),
      .desc_rsp_i       (desc_rsp),
      .comp_wreq_valid_o(comp_wreq_valid),
      .comp_wreq_ready_i(comp_wreq_ready),
      .comp_wreq_o      (comp_wreq),
      .comp_wdat_valid_o(comp_wdat_valid),
      .comp_wdat_ready_i(comp_wdat_ready),
      .comp_wdat_o      (comp_wdat),
      .comp_wrsp_valid_i(comp_wrsp_valid),
      .comp_wrsp_ready_o(comp_wrsp_ready),
      .comp_wrsp_i      (comp_wrsp)
  );

  // ==========================================================================
  // E-stage and memory models
  // ==========================================================================

  logic [NUM_CTX-1:0] data_pending_w;

  tb_sched_estage u_estage (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .grant_valid_i   (grant_valid),
      .grant_ready_o   (grant_ready),
      .grant_i         (grant),
      .sp_valid_o      (sp_valid),
      .sp_o            (sp),
      .sp_ack_i        (sp_ack),
      .sp_yield_i      (sp_yield),
      .switched_o      (switched),
      .job_done_valid_o(job_done_valid),
      .job_done_ready_i(job_done_ready && (mark_wait == '0)),
      .job_done_o      (job_done),
      .stop_i          (stop),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_o           (out_rec),
      .out_ctx_o       (out_ctx),
      .drain_i         (drain),
      .busy_o          (estage_busy),
      .wr_pending_o    (wr_pending),
      .fence_valid_o   (fence_valid),
      .fence_ctx_o     (fence_ctx),
      .mark_wait_o     (mark_wait)
  );

  tb_sched_mem u_mem (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (desc_req_valid),
      .req_ready_o   (desc_req_ready),
      .req_i         (desc_req),
      .rsp_valid_o   (desc_rsp_valid),
      .rsp_ready_i   (desc_rsp_ready),
      .rsp_o         (desc_rsp),
      .wreq_valid_i  (comp_wreq_valid),
      .wreq_ready_o  (comp_wreq_ready),
      .wreq_i        (comp_wreq),
      .wdat_valid_i  (comp_wdat_valid),
      .wdat_ready_o  (comp_wdat_ready),
      .wdat_i        (comp_wdat),
      .wrsp_valid_o  (comp_wrsp_valid),
      .wrsp_ready_i  (comp_wrsp_ready),
      .wrsp_o        (comp_wrsp),
      .drain_i       (drain),
      .data_pending_i(wr_pending),
      .busy_o        (mem_busy)
  );

  // ==========================================================================
  // Testbench objects
  // ==========================================================================

  hv_dram_store           store;
  hv_axil_driver          bus;
  hv_reg_model            model;
  hv_reg_agent            regs;
  hv_ctx_driver           ctx_drv             [NUM_CTX];

  // ==========================================================================
  // Record checker: each COMP_PI step must find its records already in DRAM
  // ==========================================================================

  logic            [15:0] seen_pi             [NUM_CTX];
  longint unsigned        records_checked = 0;
  longint unsigned        produced            [NUM_CTX];
  bit                     record_check_on = 1;
  int unsigned            room_violations = 0;
  int unsigned            timeouts_at_end     [NUM_CTX];

  function automatic void check_record(int c, logic [15:0] index);
    rec_words_t   actual;
    rec_words_t   expected;
    rec_words_t   mask;
    hv_ctx_driver drv;
    drv = ctx_drv[c];
    for (int i = 0; i < 8; i++)
    actual[i] = store.read_word(AXI_ADDR_W'(drv.comp_addr(index) + 4 * i));
    records_checked++;

    // A drained job that never reached E again ends with the scheduler's own record
    if (expected_rec[c].size() == 0) begin
      if (actual[0][7:0] == REC_TYPE_JOB && u_estage.in_job[c] &&
          actual[0][11:8] inside {JOB_HALTED, JOB_ABORTED}) begin
        tb_check(
            actual[1] == u_estage.desc[c].tag, $sformatf(
            "context %0d drained job record tag %h, expected %h", c, actual[1], u_estage.desc[c].tag
            ));
        tb_check(actual[6][15:0] == u_estage.desc_index[c], $sformatf(
                 "context %0d drained job record index %0d, expected %0d",
                 c,
                 actual[6][15:0],
                 u_estage.desc_index[c]
                 ));
        tb_check(actual[0][11:8] == (halt_intent[c] ? JOB_HALTED : JOB_ABORTED), $sformatf(
                 "context %0d drained job status %0d", c, actual[0][11:8]));
        tb_check(actual[0][31:16] == 16'(drain_errors[c]), $sformatf(
                 "context %0d drained job errors %h, expected %h", c, actual[0][31:16],
                 drain_errors[c]));
        u_estage.in_job[c] = 0;
        return;
      end
      tb_fail($sformatf("context %0d record %0d not expected: %h", c, index, actual));
      return;
    end
    expected = expected_rec[c].pop_front();
    mask     = expected_mask[c].pop_front();

    // A job that E ended clean or concealed after its budget ran out has
    // status 2 and ERROR bit 7, judged by the record's own charged cycles
    if (expected[0][7:0] == REC_TYPE_JOB && expected_budget[c].size() != 0 &&
        expected[0][11:8] inside {JOB_OK, JOB_CONCEALED} &&
        {actual[5][15:0], actual[4]} > expected_budget[c][0]) begin
      expected[0][11:8]            = JOB_TIMEOUT;
      expected[0][16+ERR_TIMEOUT] = 1'b1;
      timeouts_at_end[c]++;
    end
    tb_check(((actual ^ expected) & mask) == '0, $sformatf(
             "context %0d record %0d: %h, expected %h", c, index, actual, expected));

    // Charged cycles of a job record, against the E model's count
    if (expected[0][7:0] == REC_TYPE_JOB) begin
      longint unsigned got;
      longint unsigned want;
      got  = {actual[5][15:0], actual[4]};
      want = {expected[5][15:0], expected[4]};
      tb_check(got + 64 + want / 50 >= want && got <= want + 1200 + want / 50, $sformatf(
               "context %0d job record charged %0d cycles, E model counted %0d", c, got, want));

      // A timed-out job passes its budget by at most 100 charged cycles
      if (expected_budget[c].size() != 0) begin
        longint unsigned budget;
        budget = expected_budget[c].pop_front();
        if (actual[0][11:8] == JOB_TIMEOUT) begin
          tb_check(got >= budget && got <= budget + 100, $sformatf(
                   "context %0d timed-out job charged %0d cycles, budget %0d", c, got, budget));
        end
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && record_check_on) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [15:0] ring;
        ring = 16'(1 << ctx_drv[c].comp_log2);
        if (comp_pi[c] != seen_pi[c]) begin
          if (16'(comp_pi[c] - comp_ci[c]) > ring) begin
            tb_fail($sformatf(
                    "context %0d COMP_PI %0d runs %0d entries past COMP_CI %0d, ring of %0d",
                    c,
                    comp_pi[c],
                    comp_pi[c] - comp_ci[c],
                    comp_ci[c],
                    ring
                    ));
          end
          while (seen_pi[c] != comp_pi[c]) begin
            check_record(c, seen_pi[c]);
            seen_pi[c]++;
          end
        end
      end
    end
  end

  // A new job needs room for its own records after every earlier job's
  always @(posedge clk) begin
    if (rst_n && grant_valid && grant_ready && grant.new_job) begin
      int c;
      logic [15:0] ring;
      c = int'(grant.ctx);
      ring = 16'(1 << ctx_drv[c].comp_log2);
      if (16'(produced[c]) - comp_ci[c] + 16'(OUT_ROOM) > ring) begin
        room_violations++;
        tb_fail($sformatf(
                "context %0d job started with %0d records unread, ring of %0d",
                c,
                16'(produced[c]) - comp_ci[c],
                ring
                ));
      end
    end
    if (rst_n && job_done_valid && job_done_ready) begin
      int c;
      c = int'(job_done.ctx);
      produced[c] += 1 + ((job_done.result.status == JOB_OK) ? outputs_per_job[c] : 0);
    end
  end

  // Interrupt status only after the records it announces are visible
  logic [15:0] irq_pi[NUM_CTX];
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (irq_set[c]) begin
          if (comp_pi[c] == irq_pi[c] && !halt_intent[c]) begin
            tb_fail($sformatf("interrupt status of context %0d set with no new record", c));
          end
          irq_pi[c] = comp_pi[c];
        end
      end
    end
  end

  // Handshake trace, with +trace
  bit trace_on;
  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (grant_valid && grant_ready) begin
        $display("%0d: grant ctx %0d new_job %0d resume %0d seq %0d", now, grant.ctx,
                 grant.new_job, grant.resume, grant.job_seq);
      end
      if (sp_valid && sp_ack)
        $display("%0d: switch point ctx %0d kind %0d yield %0d", now, sp.ctx, sp.kind, sp_yield);
      if (switched) $display("%0d: switched", now);
      if (job_done_valid && job_done_ready) begin
        $display("%0d: job done ctx %0d status %0d", now, job_done.ctx, job_done.result.status);
      end
      if (out_valid && out_ready) $display("%0d: output record ctx %0d", now, out_ctx);
      if (desc_req_valid && desc_req_ready) begin
        $display("%0d: descriptor read ctx %0d addr %h len %0d", now, desc_req.ctx, desc_req.addr,
                 desc_req.len);
      end
      if (comp_wreq_valid && comp_wreq_ready) begin
        $display("%0d: record write ctx %0d addr %h len %0d", now, comp_wreq.ctx, comp_wreq.addr,
                 comp_wreq.len);
      end
      if (comp_wrsp_valid && comp_wrsp_ready) $display("%0d: record write response", now);
      if (stop) $display("%0d: stop", now);
      if (drain != '0) $display("%0d: drain %h", now, drain);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic reset_block(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    model.reset();
    reset_model();
    for (int c = 0; c < NUM_CTX; c++) begin
      seen_pi[c] = 0;
      irq_pi[c] = 0;
      produced[c] = 0;
      ctx_drv[c].desc_pi = 0;
      ctx_drv[c].comp_ci = 0;
      ctx_drv[c].posted.delete();
      ctx_drv[c].records.delete();
    end
  endtask

  task automatic setup_ctx(int c, bit latency, int unsigned weight, int unsigned width,
                           int unsigned mb_cycles, int unsigned comp_log2 = 8);
    hv_ctx_driver drv;
    drv = ctx_drv[c];
    for (int w = 0; w < NUM_WIN; w++) drv.set_window(w, win_origin(c, w), WIN_BYTES[w]);
    drv.configure(4, comp_log2, 8, 64'h8_0000, latency, weight);
    width_mbs[c]       = width;
    cycles_per_mb[c]   = mb_cycles;
    outputs_per_job[c] = 1;
    halt_intent[c]     = 0;
    drain_errors[c]    = '0;
    drv.enable_ctx();
  endtask

  task automatic post_job(int c, int unsigned mbs, logic [31:0] budget = 32'hFFFF_FFFF);
    job_desc_t desc;
    logic [31:0] tag;
    tag  = {8'(c), 8'hA5, ctx_drv[c].desc_pi};
    desc = make_desc(ctx_drv[c].win_base[WIN_BITSTREAM], mbs, tag, budget);
    expected_desc[c].push_back(desc);
    doorbell_time[c] = now;
    ctx_drv[c].post(desc);
  endtask

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Software side: hands completion space back as records arrive
  bit consumer_on = 0;
  logic [NUM_CTX-1:0] consumer_mask;

  task automatic consumer();
    forever begin
      run_cycles(2000);
      if (!consumer_on) continue;
      for (int c = 0; c < NUM_CTX; c++) begin
        int unsigned count;
        if (consumer_mask[c] && comp_pi[c] != ctx_drv[c].comp_ci) ctx_drv[c].collect(count);
      end
    end
  endtask

  // Keeps a context backlogged with jobs of the given size
  task automatic keep_backlogged(int c, int unsigned mbs, int unsigned depth);
    while (int'(16'(ctx_drv[c].desc_pi - desc_ci[c])) < int'(depth)) post_job(c, mbs);
  endtask

  task automatic wait_idle(logic [NUM_CTX-1:0] mask, int unsigned limit, output bit ok);
    logic [31:0] idle;
    longint unsigned start;
    start = now;
    ok = 0;
    while (now - start < limit) begin
      regs.read(REG_CTX_IDLE, idle);
      if ((idle & mask) == mask) begin
        ok = 1;
        return;
      end
      run_cycles(200);
    end
  endtask

  task automatic wait_jobs(int c, longint unsigned count, int unsigned limit, output bit ok);
    longint unsigned start;
    start = now;
    while (jobs_ended[c] < count && now - start < limit) run_cycles(100);
    ok = jobs_ended[c] >= count;
  endtask

  function automatic longint unsigned latency_of(int c);
    return first_mb_time[c] - doorbell_time[c];
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_sched_tests.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test_name;
    store = u_mem.store;
    bus   = new(axil);
    model = new();
    regs  = new(bus, model);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_drv[c] = new(c, regs, store);
      ctx_drv[c].comp_log2 = 8;
      ctx_drv[c].desc_log2 = 4;
      width_mbs[c] = 20;
      cycles_per_mb[c] = 300;
      outputs_per_job[c] = 1;
    end
    bus.init();
    slot_free     = '1;
    slot_held     = '0;
    mem_err_valid = 1'b0;
    mem_err_ctx   = '0;
    mem_err_code  = '0;
    clear_counts();
    if (!$value$plusargs("test=%s", test_name)) test_name = "config";
    if (!$value$plusargs("job_end=%d", job_end_mode)) job_end_mode = 1;
    void'($value$plusargs("headers=%d", header_points));

    #2;
    reset_block(10);
    fork
      consumer();
    join_none

    case (test_name)
      "config":         test_config();
      "fairness":       test_fairness();
      "latency_bound":  test_latency_bound();
      "latency_debt":   test_latency_debt();
      "latency_pair":   test_latency_pair();
      "latency_stream": test_latency_stream();
      "halt_disable":   test_halt_disable();
      "comp_full":      test_comp_full();
      "watchdog":       test_watchdog();
      "watchdog_save":  test_watchdog_save();
      "watchdog_end":   test_watchdog_end();
      "late_error":     test_late_error();
      "reset":          test_reset();
      "slot_wait":      test_slot_wait();
      "mem_error":      test_mem_error();
      "irq_stats":      test_irq_stats();
      "drain_race":     test_drain_race();
      "record_ahead":   test_record_ahead();
      "drain_two":      test_drain_two();
      "mark_wait":      test_mark_wait();
      default:          tb_fail($sformatf("unknown test %s", test_name));
    endcase

    $display("records checked: %0d", records_checked);
    tb_report();
    $finish;
  end

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2_000_000;
    repeat (limit) @(posedge clk);
    tb_fail("watchdog expired");
    tb_report();
    $finish;
  end

endmodule
