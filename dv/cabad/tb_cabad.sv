// ============================================================================
// tb_cabad.sv : CABAD testbench against the CABAC model's vectors
// ============================================================================

`timescale 1ns / 1ps

module tb_cabad;

  import hv_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned MAX_BYTES = 1 << 20;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic       se_req_valid;
  logic       se_req_ready;
  se_req_t    se_req;
  logic       se_req_ahead;
  logic       se_rsp_valid;
  se_rsp_t    se_rsp;
  logic       br_valid;
  br_view_t   br_view;
  logic       br_take;
  logic [5:0] br_count;
  logic       coef_wr_valid;
  logic       coef_wr_ready;
  logic       coef_busy;
  coef_wr_t   coef_wr;
  logic       save_req;
  logic       save_done;
  logic       restore_req;
  logic       restore_done;
  logic [9:0] restore_init;
  logic       sv_req_valid;
  logic       sv_req_ready;
  mem_req_t   sv_req;
  logic       sv_rsp_valid;
  logic       sv_rsp_ready;
  mem_rsp_t   sv_rsp;
  logic       sv_wreq_valid;
  logic       sv_wreq_ready;
  mem_req_t   sv_wreq;
  logic       sv_wdat_valid;
  logic       sv_wdat_ready;
  mem_wdat_t  sv_wdat;
  logic       sv_wrsp_valid;
  logic       sv_wrsp_ready;
  mem_wrsp_t  sv_wrsp;
  logic       idle;

  localparam logic [AXI_ADDR_W-1:0] SAVE_BASE = 40'h12_3456_0000 + 40'(WK_SAVE_E);

  hv_cabad u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (1'b0),
    .se_req_valid_i  (se_req_valid),
    .se_req_ready_o  (se_req_ready),
    .se_req_i        (se_req),
    .se_req_ahead_i  (se_req_ahead),
    .se_req_prev_i   (2'b00),
    .se_drop_i       (1'b0),
    .se_rsp_valid_o  (se_rsp_valid),
    .se_rsp_o        (se_rsp),
    .br_valid_i      (br_valid),
    .br_view_i       (br_view),
    .br_take_o       (br_take),
    .br_count_o      (br_count),
    .coef_wr_valid_o (coef_wr_valid),
    .coef_wr_ready_i (coef_wr_ready),
    .coef_wr_o       (coef_wr),
    .coef_busy_o     (coef_busy),
    .save_req_i      (save_req),
    .save_done_o     (save_done),
    .restore_req_i   (restore_req),
    .restore_done_o  (restore_done),
    .save_base_i     (SAVE_BASE),
    .save_ctx_i      (5'd7),
    .restore_init_i  (restore_init),
    .sv_req_valid_o  (sv_req_valid),
    .sv_req_ready_i  (sv_req_ready),
    .sv_req_o        (sv_req),
    .sv_rsp_valid_i  (sv_rsp_valid),
    .sv_rsp_ready_o  (sv_rsp_ready),
    .sv_rsp_i        (sv_rsp),
    .sv_wreq_valid_o (sv_wreq_valid),
    .sv_wreq_ready_i (sv_wreq_ready),
    .sv_wreq_o       (sv_wreq),
    .sv_wdat_valid_o (sv_wdat_valid),
    .sv_wdat_ready_i (sv_wdat_ready),
    .sv_wdat_o       (sv_wdat),
    .sv_wrsp_valid_i (sv_wrsp_valid),
    .sv_wrsp_ready_o (sv_wrsp_ready),
    .sv_wrsp_i       (sv_wrsp),
    .idle_o          (idle)
  );

  // ==========================================================================
  // Options
  // ==========================================================================

  int    seed;
  int    vseed;
  int    slices;
  int    mbs;
  int    backpressure;
  int    perf;
  int    save_mode;
  int    zero_words;
  int    resets;
  int    b_slices;
  int    reset_gap;
  int    skip_to_slice;
  int    resets_done;
  int    ahead;
  string mode;
  string case_name;
  string path;

  // ==========================================================================
  // Bit reader model
  // ==========================================================================

  logic [7:0] stream [MAX_BYTES];
  int         bit_pos;
  int         num_bytes;
  logic       reader_on;

  function automatic logic [31:0] bits_at(int pos);
    logic [31:0] v;
    for (int i = 0; i < 32; i++) begin
      int p;
      p = pos + i;
      v[31-i] = (p / 8 < num_bytes) ? stream[p / 8][7 - (p % 8)] : 1'b0;
    end
    return v;
  endfunction

  always_comb begin
    br_view           = '0;
    br_view.bits      = bits_at(bit_pos);
    br_view.bit_ofs   = 3'(bit_pos % 8);
    br_view.more_data = 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni && br_take) begin
      if (!br_valid) begin
        $display("ERROR: bits taken while the view is not valid");
        failed++;
      end
      bit_pos <= bit_pos + int'(br_count);
    end
  end

  always @(negedge clk_i) begin
    br_valid      <= reader_on && (!backpressure || ($urandom_range(99) < 75));
    coef_wr_ready <= !backpressure || ($urandom_range(99) < 70);
  end

  // ==========================================================================
  // Coefficient sink
  // ==========================================================================

  // A block's last write may be taken in the cycle of its response, or later
  // from the FIFO under backpressure. Without backpressure the check counts
  // it in that cycle, and the sink skips it at the next edge.
  int coef_got [$];
  bit coef_counted;

  always @(posedge clk_i) begin
    if (rst_ni && coef_wr_valid && coef_wr_ready && !coef_counted) begin
      coef_got.push_back(int'(coef_wr.idx) * 65536 + (int'(coef_wr.level) & 32'hFFFF));
    end
    coef_counted = 1'b0;
  end

  initial coef_counted = 1'b0;

  // ==========================================================================
  // Save record memory with random latency and backpressure
  // ==========================================================================

  logic [127:0] save_mem [logic [AXI_ADDR_W-1:0]];
  mem_req_t     rd_queue [$];
  int           rd_delay;
  int           rd_beat;
  mem_req_t     wr_queue [$];
  int           wr_beat;
  int           wrsp_pending;
  int           wrsp_delay;
  int           bad_requests;

  always @(negedge clk_i) begin
    sv_req_ready  <= !backpressure || ($urandom_range(99) < 60);
    sv_wreq_ready <= !backpressure || ($urandom_range(99) < 60);
    sv_wdat_ready <= !backpressure || ($urandom_range(99) < 60);
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_queue.delete();
      wr_queue.delete();
      rd_beat      <= 0;
      wr_beat      <= 0;
      rd_delay     <= 0;
      wrsp_pending <= 0;
      wrsp_delay   <= 0;
      sv_rsp_valid <= 1'b0;
      sv_wrsp_valid <= 1'b0;
    end else begin
      int done_writes;
      done_writes = 0;
      if (sv_req_valid && sv_req_ready) begin
        if (sv_req.win != WIN_WORK || sv_req.ctx != 5'd7 || sv_req.addr[3:0] != 4'd0) begin
          bad_requests++;
        end
        rd_queue.push_back(sv_req);
      end
      if (sv_wreq_valid && sv_wreq_ready) begin
        if (sv_wreq.win != WIN_WORK || sv_wreq.ctx != 5'd7 || sv_wreq.addr[3:0] != 4'd0) begin
          bad_requests++;
        end
        wr_queue.push_back(sv_wreq);
      end
      if (sv_wdat_valid && sv_wdat_ready) begin
        if (wr_queue.size() == 0) begin
          bad_requests++;
        end else begin
          save_mem[wr_queue[0].addr + AXI_ADDR_W'(16 * wr_beat)] = sv_wdat.data;
          if (sv_wdat.last != (wr_beat == int'(wr_queue[0].len))) begin
            bad_requests++;
          end
          if (wr_beat == int'(wr_queue[0].len)) begin
            void'(wr_queue.pop_front());
            wr_beat <= 0;
            done_writes = 1;
          end else begin
            wr_beat <= wr_beat + 1;
          end
        end
      end

      // Read data
      if (sv_rsp_valid && sv_rsp_ready) begin
        sv_rsp_valid <= 1'b0;
        if (rd_beat == int'(rd_queue[0].len)) begin
          void'(rd_queue.pop_front());
          rd_beat <= 0;
        end else begin
          rd_beat <= rd_beat + 1;
        end
        rd_delay <= backpressure ? $urandom_range(12) : 1;
      end else if (!sv_rsp_valid && rd_queue.size() != 0) begin
        if (rd_delay > 0) begin
          rd_delay <= rd_delay - 1;
        end else begin
          logic [AXI_ADDR_W-1:0] a;
          a = rd_queue[0].addr + AXI_ADDR_W'(16 * rd_beat);
          sv_rsp_valid   <= 1'b1;
          sv_rsp.data    <= save_mem.exists(a) ? save_mem[a] : '0;
          sv_rsp.tag     <= rd_queue[0].tag;
          sv_rsp.last    <= (rd_beat == int'(rd_queue[0].len));
          sv_rsp.err     <= 1'b0;
        end
      end

      // Write responses
      wrsp_pending <= wrsp_pending + done_writes - ((sv_wrsp_valid && sv_wrsp_ready) ? 1 : 0);
      if (sv_wrsp_valid && sv_wrsp_ready) begin
        sv_wrsp_valid <= 1'b0;
      end else if (!sv_wrsp_valid && wrsp_pending > 0) begin
        if (wrsp_delay > 0) begin
          wrsp_delay <= wrsp_delay - 1;
        end else begin
          sv_wrsp_valid <= 1'b1;
          sv_wrsp       <= '0;
          wrsp_delay    <= backpressure ? $urandom_range(20) : 2;
        end
      end
    end
  end

  // ==========================================================================
  // Vectors
  // ==========================================================================

  typedef struct {
    string kind;
    int    f[$];
  } record_t;

  record_t records[$];
  int      total_bins;

  task automatic load_vectors();
    int    fd;
    int    code;
    string tag;
    int    v;
    fd = $fopen({path, ".txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s.txt", path);
      $display("RESULT: 0 passed, 1 failed");
      $finish;
    end
    while (!$feof(fd)) begin
      record_t rec;
      code = $fscanf(fd, "%s", tag);
      if (code != 1) begin
        break;
      end
      rec.kind = tag;
      if (tag == "R") begin
        for (int i = 0; i < 10; i++) begin
          code = $fscanf(fd, "%d", v);
          rec.f.push_back(v);
        end
        for (int i = 0; i < 2 * rec.f[9]; i++) begin
          code = $fscanf(fd, "%d", v);
          rec.f.push_back(v);
        end
      end else if (tag == "P" || tag == "B") begin
        for (int i = 0; i < 2; i++) begin
          code = $fscanf(fd, "%d", v);
          rec.f.push_back(v);
        end
      end else if (tag == "E" || tag == "J") begin
        code = $fscanf(fd, "%d", v);
        rec.f.push_back(v);
      end
      if (tag == "B") begin
        total_bins = rec.f[0];
        num_bytes  = rec.f[1];
      end
      records.push_back(rec);
    end
    $fclose(fd);
    $readmemh({path, ".hex"}, stream, 0, num_bytes - 1);
  endtask

  // ==========================================================================
  // Request driver
  // ==========================================================================

  int passed;
  int failed;
  int elements;
  int slice_aux;
  int cycles;
  int busy_cycles;
  int start_cycle;

  task automatic issue(se_req_t req, output se_rsp_t rsp);
    if (!perf) begin
      repeat ($urandom_range(backpressure ? 3 : 1)) @(negedge clk_i);
    end
    se_req_valid = 1'b1;
    se_req       = req;
    @(posedge clk_i);
    while (!se_req_ready) @(posedge clk_i);
    #0.1;
    se_req_valid = 1'b0;
    se_req       = '0;
    while (!se_rsp_valid) begin
      @(posedge clk_i);
      #0.1;
    end
    rsp = se_rsp;
  endtask

  task automatic check_element(record_t rec);
    se_req_t req;
    se_rsp_t rsp;
    int      exp_value;
    int      exp_num;
    int      exp_err;
    int      exp_coef [$];
    int      got_sorted [$];
    bit      ok;
    req           = '0;
    req.kind      = se_kind_e'(rec.f[0]);
    req.ctx_inc   = 3'(rec.f[1]);
    req.aux       = 16'(rec.f[2]);
    req.cat       = blk_cat_e'(rec.f[3]);
    req.coef_base = COEF_IDX_W'(rec.f[4]);
    req.max_coeff = 7'(rec.f[5]);
    exp_value     = rec.f[6];
    exp_num       = rec.f[7];
    exp_err       = rec.f[8];
    for (int i = 0; i < rec.f[9]; i++) begin
      exp_coef.push_back(rec.f[10 + 2*i] * 65536 + (rec.f[11 + 2*i] & 32'hFFFF));
    end
    if (req.kind == SE_SLICE_INIT) begin
      slice_aux = rec.f[2];
    end
    coef_got.delete();
    issue(req, rsp);
    elements++;
    if (backpressure) begin
      while (coef_busy) begin
        @(posedge clk_i);
        #0.1;
      end
    end else if (coef_wr_valid && coef_wr_ready) begin
      coef_got.push_back(int'(coef_wr.idx) * 65536 + (int'(coef_wr.level) & 32'hFFFF));
      coef_counted = 1'b1;
    end

    ok = (int'(rsp.err) == exp_err);
    if (!exp_err && req.kind != SE_ENGINE_INIT && req.kind != SE_SLICE_INIT) begin
      ok &= (rsp.value == exp_value);
      if (req.kind == SE_RESIDUAL) begin
        ok &= (int'(rsp.num_coeff) == exp_num);
        got_sorted = coef_got;
        got_sorted.sort();
        exp_coef.sort();
        ok &= (got_sorted == exp_coef);
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) begin
        $display("ERROR: element %0d kind %s: value %0d num %0d err %0d, expected %0d %0d %0d (%0d coefficients, %0d expected)",
                 elements, req.kind.name(), rsp.value, rsp.num_coeff, rsp.err, exp_value,
                 exp_num, exp_err, coef_got.size(), exp_coef.size());
      end
    end
  endtask

  // ==========================================================================
  // Requests sent ahead
  // ==========================================================================

  // A residual block behind a residual block, an intra mode behind an intra
  // mode and an mvd y component behind its x component are sent while the
  // element before them is decoded, as the syntax decoder does. Answers are
  // checked in request order. Coefficient writes are matched to the blocks
  // in request order by their expected counts, because under backpressure
  // the last coefficient of a block may leave the FIFO after its answer.
  record_t  open_rec [$];
  record_t  coef_rec [$];
  se_kind_e last_kind;
  int       ahead_coefs [$];
  int       ahead_sent;
  bit       side_issue;

  function automatic bit may_queue(se_kind_e prior, se_kind_e kind);
    return ((kind == SE_RESIDUAL) && (prior == SE_RESIDUAL))
        || ((kind == SE_PREV_INTRA) && (prior == SE_PREV_INTRA))
        || ((kind == SE_MVD_Y) && (prior == SE_MVD_X));
  endfunction

  function automatic se_req_t record_req(record_t rec);
    se_req_t req;
    req           = '0;
    req.kind      = se_kind_e'(rec.f[0]);
    req.ctx_inc   = 3'(rec.f[1]);
    req.aux       = 16'(rec.f[2]);
    req.cat       = blk_cat_e'(rec.f[3]);
    req.coef_base = COEF_IDX_W'(rec.f[4]);
    req.max_coeff = 7'(rec.f[5]);
    return req;
  endfunction

  task automatic check_answer(record_t rec, se_rsp_t rsp);
    se_req_t req;
    bit      ok;
    req = record_req(rec);
    ok  = (int'(rsp.err) == rec.f[8]);
    if (!rec.f[8] && req.kind != SE_ENGINE_INIT && req.kind != SE_SLICE_INIT) begin
      ok &= (rsp.value == rec.f[6]);
      if (req.kind == SE_RESIDUAL) begin
        ok &= (int'(rsp.num_coeff) == rec.f[7]);
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) begin
        $display("ERROR: ahead element %0d kind %s: value %0d num %0d err %0d, expected %0d %0d %0d",
                 elements, req.kind.name(), rsp.value, rsp.num_coeff, rsp.err, rec.f[6],
                 rec.f[7], rec.f[8]);
      end
    end
    elements++;
  endtask

  // Coefficients of the oldest answered element, all that remain when forced
  task automatic check_coefs(bit force_all);
    while (coef_rec.size() != 0
           && (ahead_coefs.size() >= coef_rec[0].f[9] || force_all)) begin
      record_t rec;
      int      count;
      int      exp_coef [$];
      int      got [$];
      rec   = coef_rec.pop_front();
      count = (force_all && coef_rec.size() == 0) ? ahead_coefs.size()
            : (ahead_coefs.size() < rec.f[9]) ? ahead_coefs.size() : rec.f[9];
      for (int i = 0; i < count; i++) begin
        got.push_back(ahead_coefs.pop_front());
      end
      for (int i = 0; i < rec.f[9]; i++) begin
        exp_coef.push_back(rec.f[10 + 2*i] * 65536 + (rec.f[11 + 2*i] & 32'hFFFF));
      end
      got.sort();
      exp_coef.sort();
      if (got == exp_coef) begin
        passed++;
      end else begin
        failed++;
        if (failed < 10) begin
          $display("ERROR: ahead residual block: %0d coefficients, %0d expected or different",
                   got.size(), exp_coef.size());
        end
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && ahead != 0 && !side_issue) begin
      if (coef_wr_valid && coef_wr_ready) begin
        ahead_coefs.push_back(int'(coef_wr.idx) * 65536 + (int'(coef_wr.level) & 32'hFFFF));
      end
      if (se_rsp_valid) begin
        if (open_rec.size() == 0) begin
          $display("ERROR: answer without an open element");
          failed++;
        end else begin
          record_t rec;
          rec = open_rec.pop_front();
          check_answer(rec, se_rsp);
          if (se_kind_e'(rec.f[0]) == SE_RESIDUAL && !rec.f[8]) begin
            coef_rec.push_back(rec);
          end
        end
      end
      check_coefs(1'b0);
    end
  end

  task automatic wait_open(int most);
    while (open_rec.size() > most) begin
      @(posedge clk_i);
      #0.1;
    end
    if (most == 0) begin
      while (coef_busy) begin
        @(posedge clk_i);
        #0.1;
      end
      check_coefs(1'b1);
    end
  endtask

  task automatic issue_ahead(record_t rec);
    se_req_t req;
    bit      queued;
    req    = record_req(rec);
    queued = (open_rec.size() == 1) && may_queue(last_kind, req.kind);
    if (!queued) begin
      wait_open(0);
    end
    if (req.kind == SE_SLICE_INIT) begin
      slice_aux = rec.f[2];
    end
    @(negedge clk_i);
    se_req_valid = 1'b1;
    se_req_ahead = queued;
    se_req       = req;
    @(posedge clk_i);
    while (!se_req_ready) @(posedge clk_i);
    open_rec.push_back(rec);
    #0.1;
    se_req_valid = 1'b0;
    se_req_ahead = 1'b0;
    se_req       = '0;
    last_kind    = req.kind;
    ahead_sent += queued ? 1 : 0;
  endtask

  // Reset while an element is being decoded, then a request in the first
  // cycle after reset and a skip to the next slice
  task automatic reset_during(record_t rec);
    se_req_t req;
    se_rsp_t rsp;
    req           = '0;
    req.kind      = se_kind_e'(rec.f[0]);
    req.ctx_inc   = 3'(rec.f[1]);
    req.aux       = 16'(rec.f[2]);
    req.cat       = blk_cat_e'(rec.f[3]);
    req.coef_base = COEF_IDX_W'(rec.f[4]);
    req.max_coeff = 7'(rec.f[5]);
    @(negedge clk_i);
    se_req_valid = 1'b1;
    se_req       = req;
    @(posedge clk_i);
    while (!se_req_ready) @(posedge clk_i);
    #0.1;
    se_req_valid = 1'b0;
    repeat ($urandom_range(6)) @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (3) begin
      @(posedge clk_i);
      #0.1;
      if (se_req_ready || se_rsp_valid || coef_wr_valid || sv_req_valid || sv_wreq_valid) begin
        $display("ERROR: port active during reset");
        failed++;
      end
    end
    @(negedge clk_i);
    rst_ni = 1'b1;
    req      = '0;
    req.kind = SE_SLICE_INIT;
    req.aux  = 16'($urandom_range(1023));
    issue(req, rsp);
    if (rsp.err) begin
      $display("ERROR: slice start after reset failed");
      failed++;
    end else begin
      passed++;
    end
    skip_to_slice = 1;
    resets_done++;
  endtask

  // Save, scramble the store with another slice start, restore
  task automatic switch_out_and_back();
    se_req_t req;
    se_rsp_t rsp;
    // Requests are held until their done pulse, as the E stage does
    @(negedge clk_i);
    save_req = 1'b1;
    @(negedge clk_i);
    while (!save_done) @(negedge clk_i);
    @(negedge clk_i);
    save_req = 1'b0;
    req        = '0;
    req.kind   = SE_SLICE_INIT;
    req.aux    = 16'($urandom_range(1023));
    side_issue = 1'b1;
    issue(req, rsp);
    @(posedge clk_i);
    #0.1;
    side_issue = 1'b0;
    @(negedge clk_i);
    restore_init = 10'(slice_aux);
    restore_req  = 1'b1;
    @(negedge clk_i);
    while (!restore_done) @(negedge clk_i);
    @(negedge clk_i);
    restore_req = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("vseed=%d", vseed)) seed = seed + vseed;
    if (!$value$plusargs("slices=%d", slices)) slices = 4;
    if (!$value$plusargs("mbs=%d", mbs)) mbs = 20;
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("perf=%d", perf)) perf = 0;
    if (!$value$plusargs("save=%d", save_mode)) save_mode = 0;
    if (!$value$plusargs("zw=%d", zero_words)) zero_words = 0;
    if (!$value$plusargs("reset=%d", resets)) resets = 0;
    if (!$value$plusargs("bslices=%d", b_slices)) b_slices = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (!$value$plusargs("ahead=%d", ahead)) ahead = 0;
    void'($urandom(seed));
    path = $sformatf("build/tb_cabad_%s_%0d_%0d_%0d_%0d", mode, seed, save_mode, backpressure,
                     b_slices);

    // Vectors from the model's dump of a stream, or from the CABAC encoder
    if (case_name != "") begin
      path = $sformatf("build/tb_cabad_case_%s_%0d_%0d", case_name, save_mode, backpressure);
      if ($system($sformatf("python3 dv/cabad/model_vectors.py --case %s --out %s", case_name,
                            path)) != 0) begin
        $display("ERROR: vector conversion failed");
        $display("RESULT: 0 passed, 1 failed");
        $finish;
      end
    end else if ($system($sformatf("python3 dv/cabad/cabac_ref.py --mode %s --slices %0d --mbs %0d --seed %0d %s %s --out %s",
                                   mode, slices, mbs, seed, zero_words ? "--zero-words" : "",
                                   b_slices ? "--b-slices" : "", path)) != 0) begin
      $display("ERROR: vector generation failed");
      $display("RESULT: 0 passed, 1 failed");
      $finish;
    end
    load_vectors();

    passed       = 0;
    failed       = 0;
    elements     = 0;
    bad_requests = 0;
    se_req_valid = 1'b0;
    se_req_ahead = 1'b0;
    se_req       = '0;
    last_kind    = SE_SLICE_INIT;
    ahead_sent   = 0;
    side_issue   = 1'b0;
    save_req     = 1'b0;
    restore_req  = 1'b0;
    restore_init = '0;
    bit_pos      = 0;
    reader_on    = 1'b1;
    skip_to_slice = 0;
    resets_done  = 0;
    reset_gap    = (resets > 0) ? records.size() / (2 * resets) : 1;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    start_cycle = cycles;
    foreach (records[r]) begin
      record_t rec;
      rec = records[r];
      if (skip_to_slice != 0) begin
        if (rec.kind != "J") begin
          continue;
        end
        skip_to_slice = 0;
      end
      if (ahead != 0 && rec.kind != "R") begin
        wait_open(0);
      end
      unique case (rec.kind)
        "J": begin
          @(negedge clk_i);
          bit_pos = rec.f[0];
        end
        "P": begin
          if (bit_pos != rec.f[0]) begin
            $display("ERROR: I_PCM starts at bit %0d, expected %0d", bit_pos, rec.f[0]);
            failed++;
          end else begin
            passed++;
          end
          @(negedge clk_i);
          bit_pos = rec.f[1];
        end
        "Q": begin
          @(negedge clk_i);
          bit_pos = (bit_pos + 7) / 8 * 8 + 8 * 384;
        end
        "E": begin
          if (bit_pos != rec.f[0]) begin
            $display("ERROR: slice ends at bit %0d, expected %0d", bit_pos, rec.f[0]);
            failed++;
          end else begin
            passed++;
          end
        end
        "M": begin
          if (save_mode != 0) begin
            switch_out_and_back();
          end
        end
        "R": begin
          if (ahead != 0) begin
            issue_ahead(rec);
          end else if (resets > 0 && rec.f[0] < 13 && $urandom_range(reset_gap) == 0) begin
            resets--;
            reset_during(rec);
          end else begin
            check_element(rec);
          end
        end
        default: begin
        end
      endcase
    end
    if (ahead != 0) begin
      wait_open(0);
      busy_cycles = cycles - start_cycle;
      repeat (4) @(posedge clk_i);
      #0.1;
      if (ahead_coefs.size() != 0) begin
        $display("ERROR: %0d coefficients after the last answer", ahead_coefs.size());
        failed++;
      end
      $display("elements sent ahead %0d", ahead_sent);
      if (ahead_sent == 0) begin
        $display("ERROR: no element was sent ahead");
        failed++;
      end
    end
    if (ahead == 0) begin
      busy_cycles = cycles - start_cycle;
    end

    if (bad_requests != 0) begin
      $display("ERROR: %0d malformed save record requests", bad_requests);
      failed++;
    end
    if (resets > 0 || resets_done > 0) begin
      $display("resets injected %0d", resets_done);
    end
    // The model's streams carry no bin count, so the engine's own count is used
    if (total_bins == 0) begin
      total_bins = engine_bins;
    end
    $display("elements %0d, bins %0d, cycles %0d, bins per cycle %0.3f", elements, total_bins,
             busy_cycles, real'(total_bins) / real'(busy_cycles));
    if (perf != 0) begin
      if (real'(total_bins) / real'(busy_cycles) < 1.5) begin
        $display("ERROR: bins per cycle below the target of 1.5");
        failed++;
      end else begin
        passed++;
      end
    end
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Bins the engine decoded, for the rate of streams without a bin count
  int engine_bins;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.fire) begin
      engine_bins <= engine_bins + (u_dut.second ? 2 : 1);
    end
  end

  initial engine_bins = 0;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("ERROR: watchdog expired (mode %0d, save state %0d, outstanding %0d, pending responses %0d)",
               u_dut.mode_q, u_dut.u_save.state_q, u_dut.u_save.outstanding_q, wrsp_pending);
      $display("RESULT: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  initial cycles = 0;

endmodule
