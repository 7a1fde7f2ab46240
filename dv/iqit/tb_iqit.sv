// ============================================================================
// tb_iqit.sv : hv_iqit testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_iqit;

  import hv_pkg::*;
  import hv_rstage_pkg::*;
  import tb_recon_ref_pkg::*;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  int   num_mbs      = 200;
  int   qp_mode      = 0;
  int   flat_lists   = 0;
  int   class_mode   = -1;
  int   watchdog     = 2000000;
  int   errors       = 0;
  int   checked      = 0;
  int   max_cycles [4];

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
    .rst_ni           (rst_n),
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
    .res_o            (res)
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
  // Residual capture and checking
  // ==========================================================================

  int got [384];

  // Element selects are cut to their width before use, because the simulator
  // widens a variable element select of a packed struct member
  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && res_valid[p]) begin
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
          value = int'($signed(RES_W'(res[p].data[r])));
          if (b < 16) begin
            for (int by = 0; by < 4; by++) begin
              for (int bx = 0; bx < 4; bx++) begin
                if (blk_index(bx, by) == b) got[16*(4*by+r) + 4*bx+c] = value;
              end
            end
          end else begin
            got[256+64*q+8*(4*(k/2)+r)+4*(k%2)+c] = value;
          end
        end
      end
    end
  end

  task automatic run_job(input mb_t mb);
    int start;
    int cycles;
    if (mb.new_slice) load_lists(mb);
    foreach (got[i]) got[i] = 32'h7fff_ffff;
    job_valid   <= 1'b1;
    job.noop    <= mb.noop;
    job.mbc     <= mb_class_e'(mb.mbc);
    job.t8x8    <= mb.t8x8;
    job.qp_y    <= QP_W'(mb.qp[0]);
    job.qp_cb   <= QP_W'(mb.qp[1]);
    job.qp_cr   <= QP_W'(mb.qp[2]);
    job.sp_tag  <= cur_tag;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    job_valid <= 1'b0;
    // Cycles count from the first coefficient read, after the lists and the
    // coefficients are in place
    if (!mb.noop) begin
      while (!cb_rd_en) @(posedge clk);
    end
    start = $time;
    while (!done) @(posedge clk);
    cycles = int'(($time - start) / 3);
    @(posedge clk);
    if (!mb.noop) begin
      int bad = 0;
      if (mb.mbc < 4 && cycles > max_cycles[mb.mbc]) max_cycles[mb.mbc] = cycles;
      for (int i = 0; i < 384; i++) begin
        if (got[i] != mb.expected[i]) begin
          if (bad < 4) begin
            $display("ERROR: class %0d t8x8 %0d qp %0d/%0d/%0d position %0d got %0d expected %0d",
                     mb.mbc, mb.t8x8, mb.qp[0], mb.qp[1], mb.qp[2], i, got[i], mb.expected[i]);
          end
          bad++;
        end
      end
      if (bad != 0) errors++;
      checked++;
    end
  endtask

  // ==========================================================================
  // Streams: coefficients, lists and residuals from the model's dumps
  // ==========================================================================

  function automatic void split(input string line, ref string tokens [$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[i])};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  function automatic int class_of(string name);
    case (name)
      "MBC_I4X4":    return CLS_I4X4;
      "MBC_I8X8":    return CLS_I8X8;
      "MBC_I16X16":  return CLS_I16X16;
      "MBC_IPCM":    return CLS_IPCM;
      "MBC_P":       return 4;
      "MBC_P_SKIP":  return 5;
      "MBC_B":       return 6;
      "MBC_B_SKIP":  return 7;
      default:       return CLS_CONCEAL;
    endcase
  endfunction

  typedef int coefs_t [384];
  typedef int list4_t [6][16];
  typedef int list8_t [2][64];

  task automatic load_stream(input string prefix);
    int       fd;
    string    line;
    string    tokens [$];
    int       pic;
    coefs_t   coef_of [int];
    coefs_t   res_of [int];
    coefs_t   rec_of [int];
    list4_t   list4_of [int];
    list8_t   list8_of [int];
    int       last_slice;

    // Coefficients as the entropy decoders write them
    pic = 0;
    fd = $fopen({prefix, ".se.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s.se.txt", prefix);
      errors++;
      return;
    end
    while ($fgets(line, fd) != 0) begin
      int first;
      split(line, tokens);
      first = -1;
      if (tokens.size() > 4 && tokens[0] == "SLICE") pic = tokens[1].atoi();
      if (tokens.size() > 9 && tokens[0] == "SE" && tokens[2] == "SE_RESIDUAL") first = 10;
      if (tokens.size() > 9 && tokens[0] == "CV") first = 10;
      if (first > 0) begin
        int key = pic * 65536 + tokens[1].atoi();
        if (!coef_of.exists(key)) begin
          coefs_t zero;
          foreach (zero[i]) zero[i] = 0;
          coef_of[key] = zero;
        end
        for (int t = first; t + 1 < tokens.size(); t += 2) begin
          coef_of[key][tokens[t].atoi()] = tokens[t+1].atoi();
        end
      end
    end
    $fclose(fd);

    // Scaling lists per slice, flat where none is given
    fd = $fopen({prefix, ".slice.txt"}, "r");
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() == 20 && tokens[0] == "SCALE4") begin
        int key = tokens[1].atoi() * 256 + tokens[2].atoi();
        if (!list4_of.exists(key)) begin
          list4_t flat;
          foreach (flat[i, j]) flat[i][j] = 16;
          list4_of[key] = flat;
        end
        for (int i = 0; i < 16; i++) list4_of[key][tokens[3].atoi()][i] = tokens[4+i].atoi();
      end
      if (tokens.size() == 68 && tokens[0] == "SCALE8") begin
        int key = tokens[1].atoi() * 256 + tokens[2].atoi();
        if (!list8_of.exists(key)) begin
          list8_t flat;
          foreach (flat[i, j]) flat[i][j] = 16;
          list8_of[key] = flat;
        end
        for (int i = 0; i < 64; i++) list8_of[key][tokens[3].atoi()][i] = tokens[4+i].atoi();
      end
    end
    $fclose(fd);

    fd = $fopen({prefix, ".px.txt"}, "r");
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() == 387 && (tokens[0] == "RES" || tokens[0] == "REC")) begin
        coefs_t values;
        for (int i = 0; i < 384; i++) values[i] = tokens[3+i].atoi();
        if (tokens[0] == "RES") res_of[tokens[1].atoi() * 65536 + tokens[2].atoi()] = values;
        else rec_of[tokens[1].atoi() * 65536 + tokens[2].atoi()] = values;
      end
    end
    $fclose(fd);

    // Macroblocks in decoding order; I_PCM levels are the samples, which
    // come back as the residual
    last_slice = -1;
    fd = $fopen({prefix, ".mb.txt"}, "r");
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() > 20 && tokens[0] == "MB") begin
        mb_t mb;
        int  key;
        int  slice_key;
        key       = tokens[1].atoi() * 65536 + tokens[2].atoi();
        slice_key = tokens[1].atoi() * 256 + tokens[5].atoi();
        if (!res_of.exists(key)) continue;
        mb.mbc  = class_of(tokens[6]);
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
    void'($value$plusargs("mbs=%d", num_mbs));
    void'($value$plusargs("qp_mode=%d", qp_mode));
    void'($value$plusargs("flat=%d", flat_lists));
    void'($value$plusargs("class=%d", class_mode));
    foreach (max_cycles[i]) max_cycles[i] = 0;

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
        foreach (mb_queue[n]) run_job(mb_queue[n]);
      end
    join

    $display("cycles per macroblock, most seen: I4x4 %0d, I8x8 %0d, I16x16 %0d, I_PCM %0d",
             max_cycles[0], max_cycles[1], max_cycles[2], max_cycles[3]);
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
