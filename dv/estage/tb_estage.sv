// ============================================================================
// tb_estage.sv : entropy stage on model streams, with forced switches
// ============================================================================

`timescale 1ns / 1ps

module tb_estage;
  import hv_pkg::*;
  import hv_tb_cfg_pkg::*;
  import tb_bsfe_mem_pkg::*;
  import hv_dump_pkg::*;

  localparam longint      BS_ADDR      = 64'h0_1000_0000;
  localparam longint      WORK_ADDR    = 64'h0_2000_0000;
  localparam longint      FRAME_ADDR   = 64'h0_3000_0000;
  localparam int unsigned STRIDE_PAGES = 512;
  localparam int unsigned CTX          = 3;
  localparam int unsigned WATCHDOG     = 400_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // ==========================================================================
  // DUT
  // ==========================================================================

  tb_ctx_cfg_t [NUM_CTX-1:0] ctx_image;
  ctx_cfg_t [NUM_CTX-1:0]  ctx_cfg;
  logic                    win_re;
  wt_addr_t                win_raddr;
  win_cfg_t                win_rdata;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_cfg
    assign ctx_cfg[c] = tb_cfg_flops(ctx_image[c]);
  end

  hv_tb_win_table #(
    .PORTS(1)
  ) u_win_table (
    .clk_i  (clk_i),
    .cfg_i  (ctx_image),
    .re_i   (win_re),
    .raddr_i(win_raddr),
    .rdata_o(win_rdata)
  );
  glb_cfg_t                glb_cfg;
  logic                    grant_valid;
  logic                    grant_ready;
  grant_t                  grant;
  logic                    sp_valid;
  sp_req_t                 sp;
  logic                    sp_ack;
  logic                    sp_yield;
  logic                    switched;
  logic                    job_done_valid;
  logic                    job_done_ready;
  job_done_t               job_done;
  logic                    stop;
  logic                    stop_hold;
  logic [NUM_CTX-1:0]      drain_vec;
  mem_rsp_t                esv_rsp;
  logic                    esv_rsp_valid;
  logic                    esv_rsp_ready;
  logic                    stop_now;
  logic                    out_valid;
  out_rec_t                out_rec;
  logic [CTX_W-1:0]        out_ctx;
  logic                    slot_rel_valid;
  logic [CTX_W-1:0]        slot_rel_ctx;
  logic [SLOT_W-1:0]       slot_rel_slot;
  logic [NUM_CTX-1:0]      slot_free;
  logic [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held;
  logic                    spt_alloc_req;
  logic                    spt_alloc_gnt;
  logic [SP_TAG_W-1:0]     spt_alloc_tag;
  logic                    spt_wr_valid;
  sp_wr_t                  spt_wr;
  logic                    spt_free_valid;
  logic [SP_TAG_W-1:0]     spt_free_tag;
  logic                    spt_rd_valid;
  logic                    spt_rd_ready;
  sp_rd_t                  spt_rd;
  logic                    spt_rdata_valid;
  logic [SP_ROW_W-1:0]     spt_rdata;
  logic                    coef_wr_valid;
  logic                    coef_wr_ready;
  coef_wr_t                coef_wr;
  logic                    coef_commit;
  logic                    coef_discard;
  logic                    mb_valid;
  logic                    mb_ready;
  mb_rec_t                 mb;
  logic [E2R_CNT_W-1:0]    e2r_count;
  logic [NUM_CTX-1:0]      busy;
  logic                    esv_wreq_valid;
  logic                    esv_wreq_ready;
  logic                    late_err_valid;
  logic [CTX_W-1:0]        late_err_ctx;
  logic [ERR_W-1:0]        late_err_code;
  int                      esv_wreq_hold;
  int                      wreq_age;
  bit                      wreq_due;
  logic                    pm_wreq_valid;
  logic                    pm_wreq_ready;
  int                      pm_wreq_hold;
  int                      pm_wreq_age;
  logic                    mvp_wrsp_valid;
  logic                    mvp_wrsp_ready;
  int                      mvp_wrsp_hold;
  int                      mvp_wrsp_age;
  bit                      pm_wreq_due;
  logic                    bs_wreq_valid;
  logic                    bs_wreq_ready;
  int                      bs_wreq_hold;
  int                      bs_wreq_age;
  bit                      bs_wreq_due;

  logic [3:0]              m_req_valid;
  logic [3:0]              m_req_ready;
  mem_req_t [3:0]          m_req;
  logic [3:0]              m_rsp_valid;
  logic [3:0]              m_rsp_ready;
  mem_rsp_t [3:0]          m_rsp;
  logic [3:0]              m_wreq_valid;
  logic [3:0]              m_wreq_ready;
  mem_req_t [3:0]          m_wreq;
  logic [3:0]              m_wdat_valid;
  logic [3:0]              m_wdat_ready;
  mem_wdat_t [3:0]         m_wdat;
  logic [3:0]              m_wrsp_valid;
  logic [3:0]              m_wrsp_ready;
  mem_wrsp_t [3:0]         m_wrsp;

  hv_estage u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctx_cfg_i         (ctx_cfg),
    .win_re_o          (win_re),
    .win_raddr_o       (win_raddr),
    .win_rdata_i       (win_rdata),
    .glb_cfg_i         (glb_cfg),
    .drain_i           (drain_vec),
    .grant_valid_i     (grant_valid),
    .grant_ready_o     (grant_ready),
    .grant_i           (grant),
    .sp_valid_o        (sp_valid),
    .sp_o              (sp),
    .sp_ack_i          (sp_ack),
    .sp_yield_i        (sp_yield),
    .switched_o        (switched),
    .job_done_valid_o  (job_done_valid),
    .job_done_ready_i  (job_done_ready),
    .job_done_o        (job_done),
    .stop_i            (stop),
    .out_valid_o       (out_valid),
    .out_ready_i       (1'b1),
    .out_o             (out_rec),
    .out_ctx_o         (out_ctx),
    .slot_rel_valid_i  (slot_rel_valid),
    .slot_rel_ctx_i    (slot_rel_ctx),
    .slot_rel_slot_i   (slot_rel_slot),
    .slot_free_o       (slot_free),
    .slot_held_o       (slot_held),
    .spt_alloc_req_o   (spt_alloc_req),
    .spt_alloc_gnt_i   (spt_alloc_gnt),
    .spt_alloc_tag_i   (spt_alloc_tag),
    .spt_wr_valid_o    (spt_wr_valid),
    .spt_wr_o          (spt_wr),
    .spt_free_valid_o  (spt_free_valid),
    .spt_free_tag_o    (spt_free_tag),
    .spt_rd_valid_o    (spt_rd_valid),
    .spt_rd_ready_i    (spt_rd_ready),
    .spt_rd_o          (spt_rd),
    .spt_rdata_valid_i (spt_rdata_valid),
    .spt_rdata_i       (spt_rdata),
    .coef_wr_valid_o   (coef_wr_valid),
    .coef_wr_ready_i   (coef_wr_ready),
    .coef_wr_o         (coef_wr),
    .coef_commit_o     (coef_commit),
    .coef_discard_o    (coef_discard),
    .mb_valid_o        (mb_valid),
    .mb_ready_i        (mb_ready),
    .mb_o              (mb),
    .e2r_count_i       (e2r_count),
    .bsfe_req_valid_o  (m_req_valid[0]),
    .bsfe_req_ready_i  (m_req_ready[0]),
    .bsfe_req_o        (m_req[0]),
    .bsfe_rsp_valid_i  (m_rsp_valid[0]),
    .bsfe_rsp_ready_o  (m_rsp_ready[0]),
    .bsfe_rsp_i        (m_rsp[0]),
    .bsfe_wreq_valid_o (bs_wreq_valid),
    .bsfe_wreq_ready_i (bs_wreq_ready),
    .bsfe_wreq_o       (m_wreq[0]),
    .bsfe_wdat_valid_o (m_wdat_valid[0]),
    .bsfe_wdat_ready_i (m_wdat_ready[0]),
    .bsfe_wdat_o       (m_wdat[0]),
    .bsfe_wrsp_valid_i (m_wrsp_valid[0]),
    .bsfe_wrsp_ready_o (m_wrsp_ready[0]),
    .bsfe_wrsp_i       (m_wrsp[0]),
    .pm_req_valid_o    (m_req_valid[1]),
    .pm_req_ready_i    (m_req_ready[1]),
    .pm_req_o          (m_req[1]),
    .pm_rsp_valid_i    (m_rsp_valid[1]),
    .pm_rsp_ready_o    (m_rsp_ready[1]),
    .pm_rsp_i          (m_rsp[1]),
    .pm_wreq_valid_o   (pm_wreq_valid),
    .pm_wreq_ready_i   (pm_wreq_ready),
    .pm_wreq_o         (m_wreq[1]),
    .pm_wdat_valid_o   (m_wdat_valid[1]),
    .pm_wdat_ready_i   (m_wdat_ready[1]),
    .pm_wdat_o         (m_wdat[1]),
    .pm_wrsp_valid_i   (m_wrsp_valid[1]),
    .pm_wrsp_ready_o   (m_wrsp_ready[1]),
    .pm_wrsp_i         (m_wrsp[1]),
    .esv_req_valid_o   (m_req_valid[2]),
    .esv_req_ready_i   (m_req_ready[2]),
    .esv_req_o         (m_req[2]),
    .esv_rsp_valid_i   (esv_rsp_valid),
    .esv_rsp_ready_o   (esv_rsp_ready),
    .esv_rsp_i         (esv_rsp),
    .esv_wreq_valid_o  (esv_wreq_valid),
    .esv_wreq_ready_i  (esv_wreq_ready),
    .esv_wreq_o        (m_wreq[2]),
    .esv_wdat_valid_o  (m_wdat_valid[2]),
    .esv_wdat_ready_i  (m_wdat_ready[2]),
    .esv_wdat_o        (m_wdat[2]),
    .esv_wrsp_valid_i  (m_wrsp_valid[2]),
    .esv_wrsp_ready_o  (m_wrsp_ready[2]),
    .esv_wrsp_i        (m_wrsp[2]),
    .mvp_req_valid_o   (m_req_valid[3]),
    .mvp_req_ready_i   (m_req_ready[3]),
    .mvp_req_o         (m_req[3]),
    .mvp_rsp_valid_i   (m_rsp_valid[3]),
    .mvp_rsp_ready_o   (m_rsp_ready[3]),
    .mvp_rsp_i         (m_rsp[3]),
    .mvp_wreq_valid_o  (m_wreq_valid[3]),
    .mvp_wreq_ready_i  (m_wreq_ready[3]),
    .mvp_wreq_o        (m_wreq[3]),
    .mvp_wdat_valid_o  (m_wdat_valid[3]),
    .mvp_wdat_ready_i  (m_wdat_ready[3]),
    .mvp_wdat_o        (m_wdat[3]),
    .mvp_wrsp_valid_i  (mvp_wrsp_valid),
    .mvp_wrsp_ready_o  (mvp_wrsp_ready),
    .mvp_wrsp_i        (m_wrsp[3]),
    .late_err_valid_o  (late_err_valid),
    .late_err_ctx_o    (late_err_ctx),
    .late_err_code_o   (late_err_code),
    .busy_o            (busy)
  );

  for (genvar c = 0; c < 4; c++) begin : g_mem
    tb_bsfe_mem u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (m_req_valid[c]),
      .req_ready_o  (m_req_ready[c]),
      .req_i        (m_req[c]),
      .rsp_valid_o  (m_rsp_valid[c]),
      .rsp_ready_i  (m_rsp_ready[c]),
      .rsp_o        (m_rsp[c]),
      .wreq_valid_i (m_wreq_valid[c]),
      .wreq_ready_o (m_wreq_ready[c]),
      .wreq_i       (m_wreq[c]),
      .wdat_valid_i (m_wdat_valid[c]),
      .wdat_ready_o (m_wdat_ready[c]),
      .wdat_i       (m_wdat[c]),
      .wrsp_valid_o (m_wrsp_valid[c]),
      .wrsp_ready_i (m_wrsp_ready[c]),
      .wrsp_o       (m_wrsp[c])
    );
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int    passed;
  int    failed;
  int    reported;
  string case_name;
  int    seed;
  int    do_switch;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) $display("ERROR: %s", what);
      reported++;
    end
  endtask

  // ==========================================================================
  // Stream and access units
  // ==========================================================================

  byte unsigned stream [$];
  int           au_start [$];
  int           au_len [$];

  task automatic load_stream();
    int fd;
    int ch;
    fd = $fopen($sformatf("dv/tests/cases/%s.h264", case_name), "rb");
    if (fd == 0) begin
      $display("ERROR: no stream");
      $display("RESULT: 0 passed, 1 failed");
      $finish;
    end
    while (1) begin
      ch = $fgetc(fd);
      if (ch < 0) break;
      stream.push_back(byte'(ch));
    end
    $fclose(fd);
    foreach (stream[i]) mem[BS_ADDR + i] = stream[i];
  endtask

  // An access unit starts at a parameter set or delimiter after a slice, or
  // at a slice with first_mb_in_slice 0 after a slice
  task automatic split_access_units();
    int  nal_pos [$];
    bit  seen_slice;
    int  start;
    for (int i = 0; i + 3 < stream.size(); i++) begin
      if (stream[i] == 0 && stream[i+1] == 0 && stream[i+2] == 1) begin
        nal_pos.push_back((i > 0 && stream[i-1] == 0) ? i - 1 : i);
        i += 2;
      end
    end
    start      = 0;
    seen_slice = 0;
    foreach (nal_pos[n]) begin
      int hdr;
      int nal_type;
      bit begins;
      hdr      = (stream[nal_pos[n]] == 0 && stream[nal_pos[n]+1] == 0 && stream[nal_pos[n]+2] == 0)
               ? nal_pos[n] + 4 : nal_pos[n] + 3;
      nal_type = stream[hdr] & 8'h1F;
      begins   = 0;
      if (nal_type == 1 || nal_type == 5) begin
        begins = seen_slice && (stream[hdr+1] & 8'h80) != 0;
        if (begins) seen_slice = 0;
      end else if (nal_type == 6 || nal_type == 7 || nal_type == 8 || nal_type == 9) begin
        begins = seen_slice;
      end
      if (begins) begin
        au_start.push_back(start);
        au_len.push_back(nal_pos[n] - start);
        start      = nal_pos[n];
        seen_slice = 0;
      end
      if (nal_type == 1 || nal_type == 5) seen_slice = 1;
    end
    au_start.push_back(start);
    au_len.push_back(stream.size() - start);
  endtask

  // ==========================================================================
  // Model records
  // ==========================================================================

  typedef struct {
    string mbc;
    int    qp_y;
    int    qp_cb;
    int    qp_cr;
    int    t8x8;
    int    cbf;
    int    pf[4];
    int    rs[4];
    int    mvx[16];
    int    mvy[16];
    int    dbf[3];
    int    bs_v[16];
    int    bs_h[16];
  } mbref_t;

  mbref_t mbrefs[int];
  int     coefs[int][$];
  int     max_pic;

  task automatic load_model();
    int       fd;
    string    line;
    string    key;
    string    kind;
    int       pic, mb;
    int       values[$];
    int       cur_pic;
    dump_mb_t found[int];
    void'(read_mbs(case_name, found, max_pic));
    foreach (found[key]) begin
      mbref_t r;
      r.mbc       = found[key].mbc;
      r.qp_y      = found[key].qp_y;
      r.qp_cb     = found[key].qp_cb;
      r.qp_cr     = found[key].qp_cr;
      r.t8x8      = found[key].t8x8;
      r.cbf       = found[key].cbf;
      r.pf        = found[key].pf[0];
      r.rs        = found[key].rs[0];
      r.mvx       = found[key].mvx[0];
      r.mvy       = found[key].mvy[0];
      r.dbf       = '{found[key].dbf[0], found[key].dbf[1], found[key].dbf[2]};
      r.bs_v      = found[key].bs_v;
      r.bs_h      = found[key].bs_h;
      mbrefs[key] = r;
    end

    // Coefficients as the residual decoders write them
    fd = $fopen($sformatf("dv/tests/cases/%s.se.txt", case_name), "r");
    cur_pic = 0;
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key == "SLICE") begin
        void'($sscanf(line, "%s %d", key, cur_pic));
      end else if (key == "CV") begin
        void'(parse_ints(line, 10, values));
        void'($sscanf(line, "%s %d", key, mb));
        for (int i = 0; i + 1 < values.size(); i += 2) begin
          coefs[cur_pic * 65536 + mb].push_back(values[i] * 65536 + (values[i+1] & 32'hFFFF));
        end
      end else if (key == "SE") begin
        void'($sscanf(line, "%s %d %s", key, mb, kind));
        if (kind == "SE_RESIDUAL") begin
          void'(parse_ints(line, 10, values));
          for (int i = 0; i + 1 < values.size(); i += 2) begin
            coefs[cur_pic * 65536 + mb].push_back(values[i] * 65536 + (values[i+1] & 32'hFFFF));
          end
        end
      end
    end
    $fclose(fd);

    // I_PCM samples
    fd = $fopen($sformatf("dv/tests/cases/%s.px.txt", case_name), "r");
    while ($fgets(line, fd)) begin
      if (line.len() < 4 || line.substr(0, 3) != "REC ") continue;
      void'($sscanf(line, "%s %d %d", key, pic, mb));
      if (mbrefs.exists(pic * 65536 + mb) && mbrefs[pic * 65536 + mb].mbc == "MBC_IPCM") begin
        void'(parse_ints(line, 3, values));
        coefs[pic * 65536 + mb].delete();
        for (int yy = 0; yy < 16; yy++) begin
          for (int xx = 0; xx < 16; xx++) begin
            int blk;
            blk = 8 * (yy / 8) + 4 * (xx / 8) + 2 * ((yy / 4) % 2) + ((xx / 4) % 2);
            coefs[pic * 65536 + mb].push_back((16 * blk + 4 * (yy % 4) + (xx % 4)) * 65536
                                              + values[16 * yy + xx]);
          end
        end
        for (int p = 0; p < 2; p++) begin
          for (int yy = 0; yy < 8; yy++) begin
            for (int xx = 0; xx < 8; xx++) begin
              int idx;
              idx = (p == 0 ? COEF_CB_BASE : COEF_CR_BASE) + 16 * (2 * (yy / 4) + xx / 4)
                  + 4 * (yy % 4) + (xx % 4);
              coefs[pic * 65536 + mb].push_back(idx * 65536 + values[256 + 64 * p + 8 * yy + xx]);
            end
          end
        end
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Slice parameter table and coefficient buffer stand-ins
  // ==========================================================================

  // The entry state changes only after the clock edge, as a register would,
  // so that the allocation that the design samples at an edge is the one
  // recorded at that edge whatever order the processes of the edge run in
  bit spt_busy [SP_ENTRIES];
  int spt_pick;

  always_comb begin
    spt_pick = -1;
    for (int e = SP_ENTRIES - 1; e >= 0; e--) begin
      if (!spt_busy[e]) spt_pick = e;
    end
  end

  assign spt_alloc_gnt = spt_alloc_req && (spt_pick >= 0);
  assign spt_alloc_tag = SP_TAG_W'(spt_pick);

  // Entry words, read one cycle after a grant that other readers may delay
  logic [31:0] spt_mem [SP_ENTRIES][SP_WORDS];
  int          spt_high;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      spt_rd_ready    <= 1'b0;
      spt_rdata_valid <= 1'b0;
      spt_high        = 0;
    end else begin
      // The E port reads a whole row, its word in the low lane
      spt_rdata_valid <= spt_rd_valid && spt_rd_ready;
      if (spt_rd_valid && spt_rd_ready) begin
        for (int w = 0; w < SP_ROW_WORDS; w++) begin
          spt_rdata[32*w +: 32] <= spt_mem[spt_rd.entry][(int'(spt_rd.word) & ~3) + w];
        end
      end
      spt_rd_ready <= ($urandom_range(99) < 60);
      if (spt_wr_valid && spt_wr.row) begin
        spt_mem[spt_wr.entry][int'(spt_wr.word) & ~3] = spt_wr.data;
        for (int w = 1; w < SP_ROW_WORDS; w++) begin
          spt_mem[spt_wr.entry][(int'(spt_wr.word) & ~3) + w] = spt_wr.row_hi[32*(w-1) +: 32];
        end
      end else if (spt_wr_valid) begin
        for (int b = 0; b < 4; b++) begin
          if (spt_wr.be[b]) spt_mem[spt_wr.entry][spt_wr.word][8*b +: 8] = spt_wr.data[8*b +: 8];
        end
      end
    end
  end

  int open_slot [$];
  int cur_coefs [$];
  int slot_coefs [$][$];
  int slots_used;
  int e2r_fill;
  bit r_hold;

  assign coef_wr_ready = (slots_used < COEF_SLOTS);

  // ==========================================================================
  // Records out
  // ==========================================================================

  int pic_index;
  int rec_count;
  int switch_markers;

  // Per context: picture, record count, and the entry image to compare
  // after a resume in mid-slice
  int          pic_of [NUM_CTX];
  int          recs_of [NUM_CTX];
  int          tag_of [NUM_CTX];
  bit          marker_of [NUM_CTX];
  bit          resumed_of [NUM_CTX];
  logic [31:0] image_of [NUM_CTX][SP_WORDS];
  int          images_checked;

  task automatic check_rec(mb_rec_t rec);
    int     addr;
    int     key;
    mbref_t r;
    string  where;
    int     want[$];
    int     have[$];
    addr  = int'(rec.hdr.mb_y) * int'(u_dut.u_mvp.hdr_q.width_mbs) + int'(rec.hdr.mb_x);
    key   = pic_of[rec.hdr.ctx] * 65536 + addr;
    where = $sformatf("context %0d pic %0d mb %0d", rec.hdr.ctx, pic_of[rec.hdr.ctx], addr);
    have  = slot_coefs.pop_front();
    if (!mbrefs.exists(key)) return;
    r = mbrefs[key];
    check(rec.mbc.name() == r.mbc, $sformatf("%s mbc %s, model %s", where, rec.mbc.name(), r.mbc));
    check(int'(rec.qp_y) == r.qp_y && int'(rec.qp_cb) == r.qp_cb && int'(rec.qp_cr) == r.qp_cr,
          $sformatf("%s qp %0d, model %0d", where, rec.qp_y, r.qp_y));
    check(int'(rec.cbf) == r.cbf, $sformatf("%s cbf %h, model %h", where, rec.cbf, r.cbf));
    for (int i = 0; i < 16; i++) begin
      if (int'(rec.mv[0][i].x) != r.mvx[i] || int'(rec.mv[0][i].y) != r.mvy[i]) begin
        check(0, $sformatf("%s mv %0d (%0d, %0d), model (%0d, %0d)", where, i, rec.mv[0][i].x,
                           rec.mv[0][i].y, r.mvx[i], r.mvy[i]));
        break;
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (r.pf[k] != 0) begin
        check(int'(rec.ref_slot[0][k]) == r.rs[k],
              $sformatf("%s ref slot %0d, model %0d", where, rec.ref_slot[0][k], r.rs[k]));
      end
    end
    for (int e = 0; e < 16; e++) begin
      if (int'(rec.dbf.bs_v[e / 4][e % 4]) != r.bs_v[e] || int'(rec.dbf.bs_h[e / 4][e % 4]) != r.bs_h[e]) begin
        check(0, $sformatf("%s boundary strength %0d differs", where, e));
        break;
      end
    end
    if (coefs.exists(key)) want = coefs[key];
    want.sort();
    have.sort();
    check(want == have, $sformatf("%s coefficients: %0d written, model %0d", where, have.size(),
                                  want.size()));
  endtask

  always @(posedge clk_i) begin
    automatic bit busy_next [SP_ENTRIES] = spt_busy;
    if (!rst_ni) begin
      slots_used = 0;
      e2r_fill   = 0;
      mb_ready  <= 1'b0;
      e2r_count <= '0;
    end else begin
      // The E-to-R buffer: R takes a record in out_pct percent of the cycles
      if (mb_valid && mb_ready) e2r_fill++;
      if (e2r_fill > 0 && !r_hold && $urandom_range(99) < out_pct) e2r_fill--;
      mb_ready  <= (e2r_fill < E2R_DEPTH);
      e2r_count <= E2R_CNT_W'(e2r_fill);
      if (coef_wr_valid && coef_wr_ready) begin
        cur_coefs.push_back(int'(coef_wr.idx) * 65536 + (int'(coef_wr.level) & 32'hFFFF));
      end
      if (coef_discard) cur_coefs.delete();
      if (coef_commit) begin
        slot_coefs.push_back(cur_coefs);
        cur_coefs.delete();
        slots_used++;
      end
      if (mb_valid && mb_ready) begin
        case (mb.hdr.kind)
          REC_MB: begin
            if (mb.hdr.first_in_pic && recs_of[mb.hdr.ctx] > 0) pic_of[mb.hdr.ctx]++;
            rec_count++;
            recs_of[mb.hdr.ctx]++;
            check(spt_busy[mb.hdr.sp_tag], "macroblock record names a free entry");
            if (mb.hdr.first_in_slice || int'(mb.hdr.sp_tag) != tag_of[mb.hdr.ctx]
                || resumed_of[mb.hdr.ctx]) begin
              // Only the words that the entry uses are compared
              if (resumed_of[mb.hdr.ctx]) begin
                int differ;
                differ = -1;
                for (int w = 0; w < SP_USED_WORDS; w++) begin
                  if (spt_mem[mb.hdr.sp_tag][w] !== image_of[mb.hdr.ctx][w]) begin
                    differ = w;
                    break;
                  end
                end
                check(differ < 0, $sformatf(
                      "context %0d entry %0d after a resume differs from the saved entry",
                      mb.hdr.ctx, mb.hdr.sp_tag));
                if (differ >= 0) begin
                  $display("  word %0d: %h, saved %h", differ, spt_mem[mb.hdr.sp_tag][differ],
                           image_of[mb.hdr.ctx][differ]);
                end
                images_checked++;
              end
              image_of[mb.hdr.ctx] = spt_mem[mb.hdr.sp_tag];
              tag_of[mb.hdr.ctx]   = int'(mb.hdr.sp_tag);
            end
            resumed_of[mb.hdr.ctx] = 0;
            marker_of[mb.hdr.ctx]  = 0;
            check_rec(mb);
            slots_used--;
          end
          REC_END: begin
            check(spt_busy[mb.hdr.sp_tag], "slice end marker names a free entry");
            busy_next[mb.hdr.sp_tag] = 0;
            // An end marker right after a switch marker frees a saved entry
            resumed_of[mb.hdr.ctx] = marker_of[mb.hdr.ctx];
            marker_of[mb.hdr.ctx]  = 0;
          end
          default: begin
            switch_markers++;
            marker_of[mb.hdr.ctx] = 1;
          end
        endcase
      end
      if (spt_alloc_gnt) busy_next[spt_pick] = 1;
      if (spt_free_valid) busy_next[spt_free_tag] = 0;
      begin
        int n;
        n = 0;
        for (int e = 0; e < SP_ENTRIES; e++) n += int'(busy_next[e]);
        if (n > spt_high) spt_high = n;
      end
    end
    spt_busy <= busy_next;
  end

  // ==========================================================================
  // Picture manager requests
  // ==========================================================================

  // A picture end or flush carries no slice header, since after a resume
  // the header registers of the front end hold the last context parsed
  function automatic hv_bsfe_pkg::pm_slice_t header_part(hv_bsfe_pkg::pm_slice_t slice);
    header_part            = slice;
    header_part.ctx        = '0;
    header_part.tag        = '0;
    header_part.slot_count = '0;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_front.pm_valid && u_dut.u_front.pm_ready && u_dut.u_front.pm_req.kind != hv_bsfe_pkg::PM_SLICE) begin
      check(header_part(u_dut.u_front.pm_req.slice) == '0, $sformatf(
            "context %0d %s request carries a slice header", u_dut.u_front.pm_req.slice.ctx,
            u_dut.u_front.pm_req.kind.name()));
    end
  end

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================

  int cur_job;
  int switches;
  int contexts;
  int abandon;
  bit held_yield;
  bit abandoned;
  int turn;
  int ctx_ids [NUM_CTX];
  int next_au [NUM_CTX];
  bit out_of [NUM_CTX];
  int first_of [NUM_CTX];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      sp_ack     <= 1'b0;
      sp_yield   <= 1'b0;
      held_yield <= 1'b0;
    end else begin
      sp_ack   <= sp_valid && !sp_ack && ($urandom_range(3) == 0);
      sp_yield <= (do_switch != 0);
      if (sp_valid && sp_ack && sp_yield && u_dut.u_syn.u_mbsyn.u_seq.end_held_q) begin
        held_yield <= 1'b1;
      end
    end
  end

  bit resumed_now;
  bit pic_saved [NUM_CTX];

  task automatic grant_job(int n, bit resume, int ctx = CTX);
    @(negedge clk_i);
    resumed_now          = resume;
    grant                = '0;
    grant.ctx            = CTX_W'(ctx);
    grant.new_job        = !resume;
    grant.resume         = resume;
    grant.desc.addr      = AXI_ADDR_W'(BS_ADDR + au_start[n]);
    grant.desc.length    = 32'(au_len[n]);
    grant.desc.eos       = (n == au_start.size() - 1);
    grant.desc.tag       = 32'(n);
    grant.job_seq        = 16'(n);
    grant_valid          = 1'b1;
    while (!grant_ready) @(negedge clk_i);
    @(negedge clk_i);
    grant_valid = 1'b0;
  endtask

  bit stopped_of [NUM_CTX];
  bit job_stopped [NUM_CTX];

  // Software releases every output slot before its next descriptor
  task automatic release_slots(int c);
    for (int sl = 0; sl < NUM_SLOTS; sl++) begin
      if (slot_held[c][sl]) begin
        slot_rel_valid = 1'b1;
        slot_rel_ctx   = CTX_W'(c);
        slot_rel_slot  = SLOT_W'(sl);
        @(negedge clk_i);
        slot_rel_valid = 1'b0;
      end
    end
  endtask

  initial begin
    job_done_ready = 1'b0;
    slot_rel_valid = 1'b0;
    slot_rel_ctx   = CTX_W'(CTX);
    slot_rel_slot  = '0;
  end

  // ==========================================================================
  // Stops in each phase of a save
  // ==========================================================================

  // Each context has its first job stopped at one phase of a switch, given
  // by its turn and met after the job's first macroblock record, then
  // decodes the stream again from its first access unit.
  // A phase whose name ends in _HELD waits for a switch between slices
  // with a slice end held in the syntax decoder. The entry of that end is
  // freed once, by E when the end is in the decoder's save record and by
  // the decoder's own flush otherwise.
  // With +stop_test=2 the phases are instead the restore of each unit, met
  // in a resume of the first job. With +stop_test=3 R takes no record in the
  // first job until R_HOLD_SPAN cycles after its stop, which comes once the
  // buffer holds E2R_NORMAL records and the MVP offers one more.
  // With +stop_test=4 each unit's save write waits at the memory port when
  // the stop comes, and with +stop_test=5 the CABAD initializes its
  // contexts, in a restore or in a slice start. With +stop_test=6 two
  // contexts take turns at every switch. The second is stopped while the
  // picture manager stores its picture start, so its picture end stays in
  // the holder of hv_estage_front, and the first is stopped in its next
  // resume with its picture open. With +stop_test=7 two contexts are
  // stopped while the front end stores a parameter set whose write the
  // memory holds, the second once its own SPS has waited for the beats of
  // the first context's store.
  localparam int unsigned PHASES         = 16;
  localparam int unsigned RESTORE_PHASES = 6;
  localparam int unsigned WRITE_PHASES   = 5;
  localparam int unsigned INIT_PHASES    = 2;
  localparam int unsigned PARK_PHASES    = 2;
  localparam int unsigned STORE_PHASES   = 2;
  localparam int unsigned STOP_SPAN      = 100;
  localparam int unsigned R_HOLD_SPAN    = 2000;
  localparam int unsigned ALL_PHASES     = PHASES + RESTORE_PHASES + 1 + WRITE_PHASES + INIT_PHASES
                                        + PARK_PHASES + STORE_PHASES;

  string phase_name [ALL_PHASES] = '{
    "YIELD_WAIT", "YIELD_ACK", "E_MARK", "E_MARK_HELD", "U_BSFE", "U_SPIMG", "U_MBSYN", "U_MVP",
    "U_CABAD", "U_CNT", "U_CNT_HELD", "E_FLUSH", "E_FREE", "E_SWITCHED", "U_BSFE_HELD",
    "U_SPIMG_HELD", "R_BSFE", "R_SPIMG", "R_MBSYN", "R_MVP", "R_CABAD", "R_CNT", "R_HELD",
    "W_BSFE", "W_SPIMG", "W_MBSYN", "W_MVP", "W_CABAD", "R_CABAD_INIT", "S_CINIT",
    "S_END_HELD", "S_PM_STORE", "S_PS_STORE", "S_PS_STORE_WAITED"
  };

  int phase_base;
  int phase_count;

  int          cycles;
  int          stop_test;
  int          stop_phase;
  int          stop_ctx;
  int          stop_base;
  bit          stop_armed;
  longint      stop_cycle;
  longint      esv_open;
  int          stops_seen;
  bit          held_now;

  // A switch that met a held slice end, also once the syntax decoder has
  // put that end into its save record
  bit held_switch;

  always @(posedge clk_i) begin
    if (!rst_ni || u_dut.u_ctl.u_seq.state_q.name() == "E_IDLE") begin
      held_switch <= 1'b0;
    end else if (u_dut.u_ctl.u_seq.state_q.name() == "E_MARK") begin
      held_switch <= u_dut.u_syn.u_mbsyn.u_seq.end_held_q;
    end
  end

  assign held_now = u_dut.u_syn.u_mbsyn.u_seq.end_held_q || held_switch;

  // Units save and restore at the same time, so a phase names one unit
  // whose save or restore is open
  function automatic bit saving(string unit);
    hv_estage_pkg::unit_e id;
    for (int u = 0; u < hv_estage_pkg::UNITS; u++) begin
      id = hv_estage_pkg::unit_e'(u);
      if (u_dut.u_ctl.u_seq.save_open_q[u] && id.name() == unit) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit restoring(string unit);
    hv_estage_pkg::unit_e id;
    for (int u = 0; u < hv_estage_pkg::UNITS; u++) begin
      id = hv_estage_pkg::unit_e'(u);
      if (u_dut.u_ctl.u_seq.restore_open_q[u] && id.name() == unit) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    string e_state;
    e_state = u_dut.u_ctl.u_seq.state_q.name();
    stop_now = 1'b0;
    if (stop_armed && rst_ni && recs_of[stop_ctx] > stop_base) begin
      unique case (phase_name[stop_phase])
        "YIELD_WAIT": stop_now = sp_valid && !sp_ack && e_state == "E_RUN";
        "YIELD_ACK":  stop_now = sp_valid && sp_ack && e_state == "E_RUN";
        "E_MARK":     stop_now = e_state == "E_MARK";
        "E_MARK_HELD": stop_now = e_state == "E_MARK" && held_now;
        "U_CNT_HELD": stop_now = e_state == "E_SAVE" && saving("U_CNT") && held_now;
        "U_BSFE_HELD": stop_now = e_state == "E_SAVE" && saving("U_BSFE") && held_now;
        "U_SPIMG_HELD": stop_now = e_state == "E_SAVE" && saving("U_SPIMG") && held_now;
        "E_FLUSH":    stop_now = e_state == "E_FLUSH";
        "R_HELD":     stop_now = e_state == "E_RUN" && e2r_fill >= E2R_NORMAL && u_dut.u_mvp.mb_valid_o;
        "E_FREE":     stop_now = e_state == "E_FREE";
        "E_SWITCHED": stop_now = e_state == "E_SWITCHED";
        "R_BSFE":     stop_now = e_state == "E_RESTORE" && restoring("U_BSFE");
        "R_SPIMG":    stop_now = e_state == "E_RESTORE" && restoring("U_SPIMG");
        "R_MBSYN":    stop_now = e_state == "E_RESTORE" && restoring("U_MBSYN");
        "R_MVP":      stop_now = e_state == "E_RESTORE" && restoring("U_MVP");
        "R_CABAD":    stop_now = e_state == "E_RESTORE" && restoring("U_CABAD");
        "R_CNT":      stop_now = e_state == "E_RESTORE" && restoring("U_CNT");
        "W_BSFE", "W_SPIMG", "W_MBSYN", "W_MVP", "W_CABAD": begin
          stop_now = e_state == "E_SAVE" && esv_wreq_valid && wreq_age >= 2
                  && {"U_", phase_name[stop_phase].substr(2, phase_name[stop_phase].len() - 1)}
                     == u_dut.u_ctl.u_port.wr_owner.name();
        end
        "R_CABAD_INIT": begin
          stop_now = e_state == "E_RESTORE" && restoring("U_CABAD")
                  && u_dut.u_syn.u_cabad.u_ctxinit.busy_o;
        end
        "S_PM_STORE": begin
          stop_now = e_state == "E_RUN" && u_dut.u_front.u_bsfe.pic_open && pic_saved[ctx_ids[0]]
                  && u_dut.u_front.u_picmgr.u_ctl.u_seq.state_q.name() == "M_STORE_REQ";
        end
        "S_END_HELD": begin
          stop_now = e_state == "E_RUN" && resumed_now && u_dut.u_front.u_bsfe.pic_open
                  && (u_dut.u_front.end_full_q || u_dut.u_front.end_owed_q)
                  && int'(u_dut.u_front.end_req_q.slice.ctx) != stop_ctx;
        end
        "S_PS_STORE", "S_PS_STORE_WAITED": begin
          stop_now = e_state == "E_RUN" && u_dut.u_front.u_bsfe.state_q.name() == "T_STORE"
                  && bs_wreq_valid && bs_wreq_age >= 2
                  && (phase_name[stop_phase] == "S_PS_STORE" || table_waits != 0);
        end
        "S_CINIT": begin
          stop_now = e_state == "E_RUN" && u_dut.u_syn.u_mbsyn.u_seq.state_q.name() == "ST_CINIT"
                  && u_dut.u_syn.u_cabad.u_ctxinit.busy_o;
        end
        default:      stop_now = e_state == "E_SAVE" && saving(phase_name[stop_phase]);
      endcase
    end
  end

  always_comb begin
    r_hold = (stop_test == 3) && stop_armed
          && (!stop_hold || (cycles - stop_cycle < longint'(R_HOLD_SPAN)));
  end

  // The stop is driven at the falling edge from the state of the cycle, as
  // the other inputs are, so that it meets a step of one cycle
  always @(negedge clk_i) begin
    if (rst_ni && stop_now && !stop_hold) begin
      stop_hold             = 1'b1;
      stop_cycle            = cycles;
      job_stopped[stop_ctx] = 1'b1;
    end
    stop = stop_hold;
  end

  // ==========================================================================
  // Drain during a restore
  // ==========================================================================

  // With +drain_test the first context is drained when E restores its
  // syntax decoder in the first resume that has allocated an entry for the
  // saved image. Its save reads then complete as zeros with an error flag,
  // as the memory unit completes the reads of a draining context, so the
  // syntax decoder takes up no slice.
  int drain_test;
  int drain_ctx;
  bit drain_hold;
  bit drain_done;

  always @(negedge clk_i) begin
    if (rst_ni && drain_test != 0 && !drain_hold && !drain_done
        && u_dut.u_ctl.u_seq.state_q.name() == "E_RESTORE"
        && u_dut.u_ctl.u_seq.restore_open_q[hv_estage_pkg::U_MBSYN]
        && u_dut.u_ctl.u_spimg.resume_open_q
        && int'(u_dut.u_ctl.u_seq.ctx_q) == drain_ctx) begin
      drain_hold = 1'b1;
    end
  end

  assign drain_vec = drain_hold ? (NUM_CTX'(1) << drain_ctx) : '0;

  always_comb begin
    esv_rsp = m_rsp[2];
    if (drain_hold) begin
      esv_rsp.data = '0;
      esv_rsp.err  = 1'b1;
    end
  end

  // ==========================================================================
  // Save reads held after a stop
  // ==========================================================================

  // With +esv_hold=N the read beats of the save port are held for N cycles
  // from each stop, as a memory with a long read tail would, so a restore
  // met by the stop cannot end in time by reading its record
  int esv_hold;
  bit esv_held;

  initial if (!$value$plusargs("esv_hold=%d", esv_hold)) esv_hold = 0;

  assign esv_held       = (esv_hold != 0) && stop_hold && (cycles - stop_cycle < esv_hold);
  assign esv_rsp_valid  = m_rsp_valid[2] && !esv_held;
  assign m_rsp_ready[2] = esv_rsp_ready && !esv_held;

  // ==========================================================================
  // Save write requests held at the memory port
  // ==========================================================================

  // With +esv_wreq_hold=N the memory takes a save write request only once it
  // has been offered for N cycles, as the memory unit does when the earlier
  // writes of the client have taken every completion slot
  initial if (!$value$plusargs("esv_wreq_hold=%d", esv_wreq_hold)) esv_wreq_hold = 0;

  assign wreq_due        = (wreq_age >= esv_wreq_hold);
  assign m_wreq_valid[2] = esv_wreq_valid && wreq_due;
  assign esv_wreq_ready  = m_wreq_ready[2] && wreq_due;

  always @(posedge clk_i) begin
    if (!rst_ni || !esv_wreq_valid || esv_wreq_ready) begin
      wreq_age <= 0;
    end else begin
      wreq_age <= wreq_age + 1;
    end
  end

  // +pm_wreq_hold=N does the same for the picture manager's stores, which
  // keeps the picture manager from taking the next picture end
  initial if (!$value$plusargs("pm_wreq_hold=%d", pm_wreq_hold)) pm_wreq_hold = 0;

  assign pm_wreq_due     = (pm_wreq_age >= pm_wreq_hold);
  assign m_wreq_valid[1] = pm_wreq_valid && pm_wreq_due;
  assign pm_wreq_ready   = m_wreq_ready[1] && pm_wreq_due;

  always @(posedge clk_i) begin
    if (!rst_ni || !pm_wreq_valid || pm_wreq_ready) begin
      pm_wreq_age <= 0;
    end else begin
      pm_wreq_age <= pm_wreq_age + 1;
    end
  end

  // +bs_wreq_hold=N does the same for the front end's parameter-set stores
  initial if (!$value$plusargs("bs_wreq_hold=%d", bs_wreq_hold)) bs_wreq_hold = 0;

  assign bs_wreq_due     = (bs_wreq_age >= bs_wreq_hold);
  assign m_wreq_valid[0] = bs_wreq_valid && bs_wreq_due;
  assign bs_wreq_ready   = m_wreq_ready[0] && bs_wreq_due;

  always @(posedge clk_i) begin
    if (!rst_ni || !bs_wreq_valid || bs_wreq_ready) begin
      bs_wreq_age <= 0;
    end else begin
      bs_wreq_age <= bs_wreq_age + 1;
    end
  end

  // Cycles in which a job's SPS or PPS waits for the table beats of a store
  // left running by another job, counted from each grant
  int table_waits;
  int table_wait_high;

  initial table_wait_high = 0;

  always @(posedge clk_i) begin
    if (!rst_ni || (grant_valid && grant_ready)) begin
      table_waits <= 0;
    end else if (u_dut.u_front.u_bsfe.state_q.name() == "T_NAL" && u_dut.u_front.u_bsfe.view_valid
                 && u_dut.u_front.u_bsfe.ps_store_data
                 && u_dut.u_front.u_bsfe.view.bits[28:24]
                    inside {hv_bsfe_pkg::NAL_SPS, hv_bsfe_pkg::NAL_PPS}) begin
      table_waits <= table_waits + 1;
      if (table_waits + 1 > table_wait_high) table_wait_high = table_waits + 1;
    end
    // A store keeps its context busy, also after its job has ended
    if (rst_ni && bs_wreq_valid && !busy[m_wreq[0].ctx]) begin
      check(0, $sformatf("[store_busy] context %0d stores a parameter set while not busy",
                         m_wreq[0].ctx));
    end
  end

  // +mvp_wrsp_hold=N answers each write of the MVP only once its response
  // has been ready for N cycles, so that a job ends and E takes another
  // context while the co-located motion writes wait
  initial if (!$value$plusargs("mvp_wrsp_hold=%d", mvp_wrsp_hold)) mvp_wrsp_hold = 0;

  assign mvp_wrsp_valid  = m_wrsp_valid[3] && (mvp_wrsp_age >= mvp_wrsp_hold);
  assign m_wrsp_ready[3] = mvp_wrsp_ready && (mvp_wrsp_age >= mvp_wrsp_hold);

  always @(posedge clk_i) begin
    if (!rst_ni || !m_wrsp_valid[3] || m_wrsp_ready[3]) begin
      mvp_wrsp_age <= 0;
    end else begin
      mvp_wrsp_age <= mvp_wrsp_age + 1;
    end
  end

  always @(posedge clk_i) begin
    // Save writes in flight on the memory port, none when a grant is taken
    if (rst_ni && m_wreq_valid[2] && m_wreq_ready[2]) esv_open++;
    if (rst_ni && m_wrsp_valid[2] && m_wrsp_ready[2]) esv_open--;
    if (rst_ni && stop_test != 0 && grant_valid && grant_ready) begin
      check(esv_open == 0, $sformatf("grant taken with %0d save writes in flight", esv_open));
    end
  end

  // ==========================================================================
  // Busy of every context with writes in flight
  // ==========================================================================

  // The scheduler starts a context's next job, and writes the record of its
  // job before, only once E is not busy for the context, so a write stays
  // in the context's busy from the cycle after its request is taken until
  // its response, whichever context E holds meanwhile
  logic [CTX_W-1:0] wr_ctx_q    [4][$];
  int               wr_open     [NUM_CTX];
  int               busy_misses;

  initial begin
    busy_misses = 0;
    foreach (wr_open[c]) wr_open[c] = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (wr_open[c] != 0 && !busy[c]) begin
          if (busy_misses < 5) begin
            check(0, $sformatf("context %0d not busy with %0d writes waiting for responses", c,
                               wr_open[c]));
          end
          busy_misses++;
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (m_wrsp_valid[p] && m_wrsp_ready[p]) begin
          if (wr_ctx_q[p].size() == 0) begin
            check(0, $sformatf("write response of port %0d without a request", p));
          end else begin
            wr_open[wr_ctx_q[p].pop_front()]--;
          end
        end
        if (m_wreq_valid[p] && m_wreq_ready[p]) begin
          wr_ctx_q[p].push_back(m_wreq[p].ctx);
          wr_open[m_wreq[p].ctx]++;
        end
      end
    end
  end

  final if (busy_misses != 0) $display("%0d cycles of a context not busy with writes open", busy_misses);

  // ==========================================================================
  // Errors of a dropped picture-end answer
  // ==========================================================================

  // With +late_err=1 the picture manager's answer to a picture end whose job
  // has left carries ERROR bit 11, as marking gives it when a reference over
  // the limit is removed. The holder drops that answer, so the error must
  // leave on the late error port for a context still busy.
  int late_err_test;
  int late_errs;
  int dropped_answers;
  bit late_force;

  initial begin
    if (!$value$plusargs("late_err=%d", late_err_test)) late_err_test = 0;
    late_errs       = 0;
    dropped_answers = 0;
    late_force      = 0;
  end

  always @(negedge clk_i) begin
    if (late_err_test != 0 && rst_ni && u_dut.u_front.end_left_q
        && (u_dut.u_front.end_full_q || u_dut.u_front.end_owed_q)) begin
      if (!late_force) force u_dut.u_front.u_picmgr.u_ctl.errors_q[ERR_DPB_OVERFLOW] = 1'b1;
      late_force = 1;
    end else if (late_force) begin
      release u_dut.u_front.u_picmgr.u_ctl.errors_q[ERR_DPB_OVERFLOW];
      late_force = 0;
    end
  end

  int parked_ends;

  initial parked_ends = 0;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_front.park_take) parked_ends++;
    if (rst_ni && u_dut.u_front.end_answer && u_dut.u_front.end_left_q) dropped_answers++;
    if (rst_ni && late_err_valid) begin
      late_errs++;
      check(late_err_code[ERR_DPB_OVERFLOW], $sformatf(
            "[late_err] context %0d late errors %h without bit 11", late_err_ctx, late_err_code));
      check(busy[late_err_ctx], $sformatf("[late_err] context %0d late errors while not busy",
                                          late_err_ctx));
      check(job_stopped[late_err_ctx], $sformatf(
            "[late_err] context %0d late errors without a stopped job", late_err_ctx));
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int out_pct;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out_pct=%d", out_pct)) out_pct = 70;
    if (!$value$plusargs("case=%s", case_name)) case_name = "cavlc_p";
    if (!$value$plusargs("switch=%d", do_switch)) do_switch = 0;
    if (!$value$plusargs("contexts=%d", contexts)) contexts = 1;
    if (!$value$plusargs("abandon=%d", abandon)) abandon = 0;
    abandoned  = 0;
    if (!$value$plusargs("stop_test=%d", stop_test)) stop_test = 0;
    if (!$value$plusargs("drain_test=%d", drain_test)) drain_test = 0;
    drain_ctx  = 0;
    drain_hold = 1'b0;
    drain_done = 1'b0;
    unique case (stop_test)
      2:       begin phase_base = PHASES; phase_count = RESTORE_PHASES; end
      3:       begin phase_base = PHASES + RESTORE_PHASES; phase_count = 1; end
      4:       begin phase_base = PHASES + RESTORE_PHASES + 1; phase_count = WRITE_PHASES; end
      5: begin
        phase_base  = PHASES + RESTORE_PHASES + 1 + WRITE_PHASES;
        phase_count = INIT_PHASES;
      end
      6: begin
        phase_base  = PHASES + RESTORE_PHASES + 1 + WRITE_PHASES + INIT_PHASES;
        phase_count = PARK_PHASES;
      end
      7: begin
        phase_base  = PHASES + RESTORE_PHASES + 1 + WRITE_PHASES + INIT_PHASES + PARK_PHASES;
        phase_count = STORE_PHASES;
      end
      default: begin phase_base = 0; phase_count = PHASES; end
    endcase
    if (stop_test != 0) contexts = phase_count;
    esv_open   = 0;
    stops_seen = 0;
    stop_armed = 0;
    void'($urandom(seed));
    passed = 0; failed = 0; reported = 0;
    pic_index = 0; rec_count = 0; switch_markers = 0; switches = 0;

    ctx_image = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_image[c].enable                   = 1'b1;
      ctx_image[c].weight                   = 4'd1;
      ctx_image[c].win[WIN_BITSTREAM].base  = PAGE_W'(BS_ADDR >> 12);
      ctx_image[c].win[WIN_BITSTREAM].size  = PAGE_W'(4096);
      ctx_image[c].win[WIN_WORK].base       = PAGE_W'((WORK_ADDR + c * longint'(WK_SIZE)) >> 12);
      ctx_image[c].win[WIN_WORK].size       = PAGE_W'(WK_SIZE >> 12);
      ctx_image[c].win[WIN_FRAME].base      = PAGE_W'((FRAME_ADDR >> 12) + c * 32 * STRIDE_PAGES);
      ctx_image[c].win[WIN_FRAME].size      = PAGE_W'(32 * STRIDE_PAGES);
      ctx_image[c].slot_stride              = PAGE_W'(STRIDE_PAGES);
      ctx_image[c].slot_count               = 6'd17;
    end
    win_lo[WIN_BITSTREAM] = BS_ADDR;
    win_hi[WIN_BITSTREAM] = BS_ADDR + 4096 * 4096;
    win_lo[WIN_WORK]      = WORK_ADDR;
    win_hi[WIN_WORK]      = WORK_ADDR + NUM_CTX * longint'(WK_SIZE);
    win_lo[WIN_FRAME]     = FRAME_ADDR;
    win_hi[WIN_FRAME]     = FRAME_ADDR + NUM_CTX * 32 * STRIDE_PAGES * longint'(4096);
    glb_cfg               = '0;
    glb_cfg.switch_n      = 8'd2;
    glb_cfg.quantum       = 20'd2048;
    glb_cfg.dram_map      = '{bank_lo: 5'd13, bank_w_m1: 2'd2, row_lo: 5'd16};
    grant_valid           = 1'b0;
    grant                 = '0;
    stop_hold             = 1'b0;
    stop                  = 1'b0;

    load_stream();
    split_access_units();
    load_model();
    $display("%0d bytes, %0d access units, model pictures up to %0d", stream.size(),
             au_start.size(), max_pic);

    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (5) @(posedge clk_i);

    // Contexts take turns at every yield, each decoding the whole stream
    for (int k = 0; k < contexts; k++) begin
      ctx_ids[k]  = (contexts == 1) ? CTX : k;
      next_au[k]  = 0;
      out_of[k]   = 0;
      first_of[k] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) tag_of[c] = -1;
    turn = 0;
    while (1) begin
      int c;
      int k;
      bit any;
      any = 0;
      for (int i = 0; i < contexts; i++) begin
        if (next_au[(turn + i) % contexts] < au_start.size()) begin
          k   = (turn + i) % contexts;
          any = 1;
          break;
        end
      end
      if (!any) break;
      turn    = k + 1;
      c       = ctx_ids[k];
      cur_job = next_au[k];
      if (!out_of[k]) first_of[k] = recs_of[c];
      if (stop_test != 0 && !stopped_of[k] && next_au[k] == 0) begin
        stop_phase = phase_base + k;
        stop_ctx   = c;
        // The turns of +stop_test=6 stop a resume before its next record,
        // and the stores of +stop_test=7 come before the first record
        stop_base  = (stop_test == 6 || stop_test == 7) ? recs_of[c] - 1 : recs_of[c];
        stop_armed = 1;
      end
      // A new job waits for the context to be idle, as the scheduler writes
      // the job record before it, so late errors find their stopped job and
      // a store left running by a stop ends before its context starts again
      if ((late_err_test != 0 || stop_test == 7) && !out_of[k]) begin
        while (busy[c]) @(negedge clk_i);
      end
      grant_job(next_au[k], out_of[k], c);
      if (!out_of[k]) job_stopped[c] = 0;
      forever begin
        @(negedge clk_i);
        if (switched && !stop_now && !stop_hold) begin
          switches++;
          pic_saved[c] = u_dut.u_front.u_bsfe.pic_open;
          out_of[k] = 1;
          // A context switched out with a held slice end is never resumed,
          // as when it is drained while out
          if (abandon != 0 && held_yield) begin
            abandoned = 1;
            break;
          end
          repeat ($urandom_range(30)) @(negedge clk_i);
          // A stop test resumes the same context, so that at most one
          // context holds slice parameter entries
          if (contexts == 1 || (stop_test != 0 && stop_test != 6)) begin
            grant_job(next_au[k], 1, c);
          end else begin
            break;
          end
        end else if (job_done_valid && drain_hold) begin
          // The drained context decodes nothing more
          job_done_ready = 1'b1;
          check(job_done.result.status == JOB_HALTED, $sformatf(
                "context %0d drained in a restore: status %s", c,
                job_done.result.status.name()));
          @(negedge clk_i);
          job_done_ready = 1'b0;
          drain_hold     = 1'b0;
          drain_done     = 1'b1;
          out_of[k]      = 0;
          next_au[k]     = au_start.size();
          break;
        end else if (job_done_valid && stop_hold) begin
          // A stopped job: a timeout within the stop span, then the stream
          // again from its first access unit as a new job
          job_done_ready = 1'b1;
          check(job_done.result.status == JOB_TIMEOUT && job_done.result.errors[ERR_TIMEOUT],
                $sformatf("context %0d stopped at %s: status %s errors %h", c,
                          phase_name[stop_phase], job_done.result.status.name(),
                          job_done.result.errors));
          check(int'(job_done.result.mbs_decoded) + int'(job_done.result.mbs_concealed)
                == recs_of[c] - first_of[k],
                $sformatf("context %0d stopped job counts %0d and %0d macroblocks for %0d records",
                          c, job_done.result.mbs_decoded, job_done.result.mbs_concealed,
                          recs_of[c] - first_of[k]));
          check(!u_dut.u_syn.u_cabad.u_ctxinit.busy_o, $sformatf(
                "[stop_init] context %0d stopped at %s: CABAD context initialization runs at the job result",
                c, phase_name[stop_phase]));
          check(cycles - stop_cycle <= STOP_SPAN, $sformatf(
                "[stop_bound] context %0d stopped at %s: job result %0d cycles after the stop", c,
                phase_name[stop_phase], cycles - stop_cycle));
          begin
            int in_use;
            in_use = 0;
            for (int e = 0; e < SP_ENTRIES; e++) in_use += int'(spt_busy[e]);
            $display("MEASURE stop at %s: job result %0d cycles after the stop, save writes in flight %0d, %0d entries in use",
                     phase_name[stop_phase], cycles - stop_cycle, esv_open, in_use);
            if (stop_test == 7) begin
              check(busy[c], $sformatf("[store_busy] context %0d stopped at %s is not busy at the job result",
                                       c, phase_name[stop_phase]));
              $display("MEASURE stop at %s: front-end write request held, %0d cycles of this job waited for another store",
                       phase_name[stop_phase], table_waits);
            end
          end
          stops_seen++;
          @(negedge clk_i);
          job_done_ready = 1'b0;
          stop_hold      = 1'b0;
          stop_armed     = 0;
          stopped_of[k]  = 1;
          out_of[k]      = 0;
          pic_of[c]      = -1;
          resumed_of[c]  = 0;
          marker_of[c]   = 0;
          release_slots(c);
          break;
        end else if (job_done_valid) begin
          job_done_ready = 1'b1;
          if (stop_armed) begin
            check(0, $sformatf("context %0d: phase %s not reached in its first job", c,
                               phase_name[stop_phase]));
            stop_armed = 0;
            stopped_of[k] = 1;
          end
          check(int'(job_done.result.mbs_decoded) + int'(job_done.result.mbs_concealed)
                == recs_of[c] - first_of[k],
                $sformatf("context %0d job %0d counts %0d and %0d macroblocks for %0d records", c,
                          next_au[k], job_done.result.mbs_decoded, job_done.result.mbs_concealed,
                          recs_of[c] - first_of[k]));
          check(job_done.result.status == JOB_OK,
                $sformatf("context %0d job %0d status %s errors %h", c, next_au[k],
                          job_done.result.status.name(), job_done.result.errors));
          @(negedge clk_i);
          job_done_ready = 1'b0;
          out_of[k] = 0;
          // After a stop only the first access unit is decoded again, since
          // the damaged picture keeps a frame slot that the model does not
          next_au[k] = (stop_test != 0) ? au_start.size() : next_au[k] + 1;
          release_slots(c);
          break;
        end
      end
      if (abandoned) break;
    end
    repeat (500) @(negedge clk_i);
    if (abandon != 0) begin
      int busy_entries;
      busy_entries = 0;
      foreach (spt_busy[e]) busy_entries += int'(spt_busy[e]);
      check(abandoned, "no switch with a held slice end");
      check(busy_entries == 0, $sformatf("%0d slice parameter entries still allocated", busy_entries));
    end
    check(rec_count > 0, "no macroblock records");
    check(violations == 0, $sformatf("%0d accesses outside their windows", violations));
    $display("%0d records, %0d switches, %0d switch markers, %0d entry images compared, at most %0d entries in use",
             rec_count, switches, switch_markers, images_checked, spt_high);
    prof_report();
    if (contexts > SP_ENTRIES && stop_test == 0) begin
      check(images_checked > 0, "no entry image was restored");
    end
    if (drain_test != 0) begin
      int busy_entries;
      busy_entries = 0;
      for (int e = 0; e < SP_ENTRIES; e++) busy_entries += int'(spt_busy[e]);
      check(drain_done, "no drain met a restore");
      check(busy_entries == 0, $sformatf("%0d slice parameter entries still in use", busy_entries));
    end
    if (stop_test != 0) begin
      int busy_entries;
      busy_entries = 0;
      for (int e = 0; e < SP_ENTRIES; e++) busy_entries += int'(spt_busy[e]);
      check(stops_seen == phase_count, $sformatf("%0d of %0d phases stopped", stops_seen,
                                                 phase_count));
      check(busy_entries == 0, $sformatf("%0d slice parameter entries still in use", busy_entries));
      check(esv_open == 0, $sformatf("%0d save writes never answered", esv_open));
    end
    if (stop_test == 7) begin
      $display("MEASURE longest wait of a job for another job's store: %0d cycles",
               table_wait_high);
    end
    if (late_err_test != 0) begin
      check(dropped_answers > 0, "[late_err] no picture-end answer was dropped");
      check(late_errs == dropped_answers, $sformatf(
            "[late_err] %0d late error reports for %0d dropped picture-end answers", late_errs,
            dropped_answers));
      $display("MEASURE late errors: %0d reports for %0d dropped picture-end answers, %0d parked",
               late_errs, dropped_answers, parked_ends);
    end
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG * contexts) begin
      $display("ERROR: watchdog expired in job %0d, %0d records, E %s saves %b restores %b, bsfe %s",
               cur_job, rec_count, u_dut.u_ctl.u_seq.state_q.name(), u_dut.u_ctl.u_seq.save_open_q, u_dut.u_ctl.u_seq.restore_open_q,
               u_dut.u_front.u_bsfe.state_q.name());
      $display("RESULT: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  initial cycles = 0;

  // ==========================================================================
  // Syntax decoder profile
  // ==========================================================================

`define PROF_MBSYN u_dut.u_syn.u_mbsyn
`define PROF_BENCH "estage"
`define PROF_COEF_STALL (u_dut.u_syn.cavlc_wr_valid && !u_dut.u_syn.cavlc_wr_ready)
`define PROF_CABAD u_dut.u_syn.u_cabad
`define PROF_ESTAGE u_dut.u_ctl.u_seq
`define PROF_COEF_WRITE (coef_wr_valid && coef_wr_ready)
`include "tb_mbsyn_prof.svh"

  int trace;
  initial if (!$value$plusargs("trace=%d", trace)) trace = 0;

  int prev_e;
  int prev_m;
  always @(posedge clk_i) begin
    prev_m <= int'(u_dut.u_syn.u_mbsyn.u_seq.state_q);
    if (trace != 0 && rst_ni && u_dut.slice_valid && u_dut.slice_ready) begin
      $display("%0t slice first %0d slot %0d poc %0d, next expected %0d, pic open %0d slot %0d poc %0d",
               $time, u_dut.slice_hdr.first_mb, u_dut.slice_hdr.cur_slot, u_dut.slice_hdr.cur_poc,
               u_dut.u_syn.u_mbsyn.u_seq.u_pos.next_expected_q, u_dut.u_syn.u_mbsyn.u_seq.u_pos.pic_open_q, u_dut.u_syn.u_mbsyn.u_seq.u_pos.pic_slot_q,
               u_dut.u_syn.u_mbsyn.u_seq.u_pos.pic_poc_q);
    end
    if (trace != 0 && rst_ni && u_dut.u_syn.u_mbsyn.u_seq.state_q == u_dut.u_syn.u_mbsyn.u_seq.ST_ERR && prev_m != int'(u_dut.u_syn.u_mbsyn.u_seq.ST_ERR)) begin
      $display("%0t mbsyn error after state %0d at mb %0d, rsp %0d value %0d err %0d, view %h at_end %0d",
               $time, prev_m, u_dut.u_syn.u_mbsyn.u_seq.u_pos.mb_addr_q, u_dut.u_syn.se_rsp_valid, u_dut.u_syn.se_rsp.value,
               u_dut.u_syn.se_rsp.err, u_dut.br_view.bits, u_dut.br_view.at_end);
    end
    if (trace > 1 && rst_ni && (m_req_valid[0] && m_req_ready[0])) begin
      $display("%0t bsfe read addr %h len %0d tag %0d", $time, m_req[0].addr, m_req[0].len, m_req[0].tag);
    end
    if (trace > 1 && rst_ni && (m_rsp_valid[0] && m_rsp_ready[0])) begin
      $display("%0t bsfe beat tag %0d last %0d stop %0d bsfe %s", $time, m_rsp[0].tag, m_rsp[0].last, stop,
               u_dut.u_front.u_bsfe.state_q.name());
    end
    prev_e <= int'(u_dut.u_ctl.u_seq.state_q);
    if (trace != 0 && rst_ni && (int'(u_dut.u_ctl.u_seq.state_q) != prev_e || sp_ack || switched)) begin
      $display("%0t E %s saves %b restores %b sp %0d ack %0d yield %0d bsfe %s mbsyn %s", $time,
               u_dut.u_ctl.u_seq.state_q.name(), u_dut.u_ctl.u_seq.save_open_q, u_dut.u_ctl.u_seq.restore_open_q, sp_valid, sp_ack,
               sp_yield, u_dut.u_front.u_bsfe.state_q.name(), u_dut.u_syn.u_mbsyn.u_seq.state_q.name());
    end
  end

endmodule
