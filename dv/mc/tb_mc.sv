// ============================================================================
// tb_mc.sv : motion compensation testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_mc #(
  parameter int unsigned SETS = hv_mc_pkg::MC_SETS
);

  import hv_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned MAX_CTX    = 2;
  localparam int unsigned MAX_PICS   = 16;
  localparam int unsigned MAX_MBS    = 768;
  localparam int unsigned BANK_LO    = 13;
  localparam int unsigned BANK_BITS  = 3;
  localparam int unsigned STRIDE_PG  = 72;
  localparam int unsigned SCRIBBLE_SLOT = 7;

  string vec_name [MAX_CTX];
  int    num_ctx    = 1;
  int    lat_min    = 20;
  int    lat_max    = 200;
  int    req_bp     = 30;
  int    rsp_gap    = 20;
  int    pred_bp    = 30;
  int    watchdog   = 3000000;
  int    seed       = 1;
  int    mix        = 0;
  int    drain_ctx  = -1;
  int    drain_at   = 0;
  int    skipped    = 0;
  int    conceal    = 0;
  int    serial     = 0;
  int    stagger    = 0;
  int    scribble   = 0;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic [NUM_CTX-1:0]    drain = '0;
  logic [NUM_CTX-1:0]    busy;
  logic                  req_valid;
  logic                  req_ready;
  mb_rec_t               req;
  logic                  sp_rd_valid;
  logic                  sp_rd_ready;
  sp_rd_t                sp_rd;
  logic                  sp_rdata_valid;
  logic [31:0]           sp_rdata;
  logic                  mc_req_valid;
  logic                  mc_req_ready;
  mem_req_t              mc_req;
  logic                  mc_rsp_valid;
  logic                  mc_rsp_ready;
  mem_rsp_t              mc_rsp;
  logic                  pred_valid;
  logic                  pred_ready;
  logic [AXI_DATA_W-1:0] pred_pix;

  hv_mc #(
    .SETS (SETS)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .drain_i          (drain),
    .busy_o           (busy),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .sp_rd_valid_o    (sp_rd_valid),
    .sp_rd_ready_i    (sp_rd_ready),
    .sp_rd_o          (sp_rd),
    .sp_rdata_valid_i (sp_rdata_valid),
    .sp_rdata_i       (sp_rdata),
    .mc_req_valid_o   (mc_req_valid),
    .mc_req_ready_i   (mc_req_ready),
    .mc_req_o         (mc_req),
    .mc_rsp_valid_i   (mc_rsp_valid),
    .mc_rsp_ready_o   (mc_rsp_ready),
    .mc_rsp_i         (mc_rsp),
    .pred_valid_o     (pred_valid),
    .pred_ready_i     (pred_ready),
    .pred_pix_o       (pred_pix)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================

  typedef struct {
    int pic;
    int mb_x;
    int mb_y;
    int mbc;
    int first;
    int pf [8];
    int ri [8];
    int rs [8];
    int mv [64];
    int impl [4];
    int uncached;
    int expected [384];
  } mb_vec_t;

  int      width_mbs  [MAX_CTX];
  int      height_mbs [MAX_CTX];
  int      num_pics   [MAX_CTX];
  int      pic_id     [MAX_CTX][MAX_PICS];
  int      pic_slot   [MAX_CTX][MAX_PICS];
  int      pic_wp     [MAX_CTX][MAX_PICS][3];
  int      pic_weight [MAX_CTX][MAX_PICS][2][32][6];
  int      pic_fin    [MAX_CTX][MAX_PICS][MAX_MBS][384];
  mb_vec_t mbs        [MAX_CTX][$];

  function automatic int inter_class(int mbc);
    return mbc >= 4 && mbc <= 7;
  endfunction

  task automatic load(int ctx, string name);
    int    fd;
    string key;
    string rest;
    int    value;
    int    count;
    int    idx;
    int    list;
    int    slot_idx;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", name);
      $finish;
    end
    num_pics[ctx] = 0;
    while ($fscanf(fd, "%s", key) == 1) begin
      if (key.substr(0, 0) == "#") begin
        void'($fgets(rest, fd));
      end else if (key == "G") begin
        void'($fscanf(fd, "%d %d", width_mbs[ctx], height_mbs[ctx]));
      end else if (key == "S") begin
        slot_idx = num_pics[ctx];
        void'($fscanf(fd, "%d %d %d %d %d %d", pic_id[ctx][slot_idx], pic_slot[ctx][slot_idx],
                      pic_wp[ctx][slot_idx][0], pic_wp[ctx][slot_idx][1],
                      pic_wp[ctx][slot_idx][2], count));
        for (int i = 0; i < count; i++) begin
          void'($fscanf(fd, "%s %d %d", key, list, idx));
          for (int k = 0; k < 6; k++) begin
            void'($fscanf(fd, "%d", pic_weight[ctx][slot_idx][list][idx][k]));
          end
        end
        num_pics[ctx]++;
      end else if (key == "M") begin
        mb_vec_t m;
        void'($fscanf(fd, "%d %d %d %d %d", m.pic, m.mb_x, m.mb_y, m.mbc, m.first));
        m.pic = num_pics[ctx] - 1;
        for (int i = 0; i < 8; i++) void'($fscanf(fd, "%d", m.pf[i]));
        for (int i = 0; i < 8; i++) void'($fscanf(fd, "%d", m.ri[i]));
        for (int i = 0; i < 8; i++) void'($fscanf(fd, "%d", m.rs[i]));
        for (int i = 0; i < 64; i++) void'($fscanf(fd, "%d", m.mv[i]));
        for (int i = 0; i < 4; i++) void'($fscanf(fd, "%d", m.impl[i]));
        void'($fscanf(fd, "%d", m.uncached));
        mbs[ctx].push_back(m);
      end else if (key == "E") begin
        for (int i = 0; i < 384; i++) begin
          void'($fscanf(fd, "%d", value));
          mbs[ctx][mbs[ctx].size()-1].expected[i] = value;
        end
      end else if (key == "F") begin
        void'($fscanf(fd, "%d %d", value, idx));
        for (int i = 0; i < 384; i++) begin
          void'($fscanf(fd, "%d", pic_fin[ctx][num_pics[ctx]-1][idx][i]));
        end
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Frame store in the tiled layout, bank pattern applied
  // ==========================================================================

  logic [7:0] dram [longint];

  function automatic longint frame_base(int ctx);
    return 64'h1000_0000 * (ctx + 1);
  endfunction

  function automatic longint swizzle(longint addr, int slot);
    return addr ^ (longint'(slot % (1 << BANK_BITS)) << BANK_LO);
  endfunction

  task automatic store_picture(int ctx, int p);
    int     slot;
    int     n;
    longint base;
    slot = pic_slot[ctx][p];
    n    = width_mbs[ctx] * height_mbs[ctx];
    base = frame_base(ctx) + longint'(slot) * STRIDE_PG * 4096;
    for (int mb = 0; mb < n; mb++) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          longint addr;
          addr = base + 256 * mb + 16 * (8 * (x / 8) + y / 2) + 8 * (y % 2) + x % 8;
          dram[swizzle(addr, slot)] = 8'(pic_fin[ctx][p][mb][16*y+x]);
        end
      end
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          longint addr;
          addr = base + 256 * n + 128 * mb + 8 * (8 * (x / 4) + y) + 2 * (x % 4);
          dram[swizzle(addr, slot)]     = 8'(pic_fin[ctx][p][mb][256+8*y+x]);
          dram[swizzle(addr + 1, slot)] = 8'(pic_fin[ctx][p][mb][320+8*y+x]);
        end
      end
    end
  endtask

  // ==========================================================================
  // Slice parameter table
  // ==========================================================================

  logic [31:0] sp_table [SP_ENTRIES][SP_WORDS];
  logic [31:0] sp_pipe [$];

  function automatic int sp_tag_of(int ctx, int p);
    return 4 * ctx + p % 4;
  endfunction

  task automatic write_params(int ctx, int p);
    int       tag;
    sp_geom_t geom;
    sp_wp_t   wp;
    tag = sp_tag_of(ctx, p);
    geom = '0;
    geom.width_mbs  = (MBX_W+1)'(width_mbs[ctx]);
    geom.height_mbs = MBY_W'(height_mbs[ctx]);
    geom.cur_slot   = SLOT_W'(pic_slot[ctx][p]);
    geom.slice_type = SLICE_P;
    wp = '0;
    wp.mode              = wp_mode_e'(pic_wp[ctx][p][0]);
    wp.luma_log2_denom   = 3'(pic_wp[ctx][p][1]);
    wp.chroma_log2_denom = 3'(pic_wp[ctx][p][2]);
    sp_table[tag][SPW_GEOM]      = 32'(geom);
    sp_table[tag][SPW_WP]        = 32'(wp);
    sp_table[tag][SPW_SLOT_BASE] = 32'(frame_base(ctx) >> 12);
    sp_table[tag][SPW_STRIDE]    = STRIDE_PG;
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < 32; i++) begin
        logic [SP_WORD_W-1:0] word;
        word = (l == 0) ? SPW_WEIGHT_L0 : SPW_WEIGHT_L1;
        sp_table[tag][word + SP_WORD_W'(2*i)] = {7'd0,
                                                 8'(pic_weight[ctx][p][l][i][3]),
                                                 8'(pic_weight[ctx][p][l][i][1]),
                                                 9'(pic_weight[ctx][p][l][i][0])};
        sp_table[tag][word + SP_WORD_W'(2*i+1)] = {6'd0,
                                                   8'(pic_weight[ctx][p][l][i][5]),
                                                   9'(pic_weight[ctx][p][l][i][4]),
                                                   9'(pic_weight[ctx][p][l][i][2])};
      end
    end
  endtask

  always @(posedge clk) begin
    sp_rd_ready <= ($urandom_range(99) >= 20);
    sp_rdata_valid <= 1'b0;
    if (rst_n && sp_rd_valid && sp_rd_ready) begin
      sp_pipe.push_back(sp_table[sp_rd.entry][sp_rd.word]);
    end
    if (sp_pipe.size() > 0 && $urandom_range(99) >= 20) begin
      sp_rdata_valid <= 1'b1;
      sp_rdata       <= sp_pipe.pop_front();
    end
  end

  // ==========================================================================
  // Memory client model: random latency, any order across bursts
  // ==========================================================================

  typedef struct {
    mem_req_t req;
    longint   due;
    int       beat;
  } burst_t;

  burst_t  bursts [$];
  longint  cycle = 0;
  longint  fill_bytes = 0;
  longint  uncached_bytes = 0;
  int      errors = 0;
  int      checked = 0;
  int      active = -1;
  longint  last_due = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    mc_req_ready <= ($urandom_range(99) >= req_bp);
    mc_rsp_valid <= 1'b0;

    if (rst_n && mc_req_valid && mc_req_ready) begin
      burst_t b;
      longint lo;
      longint hi;
      int     n;
      b.req  = mc_req;
      b.due  = cycle + longint'($urandom_range(lat_max, lat_min));
      if (stagger != 0) begin
        if (b.due < last_due + stagger) begin
          b.due = last_due + stagger;
        end
        last_due = b.due;
      end
      b.beat = 0;
      n  = width_mbs[mc_req.ctx] * height_mbs[mc_req.ctx];
      lo = frame_base(mc_req.ctx) + longint'(mc_req.slot) * STRIDE_PG * 4096;
      hi = lo + 512 * n;
      if (mc_req.win != WIN_FRAME || !mc_req.swz || !mc_req.ref_fetch ||
          longint'(mc_req.addr) < lo || longint'(mc_req.addr) + 16 * (mc_req.len + 1) > hi ||
          mc_req.addr[3:0] != 4'd0) begin
        $display("ERROR: bad fill request ctx %0d slot %0d addr %h len %0d", mc_req.ctx,
                 mc_req.slot, mc_req.addr, mc_req.len);
        errors++;
      end
      bursts.push_back(b);
    end

    // Staggered bursts return in request order
    if (active < 0 && bursts.size() > 0) begin
      int pick;
      pick = (stagger != 0) ? 0 : $urandom_range(bursts.size() - 1);
      if (bursts[pick].due <= cycle) begin
        active = pick;
      end
    end

    if (active >= 0 && $urandom_range(99) >= rsp_gap) begin
      mem_req_t r;
      longint   addr;
      r = bursts[active].req;
      addr = longint'(r.addr) + 16 * bursts[active].beat;
      for (int i = 0; i < 16; i++) begin
        longint a;
        a = swizzle(addr + i, r.slot);
        mc_rsp.data[8*i +: 8] <= dram.exists(a) ? dram[a] : 8'hxx;
      end
      if (drain[r.ctx]) begin
        mc_rsp.data <= '0;
      end
      mc_rsp.tag  <= r.tag;
      mc_rsp.err  <= drain[r.ctx];
      mc_rsp.last <= (bursts[active].beat == int'(r.len));
      mc_rsp_valid <= 1'b1;
      fill_bytes += 16;
      if (bursts[active].beat == int'(r.len)) begin
        bursts.delete(active);
        active = -1;
      end else begin
        bursts[active].beat++;
      end
    end
  end

  // ==========================================================================
  // Record drivers, one per context
  // ==========================================================================

  typedef struct {
    int ctx;
    int index;
  } sent_t;

  mb_rec_t rec_fifo [$];
  sent_t   rec_tag [$];
  sent_t   expect_q [$];
  int      pic_pending [MAX_CTX][MAX_PICS];
  int      fin_written [MAX_CTX];
  int      drivers_done = 0;

  function automatic mb_rec_t make_record(int ctx, int index);
    mb_rec_t r;
    mb_vec_t m;
    m = mbs[ctx][index];
    r = '0;
    r.hdr.kind         = REC_MB;
    r.hdr.ctx          = CTX_W'(ctx);
    r.hdr.sp_tag       = SP_TAG_W'(sp_tag_of(ctx, m.pic));
    r.hdr.mb_x         = MBX_W'(m.mb_x);
    r.hdr.mb_y         = MBY_W'(m.mb_y);
    r.hdr.first_in_pic = m.first[0];
    r.mbc              = mb_class_e'(m.mbc);
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < 4; k++) begin
        r.pred_flag[l][k] = m.pf[4*l+k][0];
        r.ref_idx[l][k]   = REFIDX_W'(m.ri[4*l+k]);
        r.ref_slot[l][k]  = SLOT_W'(m.rs[4*l+k]);
      end
      for (int b = 0; b < 16; b++) begin
        r.mv[l][b].x = MV_W'(m.mv[32*l+2*b]);
        r.mv[l][b].y = MV_W'(m.mv[32*l+2*b+1]);
      end
    end
    for (int k = 0; k < 4; k++) begin
      r.impl_w1[k] = 9'(m.impl[k]);
    end

    // Concealment copies the co-located macroblock of the previous picture
    if (conceal != 0 && inter_class(m.mbc)) begin
      r.mbc             = MBC_CONCEAL;
      r.conceal_fill    = 1'b0;
      r.ref_slot[0][0]  = SLOT_W'(pic_slot[ctx][m.pic-1]);
      r.pred_flag       = '0;
      r.mv              = '0;
    end
    return r;
  endfunction

  task automatic drive_context(int ctx);
    int index;
    index = 0;
    fin_written[ctx] = -1;
    for (int p = 0; p < num_pics[ctx]; p++) begin
      // The slot of picture p-1 is rewritten only when picture p-2 is done
      if (p >= 1) begin
        if (p >= 2) begin
          wait (pic_pending[ctx][p-2] == 0);
        end
        store_picture(ctx, p - 1);
        fin_written[ctx] = p - 1;
      end
      write_params(ctx, p);
      while (index < mbs[ctx].size() && mbs[ctx][index].pic == p && !drain[ctx]) begin
        mb_vec_t m;
        m = mbs[ctx][index];
        if (inter_class(m.mbc) || m.first) begin
          sent_t s;
          if (inter_class(m.mbc)) begin
            pic_pending[ctx][p]++;
            uncached_bytes += m.uncached;
          end
          // Serial mode sends a record only when the pipeline is empty, so each
          // stage alone must hold the busy flag of its context
          if (serial != 0) begin
            while (rec_fifo.size() != 0 || expect_q.size() != 0) begin
              @(posedge clk);
            end
          end
          wait (rec_fifo.size() < 2);
          s.ctx   = ctx;
          s.index = index;
          rec_fifo.push_back(make_record(ctx, index));
          rec_tag.push_back(s);
        end
        index++;
        if ($urandom_range(99) < 20) begin
          @(posedge clk);
        end
      end
    end
    drivers_done++;
  endtask

  always @(posedge clk) begin
    if (req_valid && req_ready) begin
      sent_t s;
      s = rec_tag.pop_front();
      void'(rec_fifo.pop_front());
      if (inter_class(mbs[s.ctx][s.index].mbc)) begin
        expect_q.push_back(s);
      end
    end
  end

  // R passes an intra record that starts a picture on to D once it is
  // taken, and D may free the entry. The bench then moves the slot of the
  // entry elsewhere, as a new slice in the same entry would.
  always @(posedge clk) begin
    if (scribble != 0 && rst_n && req_valid && req_ready && req.hdr.first_in_pic &&
        !inter_class(int'(req.mbc))) begin
      sp_geom_t geom;
      geom = sp_geom_t'(sp_table[req.hdr.sp_tag][SPW_GEOM]);
      geom.cur_slot = SLOT_W'(SCRIBBLE_SLOT);
      sp_table[req.hdr.sp_tag][SPW_GEOM] = 32'(geom);
    end
  end

  assign req_valid = rst_n && (rec_fifo.size() > 0);
  assign req       = (rec_fifo.size() > 0) ? rec_fifo[0] : '0;

  // ==========================================================================
  // Prediction check
  // ==========================================================================

  int beat_count = 0;
  int got [384];

  // Intervals between predictions of one picture, without picture starts
  longint last_done = -1;
  int     last_key  = -1;
  longint gap_sum   = 0;
  int     gap_count = 0;
  longint gap_least = 0;

  always @(posedge clk) begin
    pred_ready <= ($urandom_range(99) >= pred_bp);
    if (rst_n && pred_valid && pred_ready) begin
      if (beat_count < 16) begin
        for (int x = 0; x < 16; x++) got[16*beat_count+x] = pred_pix[8*x +: 8];
      end else begin
        for (int x = 0; x < 8; x++) begin
          got[256+8*(beat_count-16)+x] = pred_pix[8*x +: 8];
          got[320+8*(beat_count-16)+x] = pred_pix[64+8*x +: 8];
        end
      end
      beat_count++;
      if (beat_count == PIX_BEATS) begin
        sent_t   s;
        mb_vec_t m;
        int      bad;
        beat_count = 0;
        if (expect_q.size() == 0) begin
          $display("ERROR: prediction without a record");
          errors++;
        end else begin
          s = expect_q.pop_front();
          m = mbs[s.ctx][s.index];
          if (conceal != 0) begin
            m.expected = pic_fin[s.ctx][m.pic-1][width_mbs[s.ctx] * m.mb_y + m.mb_x];
          end
          bad = 0;
          for (int i = 0; i < 384; i++) begin
            if (got[i] != m.expected[i]) begin
              if (bad < 4 && !drain[s.ctx]) begin
                $display("ERROR: ctx %0d pic %0d mb (%0d,%0d) sample %0d got %0d expected %0d",
                         s.ctx, m.pic, m.mb_x, m.mb_y, i, got[i], m.expected[i]);
              end
              bad++;
            end
          end
          // A draining context may get zeros for records already inside
          if (drain[s.ctx]) begin
            skipped++;
          end else begin
            if (bad != 0) begin
              errors++;
            end
            checked++;
            if (last_key == MAX_PICS * s.ctx + m.pic) begin
              if (gap_count == 0 || cycle - last_done < gap_least) begin
                gap_least = cycle - last_done;
              end
              gap_sum += cycle - last_done;
              gap_count++;
            end
            last_key  = MAX_PICS * s.ctx + m.pic;
            last_done = cycle;
          end
          pic_pending[s.ctx][m.pic]--;
        end
      end
    end
  end

  // ==========================================================================
  // Busy while a record owes beats
  // ==========================================================================

  // A context with a record inside must read busy, from the cycle after the
  // record is taken to the cycle of its last beat. Sampled on the falling
  // edge, after both the counts and the design have moved.
  int owed [MAX_CTX];
  int owed_ctx [$];
  int owed_beats = 0;
  int busy_errors = 0;

  initial begin
    for (int c = 0; c < MAX_CTX; c++) owed[c] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready && inter_class(int'(req.mbc))) begin
      owed[req.hdr.ctx]++;
      owed_ctx.push_back(int'(req.hdr.ctx));
    end
    if (rst_n && pred_valid && pred_ready) begin
      owed_beats++;
      if (owed_beats == PIX_BEATS) begin
        owed_beats = 0;
        if (owed_ctx.size() > 0) begin
          owed[owed_ctx.pop_front()]--;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < num_ctx; c++) begin
        if (owed[c] > 0 && !busy[c]) begin
          if (busy_errors < 4) begin
            $display("ERROR: cycle %0d context %0d not busy with %0d records inside", cycle, c, owed[c]);
          end
          busy_errors++;
        end
      end
    end
  end

  // ==========================================================================
  // Cases of the cache model reached
  // ==========================================================================

  int inv_waits = 0;
  int inv_locked = 0;
  int want_inv_wait = 0;
  int want_inv_locked = 0;

  // Sweeps beside the lookup: beats that pass the select during a sweep,
  // sweep words that take the select write of their read cycle, and
  // compare words that lose a swept line
  int sweep_beside = 0;
  int sweep_forward = 0;
  int sweep_clean = 0;
  int want_sweep = 0;

  // Held lines are counted as the sweep of an invalidation clears them
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_cache.u_tags.u_sweep.wait_fill) begin
        inv_waits++;
      end
      if (dut.u_cache.u_tags.beat_done && dut.u_cache.u_tags.sweep_on &&
          !dut.u_cache.u_tags.sweep_key.all) begin
        sweep_beside++;
      end
      sweep_forward += $countones(dut.u_cache.u_tags.sweep_fwd);
      sweep_clean += $countones(dut.u_cache.u_tags.cmp_swept);
      inv_locked += $countones(dut.u_cache.u_tags.inv_locked);
    end
  end

  // ==========================================================================
  // Blocks alone in interpolation
  // ==========================================================================

  // Cycles in which the first interpolation stage holds the only work of its
  // context in hv_mc, so that stage alone keeps the context busy
  int lone_cycles = 0;
  int want_lone = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_interp.s1_valid_q) begin
      logic [NUM_CTX-1:0] others;
      others = dut.front_busy | dut.cache_busy | dut.weight_busy | dut.out_busy;
      if (dut.u_interp.s2_valid_q) begin
        others[dut.u_interp.s2_side_q.ctx] = 1'b1;
      end
      if (dut.u_interp.s3_valid_q) begin
        others[dut.u_interp.out_side_o.ctx] = 1'b1;
      end
      if (!others[dut.u_interp.s1_side_q.ctx]) begin
        lone_cycles++;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string name;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("req_bp=%d", req_bp));
    void'($value$plusargs("rsp_gap=%d", rsp_gap));
    void'($value$plusargs("pred_bp=%d", pred_bp));
    void'($value$plusargs("drain_ctx=%d", drain_ctx));
    void'($value$plusargs("drain_at=%d", drain_at));
    void'($value$plusargs("mix=%d", mix));
    void'($value$plusargs("conceal=%d", conceal));
    void'($value$plusargs("serial=%d", serial));
    void'($value$plusargs("stagger=%d", stagger));
    void'($value$plusargs("scribble=%d", scribble));
    void'($value$plusargs("want_lone=%d", want_lone));
    void'($value$plusargs("want_inv_wait=%d", want_inv_wait));
    void'($value$plusargs("want_inv_locked=%d", want_inv_locked));
    void'($value$plusargs("want_sweep=%d", want_sweep));
    void'($urandom(seed + 7919 * mix));
    if (!$value$plusargs("vec=%s", name)) begin
      $display("ERROR: +vec is required");
      $finish;
    end
    vec_name[0] = name;
    if ($value$plusargs("vec2=%s", name)) begin
      vec_name[1] = name;
      num_ctx = 2;
    end
    for (int c = 0; c < num_ctx; c++) begin
      load(c, vec_name[c]);
      for (int p = 0; p < MAX_PICS; p++) begin
        pic_pending[c][p] = 0;
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    fork
      drive_context(0);
      if (num_ctx > 1) begin
        drive_context(1);
      end
    join
    wait (drivers_done == num_ctx);
    wait (expect_q.size() == 0 && rec_fifo.size() == 0);
    repeat (2000) @(posedge clk);
    if (busy != '0) begin
      $display("ERROR: busy %h after the last prediction", busy);
      errors++;
    end
    for (int c = 0; c < num_ctx; c++) begin
      for (int p = 0; p < num_pics[c]; p++) begin
        if (pic_pending[c][p] != 0 && c != drain_ctx) begin
          $display("ERROR: ctx %0d pic %0d has %0d predictions missing", c, p, pic_pending[c][p]);
          errors++;
        end
      end
    end
    if (drain_ctx >= 0) begin
      $display("drained context %0d, %0d of its predictions not checked", drain_ctx, skipped);
    end
    $display("invalidation cycles waiting for fills %0d, held lines invalidated %0d",
             inv_waits, inv_locked);
    if ((want_inv_wait != 0 && inv_waits == 0) || (want_inv_locked != 0 && inv_locked == 0)) begin
      $display("ERROR: the directed cache case was not reached");
      errors++;
    end
    $display("beats beside a sweep %0d, sweep words forwarded %0d, compare words swept %0d",
             sweep_beside, sweep_forward, sweep_clean);
    if (want_sweep != 0 && (sweep_beside == 0 || sweep_forward == 0 || sweep_clean == 0)) begin
      $display("ERROR: a sweep beside the lookup was not reached");
      errors++;
    end
    $display("cycles with a block alone in interpolation %0d", lone_cycles);
    if (want_lone != 0 && lone_cycles == 0) begin
      $display("ERROR: no block was alone in interpolation");
      errors++;
    end
    if (busy_errors != 0) begin
      $display("ERROR: %0d cycles not busy with records inside", busy_errors);
      errors++;
    end
    $display("cycles per checked macroblock %0.1f", real'(cycle) / real'((checked == 0) ? 1 : checked));
    $display("cycles between macroblocks of one picture %0.1f, least %0d",
             real'(gap_sum) / real'((gap_count == 0) ? 1 : gap_count), gap_least);
    $display("fill bytes %0d, uncached window bytes %0d, ratio %0.3f", fill_bytes, uncached_bytes,
             (uncached_bytes == 0) ? 0.0 : real'(fill_bytes) / real'(uncached_bytes));
    $display("RESULT: %0d passed, %0d failed", checked - errors, errors);
    $finish;
  end

  initial begin
    wait (rst_n);
    if (drain_ctx >= 0) begin
      repeat (drain_at) @(posedge clk);
      drain[drain_ctx] <= 1'b1;
      wait (busy[drain_ctx] == 1'b0);
      $display("context %0d drained at cycle %0d", drain_ctx, cycle);
    end
  end

  initial begin
    repeat (watchdog) @(posedge clk);
    $display("ERROR: watchdog expired, %0d predictions checked", checked);
    $display("RESULT: %0d passed, %0d failed", checked - errors, errors + 1);
    $finish;
  end

endmodule
