// ============================================================================
// tb_iqit.sv : hv_iqit testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_iqit;

  import hv_pkg::*;
  import hv_rstage_pkg::*;
  import tb_recon_ref_pkg::*;
  import hv_rbench_pkg::*;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dut_reset = 1'b0;
  logic dut_rst_n;

  assign dut_rst_n = rst_n && !dut_reset;

  always #1.5 clk = !clk;

  int   num_mbs      = 200;
  int   qp_mode      = 0;
  int   flat_lists   = 0;
  int   class_mode   = -1;
  int   reset_every  = 0;
  int   watchdog     = 2000000;
  int   errors       = 0;
  int   checked      = 0;

  // Per class (hv_pkg::mb_class_e): cycles between first reads of back-to-back
  // macroblocks, how many were measured, and first read to done
  localparam int BUDGET = 48;
  int   max_interval [9];
  int   num_interval [9];
  int   max_latency [9];

  // ==========================================================================
  // Design and the common blocks around it
  // ==========================================================================

  logic                                         cb_wr_ready;
  logic                                         cb_wr_valid = 1'b0;
  coef_wr_t                                     cb_wr = '0;
  logic                                         cb_commit = 1'b0;
  logic                                         cb_rd_avail;
  logic                                         cb_rd_en;
  logic [COEF_RD_ADDR_W-1:0]                    cb_rd_addr;
  logic signed [COEF_RD_LANES-1:0][LEVEL_W-1:0] cb_rd_data;
  logic                                         cb_release;

  logic                                         sp_alloc_req = 1'b0;
  logic                                         sp_alloc_gnt;
  logic [SP_TAG_W-1:0]                          sp_alloc_tag;
  logic                                         sp_free_valid = 1'b0;
  logic [SP_TAG_W-1:0]                          sp_free_tag = '0;
  logic                                         sp_wr_valid = 1'b0;
  sp_wr_t                                       sp_wr = '0;
  logic                                         sp_rd_valid;
  logic                                         sp_rd_ready;
  sp_rd_t                                       sp_rd;
  logic                                         sp_rdata_valid;
  logic [31:0]                                  sp_rdata;
  logic                                         sp_flush = 1'b0;

  logic                                         job_valid = 1'b0;
  logic                                         job_ready;
  iq_job_t                                      job = '0;
  logic                                         done;
  logic [1:0]                                   res_valid;
  res_col_t [1:0]                               res;
  logic                                         res_bank;

  hv_coefbuf u_coefbuf (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .wr_ready_o (cb_wr_ready),
    .wr_valid_i (cb_wr_valid),
    .wr_i       (cb_wr),
    .commit_i   (cb_commit),
    .discard_i  (1'b0),
    .rd_avail_o (cb_rd_avail),
    .rd_en_i    (cb_rd_en),
    .rd_addr_i  (cb_rd_addr),
    .rd_data_o  (cb_rd_data),
    .release_i  (cb_release)
  );

  hv_sptab #(
    .NUM_RD   (1),
    .NUM_FREE (1)
  ) u_sptab (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .alloc_req_i   (sp_alloc_req),
    .alloc_gnt_o   (sp_alloc_gnt),
    .alloc_tag_o   (sp_alloc_tag),
    .free_valid_i  (sp_free_valid),
    .free_tag_i    (sp_free_tag),
    .wr_valid_i    (sp_wr_valid),
    .wr_i          (sp_wr),
    .rd_valid_i    (sp_rd_valid),
    .rd_ready_o    (sp_rd_ready),
    .rd_i          (sp_rd),
    .rdata_valid_o (sp_rdata_valid),
    .rdata_o       (sp_rdata),
    .busy_o        ()
  );

  hv_iqit u_dut (
    .clk_i            (clk),
    .rst_ni           (dut_rst_n),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_i            (job),
    .done_o           (done),
    .sp_flush_i       (sp_flush),
    .sp_rd_valid_o    (sp_rd_valid),
    .sp_rd_ready_i    (sp_rd_ready),
    .sp_rd_o          (sp_rd),
    .sp_rdata_valid_i (sp_rdata_valid),
    .sp_rdata_i       (sp_rdata),
    .coef_rd_avail_i  (cb_rd_avail),
    .coef_rd_en_o     (cb_rd_en),
    .coef_rd_addr_o   (cb_rd_addr),
    .coef_rd_data_i   (cb_rd_data),
    .coef_release_o   (cb_release),
    .res_valid_o      (res_valid),
    .res_o            (res),
    .res_bank_o       (res_bank)
  );

  // ==========================================================================
  // Stimulus records
  // ==========================================================================

  typedef struct {
    int coef [384];
    int mbc;
    bit t8x8;
    int qp [3];
    bit noop;
    bit new_slice;
    int list4 [6][16];
    int list8 [2][64];
    int expected [384];
  } mb_t;

  mb_t mb_queue [$];
  mb_t job_queue [$];

  function automatic int pick_qp();
    case (qp_mode)
      1:       return ($urandom_range(1) == 0) ? 0 : 51;
      default: return $urandom_range(51);
    endcase
  endfunction

  function automatic int pick_class();
    int roll;
    if (class_mode >= 0) return class_mode;
    roll = $urandom_range(9);
    if (roll < 3) return CLS_I4X4;
    if (roll < 6) return CLS_I8X8;
    if (roll < 9) return CLS_I16X16;
    return CLS_IPCM;
  endfunction

  task automatic make_mb(output mb_t mb, input int list4 [6][16], input int list8 [2][64]);
    bit overflow;
    int limit;
    int sparse;
    mb.mbc   = pick_class();
    mb.t8x8  = (mb.mbc == CLS_I8X8);
    mb.noop  = ($urandom_range(19) == 0);
    mb.list4 = list4;
    mb.list8 = list8;
    for (int p = 0; p < 3; p++) mb.qp[p] = pick_qp();
    limit = 2048 >> (mb.qp[0] / 6);
    if (limit < 2) limit = 2;
    // Smaller and then fewer levels until every value stays in range; with
    // large weights at a high QP only an empty block does
    sparse = 3;
    forever begin
      foreach (mb.coef[i]) begin
        if (mb.mbc == CLS_IPCM) mb.coef[i] = $urandom_range(255);
        else if ($urandom_range(sparse) == 0) mb.coef[i] = int'($urandom_range(2 * limit)) - limit;
        else mb.coef[i] = 0;
      end
      residual_mb(mb.coef, mb.mbc, mb.t8x8, mb.qp, mb.list4, mb.list8, mb.expected, overflow);
      if (!overflow) break;
      if (limit > 1) limit = limit / 2;
      else sparse = 2 * sparse + 1;
    end
  endtask

  // ==========================================================================
  // Coefficient producer, with gaps between writes
  // ==========================================================================

  int committed = 0;

  task automatic produce(input mb_t mb);
    int order [$];
    for (int i = 0; i < 384; i++) begin
      if (mb.coef[i] != 0) order.push_back(i);
    end
    order.shuffle();
    // Start a cycle after the previous commit pulse, so that no signal takes
    // two nonblocking writes in one time step
    @(posedge clk);
    foreach (order[k]) begin
      if ($urandom_range(1) == 0) begin
        cb_wr_valid <= 1'b0;
        @(posedge clk);
      end
      cb_wr_valid <= 1'b1;
      cb_wr       <= '{idx: COEF_IDX_W'(order[k]), level: LEVEL_W'(mb.coef[order[k]])};
      @(posedge clk);
      while (!cb_wr_ready) @(posedge clk);
    end
    cb_wr_valid <= 1'b0;
    while (!cb_wr_ready) @(posedge clk);
    cb_commit   <= 1'b1;
    @(posedge clk);
    cb_commit   <= 1'b0;
    committed++;
  endtask

  // ==========================================================================
  // Slice parameter entry with the scaling lists
  // ==========================================================================

  logic [SP_TAG_W-1:0] cur_tag;
  logic                have_tag = 1'b0;

  task automatic load_lists(input mb_t mb);
    if (have_tag) begin
      sp_free_valid <= 1'b1;
      sp_free_tag   <= cur_tag;
      @(posedge clk);
      sp_free_valid <= 1'b0;
    end
    sp_alloc_req <= 1'b1;
    @(posedge clk);
    while (!sp_alloc_gnt) @(posedge clk);
    cur_tag      = sp_alloc_tag;
    have_tag     = 1'b1;
    sp_alloc_req <= 1'b0;
    for (int w = 0; w < 56; w++) begin
      logic [31:0] data;
      for (int b = 0; b < 4; b++) begin
        if (w < 24) data[8*b +: 8] = 8'(mb.list4[w/4][4*(w%4)+b]);
        else data[8*b +: 8] = 8'(mb.list8[(w-24)/16][4*((w-24)%16)+b]);
      end
      sp_wr_valid   <= 1'b1;
      sp_wr.entry   <= cur_tag;
      sp_wr.word    <= SPW_SCALE4 + SP_WORD_W'(w);
      sp_wr.data    <= data;
      sp_wr.be      <= 4'hF;
      @(posedge clk);
    end
    sp_wr_valid <= 1'b0;
    sp_flush    <= 1'b1;
    @(posedge clk);
    sp_flush    <= 1'b0;
  endtask

  // ==========================================================================
  // Job offers
  // ==========================================================================

  // Jobs go out back to back in groups of four, each group once its four
  // slots are committed, so that the design sees its next job and slot in
  // time and its own rate is what gets measured
  int offered [$];
  int real_jobs [$];
  int done_count = 0;
  bit after_reset [int];

  task automatic offer_all();
    int total;
    total = mb_queue.size();
    foreach (mb_queue[n]) begin
      mb_t mb;
      mb = mb_queue[n];
      if (n % 4 == 0) begin
        job_valid <= 1'b0;
        while (committed < ((n + 4 < total) ? n + 4 : total)) @(posedge clk);
      end
      if (mb.new_slice) begin
        job_valid <= 1'b0;
        while (done_count != n) @(posedge clk);
        load_lists(mb);
      end
      if (reset_every > 0 && n > 0 && n % reset_every == 0) begin
        // Reset of the design alone, then the next job within two cycles
        job_valid <= 1'b0;
        while (done_count != n) @(posedge clk);
        @(posedge clk);
        dut_reset <= 1'b1;
        @(posedge clk);
        dut_reset <= 1'b0;
        after_reset[n] = 1'b1;
      end
      job_valid  <= 1'b1;
      job.noop   <= mb.noop;
      job.mbc    <= mb_class_e'(mb.mbc);
      job.t8x8   <= mb.t8x8;
      job.qp_y   <= QP_W'(mb.qp[0]);
      job.qp_cb  <= QP_W'(mb.qp[1]);
      job.qp_cr  <= QP_W'(mb.qp[2]);
      job.sp_tag <= cur_tag;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
      offered.push_back(n);
      if (!mb.noop) real_jobs.push_back(n);
    end
    job_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Reads, residuals and completions
  // ==========================================================================

  int  reads = 0;
  int  first_read [int];
  bit  next_ready [int];
  int  got [384];
  bit  seen [384];
  int  columns = 0;
  bit  doubled = 1'b0;
  int  sets [$][384];
  bit  set_doubled [$];
  bit  expect_bank = 1'b0;
  bit  bank_wrong = 1'b0;
  bit  set_bank_wrong [$];

  function automatic int cycle_now();
    return int'($time / 3);
  endfunction

  // Element selects are cut to their width before use, because the simulator
  // widens a variable element select of a packed struct member
  always @(posedge clk) begin
    if (dut_rst_n && cb_rd_en) begin
      int index;
      index = real_jobs[reads / 48];
      if (reads % 48 == 0) first_read[index] = cycle_now();
      if (reads % 48 == 47) begin
        next_ready[index] = (int'(u_coefbuf.used_q) >= 2) && job_valid;
      end
      reads++;
    end
    for (int p = 0; p < 2; p++) begin
      if (dut_rst_n && res_valid[p]) begin
        int b;
        int c;
        int q;
        int k;
        b = int'(res[p].blk);
        c = int'(res[p].col);
        q = (b - 16) / 4;
        k = (b - 16) % 4;
        for (int r = 0; r < 4; r++) begin
          int value;
          int pos;
          value = int'($signed(RES_W'(res[p].data[r])));
          pos   = 0;
          if (b < 16) begin
            for (int by = 0; by < 4; by++) begin
              for (int bx = 0; bx < 4; bx++) begin
                if (blk_index(bx, by) == b) pos = 16*(4*by+r) + 4*bx+c;
              end
            end
          end else begin
            pos = 256+64*q+8*(4*(k/2)+r)+4*(k%2)+c;
          end
          if (seen[pos]) doubled = 1'b1;
          if (res_bank != expect_bank) bank_wrong = 1'b1;
          seen[pos] = 1'b1;
          got[pos]  = value;
        end
        columns++;
        if (columns == 96) begin
          sets.push_back(got);
          set_doubled.push_back(doubled);
          set_bank_wrong.push_back(bank_wrong);
          foreach (seen[i]) seen[i] = 1'b0;
          columns     = 0;
          doubled     = 1'b0;
          bank_wrong  = 1'b0;
          expect_bank = !expect_bank;
        end
      end
    end
    if (dut_rst_n && done) complete();
    if (dut_reset) expect_bank = 1'b0;
  end

  function automatic void complete();
    int  n;
    mb_t mb;
    int  bad;
    int  values [384];
    if (offered.size() == 0) begin
      $display("ERROR: done without a job");
      errors++;
      return;
    end
    n  = offered.pop_front();
    mb = mb_queue[n];
    done_count++;
    // Columns of the next macroblock may already be on their way
    if (mb.noop) begin
      if (sets.size() != 0) begin
        $display("ERROR: job %0d is a no-op but %0d residual columns came out", n,
                 columns + 96 * sets.size());
        errors++;
      end
      return;
    end
    if (sets.size() == 0) begin
      $display("ERROR: job %0d done after %0d of its 96 residual columns", n, columns);
      errors++;
      return;
    end
    values = sets.pop_front();
    if (set_doubled.pop_front()) begin
      $display("ERROR: job %0d has a residual column written twice", n);
      errors++;
    end
    // Macroblocks with residuals alternate between the two store banks
    if (set_bank_wrong.pop_front()) begin
      $display("ERROR: job %0d has residual columns outside its store bank", n);
      errors++;
    end
    bad = 0;
    for (int i = 0; i < 384; i++) begin
      if (values[i] != mb.expected[i]) begin
        if (bad < 4) begin
          $display("ERROR: job %0d class %0d t8x8 %0d qp %0d/%0d/%0d position %0d got %0d expected %0d",
                   n, mb.mbc, mb.t8x8, mb.qp[0], mb.qp[1], mb.qp[2], i, values[i], mb.expected[i]);
        end
        bad++;
      end
    end
    if (bad != 0) errors++;
    checked++;
    if (mb.mbc >= 0 && mb.mbc < 9) begin
      int latency;
      latency = cycle_now() - first_read[n];
      if (latency > max_latency[mb.mbc]) max_latency[mb.mbc] = latency;
    end
  endfunction

  // Cycles from a macroblock's first read to the next one's, where the next
  // job and its slot were waiting at the last read
  task automatic measure();
    for (int i = 0; i + 1 < real_jobs.size(); i++) begin
      int n;
      int m;
      int interval;
      n = real_jobs[i];
      m = real_jobs[i+1];
      if (m != n + 1 || !next_ready[n] || mb_queue[m].new_slice || after_reset.exists(m)) continue;
      interval = first_read[m] - first_read[n];
      if (interval > max_interval[mb_queue[n].mbc]) max_interval[mb_queue[n].mbc] = interval;
      num_interval[mb_queue[n].mbc]++;
      if (interval > BUDGET) begin
        $display("ERROR: job %0d class %0d took %0d cycles, budget %0d", n, mb_queue[n].mbc,
                 interval, BUDGET);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Streams: coefficients, lists and residuals from the model's dumps
  // ==========================================================================

  task automatic load_stream(input string prefix);
    int       fd;
    string    line;
    string    tokens [$];
    values_t  coef_of [int];
    values_t  res_of [int];
    values_t  rec_of [int];
    list4_t   list4_of [int];
    list8_t   list8_of [int];
    int       last_slice;

    if (!read_coefs(prefix, coef_of) || !read_lists(prefix, list4_of, list8_of)
        || !read_px(prefix, res_of, rec_of)) begin
      $display("ERROR: cannot read the model dumps of %s", prefix);
      errors++;
      return;
    end

    // Macroblocks in decoding order; I_PCM levels are the samples, which
    // come back as the residual
    last_slice = -1;
    fd = $fopen({prefix, ".mb.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s.mb.txt", prefix);
      errors++;
      return;
    end
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() > 20 && tokens[0] == "MB") begin
        mb_t mb;
        int  key;
        int  slice_key;
        key       = mb_key(tokens[1].atoi(), tokens[2].atoi());
        slice_key = tokens[1].atoi() * 256 + tokens[5].atoi();
        if (!res_of.exists(key)) continue;
        mb.mbc  = class_of(tokens[6]);
        if (mb.mbc < 0) mb.mbc = CLS_CONCEAL;
        mb.t8x8 = (tokens[12].atoi() != 0);
        mb.noop = 1'b0;
        for (int p = 0; p < 3; p++) mb.qp[p] = tokens[13+p].atoi();
        foreach (mb.list4[i, j]) mb.list4[i][j] = list4_of.exists(slice_key) ? list4_of[slice_key][i][j] : 16;
        foreach (mb.list8[i, j]) mb.list8[i][j] = list8_of.exists(slice_key) ? list8_of[slice_key][i][j] : 16;
        mb.new_slice = (slice_key != last_slice);
        last_slice   = slice_key;
        foreach (mb.coef[i]) mb.coef[i] = coef_of.exists(key) ? coef_of[key][i] : 0;
        mb.expected = res_of[key];
        if (mb.mbc == CLS_IPCM) begin
          for (int y = 0; y < 16; y++) begin
            for (int x = 0; x < 16; x++) begin
              mb.coef[16*blk_index(x/4, y/4) + 4*(y%4) + x%4] = rec_of[key][16*y+x];
            end
          end
          for (int p = 0; p < 2; p++) begin
            for (int y = 0; y < 8; y++) begin
              for (int x = 0; x < 8; x++) begin
                mb.coef[256+64*p+16*(2*(y/4)+x/4)+4*(y%4)+x%4] = rec_of[key][256+64*p+8*y+x];
              end
            end
          end
          mb.expected = rec_of[key];
        end
        mb_queue.push_back(mb);
      end
    end
    $fclose(fd);
    $display("%s: %0d macroblocks from the model", prefix, mb_queue.size());
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int    list4 [6][16];
    int    list8 [2][64];
    string stream;
    string names [9];
    void'($value$plusargs("mbs=%d", num_mbs));
    void'($value$plusargs("qp_mode=%d", qp_mode));
    void'($value$plusargs("flat=%d", flat_lists));
    void'($value$plusargs("class=%d", class_mode));
    void'($value$plusargs("reset_every=%d", reset_every));
    foreach (max_interval[i]) begin
      max_interval[i] = 0;
      num_interval[i] = 0;
      max_latency[i]  = 0;
    end
    foreach (got[i]) begin
      got[i]  = 0;
      seen[i] = 1'b0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($value$plusargs("stream=%s", stream)) begin
      load_stream(stream);
      num_mbs = 0;
    end
    for (int n = 0; n < num_mbs; n++) begin
      mb_t mb;
      bit  new_slice;
      new_slice = (n == 0) || ($urandom_range(15) == 0);
      if (new_slice) begin
        foreach (list4[i, j]) list4[i][j] = flat_lists ? 16 : 1 + $urandom_range(254);
        foreach (list8[i, j]) list8[i][j] = flat_lists ? 16 : 1 + $urandom_range(254);
      end
      make_mb(mb, list4, list8);
      mb.new_slice = new_slice;
      mb_queue.push_back(mb);
    end

    fork
      begin
        foreach (mb_queue[n]) produce(mb_queue[n]);
      end
      begin
        offer_all();
        while (done_count != mb_queue.size()) @(posedge clk);
      end
    join
    repeat (20) @(posedge clk);
    if (columns != 0 || sets.size() != 0) begin
      $display("ERROR: %0d residual columns without a job", columns + 96 * sets.size());
      errors++;
    end
    measure();

    names = '{"I4x4", "I8x8", "I16x16", "I_PCM", "P", "P_Skip", "B", "B_Skip", "concealed"};
    foreach (names[c]) begin
      if (num_interval[c] != 0 || max_latency[c] != 0) begin
        $display("MEASURE: class %s cycles per macroblock %0d (budget %0d, %0d back to back), first read to done %0d",
                 names[c], max_interval[c], BUDGET, num_interval[c], max_latency[c]);
      end
    end
    $display("RESULT: %0d passed, %0d failed", checked - errors, errors);
    $finish;
  end

  initial begin
    repeat (watchdog) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("RESULT: %0d passed, %0d failed", checked - errors, errors + 1);
    $finish;
  end

endmodule
