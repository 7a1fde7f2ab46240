// ============================================================================
// tb_cavlc.sv : CAVLC block decoder testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_cavlc;
  import hv_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;

  logic       clk_i = 1'b0;
  logic       rst_ni = 1'b0;

  logic       res_req_valid;
  logic       res_req_ready;
  cavlc_req_t res_req;
  logic       res_rsp_valid;
  cavlc_rsp_t res_rsp;
  logic       br_valid;
  br_view_t   br_view;
  logic       br_take;
  logic [5:0] br_count;
  logic       coef_wr_valid;
  logic       coef_wr_ready;
  coef_wr_t   coef_wr;
  logic       busy;

  always #1 clk_i = !clk_i;

  hv_cavlc u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (1'b0),
    .res_req_valid_i (res_req_valid),
    .res_req_ready_o (res_req_ready),
    .res_req_i       (res_req),
    .res_req_prev_i  (2'b00),
    .res_req_ok_i    (2'b00),
    .res_req_tc_a_i  (5'd0),
    .res_req_tc_b_i  (5'd0),
    .res_rsp_valid_o (res_rsp_valid),
    .res_rsp_o       (res_rsp),
    .br_valid_i      (br_valid),
    .br_view_i       (br_view),
    .br_take_o       (br_take),
    .br_count_o      (br_count),
    .coef_wr_valid_o (coef_wr_valid),
    .coef_wr_ready_i (coef_wr_ready),
    .coef_wr_o       (coef_wr),
    .busy_o          (busy)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================

  typedef struct {
    cavlc_req_t req;
    int         total;
    int         err;
    int         nbits;
    string      bits;
    int         writes[$];
  } block_t;

  block_t blocks[$];
  int     seed;
  int     vseed;
  int     count;
  string  mode;
  string  path;

  task automatic load_vectors();
    int    fd;
    int    code;
    int    cat, nc, cdc, base, start, max_coeff, inter, total, err, nbits, nwr;
    int    idx, level;
    string bits;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("RESULT: 0 passed, 1 failed");
      $finish;
    end
    while (!$feof(fd)) begin
      block_t blk;
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d",
                     cat, nc, cdc, base, start, max_coeff, inter, total, err, nbits);
      if (code != 10) begin
        break;
      end
      code = $fscanf(fd, "%s", bits);
      code = $fscanf(fd, "%d", nwr);
      for (int i = 0; i < nwr; i++) begin
        code = $fscanf(fd, "%d %d", idx, level);
        blk.writes.push_back(idx * 65536 + (level & 32'hFFFF));
      end
      blk.req              = '0;
      blk.req.cat          = blk_cat_e'(cat);
      blk.req.nc           = 5'(nc);
      blk.req.nc_chroma_dc = cdc[0];
      blk.req.coef_base    = COEF_IDX_W'(base);
      blk.req.start_idx    = 7'(start);
      blk.req.max_coeff    = 7'(max_coeff);
      blk.req.interleave   = 2'(inter);
      blk.total            = total;
      blk.err              = err;
      blk.nbits            = nbits;
      blk.bits             = (bits == "-") ? "" : bits;
      // Random bits after the block, or zeros past the end of a cut unit
      for (int i = 0; i < 64 && mode != "cut"; i++) begin
        blk.bits = {blk.bits, ($urandom_range(1) != 0) ? "1" : "0"};
      end
      blocks.push_back(blk);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Bit reader model
  // ==========================================================================

  int    cur;
  int    bit_pos;
  string cur_bits;
  bit    cut_unit;

  // In cut mode the unit ends with the block's bits, so a take past them is
  // an overrun and a position at or after them is past the last one bit
  always_comb begin
    br_view = '0;
    for (int i = 0; i < 32; i++) begin
      if (bit_pos + i < cur_bits.len()) begin
        br_view.bits[31-i] = (cur_bits[bit_pos+i] == "1");
      end
    end
    br_view.more_data = 1'b1;
    br_view.at_end    = cut_unit && (bit_pos >= cur_bits.len());
    br_view.overrun   = cut_unit && (bit_pos > cur_bits.len());
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      br_valid      <= ($urandom_range(99) < 75);
      coef_wr_ready <= ($urandom_range(99) < 70);
      if (br_take) begin
        bit_pos <= bit_pos + int'(br_count);
      end
    end
  end

  // ==========================================================================
  // Driver and checker
  // ==========================================================================

  int passed;
  int failed;
  int got[$];
  int cycles;

  always_ff @(posedge clk_i) begin
    if (rst_ni && coef_wr_valid && coef_wr_ready) begin
      got.push_back(int'(coef_wr.idx) * 65536 + (int'(coef_wr.level) & 32'hFFFF));
    end
  end

  task automatic check_block(input block_t blk, input int index);
    int ok;
    int want[$];
    int have[$];
    ok = 1;
    if (res_rsp.err != (blk.err != 0) || res_rsp.trunc != (blk.err == 2)) begin
      $display("ERROR: block %0d err %0d trunc %0d, expected err %0d", index, res_rsp.err,
               res_rsp.trunc, blk.err);
      ok = 0;
    end
    if (blk.err == 0) begin
      if (int'(res_rsp.total_coeff) != blk.total) begin
        $display("ERROR: block %0d total %0d, expected %0d", index, res_rsp.total_coeff,
                 blk.total);
        ok = 0;
      end
      if (bit_pos != blk.nbits) begin
        $display("ERROR: block %0d took %0d bits, expected %0d", index, bit_pos, blk.nbits);
        ok = 0;
      end
      want = blk.writes;
      have = got;
      want.sort();
      have.sort();
      if (want != have) begin
        $display("ERROR: block %0d cat %0d writes differ (%0d against %0d expected)",
                 index, blk.req.cat, have.size(), want.size());
        foreach (have[i]) $display("  got  %0d %0d", have[i] >>> 16, 16'(have[i]));
        foreach (want[i]) $display("  want %0d %0d", want[i] >>> 16, 16'(want[i]));
        ok = 0;
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("vseed=%d", vseed)) seed = seed + vseed;
    if (!$value$plusargs("count=%d", count)) count = 1000;
    if (!$value$plusargs("mode=%s", mode)) mode = "tables";
    void'($urandom(seed));
    path = $sformatf("build/tb_cavlc_%s_%0d.vec", mode, seed);
    if ($system($sformatf("python3 dv/cavlc/cavlc_ref.py --mode %s --count %0d --seed %0d --out %s",
                          mode, count, seed, path)) != 0) begin
      $display("ERROR: vector generation failed");
      $display("RESULT: 0 passed, 1 failed");
      $finish;
    end
    load_vectors();
    cut_unit = (mode == "cut");

    res_req_valid = 1'b0;
    res_req       = '0;
    bit_pos       = 0;
    cur_bits      = "";
    passed        = 0;
    failed        = 0;
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    foreach (blocks[b]) begin
      @(negedge clk_i);
      cur_bits = blocks[b].bits;
      bit_pos  = 0;
      got.delete();
      repeat ($urandom_range(2)) @(negedge clk_i);
      res_req_valid = 1'b1;
      res_req       = blocks[b].req;
      while (!res_req_ready) @(negedge clk_i);
      @(negedge clk_i);
      res_req_valid = 1'b0;
      while (!res_rsp_valid) @(negedge clk_i);
      // The writer may still hold the block's coefficients after the response
      @(negedge clk_i);
      while (busy) @(negedge clk_i);
      check_block(blocks[b], b);
    end

    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("ERROR: watchdog expired");
      $display("RESULT: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  initial cycles = 0;

endmodule
