// ============================================================================
// tb_intra.sv : hv_intra testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_intra;

  import hv_pkg::*;
  import hv_rstage_pkg::*;
  import tb_recon_ref_pkg::*;
  import hv_rbench_pkg::*;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  int   num_mbs    = 300;
  int   class_mode = -1;
  int   all_avail  = 0;
  int   watchdog   = 2000000;
  int   errors     = 0;
  int   checked    = 0;
  int   max_cycles [4];

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [1:0]                 res_valid = '0;
  res_col_t [1:0]             res = '0;
  logic                       res_bank = 1'b0;
  logic                       job_valid = 1'b0;
  logic                       job_ready;
  intra_job_t                 job = '0;
  logic                       done;
  logic                       inter_ready;
  logic [1:0][AXI_DATA_W-1:0] bottom;
  left_t                      left;
  logic                       left_load = 1'b0;
  left_t                      left_in = '0;
  logic                       pix_rd = 1'b0;
  logic [PIX_BEAT_W-1:0]      beat = '0;
  logic [AXI_DATA_W-1:0]      pix;

  hv_intra u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .res_valid_i   (res_valid),
    .res_i         (res),
    .res_bank_i    (res_bank),
    .job_valid_i   (job_valid),
    .job_ready_o   (job_ready),
    .job_i         (job),
    .done_o        (done),
    .out_ready_i   (1'b1),
    .inter_valid_i (1'b0),
    .inter_ready_o (inter_ready),
    .inter_pix_i   ('0),
    .bottom_o      (bottom),
    .left_o        (left),
    .left_load_i   (left_load),
    .left_i        (left_in),
    .pix_rd_i      (pix_rd),
    .pix_beat_i    (beat),
    .pix_data_o    (pix)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int canvas_y [17][25];
  int canvas_c [2][9][9];
  int residual [384];

  function automatic int pick_class();
    int roll;
    if (class_mode >= 0) return class_mode;
    roll = $urandom_range(11);
    if (roll < 4) return CLS_I4X4;
    if (roll < 7) return CLS_I8X8;
    if (roll < 10) return CLS_I16X16;
    if (roll < 11) return CLS_IPCM;
    return CLS_CONCEAL;
  endfunction

  task automatic write_residual();
    for (int b = 0; b < 24; b++) begin
      for (int c = 0; c < 4; c += 2) begin
        res_valid <= 2'b11;
        for (int p = 0; p < 2; p++) begin
          res[p].blk <= BLK_W'(b);
          res[p].col <= 2'(c + p);
          for (int r = 0; r < 4; r++) begin
            int value;
            if (b < 16) begin
              int bx;
              int by;
              for (int y = 0; y < 4; y++) begin
                for (int x = 0; x < 4; x++) begin
                  if (blk_index(x, y) == b) begin
                    bx = x;
                    by = y;
                  end
                end
              end
              value = residual[16*(4*by+r) + 4*bx+c+p];
            end else begin
              int q = (b - 16) / 4;
              int k = (b - 16) % 4;
              value = residual[256+64*q+8*(4*(k/2)+r)+4*(k%2)+c+p];
            end
            res[p].data[r] <= RES_W'(value);
          end
        end
        @(posedge clk);
      end
    end
    res_valid <= '0;
  endtask

  // Drives one macroblock whose canvas and residual are set, and counts the
  // wrong samples, the left state and bottom row included
  task automatic run_dut(input intra_mb_t mb, input bit load, input int expected [384],
                         output int bad);
    int start;
    int cycles;
    if (load) begin
      left_in.corner_luma <= 8'(canvas_y[0][0]);
      left_in.corner_cb   <= 8'(canvas_c[0][0][0]);
      left_in.corner_cr   <= 8'(canvas_c[1][0][0]);
      for (int y = 0; y < 16; y++) left_in.luma[y] <= 8'(canvas_y[y+1][0]);
      for (int y = 0; y < 8; y++) begin
        left_in.cb[y] <= 8'(canvas_c[0][y+1][0]);
        left_in.cr[y] <= 8'(canvas_c[1][y+1][0]);
      end
      left_load <= 1'b1;
      @(posedge clk);
      left_load <= 1'b0;
    end
    write_residual();

    job_valid              <= 1'b1;
    job.mbc                <= mb_class_e'(mb.mbc);
    for (int b = 0; b < 16; b++) job.intra_mode[b] <= 4'(mb.modes[b]);
    job.i16_mode           <= 2'(mb.i16_mode);
    job.chroma_mode        <= 2'(mb.chroma_mode);
    job.nb_avail           <= {mb.avail_d, mb.avail_c, mb.avail_b, mb.avail_a};
    job.conceal_fill       <= mb.conceal_fill;
    job.res_bank           <= res_bank;
    for (int x = 0; x < 16; x++) job.above.luma[x] <= 8'(canvas_y[0][x+1]);
    for (int x = 0; x < 8; x++) begin
      job.above.luma_right[x] <= 8'(canvas_y[0][x+17]);
      job.above.cb[x]         <= 8'(canvas_c[0][0][x+1]);
      job.above.cr[x]         <= 8'(canvas_c[1][0][x+1]);
    end
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    start     = $time;
    job_valid <= 1'b0;
    while (!done) @(posedge clk);
    cycles = int'(($time - start) / 3);
    @(posedge clk);
    res_bank <= !res_bank;
    if (mb.mbc < 4 && cycles > max_cycles[mb.mbc]) max_cycles[mb.mbc] = cycles;

    // Pixel beats, bottom row and the new left state
    bad = 0;
    for (int b = 0; b < PIX_BEATS; b++) begin
      pix_rd <= 1'b1;
      beat   <= PIX_BEAT_W'(b);
      @(posedge clk);
      pix_rd <= 1'b0;
      #0.1;
      for (int x = 0; x < 16; x++) begin
        int want;
        int have = int'(pix[8*x +: 8]);
        if (b < 16) want = expected[16*b+x];
        else if (x < 8) want = expected[256+8*(b-16)+x];
        else want = expected[320+8*(b-16)+x-8];
        if (have != want) begin
          if (bad < 4) begin
            $display("ERROR: class %0d modes %0d/%0d/%0d avail %b%b%b%b beat %0d x %0d got %0d expected %0d",
                     mb.mbc, mb.modes[0], mb.i16_mode, mb.chroma_mode, mb.avail_d, mb.avail_c,
                     mb.avail_b, mb.avail_a, b, x, have, want);
          end
          bad++;
        end
      end
    end
    for (int y = 0; y < 16; y++) begin
      if (int'(left.luma[y]) != expected[16*y+15]) bad++;
    end
    for (int y = 0; y < 8; y++) begin
      if (int'(left.cb[y]) != expected[256+8*y+7]) bad++;
      if (int'(left.cr[y]) != expected[320+8*y+7]) bad++;
    end
    if (int'(left.corner_luma) != canvas_y[0][16] || int'(left.corner_cb) != canvas_c[0][0][8] ||
        int'(left.corner_cr) != canvas_c[1][0][8]) begin
      bad++;
    end
    for (int x = 0; x < 16; x++) begin
      if (int'(bottom[0][8*x +: 8]) != expected[16*15+x]) bad++;
    end
  endtask

  task automatic run_mb(input int n);
    intra_mb_t mb;
    int        expected [384];
    int        bad;
    bit        load;

    mb.mbc          = pick_class();
    mb.avail_a      = all_avail ? 1'b1 : 1'($urandom_range(3) != 0);
    mb.avail_b      = all_avail ? 1'b1 : 1'($urandom_range(3) != 0);
    mb.avail_c      = all_avail ? 1'b1 : 1'($urandom_range(1));
    mb.avail_d      = all_avail ? 1'b1 : 1'($urandom_range(3) != 0);
    mb.conceal_fill = 1'b1;
    for (int b = 0; b < 16; b++) begin
      int n4 = (mb.mbc == CLS_I8X8) ? 8 : 4;
      int bx0;
      int by0;
      if (n4 == 4) begin
        bx0 = 4 * (2 * ((b / 4) % 2) + b % 2);
        by0 = 4 * (2 * (b / 8) + (b / 2) % 2);
      end else begin
        bx0 = 8 * ((b / 4) % 2);
        by0 = 8 * (b / 8);
      end
      if (n4 == 8 && b % 4 != 0) begin
        mb.modes[b] = mb.modes[b-b%4];
      end else begin
        mb.modes[b] = pick_block_mode(luma_avail(mb, bx0, by0 - 1, bx0, by0, n4),
                                      luma_avail(mb, bx0 - 1, by0, bx0, by0, n4),
                                      luma_avail(mb, bx0 - 1, by0 - 1, bx0, by0, n4));
      end
    end
    mb.i16_mode    = pick_whole_mode(mb.avail_b, mb.avail_a, mb.avail_d, 1'b0);
    mb.chroma_mode = pick_whole_mode(mb.avail_b, mb.avail_a, mb.avail_d, 1'b1);

    // Neighbours: the left column and corners come from the design's own
    // state after the previous macroblock, or are loaded fresh
    load = (n == 0) || ($urandom_range(2) == 0);
    for (int x = 0; x < 24; x++) canvas_y[0][x+1] = $urandom_range(255);
    for (int p = 0; p < 2; p++) begin
      for (int x = 0; x < 8; x++) canvas_c[p][0][x+1] = $urandom_range(255);
    end
    if (load) begin
      canvas_y[0][0] = $urandom_range(255);
      for (int y = 0; y < 16; y++) canvas_y[y+1][0] = $urandom_range(255);
      for (int p = 0; p < 2; p++) begin
        canvas_c[p][0][0] = $urandom_range(255);
        for (int y = 0; y < 8; y++) canvas_c[p][y+1][0] = $urandom_range(255);
      end
    end else begin
      canvas_y[0][0] = int'(left.corner_luma);
      canvas_c[0][0][0] = int'(left.corner_cb);
      canvas_c[1][0][0] = int'(left.corner_cr);
      for (int y = 0; y < 16; y++) canvas_y[y+1][0] = int'(left.luma[y]);
      for (int y = 0; y < 8; y++) begin
        canvas_c[0][y+1][0] = int'(left.cb[y]);
        canvas_c[1][y+1][0] = int'(left.cr[y]);
      end
    end

    foreach (residual[i]) begin
      if (mb.mbc == CLS_IPCM) residual[i] = $urandom_range(255);
      else if ($urandom_range(7) == 0) residual[i] = int'($urandom_range(600)) - 300;
      else residual[i] = int'($urandom_range(40)) - 20;
    end
    intra_mb(mb, canvas_y, canvas_c, residual, expected);
    run_dut(mb, load, expected, bad);
    if (bad != 0) begin
      $display("ERROR: mb %0d class %0d has %0d mismatches", n, mb.mbc, bad);
      errors++;
    end
    checked++;
  endtask

  // ==========================================================================
  // Streams: the model's macroblock records and pixel data
  // ==========================================================================

  typedef struct {
    int        pic;
    int        addr;
    int        mb_x;
    int        mb_y;
    intra_mb_t mb;
  } dump_mb_t;

  typedef values_t samples_t;

  task automatic run_stream(input string prefix);
    int         fd;
    string      line;
    string      tokens [$];
    int         width;
    dump_mb_t   mbs [$];
    samples_t   res_of [int];
    samples_t   rec_of [int];
    modes_t     modes_of [int];
    int         compared;

    width = 0;
    fd = $fopen({prefix, ".slice.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s.slice.txt", prefix);
      errors++;
      return;
    end
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() > 9 && tokens[0] == "SLICE" && width == 0) width = tokens[8].atoi();
    end
    $fclose(fd);

    fd = $fopen({prefix, ".mb.txt"}, "r");
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() > 20 && tokens[0] == "MB") begin
        dump_mb_t    item;
        logic [31:0] avail;
        item.pic             = tokens[1].atoi();
        item.addr            = tokens[2].atoi();
        item.mb_x            = tokens[3].atoi();
        item.mb_y            = tokens[4].atoi();
        item.mb.mbc          = class_of(tokens[6]);
        item.mb.i16_mode     = tokens[16].atoi();
        item.mb.chroma_mode  = tokens[17].atoi();
        avail                = tokens[18].atohex();
        item.mb.avail_a      = avail[0];
        item.mb.avail_b      = avail[1];
        item.mb.avail_c      = avail[2];
        item.mb.avail_d      = avail[3];
        item.mb.conceal_fill = 1'b0;
        mbs.push_back(item);
      end else if (tokens.size() == 19 && tokens[0] == "MODE") begin
        modes_t modes;
        for (int i = 0; i < 16; i++) modes[i] = tokens[3+i].atoi();
        modes_of[tokens[1].atoi() * 65536 + tokens[2].atoi()] = modes;
      end
    end
    $fclose(fd);

    if (!read_px(prefix, res_of, rec_of)) begin
      $display("ERROR: cannot open %s.px.txt", prefix);
      errors++;
      return;
    end

    // Every intra macroblock with pixel data, with its neighbours taken from
    // the model's reconstruction of the picture
    compared = 0;
    foreach (mbs[k]) begin
      int        key;
      int        bad;
      intra_mb_t mb;
      samples_t  expected;
      key = mbs[k].pic * 65536 + mbs[k].addr;
      if (mbs[k].mb.mbc < 0 || mbs[k].mb.mbc > CLS_IPCM || !rec_of.exists(key) || !modes_of.exists(key)) continue;
      mb       = mbs[k].mb;
      expected = rec_of[key];
      for (int i = 0; i < 16; i++) mb.modes[i] = modes_of[key][i];
      for (int j = 0; j < 17; j++) begin
        for (int i = 0; i < 25; i++) canvas_y[j][i] = 0;
      end
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < 9; j++) begin
          for (int i = 0; i < 9; i++) canvas_c[p][j][i] = 0;
        end
      end
      for (int j = -1; j < 16; j++) begin
        for (int i = -1; i < 24; i++) begin
          int nx;
          int ny;
          int nkey;
          nx = 16 * mbs[k].mb_x + i;
          ny = 16 * mbs[k].mb_y + j;
          if ((j < 0 || i < 0) && nx >= 0 && ny >= 0 && nx < 16 * width) begin
            nkey = mbs[k].pic * 65536 + (ny / 16) * width + nx / 16;
            if (rec_of.exists(nkey)) canvas_y[j+1][i+1] = rec_of[nkey][16*(ny%16)+nx%16];
          end
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int j = -1; j < 8; j++) begin
          for (int i = -1; i < 8; i++) begin
            int nx;
            int ny;
            int nkey;
            nx = 8 * mbs[k].mb_x + i;
            ny = 8 * mbs[k].mb_y + j;
            if ((j < 0 || i < 0) && nx >= 0 && ny >= 0) begin
              nkey = mbs[k].pic * 65536 + (ny / 8) * width + nx / 8;
              if (rec_of.exists(nkey)) canvas_c[p][j+1][i+1] = rec_of[nkey][256+64*p+8*(ny%8)+nx%8];
            end
          end
        end
      end
      residual = (mb.mbc == CLS_IPCM) ? rec_of[key] : res_of[key];
      run_dut(mb, 1'b1, expected, bad);
      if (bad != 0) begin
        $display("ERROR: %s picture %0d macroblock %0d class %0d has %0d mismatches", prefix,
                 mbs[k].pic, mbs[k].addr, mb.mbc, bad);
        errors++;
      end
      checked++;
      compared++;
    end
    $display("%s: %0d intra macroblocks compared with the model", prefix, compared);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string stream;
    void'($value$plusargs("mbs=%d", num_mbs));
    void'($value$plusargs("class=%d", class_mode));
    void'($value$plusargs("all_avail=%d", all_avail));
    foreach (max_cycles[i]) max_cycles[i] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if ($value$plusargs("stream=%s", stream)) begin
      run_stream(stream);
    end else begin
      for (int n = 0; n < num_mbs; n++) run_mb(n);
    end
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
