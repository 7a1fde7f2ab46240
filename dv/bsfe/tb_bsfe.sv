// ============================================================================
// tb_bsfe.sv : bitstream front-end testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_bsfe;

  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_tb_pkg::*;
  import tb_bsfe_mem_pkg::*;

  // ==========================================================================
  // Setup
  // ==========================================================================

  localparam int unsigned CTX          = 3;
  localparam longint      BS_BASE      = 64'h10_0000_0000 >> 4;
  localparam longint      BS_ADDR      = 64'h0_1000_0000;
  localparam longint      WORK_ADDR    = 64'h0_2000_0000;
  localparam longint      FRAME_ADDR   = 64'h0_3000_0000;
  localparam int unsigned STRIDE_PAGES = 512;
  localparam longint      WATCHDOG     = 2_000_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  string     case_name;
  int        stop_mode;
  int        stop_div;
  int        drain_mode;
  bit        stopped;
  bit        damaged_seen;
  int        stops;
  int        yield_pct;
  int        switch_pct;
  int        sp_bytes_seen;
  int        sp_nal_seen;
  int        switches;
  longint    cycles;

  // CABAC slice data rate with a reader that takes 32 bits whenever it can
  int        rate_min;
  bit        rate_cavlc;
  longint    rate_bits;
  longint    rate_cycles;

  // Rate of skipped NAL data, raw bits a cycle while the front end skips
  int        skip_rate_min;
  longint    skip_bytes;
  longint    skip_cycles;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  frame_cfg_t             frame_cfg;
  logic [NUM_CTX-1:0]     drain;
  logic                   job_valid;
  logic                   job_ready;
  grant_t                 job;
  logic                   job_end_valid;
  logic                   job_end_ready;
  bsfe_end_t              job_end;
  logic                   stop;
  logic                   sp_valid;
  sp_req_t                sp;
  logic                   sp_ack;
  logic                   sp_yield;
  logic                   save_req;
  logic                   save_done;
  logic                   restore_req;
  logic                   restore_done;
  logic                   sv_req_valid, sv_req_ready, sv_rsp_valid, sv_rsp_ready;
  mem_req_t               sv_req;
  mem_rsp_t               sv_rsp;
  logic                   sv_wreq_valid, sv_wreq_ready, sv_wdat_valid, sv_wdat_ready;
  logic                   sv_wrsp_valid, sv_wrsp_ready;
  mem_req_t               sv_wreq;
  mem_wdat_t              sv_wdat;
  mem_wrsp_t              sv_wrsp;
  logic                   bs_req_valid, bs_req_ready, bs_rsp_valid, bs_rsp_ready;
  mem_req_t               bs_req;
  mem_rsp_t               bs_rsp;
  logic                   bs_wreq_valid, bs_wreq_ready, bs_wdat_valid, bs_wdat_ready;
  logic                   bs_wrsp_valid, bs_wrsp_ready;
  mem_req_t               bs_wreq;
  mem_wdat_t              bs_wdat;
  mem_wrsp_t              bs_wrsp;
  logic                   br_valid;
  br_view_t               br_view;
  logic                   br_take;
  logic [5:0]             br_count;
  logic                   slice_valid;
  logic                   slice_ready;
  slice_hdr_t             slice;
  logic                   slice_end;
  logic                   slice_err;
  logic [MBADDR_W-1:0]    slice_last_mb;
  logic                   spt_alloc_req;
  logic                   spt_alloc_gnt;
  logic [SP_TAG_W-1:0]    spt_alloc_tag;
  logic                   spt_wr_valid;
  sp_wr_t                 spt_wr;
  logic                   spt_free_valid;
  logic [SP_TAG_W-1:0]    spt_free_tag;
  logic                   pm_valid;
  logic                   pm_ready;
  logic                   pm_idle;
  logic                   pm_drop;
  pm_req_t                pm;
  logic                   pm_cmd_valid;
  logic                   pm_cmd_ready;
  ref_cmd_t               pm_cmd;
  logic                   pm_rsp_valid;
  pm_rsp_t                pm_rsp;
  logic                   ref_valid;
  ref_entry_t             ref_entry;
  logic [NUM_CTX-1:0]     busy;

  hv_bsfe dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_cfg_i        (ctx_cfg),
    .frame_cfg_i      (frame_cfg),
    .drain_i          (drain),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_i            (job),
    .job_end_valid_o  (job_end_valid),
    .job_end_ready_i  (job_end_ready),
    .job_end_o        (job_end),
    .stop_i           (stop),
    .sp_valid_o       (sp_valid),
    .sp_o             (sp),
    .sp_ack_i         (sp_ack),
    .sp_yield_i       (sp_yield),
    .save_req_i       (save_req),
    .save_done_o      (save_done),
    .restore_req_i    (restore_req),
    .restore_done_o   (restore_done),
    .sv_req_valid_o   (sv_req_valid),
    .sv_req_ready_i   (sv_req_ready),
    .sv_req_o         (sv_req),
    .sv_rsp_valid_i   (sv_rsp_valid),
    .sv_rsp_ready_o   (sv_rsp_ready),
    .sv_rsp_i         (sv_rsp),
    .sv_wreq_valid_o  (sv_wreq_valid),
    .sv_wreq_ready_i  (sv_wreq_ready),
    .sv_wreq_o        (sv_wreq),
    .sv_wdat_valid_o  (sv_wdat_valid),
    .sv_wdat_ready_i  (sv_wdat_ready),
    .sv_wdat_o        (sv_wdat),
    .sv_wrsp_valid_i  (sv_wrsp_valid),
    .sv_wrsp_ready_o  (sv_wrsp_ready),
    .sv_wrsp_i        (sv_wrsp),
    .bs_req_valid_o   (bs_req_valid),
    .bs_req_ready_i   (bs_req_ready),
    .bs_req_o         (bs_req),
    .bs_rsp_valid_i   (bs_rsp_valid),
    .bs_rsp_ready_o   (bs_rsp_ready),
    .bs_rsp_i         (bs_rsp),
    .bs_wreq_valid_o  (bs_wreq_valid),
    .bs_wreq_ready_i  (bs_wreq_ready),
    .bs_wreq_o        (bs_wreq),
    .bs_wdat_valid_o  (bs_wdat_valid),
    .bs_wdat_ready_i  (bs_wdat_ready),
    .bs_wdat_o        (bs_wdat),
    .bs_wrsp_valid_i  (bs_wrsp_valid),
    .bs_wrsp_ready_o  (bs_wrsp_ready),
    .bs_wrsp_i        (bs_wrsp),
    .br_valid_o       (br_valid),
    .br_view_o        (br_view),
    .br_take_i        (br_take),
    .br_count_i       (br_count),
    .slice_valid_o    (slice_valid),
    .slice_ready_i    (slice_ready),
    .slice_o          (slice),
    .slice_end_i      (slice_end),
    .slice_err_i      (slice_err),
    .slice_last_mb_i  (slice_last_mb),
    .col_wait_i       (1'b0),
    .col_cut_i        (1'b0),
    .spt_alloc_req_o  (spt_alloc_req),
    .spt_alloc_gnt_i  (spt_alloc_gnt),
    .spt_alloc_tag_i  (spt_alloc_tag),
    .spt_wr_valid_o   (spt_wr_valid),
    .spt_wr_o         (spt_wr),
    .spt_free_valid_o (spt_free_valid),
    .spt_free_tag_o   (spt_free_tag),
    .pm_valid_o       (pm_valid),
    .pm_ready_i       (pm_ready_dut),
    .pm_idle_i        (pm_idle_dut),
    .pm_drop_o        (pm_drop),
    .pm_o             (pm),
    .pm_cmd_valid_o   (pm_cmd_valid),
    .pm_cmd_ready_i   (pm_cmd_ready_dut),
    .pm_cmd_o         (pm_cmd),
    .pm_rsp_valid_i   (pm_rsp_valid_dut),
    .pm_rsp_i         (pm_rsp_dut),
    .ref_valid_i      (ref_valid_dut),
    .ref_i            (ref_dut),
    .busy_o           (busy)
  );

  // ==========================================================================
  // Picture manager, used with the model's streams
  // ==========================================================================

  bit                                real_mode;
  logic                              pm_ready_dut, pm_ready_real;
  logic                              pm_idle_dut, pm_idle_real;
  logic                              pm_cmd_ready_dut, pm_cmd_ready_real;
  logic                              pm_rsp_valid_dut, pm_rsp_valid_real;
  pm_rsp_t                           pm_rsp_dut, pm_rsp_real;
  logic                              ref_valid_dut, ref_valid_real;
  ref_entry_t                        ref_dut, ref_real;
  logic                              out_valid, out_ready;
  out_rec_t                          out_rec;
  logic [CTX_W-1:0]                  out_ctx;
  logic                              rel_valid;
  logic [SLOT_W-1:0]                 rel_slot;
  logic [NUM_CTX-1:0]                slot_free;
  logic [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held;
  logic [NUM_CTX-1:0]                pm_busy;
  glb_cfg_t                          glb_cfg;
  logic                              wk_req_valid, wk_req_ready, wk_rsp_valid, wk_rsp_ready;
  mem_req_t                          wk_req;
  mem_rsp_t                          wk_rsp;
  logic                              wk_wreq_valid, wk_wreq_ready, wk_wdat_valid, wk_wdat_ready;
  logic                              wk_wrsp_valid, wk_wrsp_ready;
  mem_req_t                          wk_wreq;
  mem_wdat_t                         wk_wdat;
  mem_wrsp_t                         wk_wrsp;

  // The stand-in takes a request in the cycle it is offered while idle
  assign pm_ready_dut     = real_mode ? pm_ready_real : (pm_ready || (pm_idle && pm_valid));
  assign pm_idle_dut      = real_mode ? pm_idle_real : pm_idle;
  assign pm_cmd_ready_dut = real_mode ? pm_cmd_ready_real : pm_cmd_ready;
  assign pm_rsp_valid_dut = real_mode ? pm_rsp_valid_real : pm_rsp_valid;
  assign pm_rsp_dut       = real_mode ? pm_rsp_real : pm_rsp;
  assign ref_valid_dut    = real_mode ? ref_valid_real : ref_valid;
  assign ref_dut          = real_mode ? ref_real : ref_entry;

  hv_picmgr u_pm (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_cfg_i        (ctx_cfg),
    .frame_cfg_i      (frame_cfg),
    .glb_cfg_i        (glb_cfg),
    .drain_i          (drain),
    .grant_valid_i    (1'b0),
    .grant_ctx_i      ('0),
    .pm_valid_i       (pm_valid && real_mode),
    .pm_ready_o       (pm_ready_real),
    .pm_idle_o        (pm_idle_real),
    .pm_drop_i        (pm_drop && real_mode),
    .pm_i             (pm),
    .cmd_valid_i      (pm_cmd_valid && real_mode),
    .cmd_ready_o      (pm_cmd_ready_real),
    .cmd_i            (pm_cmd),
    .pm_rsp_valid_o   (pm_rsp_valid_real),
    .pm_rsp_o         (pm_rsp_real),
    .ref_valid_o      (ref_valid_real),
    .ref_o            (ref_real),
    .out_valid_o      (out_valid),
    .out_ready_i      (out_ready),
    .out_o            (out_rec),
    .out_ctx_o        (out_ctx),
    .slot_rel_valid_i (rel_valid),
    .slot_rel_ctx_i   (CTX_W'(CTX)),
    .slot_rel_slot_i  (rel_slot),
    .slot_free_o      (slot_free),
    .slot_held_o      (slot_held),
    .wk_req_valid_o   (wk_req_valid),
    .wk_req_ready_i   (wk_req_ready),
    .wk_req_o         (wk_req),
    .wk_rsp_valid_i   (wk_rsp_valid),
    .wk_rsp_ready_o   (wk_rsp_ready),
    .wk_rsp_i         (wk_rsp),
    .wk_wreq_valid_o  (wk_wreq_valid),
    .wk_wreq_ready_i  (wk_wreq_ready),
    .wk_wreq_o        (wk_wreq),
    .wk_wdat_valid_o  (wk_wdat_valid),
    .wk_wdat_ready_i  (wk_wdat_ready),
    .wk_wdat_o        (wk_wdat),
    .wk_wrsp_valid_i  (wk_wrsp_valid),
    .wk_wrsp_ready_o  (wk_wrsp_ready),
    .wk_wrsp_i        (wk_wrsp),
    .busy_o           (pm_busy)
  );

  tb_bsfe_mem u_wk_mem (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (wk_req_valid),
    .req_ready_o  (wk_req_ready),
    .req_i        (wk_req),
    .rsp_valid_o  (wk_rsp_valid),
    .rsp_ready_i  (wk_rsp_ready),
    .rsp_o        (wk_rsp),
    .wreq_valid_i (wk_wreq_valid),
    .wreq_ready_o (wk_wreq_ready),
    .wreq_i       (wk_wreq),
    .wdat_valid_i (wk_wdat_valid),
    .wdat_ready_o (wk_wdat_ready),
    .wdat_i       (wk_wdat),
    .wrsp_valid_o (wk_wrsp_valid),
    .wrsp_ready_i (wk_wrsp_ready),
    .wrsp_o       (wk_wrsp)
  );

  ref_entry_t real_refs [$];
  out_rec_t   real_outs [$];

  always @(posedge clk_i) begin
    out_ready <= ($urandom % 3) != 0;
    // The concealment source entry is no list entry
    if (rst_ni && real_mode && ref_valid_real && !ref_real.recent) begin
      real_refs.push_back(ref_real);
    end
    if (rst_ni && out_valid && out_ready) begin
      real_outs.push_back(out_rec);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && dut.state_q == T_SKIP) begin
      skip_cycles <= skip_cycles + 1;
      if (dut.skip) begin
        skip_bytes <= skip_bytes + longint'(dut.raw_take);
      end
    end
  end

  tb_bsfe_mem u_bs_mem (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (bs_req_valid),
    .req_ready_o  (bs_req_ready),
    .req_i        (bs_req),
    .rsp_valid_o  (bs_rsp_valid),
    .rsp_ready_i  (bs_rsp_ready),
    .rsp_o        (bs_rsp),
    .wreq_valid_i (bs_wreq_valid),
    .wreq_ready_o (bs_wreq_ready),
    .wreq_i       (bs_wreq),
    .wdat_valid_i (bs_wdat_valid),
    .wdat_ready_o (bs_wdat_ready),
    .wdat_i       (bs_wdat),
    .wrsp_valid_o (bs_wrsp_valid),
    .wrsp_ready_i (bs_wrsp_ready),
    .wrsp_o       (bs_wrsp)
  );

  tb_bsfe_mem u_sv_mem (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (sv_req_valid),
    .req_ready_o  (sv_req_ready),
    .req_i        (sv_req),
    .rsp_valid_o  (sv_rsp_valid),
    .rsp_ready_i  (sv_rsp_ready),
    .rsp_o        (sv_rsp),
    .wreq_valid_i (sv_wreq_valid),
    .wreq_ready_o (sv_wreq_ready),
    .wreq_i       (sv_wreq),
    .wdat_valid_i (sv_wdat_valid),
    .wdat_ready_o (sv_wdat_ready),
    .wdat_i       (sv_wdat),
    .wrsp_valid_o (sv_wrsp_valid),
    .wrsp_ready_i (sv_wrsp_ready),
    .wrsp_o       (sv_wrsp)
  );

  // ==========================================================================
  // Expected values
  // ==========================================================================

  class slice_exp_c;
    int        f[23];
    int        cmds[$];
    string     data;
    int        data_bits;
    int        spw_word[$];
    int        spw_value[$];
  endclass

  class job_exp_c;
    int         start;
    int         length;
    int         eos;
    int         errors;
    int         mask;
    int         failed;
    string      sps_lines[$];
    string      pps_lines[$];
    string      cyc_lines[$];
    int         nosps[$];
    int         nopps[$];
    slice_exp_c slices[$];
  endclass

  localparam int STREAM_MAX = 262144;
  logic [8:0] stream_bytes [STREAM_MAX];

  job_exp_c jobs[$];
  job_exp_c cur_job;
  int       slice_idx;

  task automatic load_case();
    int          fd;
    string       line;
    string       key;
    job_exp_c    j;
    slice_exp_c  s;
    int          n;
    foreach (stream_bytes[i]) begin
      stream_bytes[i] = 9'h100;
    end
    $readmemh({"dv/tests/cases/bsfe/", case_name, ".hex"}, stream_bytes);
    n = 0;
    while (n < STREAM_MAX && stream_bytes[n] != 9'h100) begin
      mem[BS_ADDR + n] = stream_bytes[n][7:0];
      n++;
    end
    tb_note($sformatf("case %s: %0d stream bytes", case_name, n));
    fd = $fopen({"dv/tests/cases/bsfe/", case_name, ".exp"}, "r");
    if (fd == 0) begin
      tb_fail("expected-value file missing");
      tb_report();
      $finish;
    end
    j = new();
    while ($fgets(line, fd)) begin
      if (line.len() < 3 || line.substr(0, 0) == "#") begin
        continue;
      end
      void'($sscanf(line, "%s", key));
      if (key == "SPS") begin
        j.sps_lines.push_back(line);
      end else if (key == "PPS") begin
        j.pps_lines.push_back(line);
      end else if (key == "CYC") begin
        j.cyc_lines.push_back(line);
      end else if (key == "NOSPS") begin
        int id;
        void'($sscanf(line, "%s %d", key, id));
        j.nosps.push_back(id);
      end else if (key == "NOPPS") begin
        int id;
        void'($sscanf(line, "%s %d", key, id));
        j.nopps.push_back(id);
      end else if (key == "SLICE") begin
        s = new();
        void'($sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                      key, s.f[0], s.f[1], s.f[2], s.f[3], s.f[4], s.f[5], s.f[6], s.f[7],
                      s.f[8], s.f[9], s.f[10], s.f[11], s.f[12], s.f[13], s.f[14], s.f[15],
                      s.f[16], s.f[17], s.f[18], s.f[19], s.f[20], s.f[21], s.f[22]));
        j.slices.push_back(s);
      end else if (key == "CMD") begin
        int k, op, a1, a2;
        void'($sscanf(line, "%s %d %d %d %d", key, k, op, a1, a2));
        s.cmds.push_back(k);
        s.cmds.push_back(op);
        s.cmds.push_back(a1);
        s.cmds.push_back(a2);
      end else if (key == "DATA") begin
        void'($sscanf(line, "%s %d %s", key, s.data_bits, s.data));
      end else if (key == "SPW") begin
        int w, v;
        void'($sscanf(line, "%s %d %h", key, w, v));
        s.spw_word.push_back(w);
        s.spw_value.push_back(v);
      end else if (key == "JOB") begin
        void'($sscanf(line, "%s %d %d %d", key, j.start, j.length, j.eos));
      end else if (key == "END") begin
        void'($sscanf(line, "%s %h %h %d", key, j.errors, j.mask, j.failed));
        jobs.push_back(j);
        j = new();
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Slice parameter table model
  // ==========================================================================

  logic [31:0] spt_words [SP_ENTRIES][SP_WORDS];
  bit          spt_busy [SP_ENTRIES];
  int          spt_frees;

  // Grants are combinational on the request, as in the table
  int spt_pick;
  always_comb begin
    spt_pick = -1;
    for (int e = SP_ENTRIES - 1; e >= 0; e--) begin
      if (!spt_busy[e]) begin
        spt_pick = e;
      end
    end
  end

  assign spt_alloc_gnt = spt_alloc_req && (spt_pick >= 0) && spt_gate;
  assign spt_alloc_tag = SP_TAG_W'(spt_pick);

  bit spt_gate;
  always @(posedge clk_i) begin
    spt_gate <= ($urandom % 3) == 0;
    if (rst_ni && spt_alloc_gnt) begin
      spt_busy[spt_pick] = 1'b1;
    end
    if (rst_ni && spt_wr_valid) begin
      if (!spt_busy[spt_wr.entry]) begin
        tb_fail("write to a free slice parameter entry");
      end
      spt_words[spt_wr.entry][spt_wr.word] = spt_wr.data;
    end
    if (rst_ni && spt_free_valid) begin
      tb_check(spt_busy[spt_free_tag] == 1'b1, "front end frees a busy entry");
      spt_busy[spt_free_tag] = 1'b0;
      spt_frees++;
    end
  end

  // ==========================================================================
  // Picture manager stand-in
  // ==========================================================================

  // A dropped slice start gets no answer
  bit pm_dropped;

  always @(posedge clk_i) begin
    if (pm_drop) begin
      pm_dropped = 1'b1;
    end
  end

  initial begin
    pm_ready     = 1'b0;
    pm_idle      = 1'b0;
    pm_cmd_ready = 1'b0;
    pm_rsp_valid = 1'b0;
    pm_rsp       = '0;
    ref_valid    = 1'b0;
    ref_entry    = '0;
    forever begin
      @(posedge clk_i);
      if (rst_ni && !real_mode && !pm_valid) begin
        pm_idle <= ($urandom % 4) != 0;
      end
      if (rst_ni && pm_valid && !real_mode) begin
        pm_req_t req;
        bit      taken;
        req        = pm;
        taken      = pm_idle;
        pm_idle    <= 1'b0;
        pm_dropped = 1'b0;
        if (!taken) begin
          repeat ($urandom % 5) @(posedge clk_i);
          tb_check(pm == req, "picture manager request stable until taken");
          pm_ready <= 1'b1;
          @(posedge clk_i);
          pm_ready <= 1'b0;
        end
        if (req.kind == PM_PIC_END && req.damaged) begin
          damaged_seen = 1'b1;
        end
        if (req.kind == PM_SLICE) begin
          slice_exp_c s;
          int k;
          if (slice_idx < cur_job.slices.size()) begin
            s = cur_job.slices[slice_idx];
          end else begin
            s = new();
          end
          k = 0;
          pm_cmd_ready <= 1'b1;
          @(posedge clk_i);
          while (pm_cmd_valid) begin
            if (k + 3 < s.cmds.size()) begin
              tb_check(int'(pm_cmd.kind) == s.cmds[k] && int'(pm_cmd.op) == s.cmds[k+1]
                       && int'(pm_cmd.arg1) == s.cmds[k+2] && int'(pm_cmd.arg2) == s.cmds[k+3],
                       $sformatf("command %0d: got %0d %0d %0d %0d", k / 4, pm_cmd.kind,
                                 pm_cmd.op, pm_cmd.arg1, pm_cmd.arg2));
            end else begin
              tb_fail("command beyond the expected list");
            end
            k += 4;
            @(posedge clk_i);
          end
          pm_cmd_ready <= 1'b0;
          tb_check(k == s.cmds.size(), $sformatf("%0d commands of %0d", k / 4, s.cmds.size() / 4));
          tb_check(req.slice.num_ref_l0 == 6'(s.f[17]), "picture manager sees num_ref_l0");
          for (int l = 0; l < 2; l++) begin
            for (int i = 0; i < ((l == 0) ? int'(req.slice.num_ref_l0) : int'(req.slice.num_ref_l1)); i++) begin
              ref_valid           <= 1'b1;
              ref_entry           <= '0;
              ref_entry.list      <= l[0];
              ref_entry.idx       <= REFIDX_W'(i);
              ref_entry.valid     <= 1'b1;
              ref_entry.slot      <= SLOT_W'(i);
              ref_entry.poc       <= 32'(1000 + 100 * l + i);
              @(posedge clk_i);
            end
          end
          ref_valid <= 1'b0;
        end
        repeat ($urandom % 5) @(posedge clk_i);
        if (!pm_dropped) begin
          pm_rsp_valid    <= 1'b1;
          pm_rsp          <= '0;
          pm_rsp.cur_slot <= 5'd3;
          pm_rsp.cur_poc  <= 32'd42;
          @(posedge clk_i);
          pm_rsp_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Switch of the context: save, pause, resume
  // ==========================================================================

  semaphore switch_lock = new(1);

  task automatic switch_out_and_back();
    switches++;
    save_req <= 1'b1;
    do begin
      @(posedge clk_i);
    end while (!save_done);
    save_req <= 1'b0;
    repeat (5 + $urandom % 50) @(posedge clk_i);
    job.resume  <= 1'b1;
    job.new_job <= 1'b0;
    job_valid   <= 1'b1;
    do begin
      @(posedge clk_i);
    end while (!job_ready);
    job_valid   <= 1'b0;
    restore_req <= 1'b1;
    do begin
      @(posedge clk_i);
    end while (!restore_done);
    restore_req <= 1'b0;
  endtask

  initial begin
    sp_ack   = 1'b0;
    sp_yield = 1'b0;
    forever begin
      @(posedge clk_i);
      if (rst_ni && sp_valid && !sp_ack) begin
        bit yield;
        repeat ($urandom % 4) @(posedge clk_i);
        yield = ($urandom % 100) < yield_pct;
        if (sp.kind == SP_BYTES) begin
          sp_bytes_seen++;
        end else begin
          sp_nal_seen++;
        end
        tb_check(sp.ctx == CTX_W'(CTX), "switch point names the context");
        sp_ack   <= 1'b1;
        sp_yield <= yield;
        @(posedge clk_i);
        sp_ack   <= 1'b0;
        sp_yield <= 1'b0;
        if (yield) begin
          switch_out_and_back();
        end
      end
    end
  end

  // ==========================================================================
  // Syntax decoder stand-in: reads the slice data bits
  // ==========================================================================

  initial begin
    slice_ready = 1'b0;
    slice_end   = 1'b0;
    slice_err   = 1'b0;
    slice_last_mb = '0;
    br_take     = 1'b0;
    br_count    = '0;
    forever begin
      @(posedge clk_i);
      if (rst_ni && slice_valid) begin
        slice_exp_c s;
        slice_hdr_t h;
        int         pos;
        int         entry;
        repeat ($urandom % 6) @(posedge clk_i);
        h = slice;
        entry = int'(slice.sp_tag);
        slice_ready <= 1'b1;
        @(posedge clk_i);
        slice_ready <= 1'b0;
        if (real_mode) begin
          check_real_slice(h, entry);
          @(negedge clk_i);
          // The slice ends before the next slice of the dump starts
          slice_last_mb = h.first_mb;
          if (slice_idx + 1 < real_slices[real_job].size()) begin
            int nv[4];
            string nkey;
            void'($sscanf(real_slices[real_job][slice_idx + 1], "%s %d %d %d", nkey, nv[0], nv[1], nv[2]));
            slice_last_mb = MBADDR_W'(nv[2] - 1);
          end
          slice_end = 1'b1;
          @(negedge clk_i);
          slice_end = 1'b0;
          spt_free_from_tb(entry);
          slice_idx++;
          continue;
        end
        if (slice_idx >= cur_job.slices.size()) begin
          tb_fail("slice beyond the expected list");
          continue;
        end
        s = cur_job.slices[slice_idx];
        check_slice(h, s);
        for (int k = 0; k < s.spw_word.size(); k++) begin
          tb_check(spt_words[entry][s.spw_word[k]] == 32'(s.spw_value[k]),
                   $sformatf("slice %0d word %0h: %h, expected %h", slice_idx, s.spw_word[k],
                             spt_words[entry][s.spw_word[k]], s.spw_value[k]));
        end
        for (int i = 0; i < int'(h.num_ref_l0); i++) begin
          tb_check(spt_words[entry][int'(SPW_REF_POC_L0) + i] == 32'(1000 + i),
                   "reference POC word of list 0");
        end

        // Data bits in random takes, with switches in between; the stand-in
        // samples and drives on the falling edge
        pos = 0;
        @(negedge clk_i);
        while (pos < s.data_bits && !stopped) begin
          int n;
          int want;
          if (rate_min != 0 && pos != 0 && h.cabac != rate_cavlc) begin
            rate_cycles++;
          end
          if (($urandom % 1000) < switch_pct) begin
            switch_out_and_back();
            @(negedge clk_i);
          end
          if (!br_valid) begin
            @(negedge clk_i);
            continue;
          end
          if (dut.state_q != T_DATA) begin
            @(negedge clk_i);
            continue;
          end
          want = s.data_bits - pos;
          n = (rate_min != 0) ? 32 : 1 + ($urandom % 32);
          if (n > want) begin
            n = want;
          end
          for (int b = 0; b < n; b++) begin
            if (br_view.bits[31 - b] != ((s.data.getc(pos + b) == "1") ? 1'b1 : 1'b0)) begin
              tb_fail($sformatf("slice %0d data bit %0d view %h ofs %0d exp %s", slice_idx, pos + b,
                                br_view.bits, br_view.bit_ofs, s.data.substr(pos, pos + 31)));
              break;
            end
          end
          // CABAC data is read without more_rbsp_data, which is not kept exact then
          tb_check(br_view.more_data || h.cabac, $sformatf("slice %0d bit %0d of %0d: more data before the stop bit", slice_idx, pos, s.data_bits));
          br_take  = 1'b1;
          br_count = 6'(n);
          @(negedge clk_i);
          br_take  = 1'b0;
          if (rate_min != 0 && h.cabac != rate_cavlc) begin
            rate_bits += (pos == 0) ? 0 : n;
          end
          pos += n;
        end
        while (!br_valid && !stopped) begin
          @(negedge clk_i);
        end
        if (!stopped) begin
          tb_check(!br_view.more_data, $sformatf("slice %0d: no data after the payload", slice_idx));
          slice_last_mb = h.first_mb;
          slice_end = 1'b1;
          @(negedge clk_i);
          slice_end = 1'b0;
        end
        spt_free_from_tb(entry);
        slice_idx++;
      end
    end
  end

  // Entries handed over are freed as the deblocking stage would
  task automatic spt_free_from_tb(int entry);
    spt_busy[entry] = 1'b0;
  endtask

  task automatic check_slice(slice_hdr_t h, slice_exp_c s);
    int got[22];
    got = '{int'(h.first_mb), int'(h.slice_type), int'(h.idr), int'(h.nal_ref_idc),
            int'(h.frame_num), int'(h.width_mbs), int'(h.height_mbs), int'(h.cabac),
            int'(h.cabac_init_idc), int'(h.slice_qp), int'($signed(h.chroma_qp_ofs)),
            int'($signed(h.chroma_qp_ofs2)), int'(h.t8x8_mode), int'(h.constrained_intra),
            int'(h.direct_spatial), int'(h.direct_8x8_inference), int'(h.wp_mode),
            int'(h.num_ref_l0), int'(h.num_ref_l1), int'(h.dbf_idc),
            int'($signed(h.alpha_off)), int'($signed(h.beta_off))};
    for (int i = 0; i < 22; i++) begin
      tb_check(got[i] == s.f[i], $sformatf("slice %0d field %0d: %0d, expected %0d",
                                            slice_idx, i, got[i], s.f[i]));
    end
    tb_check(h.ctx == CTX_W'(CTX), "slice context");
    tb_check(h.cur_slot == 5'd3 && h.cur_poc == 32'd42, "slice picture fields");
  endtask

  // ==========================================================================
  // Stored parameter sets
  // ==========================================================================

  function automatic logic [255:0] read_record(longint addr);
    logic [255:0] bits;
    for (int b = 0; b < 32; b++) begin
      bits[8*b +: 8] = mem.exists(addr + b) ? mem[addr + b] : 8'h00;
    end
    return bits;
  endfunction

  task automatic check_sets(job_exp_c j);
    foreach (j.sps_lines[k]) begin
      int v[27];
      string key;
      sps_rec_t r;
      void'($sscanf(j.sps_lines[k], "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h",
                    key, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10],
                    v[11], v[12], v[13], v[14], v[15], v[16], v[17], v[18], v[19], v[20],
                    v[21], v[22], v[23], v[24], v[25], v[26]));
      r = sps_rec_t'(read_record(WORK_ADDR + longint'(WK_SPS) + 256 * v[0]));
      tb_check(r.valid && int'(r.oversize) == v[1] && int'(r.profile_idc) == v[2]
               && int'(r.level_idc) == v[3] && int'(r.log2_max_frame_num) == v[4]
               && int'(r.poc_type) == v[5] && int'(r.log2_max_poc_lsb) == v[6]
               && int'(r.delta_poc_zero) == v[7], $sformatf("SPS %0d first fields", v[0]));
      tb_check(int'(r.offset_non_ref) == v[8] && int'(r.offset_top_bottom) == v[9]
               && int'(r.poc_cycle_len) == v[10] && int'(r.cycle_sum) == v[11],
               $sformatf("SPS %0d POC fields %0d %0d %0d %0d", v[0], r.offset_non_ref,
                         r.offset_top_bottom, r.poc_cycle_len, r.cycle_sum));
      tb_check(int'(r.max_num_ref_frames) == v[12] && int'(r.gaps_allowed) == v[13]
               && int'(r.width_mbs_m1) == v[14] && int'(r.height_mbs_m1) == v[15]
               && int'(r.direct_8x8_inference) == v[16], $sformatf("SPS %0d geometry", v[0]));
      tb_check(int'(r.crop) == v[17] && int'(r.crop_left) == v[18] && int'(r.crop_right) == v[19]
               && int'(r.crop_top) == v[20] && int'(r.crop_bottom) == v[21],
               $sformatf("SPS %0d crop", v[0]));
      tb_check(int'(r.restriction) == v[22] && int'(r.max_num_reorder) == v[23]
               && int'(r.max_dec_buffering) == v[24], $sformatf("SPS %0d VUI", v[0]));
      tb_check(int'(r.scaling_present) == v[25] && int'(r.scaling) == v[26],
               $sformatf("SPS %0d scaling states %h", v[0], r.scaling));
    end
    foreach (j.pps_lines[k]) begin
      int v[10];
      string key;
      pps_rec_t r;
      void'($sscanf(j.pps_lines[k], "%s %d %d %d %d %d %d %d %d %d %d",
                    key, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9]));
      r = pps_rec_t'(read_record(WORK_ADDR + longint'(WK_PPS) + 256 * v[0]));
      tb_check(r.valid && int'(r.sps_id) == v[1] && int'(r.cabac) == v[2]
               && int'(r.num_ref_l0_m1) == v[3] && int'(r.num_ref_l1_m1) == v[4]
               && int'(r.weighted_pred) == v[5] && int'(r.weighted_bipred) == v[6]
               && int'($signed(r.init_qp_m26)) == v[7] && int'(r.t8x8_mode) == v[8]
               && int'($signed(r.chroma_qp_ofs2)) == v[9], $sformatf("PPS %0d fields", v[0]));
    end
    foreach (j.cyc_lines[k]) begin
      int id, i, sum;
      string key;
      logic [31:0] word;
      void'($sscanf(j.cyc_lines[k], "%s %d %d %d", key, id, i, sum));
      for (int b = 0; b < 4; b++) begin
        longint a;
        a = WORK_ADDR + longint'(WK_CYCLE) + longint'(WK_CYCLE_BYTES) * id + 4 * i + b;
        word[8*b +: 8] = mem.exists(a) ? mem[a] : 8'h00;
      end
      tb_check(int'(word) == sum, $sformatf("SPS %0d cycle sum %0d: %0d, expected %0d",
                                            id, i, $signed(word), sum));
    end
    foreach (j.nosps[k]) begin
      sps_rec_t r;
      r = sps_rec_t'(read_record(WORK_ADDR + longint'(WK_SPS) + 256 * j.nosps[k]));
      tb_check(!r.valid, $sformatf("SPS %0d with an error is not stored", j.nosps[k]));
    end
    foreach (j.nopps[k]) begin
      pps_rec_t r;
      r = pps_rec_t'(read_record(WORK_ADDR + longint'(WK_PPS) + 256 * j.nopps[k]));
      tb_check(!r.valid, $sformatf("PPS %0d with an error is not stored", j.nopps[k]));
    end
  endtask

  // ==========================================================================
  // Streams of the Python model, with its slice dump
  // ==========================================================================

  typedef int int_q_t [$];

  localparam int HEADER_ERRS = (1 << ERR_HEADER) | (1 << ERR_SLICE_ORDER) | (1 << ERR_SPS_LIMIT)
                             | (1 << ERR_DPB_OVERFLOW);

  string  real_slices [$][$];
  string  real_refs_exp [$][$][$];
  string  real_scale_exp [$][$][$];
  string  real_outs_exp [$][$];
  int     real_errs [$];
  bit     real_failed [$];
  int     real_starts [$];
  int     real_slot_count;
  int     real_job;

  function automatic int slice_type_of(string name);
    if (name == "SLICE_P") return 0;
    if (name == "SLICE_B") return 1;
    return 2;
  endfunction

  function automatic int wp_of(string name);
    if (name == "WP_EXPLICIT") return 1;
    if (name == "WP_IMPLICIT") return 2;
    return 0;
  endfunction

  task automatic load_real(string name);
    int    fd;
    int    c;
    int    n;
    string line;
    string key;
    bit    seen_vcl;
    fd = $fopen({"dv/tests/cases/", name, ".h264"}, "rb");
    n  = 0;
    c  = $fgetc(fd);
    while (c != -1) begin
      mem[BS_ADDR + n] = 8'(c);
      stream_bytes[n]  = 9'(c);
      n++;
      c = $fgetc(fd);
    end
    $fclose(fd);
    stream_bytes[n] = 9'h100;
    // Access units as the model groups them
    seen_vcl = 1'b0;
    for (int p = 0; p + 3 < n; p++) begin
      if (stream_bytes[p] == 0 && stream_bytes[p+1] == 0 && stream_bytes[p+2] == 1) begin
        int kind;
        bit starts;
        kind   = int'(stream_bytes[p+3][4:0]);
        starts = seen_vcl && (kind inside {6, 7, 8, 9, 13, 14, 15, 16, 17, 18}
                 || ((kind == 1 || kind == 5) && stream_bytes[p+4][7]));
        if (real_starts.size() == 0 || starts) begin
          real_starts.push_back((p > 0 && stream_bytes[p-1] == 0) ? p - 1 : p);
          seen_vcl = 1'b0;
        end
        if (kind == 1 || kind == 5) begin
          seen_vcl = 1'b1;
        end
      end
    end
    real_starts.push_back(n);
    fd = $fopen({"dv/tests/cases/", name, ".slice.txt"}, "r");
    real_slot_count = 0;
    while ($fgets(line, fd)) begin
      int job;
      void'($sscanf(line, "%s", key));
      if (key == "JOB") begin
        string none [$];
        string none2 [$][$];
        real_slices.push_back(none);
        real_outs_exp.push_back(none);
        real_refs_exp.push_back(none2);
        real_scale_exp.push_back(none2);
      end else if (key == "SPS" && real_slot_count == 0) begin
        int v[17];
        void'($sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", key,
                      v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10],
                      v[11], v[12], v[13], v[14], v[15], v[16]));
        real_slot_count = v[16] + 1;
      end else if (key == "SLICE") begin
        string none [$];
        real_slices[real_slices.size() - 1].push_back(line);
        real_refs_exp[real_refs_exp.size() - 1].push_back(none);
        real_scale_exp[real_scale_exp.size() - 1].push_back(none);
      end else if (key == "REF") begin
        int last;
        last = real_refs_exp.size() - 1;
        real_refs_exp[last][real_refs_exp[last].size() - 1].push_back(line);
      end else if (key == "SCALE4" || key == "SCALE8") begin
        int last;
        last = real_scale_exp.size() - 1;
        real_scale_exp[last][real_scale_exp[last].size() - 1].push_back(line);
      end else if (key == "OUT") begin
        real_outs_exp[real_outs_exp.size() - 1].push_back(line);
      end else if (key == "JOBEND") begin
        int    jn, mbs, conc, errs;
        string status;
        void'($sscanf(line, "%s %d %s %d %d %h", key, jn, status, mbs, conc, errs));
        real_errs.push_back(errs);
        real_failed.push_back(status == "JOB_FAILED");
      end
    end
    $fclose(fd);
    tb_note($sformatf("stream %s: %0d bytes, %0d access units, %0d in the dump, %0d slots",
                      name, n, real_starts.size() - 1, real_slices.size(), real_slot_count));
    tb_check(real_starts.size() - 1 == real_slices.size(), "access units match the dump");
  endtask

  // Integers of a dump line after its keyword
  function automatic int_q_t split_ints(string line);
    int_q_t out;
    int     value;
    bit     in_num;
    bit     neg;
    value  = 0;
    in_num = 1'b0;
    neg    = 1'b0;
    for (int ch = 0; ch <= line.len(); ch++) begin
      byte c;
      c = (ch < line.len()) ? line.getc(ch) : 8'h20;
      if (c >= "0" && c <= "9") begin
        value  = 10 * value + int'(c - "0");
        in_num = 1'b1;
      end else if (c == "-") begin
        neg = 1'b1;
      end else begin
        if (in_num) begin
          out.push_back(neg ? -value : value);
        end
        value  = 0;
        in_num = 1'b0;
        neg    = 1'b0;
      end
    end
    return out;
  endfunction

  task automatic check_real_slice(slice_hdr_t h, int entry);
    string line;
    string key;
    string stype;
    string wp;
    int    v[27];
    int    got[26];
    if (slice_idx >= real_slices[real_job].size()) begin
      tb_fail($sformatf("job %0d: slice %0d beyond the dump", real_job, slice_idx));
      return;
    end
    line = real_slices[real_job][slice_idx];
    void'($sscanf(line, "%s %d %d %d %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d",
                  key, v[0], v[1], v[2], stype, v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11],
                  v[12], v[13], v[14], v[15], v[16], v[17], wp, v[19], v[20], v[21], v[22],
                  v[23], v[24], v[25], v[26]));
    v[3]  = slice_type_of(stype);
    v[18] = wp_of(wp);
    got = '{0, 0, int'(h.first_mb), int'(h.slice_type), int'(h.idr), int'(h.nal_ref_idc),
            int'(h.frame_num), int'(h.width_mbs), int'(h.height_mbs), int'(h.cabac),
            int'(h.cabac_init_idc), int'(h.slice_qp), int'($signed(h.chroma_qp_ofs)),
            int'($signed(h.chroma_qp_ofs2)), int'(h.t8x8_mode), int'(h.constrained_intra),
            int'(h.direct_spatial), int'(h.direct_8x8_inference), int'(h.wp_mode),
            int'(h.num_ref_l0), int'(h.num_ref_l1), int'(h.dbf_idc), int'($signed(h.alpha_off)),
            int'($signed(h.beta_off)), int'(h.slice_id), int'(h.cur_slot)};
    for (int i = 2; i < 26; i++) begin
      tb_check(got[i] == v[i], $sformatf("job %0d slice %0d field %0d: %0d, expected %0d",
                                          real_job, slice_idx, i, got[i], v[i]));
    end
    tb_check(int'($signed(h.cur_poc)) == v[26], $sformatf("job %0d slice %0d POC %0d, expected %0d",
                                                 real_job, slice_idx, $signed(h.cur_poc), v[26]));
    // Lists from the picture manager
    foreach (real_refs_exp[real_job][slice_idx][k]) begin
      int pic, sl, l, idx, slot, poc, lt;
      bit found;
      void'($sscanf(real_refs_exp[real_job][slice_idx][k], "%s %d %d %d %d %d %d %d",
                    key, pic, sl, l, idx, slot, poc, lt));
      found = 1'b0;
      foreach (real_refs[r]) begin
        if (int'(real_refs[r].list) == l && int'(real_refs[r].idx) == idx) begin
          found = 1'b1;
          if (slot < 0) begin
            tb_check(!real_refs[r].valid, $sformatf("job %0d list%0d[%0d] is empty", real_job, l, idx));
          end else begin
            tb_check(real_refs[r].valid && int'(real_refs[r].slot) == slot
                     && int'($signed(real_refs[r].poc)) == poc && int'(real_refs[r].long_term) == lt,
                     $sformatf("job %0d list%0d[%0d]: slot %0d poc %0d, expected %0d %0d", real_job,
                               l, idx, real_refs[r].slot, $signed(real_refs[r].poc), slot, poc));
          end
        end
      end
      tb_check(found, $sformatf("job %0d list%0d[%0d] sent", real_job, l, idx));
    end
    real_refs.delete();
    // Scaling matrices in the slice parameter entry, raster order
    foreach (real_scale_exp[real_job][slice_idx][k]) begin
      int vals [$];
      int count;
      int list;
      vals  = split_ints(real_scale_exp[real_job][slice_idx][k].substr(7,
                         real_scale_exp[real_job][slice_idx][k].len() - 1));
      key   = (real_scale_exp[real_job][slice_idx][k].substr(0, 5) == "SCALE4") ? "SCALE4" : "SCALE8";
      count = (key == "SCALE4") ? 16 : 64;
      list  = vals[2];
      for (int w = 0; w < count / 4; w++) begin
        int word;
        logic [31:0] want;
        word = (key == "SCALE4") ? int'(SPW_SCALE4) + 4 * list + w : int'(SPW_SCALE8) + 16 * list + w;
        want = {8'(vals[3 + 4*w + 3]), 8'(vals[3 + 4*w + 2]), 8'(vals[3 + 4*w + 1]), 8'(vals[3 + 4*w])};
        tb_check(spt_words[entry][word] == want,
                 $sformatf("job %0d %s list %0d word %0d: %h, expected %h", real_job, key, list, w,
                           spt_words[entry][word], want));
      end
    end
  endtask

  task automatic run_real();
    for (int j = 0; j + 1 < real_starts.size(); j++) begin
      real_job  = j;
      slice_idx = 0;
      real_outs.delete();
      real_refs.delete();
      job               <= '0;
      job.ctx           <= CTX_W'(CTX);
      job.new_job       <= 1'b1;
      job.desc.addr     <= AXI_ADDR_W'(BS_ADDR + real_starts[j]);
      job.desc.length   <= 32'(real_starts[j+1] - real_starts[j]);
      job.desc.eos      <= (j + 2 == real_starts.size());
      job.desc.tag      <= 32'(100 + j);
      job_valid         <= 1'b1;
      do begin
        @(posedge clk_i);
      end while (!job_ready);
      job_valid <= 1'b0;
      while (!job_end_valid) begin
        @(posedge clk_i);
      end
      // Header, order and limit errors are the front end's, the rest belong to
      // the macroblock layer, which is not in this bench
      tb_check((int'(job_end.errors) & HEADER_ERRS) == (real_errs[j] & HEADER_ERRS)
               && job_end.failed == real_failed[j],
               $sformatf("job %0d errors %h failed %0d, expected %h %0d", j, job_end.errors,
                         job_end.failed, real_errs[j], real_failed[j]));
      tb_check(slice_idx == real_slices[j].size(), $sformatf("job %0d: %0d slices of %0d", j,
                                                            slice_idx, real_slices[j].size()));
      job_end_ready <= 1'b1;
      @(posedge clk_i);
      job_end_ready <= 1'b0;
      repeat (20) @(posedge clk_i);
      // Output events of the job, in order
      foreach (real_outs_exp[j][k]) begin
        string key;
        int job_n, pic, slot, poc, cx, cy, cw, ch;
        void'($sscanf(real_outs_exp[j][k], "%s %d %d %d %d %d %d %d %d", key, job_n, pic,
                      slot, poc, cx, cy, cw, ch));
        if (k < real_outs.size()) begin
          tb_check(int'(real_outs[k].slot) == slot && int'($signed(real_outs[k].poc)) == poc
                   && int'(real_outs[k].crop_x) == cx && int'(real_outs[k].crop_y) == cy
                   && int'(real_outs[k].crop_w) == cw && int'(real_outs[k].crop_h) == ch,
                   $sformatf("job %0d output %0d: slot %0d poc %0d crop %0d %0d %0d %0d, expected %s",
                             j, k, real_outs[k].slot, $signed(real_outs[k].poc), real_outs[k].crop_x,
                             real_outs[k].crop_y, real_outs[k].crop_w, real_outs[k].crop_h,
                             real_outs_exp[j][k]));
        end else begin
          tb_fail($sformatf("job %0d output %0d missing", j, k));
        end
      end
      tb_check(real_outs.size() == real_outs_exp[j].size(),
               $sformatf("job %0d: %0d outputs, expected %0d", j, real_outs.size(),
                         real_outs_exp[j].size()));
      // Software releases the slots it was given
      foreach (real_outs[k]) begin
        @(negedge clk_i);
        rel_valid = 1'b1;
        rel_slot  = real_outs[k].slot;
      end
      @(negedge clk_i);
      rel_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "basic";
    end
    if (!$value$plusargs("yield=%d", yield_pct)) begin
      yield_pct = 0;
    end
    if (!$value$plusargs("switch=%d", switch_pct)) begin
      switch_pct = 0;
    end
    if (!$value$plusargs("stop=%d", stop_mode)) begin
      stop_mode = 0;
    end
    if (!$value$plusargs("stop_div=%d", stop_div)) begin
      stop_div = 1;
    end
    if (!$value$plusargs("drain=%d", drain_mode)) begin
      drain_mode = 0;
    end
    rate_cavlc = $test$plusargs("rate_cavlc");
    if (!$value$plusargs("rate_min=%d", rate_min)) begin
      rate_min = 0;
    end
    if (!$value$plusargs("skip_rate_min=%d", skip_rate_min)) begin
      skip_rate_min = 0;
    end
    if (drain_mode != 0) begin
      stop_mode = drain_mode;
    end
    stopped      = 1'b0;
    damaged_seen = 1'b0;
    stops        = 0;
    sp_bytes_seen = 0;
    sp_nal_seen   = 0;
    switches      = 0;
    spt_frees     = 0;

    ctx_cfg     = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c].work_base  = PAGE_W'(WORK_ADDR >> 12);
      ctx_cfg[c].slot_count = 6'd8;
    end
    // The frame store of the context in E
    frame_cfg.ctx         = CTX_W'(CTX);
    frame_cfg.frame_base  = PAGE_W'(FRAME_ADDR >> 12);
    frame_cfg.frame_size  = PAGE_W'(NUM_SLOTS * STRIDE_PAGES);
    frame_cfg.slot_stride = PAGE_W'(STRIDE_PAGES);
    win_lo[WIN_BITSTREAM] = BS_ADDR;
    win_hi[WIN_BITSTREAM] = BS_ADDR + 64 * 4096;
    win_lo[WIN_WORK]      = WORK_ADDR;
    win_hi[WIN_WORK]      = WORK_ADDR + longint'(WK_SIZE);
    drain       = '0;
    stop        = 1'b0;
    job_valid   = 1'b0;
    job         = '0;
    job_end_ready = 1'b0;
    save_req    = 1'b0;
    restore_req = 1'b0;

    begin
      string stream;
      real_mode = $value$plusargs("stream=%s", stream);
      glb_cfg                    = '0;
      glb_cfg.dram_map.bank_lo   = 5'd13;
      glb_cfg.dram_map.bank_w_m1 = 2'd2;
      rel_valid = 1'b0;
      rel_slot  = '0;
      if (real_mode) begin
        load_real(stream);
        for (int c = 0; c < NUM_CTX; c++) begin
          ctx_cfg[c].slot_count = 6'(real_slot_count);
        end
        repeat (5) @(posedge clk_i);
        rst_ni = 1'b1;
        repeat (5) @(posedge clk_i);
        run_real();
        tb_check(violations == 0, "no access outside its window");
        tb_check(crossings == 0, "no burst crosses 4 KB");
        tb_note($sformatf("switch points: %0d NAL, %0d bytes, %0d switches", sp_nal_seen,
                          sp_bytes_seen, switches));
        tb_report();
        $finish;
      end
    end
    load_case();
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (5) @(posedge clk_i);

    foreach (jobs[n]) begin
      cur_job   = jobs[n];
      slice_idx = 0;
      job               <= '0;
      job.ctx           <= CTX_W'(CTX);
      job.new_job       <= 1'b1;
      job.desc.addr     <= AXI_ADDR_W'(BS_ADDR + cur_job.start);
      job.desc.length   <= 32'(cur_job.length);
      job.desc.eos      <= cur_job.eos[0];
      job.desc.tag      <= 32'(100 + n);
      job_valid         <= 1'b1;
      do begin
        @(posedge clk_i);
      end while (!job_ready);
      job_valid <= 1'b0;
      @(posedge clk_i);
      if (stop_mode != 0) begin
        // Watchdog stop at a random point of the job. The filter passes up
        // to four bytes a cycle, so stop_div narrows the window of a job that
        // would otherwise end before most of its stop points.
        int wait_cycles;
        wait_cycles = $urandom % (200 + stop_mode * cur_job.length / stop_div);
        while (wait_cycles > 0 && !job_end_valid) begin
          @(posedge clk_i);
          wait_cycles--;
        end
        if (!job_end_valid) begin
          stopped = 1'b1;
          stops++;
          if (drain_mode != 0) begin
            // A halt holds the drain until the front end reports the job end
            drain[CTX] <= 1'b1;
          end else begin
            stop <= 1'b1;
            @(posedge clk_i);
            stop <= 1'b0;
          end
        end
      end
      while (!job_end_valid) begin
        @(posedge clk_i);
      end
      repeat ($urandom % 4) @(posedge clk_i);
      // After a stopped job the parameter sets of the stream may be missing
      if (stopped || stops != 0) begin
        if (stopped && drain_mode != 0) begin
          tb_check(job_end.halted, "halted job reports the halt");
        end
        job_end_ready <= 1'b1;
        drain         <= '0;
        @(posedge clk_i);
        job_end_ready <= 1'b0;
        repeat (200) @(posedge clk_i);
        stopped = 1'b0;
        continue;
      end
      tb_check((int'(job_end.errors) & cur_job.mask) == cur_job.errors,
               $sformatf("job %0d errors %h, expected %h under %h", n, job_end.errors,
                         cur_job.errors, cur_job.mask));
      tb_check(int'(job_end.failed) == cur_job.failed, $sformatf("job %0d failed flag", n));
      tb_check(slice_idx == cur_job.slices.size(),
               $sformatf("job %0d: %0d slices of %0d", n, slice_idx, cur_job.slices.size()));
      job_end_ready <= 1'b1;
      @(posedge clk_i);
      job_end_ready <= 1'b0;
      repeat (60) @(posedge clk_i);
      check_sets(cur_job);
    end

    tb_check(violations == 0, "no access outside its window");
    tb_check(crossings == 0, "no burst crosses 4 KB");
    tb_check(busy == '0, "front end idle at the end");
    foreach (spt_busy[e]) begin
      tb_check(!spt_busy[e], $sformatf("slice parameter entry %0d free at the end", e));
    end
    if (case_name == "filler" && stop_mode == 0) begin
      tb_check(sp_bytes_seen >= 4, $sformatf("%0d SP_BYTES switch points", sp_bytes_seen));
    end
    tb_note($sformatf("switch points: %0d NAL, %0d bytes, %0d switches, %0d stops", sp_nal_seen,
                      sp_bytes_seen, switches, stops));
    if (stop_mode != 0) begin
      tb_check(stops > 0, "a job was stopped");
    end
    if (skip_rate_min != 0) begin
      real rate;
      rate = (skip_cycles == 0) ? 0.0 : real'(8 * skip_bytes) / real'(skip_cycles);
      $display("MEASURE bsfe skipped NAL data raw bits per cycle %0.2f (%0d bytes in %0d cycles)",
               rate, skip_bytes, skip_cycles);
      tb_check(skip_bytes > 0 && rate >= real'(skip_rate_min),
               $sformatf("skipped data rate %0.2f bits a cycle, at least %0d", rate, skip_rate_min));
    end
    if (rate_min != 0) begin
      real rate;
      rate = (rate_cycles == 0) ? 0.0 : real'(rate_bits) / real'(rate_cycles);
      $display("MEASURE bsfe %s slice data bits per cycle %0.2f (%0d bits in %0d cycles)",
               rate_cavlc ? "CAVLC" : "CABAC", rate, rate_bits, rate_cycles);
      tb_check(rate_bits > 0 && rate >= real'(rate_min),
               $sformatf("slice data rate %0.2f bits a cycle, at least %0d", rate, rate_min));
    end
    tb_report();
    $finish;
  end

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk_i);
      cycles++;
      if (cycles > WATCHDOG) begin
        tb_fail("watchdog expired");
        tb_report();
        $finish;
      end
    end
  end

endmodule
