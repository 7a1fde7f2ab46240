// ============================================================================
// tb_mvp_direct.sv : MVP driven from the model's macroblock dumps
// ============================================================================

`timescale 1ns / 1ps

module tb_mvp_direct;
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_dump_pkg::*;

  localparam int unsigned WATCHDOG   = 2_000_000;
  localparam longint      FRAME_BASE = 64'h80_0000;
  localparam int unsigned STRIDE     = 16;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic         syn_valid;
  logic         syn_ready;
  mb_syn_t      syn;
  above_win_t   syn_above;
  slice_hdr_t   syn_hdr;
  logic         pic_start;
  logic         ref_valid;
  ref_entry_t   ref_entry;
  slice_hdr_t   ref_hdr;
  logic         above_start_valid;
  above_start_t above_start;
  logic         above_valid;
  logic         above_ready;
  above_win_t   above_win;
  logic         mb_valid;
  logic         mb_ready;
  mb_rec_t      mb_rec;
  logic         busy;
  logic         work_busy;
  logic         rec_busy;
  logic         col_cut;
  logic         stop;

  logic         hold;
  logic         save_req;
  logic         save_done;
  logic         restore_req;
  logic         restore_done;
  logic         sv_req_valid;
  mem_req_t     sv_req;
  logic         sv_rsp_valid;
  logic         sv_rsp_ready;
  mem_rsp_t     sv_rsp;
  logic         sv_wreq_valid;
  logic         sv_wdat_valid;
  mem_wdat_t    sv_wdat;
  logic         sv_wrsp_valid;
  logic         sv_wrsp_ready;
  mem_wrsp_t    sv_wrsp;

  logic         mv_req_valid;
  logic         mv_req_ready;
  mem_req_t     mv_req;
  logic         mv_rsp_valid;
  logic         mv_rsp_ready;
  mem_rsp_t     mv_rsp;
  logic         mv_wreq_valid;
  logic         mv_wreq_ready;
  mem_req_t     mv_wreq;
  logic         mv_wdat_valid;
  logic         mv_wdat_ready;
  mem_wdat_t    mv_wdat;
  logic         mv_wrsp_valid;
  logic         mv_wrsp_ready;
  mem_wrsp_t    mv_wrsp;

  hv_mvp u_mvp (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .stop_i              (stop),
    .ctx_i               (5'd3),
    .work_base_i         (40'h10_0000),
    .frame_base_i        (40'(FRAME_BASE)),
    .slot_stride_i       (PAGE_W'(STRIDE)),
    .syn_valid_i         (syn_valid),
    .syn_ready_o         (syn_ready),
    .syn_i               (syn),
    .syn_above_i         (syn_above),
    .syn_edge_i          ('0),
    .syn_hdr_i           (syn_hdr),
    .pic_start_i         (pic_start),
    .ref_valid_i         (ref_valid),
    .ref_i               (ref_entry),
    .ref_hdr_i           (ref_hdr),
    .hold_i              (hold),
    .above_start_valid_i (above_start_valid),
    .above_start_i       (above_start),
    .above_valid_o       (above_valid),
    .above_ready_i       (above_ready),
    .above_o             (above_win),
    .mb_valid_o          (mb_valid),
    .mb_ready_i          (mb_ready),
    .mb_o                (mb_rec),
    .save_req_i          (save_req),
    .save_done_o         (save_done),
    .restore_req_i       (restore_req),
    .restore_done_o      (restore_done),
    .resume_tag_valid_i  (1'b0),
    .resume_tag_i        ('0),
    .sv_req_valid_o      (sv_req_valid),
    .sv_req_ready_i      (1'b1),
    .sv_req_o            (sv_req),
    .sv_rsp_valid_i      (sv_rsp_valid),
    .sv_rsp_ready_o      (sv_rsp_ready),
    .sv_rsp_i            (sv_rsp),
    .sv_wreq_valid_o     (sv_wreq_valid),
    .sv_wreq_ready_i     (1'b1),
    .sv_wreq_o           (),
    .sv_wdat_valid_o     (sv_wdat_valid),
    .sv_wdat_ready_i     (1'b1),
    .sv_wdat_o           (sv_wdat),
    .sv_wrsp_valid_i     (sv_wrsp_valid),
    .sv_wrsp_ready_o     (sv_wrsp_ready),
    .sv_wrsp_i           (sv_wrsp),
    .mv_req_valid_o      (mv_req_valid),
    .mv_req_ready_i      (mv_req_ready),
    .mv_req_o            (mv_req),
    .mv_rsp_valid_i      (mv_rsp_valid),
    .mv_rsp_ready_o      (mv_rsp_ready),
    .mv_rsp_i            (mv_rsp),
    .mv_wreq_valid_o     (mv_wreq_valid),
    .mv_wreq_ready_i     (mv_wreq_ready),
    .mv_wreq_o           (mv_wreq),
    .mv_wdat_valid_o     (mv_wdat_valid),
    .mv_wdat_ready_i     (mv_wdat_ready),
    .mv_wdat_o           (mv_wdat),
    .mv_wrsp_valid_i     (mv_wrsp_valid),
    .mv_wrsp_ready_o     (mv_wrsp_ready),
    .mv_wrsp_i           (mv_wrsp),
    .busy_o              (busy),
    .work_busy_o         (work_busy),
    .col_wait_o          (),
    .col_cut_o           (col_cut),
    .rec_busy_o          (rec_busy)
  );

  // ==========================================================================
  // Dumps
  // ==========================================================================

  typedef dump_slice_t slice_t;

  typedef struct {
    int pic;
    int slice;
    int list;
    int idx;
    int slot;
    int poc;
    int long_term;
  } ref_line_t;

  typedef dump_mb_t mbref_t;

  typedef struct {
    int pic;
    int slot;
    int poc;
    int marking;
  } dpb_line_t;

  slice_t    slices[$];
  ref_line_t ref_lines[$];
  dpb_line_t dpb_lines[$];
  int        pic_slot[int];
  mbref_t    mbrefs[int];
  int        width_mbs;
  int        height_mbs;
  string     case_name;

  task automatic fail_load(string what);
    $display("ERROR: %s", what);
    $display("RESULT: 0 passed, 1 failed");
    $finish;
  endtask

  task automatic load_slices();
    int    fd;
    string line;
    string key;
    string st;
    string wp;
    int    pic, sl, first_mb, idr, nri, fnum, w, h, cabac, cidc, qp, cqo, cqo2, t8;
    int    ci, ds, d8, nr0, nr1, dbf, ao, bo, sid, slot, poc;
    fd = $fopen($sformatf("dv/tests/cases/%s.slice.txt", case_name), "r");
    if (fd == 0) fail_load("no slice file");
    while ($fgets(line, fd)) begin
      if (line.len() < 4 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key == "SLICE") begin
        slice_t s;
        s          = parse_slice(line, slices.size());
        width_mbs  = s.width_mbs;
        height_mbs = s.height_mbs;
        slices.push_back(s);
      end else if (key == "REF") begin
        ref_line_t r;
        void'($sscanf(line, "%s %d %d %d %d %d %d %d", key, r.pic, r.slice, r.list, r.idx,
                      r.slot, r.poc, r.long_term));
        ref_lines.push_back(r);
      end else if (key == "DPB") begin
        dpb_line_t d;
        int        frame_num;
        void'($sscanf(line, "%s %d %d %d %d %d", key, d.pic, d.slot, frame_num, d.poc, d.marking));
        dpb_lines.push_back(d);
      end else if (key == "PIC") begin
        int job;
        void'($sscanf(line, "%s %d %d %d", key, pic, job, slot));
        pic_slot[pic] = slot;
      end
    end
    $fclose(fd);
  endtask

  task automatic load_mbs();
    int max_pic;
    if (!read_mbs(case_name, mbrefs, max_pic)) fail_load("no macroblock file");
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int passed;
  int failed;
  int reported;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) $display("ERROR: %s", what);
      reported++;
    end
  endtask

  function automatic mb_class_e class_of(string name);
    mb_class_e mbc;
    mbc = mbc.first();
    forever begin
      if (mbc.name() == name) return mbc;
      if (mbc == mbc.last()) break;
      mbc = mbc.next();
    end
    return MBC_CONCEAL;
  endfunction

  function automatic part_e part_of(string name);
    part_e part;
    part = part.first();
    forever begin
      if (part.name() == name) return part;
      if (part == part.last()) break;
      part = part.next();
    end
    return PART_16X16;
  endfunction

  function automatic sub_part_e sub_of(string name);
    sub_part_e sub;
    sub = sub.first();
    forever begin
      if (sub.name() == name) return sub;
      if (sub == sub.last()) break;
      sub = sub.next();
    end
    return SUB_8X8;
  endfunction

  // Expected copy source of a concealed macroblock: RefPicList0[0] of the
  // slice of the last decoded macroblock of its picture, else the most
  // recently decoded reference picture still in the DPB, else a fill
  int conceal_every;
  int expect_slot[int];
  int last_decoded[int];

  function automatic int recent_ref(int pic);
    int best;
    best = -1;
    for (int p = pic - 1; p >= 0 && best < 0; p--) begin
      foreach (dpb_lines[i]) begin
        if (dpb_lines[i].pic == pic - 1 && dpb_lines[i].marking != 0 && pic_slot.exists(p)
            && dpb_lines[i].slot == pic_slot[p]) begin
          best = dpb_lines[i].slot;
        end
      end
    end
    return best;
  endfunction

  function automatic int conceal_source(int pic);
    int s;
    if (!last_decoded.exists(pic)) return recent_ref(pic);
    s = last_decoded[pic];
    foreach (ref_lines[i]) begin
      if (ref_lines[i].pic == slices[s].pic && ref_lines[i].slice == slices[s].number
          && ref_lines[i].list == 0 && ref_lines[i].idx == 0 && slices[s].hdr.slice_type != SLICE_I) begin
        return ref_lines[i].slot;
      end
    end
    return recent_ref(slices[s].pic);
  endfunction

  task automatic check_rec(mb_rec_t rec);
    mbref_t r;
    int     key;
    int     pic;
    string  where;
    pic   = int'(rec.hdr.sp_tag) < 8 ? tag_pic[rec.hdr.sp_tag] : 0;
    key   = pic * 65536 + int'(rec.hdr.mb_y) * width_mbs + int'(rec.hdr.mb_x);
    where = $sformatf("pic %0d mb %0d", pic, key % 65536);
    if (!mbrefs.exists(key)) begin
      check(0, $sformatf("%s: no model record", where));
      return;
    end
    r = mbrefs[key];
    if (forced.exists(key)) begin
      check(rec.mbc == MBC_CONCEAL, $sformatf("%s: class %s, concealed expected", where,
                                              rec.mbc.name()));
      if (expect_slot[key] < 0) begin
        check(rec.conceal_fill, $sformatf("%s: no reference, fill expected", where));
      end else begin
        check(!rec.conceal_fill && int'(rec.ref_slot[0][0]) == expect_slot[key],
              $sformatf("%s: copy from slot %0d fill %0d, expected slot %0d", where,
                        rec.ref_slot[0][0], rec.conceal_fill, expect_slot[key]));
      end
      return;
    end
    // With forced concealment the neighbours differ from the model's decode
    if (conceal_every > 0) begin
      return;
    end
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < 4; k++) begin
        check(int'(rec.pred_flag[l][k]) == r.pf[l][k],
              $sformatf("%s %s: pred flag list %0d 8x8 %0d is %0d, model %0d", where, r.mbc, l,
                        k, rec.pred_flag[l][k], r.pf[l][k]));
        if (r.pf[l][k] != 0) begin
          check(int'(rec.ref_idx[l][k]) == r.ri[l][k] && int'(rec.ref_slot[l][k]) == r.rs[l][k],
                $sformatf("%s %s: list %0d 8x8 %0d ref %0d slot %0d, model %0d slot %0d", where,
                          r.mbc, l, k, rec.ref_idx[l][k], rec.ref_slot[l][k], r.ri[l][k],
                          r.rs[l][k]));
        end
      end
      for (int b = 0; b < 16; b++) begin
        int x;
        int y;
        x = r.pf[l][b / 4] != 0 ? int'(rec.mv[l][b].x) : 0;
        y = r.pf[l][b / 4] != 0 ? int'(rec.mv[l][b].y) : 0;
        if (x != r.mvx[l][b] || y != r.mvy[l][b]) begin
          check(0, $sformatf("%s %s: list %0d mv %0d is (%0d, %0d), model (%0d, %0d)", where,
                             r.mbc, l, b, x, y, r.mvx[l][b], r.mvy[l][b]));
          break;
        end
      end
    end
    for (int k = 0; k < 4; k++) begin
      check(int'(rec.impl_w1[k]) == r.impl[k],
            $sformatf("%s %s: implicit w1 of 8x8 %0d is %0d, model %0d", where, r.mbc, k,
                      rec.impl_w1[k], r.impl[k]));
    end
    check(int'(rec.dbf.filter_left) == r.dbf[0] && int'(rec.dbf.filter_top) == r.dbf[1]
          && int'(rec.dbf.filter_inner) == r.dbf[2],
          $sformatf("%s: filter flags %0d %0d %0d, model %0d %0d %0d", where,
                    rec.dbf.filter_left, rec.dbf.filter_top, rec.dbf.filter_inner, r.dbf[0],
                    r.dbf[1], r.dbf[2]));
    for (int e = 0; e < 4; e++) begin
      for (int s = 0; s < 4; s++) begin
        if (int'(rec.dbf.bs_v[e][s]) != r.bs_v[4 * e + s]
            || int'(rec.dbf.bs_h[e][s]) != r.bs_h[4 * e + s]) begin
          check(0, $sformatf("%s %s: bs edge %0d seg %0d is v%0d h%0d, model v%0d h%0d", where,
                             r.mbc, e, s, rec.dbf.bs_v[e][s], rec.dbf.bs_h[e][s],
                             r.bs_v[4 * e + s], r.bs_h[4 * e + s]));
          e = 4;
          break;
        end
      end
    end
    if (r.mbc == "MBC_B" || r.mbc == "MBC_B_SKIP") b_count++;
    if (r.direct16 != 0 || r.direct8 != 0 || r.mbc == "MBC_B_SKIP") direct_count++;
  endtask

  // ==========================================================================
  // Records out
  // ==========================================================================

  // With +overlap=1 the next slice of a picture starts while the MVP still
  // holds the last macroblock of the slice before, and R holds back the
  // record before it. R lets it go, so that the MVP takes the write of the
  // last macroblock's above record, in the cycle in which the above row
  // could read the above-left record of the next slice's first macroblock,
  // which lies in the same column. A hold that meets no such cycle ends
  // after HOLD_MAX cycles.
  localparam int unsigned HOLD_MAX = 400;

  logic mb_ready_rand;
  logic read_ready;
  logic meet;
  int   overlap;
  bit   r_hold;
  int   hold_addr;
  int   last_addr;
  int   hold_cycles;
  int   meets;
  int   hold_ends;

  always_comb begin
    read_ready = u_mvp.u_mem.ring_ok && !u_mvp.u_mem.fwd_hit && !u_mvp.u_mem.keep_hit
              && !u_mvp.u_mem.req_valid_q && !u_mvp.u_mem.ce_issue
              && (u_mvp.u_mem.rd_next_q >= 0)
              && (u_mvp.u_mem.rd_next_q < $signed({2'b00, u_mvp.u_mem.issued}));
    for (int p = 0; p < 4; p++) begin
      if (u_mvp.u_mem.pend_valid[p] && u_mvp.u_mem.pend_x[p] == u_mvp.u_mem.rd_x_q) begin
        read_ready = 1'b0;
      end
    end
  end

  assign meet = r_hold && u_mvp.state_q == u_mvp.MS_OUT && int'(u_mvp.mb_addr_q) == last_addr
             && u_mvp.syn_q.hdr.mb_x == u_mvp.u_mem.rd_x_q && read_ready;

  assign mb_ready = !r_hold ? mb_ready_rand
                  : meet || hold_cycles >= int'(HOLD_MAX)
                    || !(mb_valid && int'(mb_rec.hdr.mb_y) * width_mbs + int'(mb_rec.hdr.mb_x) == hold_addr);

  always_ff @(posedge clk_i) begin
    if (r_hold) begin
      if (u_mvp.state_q == u_mvp.MS_OUT && int'(u_mvp.mb_addr_q) == last_addr) begin
        hold_cycles <= hold_cycles + 1;
      end
      if (meet) meets <= meets + 1;
      if (meet || hold_cycles >= int'(HOLD_MAX)) begin
        r_hold <= 1'b0;
        if (!meet) hold_ends <= hold_ends + 1;
      end
    end
  end

  // A read of a column in the cycle in which the write of that column is
  // taken, and at the port a read and a write of one above-row address that
  // are out at once
  always_ff @(posedge clk_i) begin
    if (rst_ni && u_mvp.u_mem.aw_valid_i && u_mvp.u_mem.aw_ready_o && u_mvp.u_mem.rd_fire
        && u_mvp.u_mem.aw_x_i == u_mvp.u_mem.rd_x_q) begin
      check(0, $sformatf("above read of column %0d fired in the cycle its write was taken",
                         u_mvp.u_mem.rd_x_q));
    end
    if (rst_ni && mv_req_valid && mv_req_ready && mv_req.win == WIN_WORK) begin
      foreach (wr_open[i]) begin
        if (wr_open[i] == mv_req.addr) begin
          check(0, $sformatf("above read of %h issued before the response of its write",
                             mv_req.addr));
        end
      end
    end
    if (rst_ni && mv_wreq_valid && mv_wreq_ready && mv_wreq.win == WIN_WORK) begin
      bit open;
      open = mv_req_valid && mv_req.addr == mv_wreq.addr;
      foreach (rd_queue[i]) begin
        if (rd_queue[i].addr == mv_wreq.addr) open = 1'b1;
      end
      check(!open, $sformatf("above write of %h issued while a read of it is out", mv_wreq.addr));
    end
  end

  int tag_pic [8];
  int rec_count;
  int b_count;
  int direct_count;
  bit forced [int];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mb_ready_rand <= 1'b0;
    end else begin
      mb_ready_rand <= ($urandom_range(99) < 70);
      if (mb_valid && mb_ready && mb_rec.hdr.kind == REC_MB) begin
        rec_count <= rec_count + 1;
        if (stop) begin
          check_legal(mb_rec);
          check_stopped(mb_rec);
        end else begin
          check_rec(mb_rec);
        end
      end
    end
  end

  // Records that leave under a stop may lack their co-located motion, so
  // they are checked only for what R needs: a prediction in every 8x8
  // block and a reference index of the slice's lists with its slot
  int stop_slice;
  int stop_records;

  function automatic int list_slot(int s, int list, int idx);
    foreach (ref_lines[i]) begin
      if (ref_lines[i].pic == slices[s].pic && ref_lines[i].slice == slices[s].number
          && ref_lines[i].list == list && ref_lines[i].idx == idx) begin
        return ref_lines[i].slot;
      end
    end
    return -1;
  endfunction

  task automatic check_legal(mb_rec_t rec);
    string where;
    bit    inter;
    where = $sformatf("pic %0d mb %0d under the stop", slices[stop_slice].pic,
                      int'(rec.hdr.mb_y) * width_mbs + int'(rec.hdr.mb_x));
    inter = rec.mbc inside {MBC_P, MBC_P_SKIP, MBC_B, MBC_B_SKIP};
    stop_records++;
    if (!inter) return;
    for (int k = 0; k < 4; k++) begin
      check(rec.pred_flag[0][k] || rec.pred_flag[1][k],
            $sformatf("%s %s: 8x8 %0d predicts from no list", where, rec.mbc.name(), k));
      for (int l = 0; l < 2; l++) begin
        int slot;
        if (!rec.pred_flag[l][k]) continue;
        slot = list_slot(stop_slice, l, int'(rec.ref_idx[l][k]));
        check(slot >= 0 && int'(rec.ref_slot[l][k]) == slot,
              $sformatf("%s %s: list %0d 8x8 %0d ref %0d slot %0d, list slot %0d", where,
                        rec.mbc.name(), l, k, rec.ref_idx[l][k], rec.ref_slot[l][k], slot));
      end
    end
  endtask

  // Up to the first macroblock that a stop cuts short, the records under the
  // stop are the model's. A cut macroblock leaves concealed while the MVP
  // reports it to the front end, and the records after it are checked only
  // for what R needs, because their neighbours differ from the model's.
  bit stop_exact;
  int stop_cuts;

  task automatic check_stopped(mb_rec_t rec);
    int key;
    key = tag_pic[rec.hdr.sp_tag] * 65536 + int'(rec.hdr.mb_y) * width_mbs + int'(rec.hdr.mb_x);
    if (!stop_exact || forced.exists(key)) return;
    if (rec.mbc == MBC_CONCEAL) begin
      stop_cuts++;
      stop_exact = 1'b0;
      check(col_cut, $sformatf("pic %0d mb %0d: cut short by the stop without the damage report",
                                key / 65536, key % 65536));
    end else begin
      check_rec(rec);
    end
  endtask

  // ==========================================================================
  // DRAM model: random latency and backpressure
  // ==========================================================================

  logic [AXI_DATA_W-1:0] dram [longint];
  mem_req_t              rd_queue[$];
  int                    rd_due[$];
  int                    rd_taken[$];
  int                    rd_beat;
  int                    rd_wait;
  mem_req_t              wr_queue[$];
  logic [AXI_ADDR_W-1:0] wr_open[$];
  int                    wr_beat;
  mem_wrsp_t             wrsp_queue[$];
  int                    wrsp_wait;

  function automatic logic [AXI_DATA_W-1:0] dram_read(longint addr);
    if (dram.exists(addr)) return dram[addr];
    return '0;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mv_rsp_valid  <= 1'b0;
      mv_wrsp_valid <= 1'b0;
      rd_beat       <= 0;
      wr_beat       <= 0;
      rd_wait       <= 0;
      wrsp_wait     <= 0;
    end else begin
      mv_req_ready  <= ($urandom_range(99) < 60);
      mv_wreq_ready <= ($urandom_range(99) < 60);
      mv_wdat_ready <= ($urandom_range(99) < 70);

      // Reads return in request order, so a late read holds back those behind it
      if (mv_req_valid && mv_req_ready) begin
        rd_queue.push_back(mv_req);
        rd_due.push_back(cycles + (!late_on ? 0 : mv_req.win == WIN_FRAME ? late_col : late_above));
        rd_taken.push_back(cycles);
      end
      if (mv_wreq_valid && mv_wreq_ready) begin
        wr_queue.push_back(mv_wreq);
        wr_open.push_back(mv_wreq.addr);
      end

      if (mv_wdat_valid && mv_wdat_ready) begin
        mem_req_t w;
        w = wr_queue[0];
        dram[longint'(w.addr) + 16 * wr_beat] = mv_wdat.data;
        if (mv_wdat.last) begin
          mem_wrsp_t rsp;
          rsp.tag = w.tag;
          rsp.err = 1'b0;
          wrsp_queue.push_back(rsp);
          void'(wr_queue.pop_front());
          wr_beat <= 0;
        end else begin
          wr_beat <= wr_beat + 1;
        end
      end

      if (mv_wrsp_valid && mv_wrsp_ready) begin
        mv_wrsp_valid <= 1'b0;
        void'(wr_open.pop_front());
      end else if (!mv_wrsp_valid && wrsp_queue.size() != 0) begin
        if (wrsp_wait == 0) begin
          mv_wrsp_valid <= 1'b1;
          mv_wrsp       <= wrsp_queue.pop_front();
          wrsp_wait     <= $urandom_range(30);
        end else begin
          wrsp_wait <= wrsp_wait - 1;
        end
      end

      if (mv_rsp_valid && mv_rsp_ready) begin
        mv_rsp_valid <= 1'b0;
        if (rd_beat == int'(rd_queue[0].len)) begin
          void'(rd_queue.pop_front());
          void'(rd_due.pop_front());
          void'(rd_taken.pop_front());
          rd_beat <= 0;
          rd_wait <= $urandom_range(40);
        end else begin
          rd_beat <= rd_beat + 1;
        end
      end else if (!mv_rsp_valid && rd_queue.size() != 0 && cycles >= rd_due[0]) begin
        if (rd_wait == 0) begin
          mv_rsp_valid <= 1'b1;
          mv_rsp.data  <= dram_read(longint'(rd_queue[0].addr) + 16 * rd_beat);
          mv_rsp.tag   <= rd_queue[0].tag;
          mv_rsp.last  <= (rd_beat == int'(rd_queue[0].len));
          mv_rsp.err   <= 1'b0;
        end else begin
          rd_wait <= rd_wait - 1;
        end
      end
    end
  end

  // ==========================================================================
  // Save area of the context
  // ==========================================================================

  logic [AXI_DATA_W-1:0] save_mem [64];
  int                    sv_rd_left;
  int                    sv_rd_beat;
  int                    sv_wr_beat;
  bit                    sv_wrsp_due;

  assign sv_rsp_valid  = (sv_rd_left > 0);
  assign sv_rsp.data   = save_mem[sv_rd_beat];
  assign sv_rsp.tag    = '0;
  assign sv_rsp.last   = (sv_rd_left == 1);
  assign sv_rsp.err    = 1'b0;
  assign sv_wrsp_valid = sv_wrsp_due;
  assign sv_wrsp       = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sv_rd_left  <= 0;
      sv_rd_beat  <= 0;
      sv_wr_beat  <= 0;
      sv_wrsp_due <= 0;
    end else begin
      if (sv_req_valid) begin
        sv_rd_left <= int'(sv_req.len) + 1;
        sv_rd_beat <= 0;
      end else if (sv_rsp_valid && sv_rsp_ready) begin
        sv_rd_left <= sv_rd_left - 1;
        sv_rd_beat <= sv_rd_beat + 1;
      end
      if (sv_wreq_valid) sv_wr_beat <= 0;
      if (sv_wdat_valid) begin
        save_mem[sv_wr_beat] <= sv_wdat.data;
        sv_wr_beat           <= sv_wr_beat + 1;
        if (sv_wdat.last) sv_wrsp_due <= 1;
      end
      if (sv_wrsp_valid && sv_wrsp_ready) sv_wrsp_due <= 0;
    end
  end

  // ==========================================================================
  // Stimulus: references, the above window, then the record
  // ==========================================================================

  task automatic send_refs(int s);
    int recent;
    recent = recent_ref(slices[s].pic);
    @(negedge clk_i);
    ref_hdr          = slices[s].hdr;
    ref_valid        = 1'b1;
    ref_entry        = '0;
    ref_entry.recent = 1'b1;
    ref_entry.valid  = (recent >= 0);
    ref_entry.slot   = SLOT_W'(recent);
    @(negedge clk_i);
    ref_valid = 1'b0;
    foreach (ref_lines[i]) begin
      if (ref_lines[i].pic == slices[s].pic && ref_lines[i].slice == slices[s].number) begin
        @(negedge clk_i);
        ref_valid           = 1'b1;
        ref_entry           = '0;
        ref_entry.list      = ref_lines[i].list[0];
        ref_entry.idx       = REFIDX_W'(ref_lines[i].idx);
        ref_entry.valid     = (ref_lines[i].slot >= 0);
        ref_entry.long_term = ref_lines[i].long_term[0];
        ref_entry.slot      = SLOT_W'(ref_lines[i].slot);
        ref_entry.poc       = POC_W'(ref_lines[i].poc);
        @(negedge clk_i);
        ref_valid = 1'b0;
      end
    end
  endtask

  function automatic mb_syn_t make_syn(mbref_t r, int s, bit force_conceal);
    mb_syn_t rec;
    rec                    = '0;
    rec.hdr.kind           = REC_MB;
    rec.hdr.ctx            = 5'd3;
    rec.hdr.sp_tag         = slices[s].hdr.sp_tag;
    rec.hdr.mb_x           = MBX_W'(r.addr % width_mbs);
    rec.hdr.mb_y           = MBY_W'(r.addr / width_mbs);
    rec.hdr.first_in_slice = (r.addr == int'(slices[s].hdr.first_mb));
    rec.hdr.first_in_pic   = (r.addr == 0);
    rec.slice_id           = 8'(r.slice);
    if (force_conceal) begin
      rec.mbc = MBC_CONCEAL;
      return rec;
    end
    rec.mbc      = class_of(r.mbc);
    rec.part     = part_of(r.part);
    for (int k = 0; k < 4; k++) rec.sub_part[k] = sub_of(r.sub[k]);
    rec.t8x8     = r.t8x8[0];
    rec.cbf      = cbf_t'(r.cbf);
    rec.nz_luma  = 16'(r.cbf);
    rec.direct16 = r.direct16[0];
    rec.direct8  = 4'(r.direct8);
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < 4; k++) begin
        // Syntax gives no flags or indices for direct 8x8 blocks
        if (r.direct16 == 0 && r.direct8[k] == 0 && r.mbc != "MBC_B_SKIP") begin
          rec.pred_flag[l][k] = r.pf[l][k][0];
          rec.ref_idx[l][k]   = REFIDX_W'(r.ri[l][k]);
        end
      end
      for (int b = 0; b < 16; b++) begin
        rec.mvd[l][b].x = MV_W'(r.mvdx[l][b]);
        rec.mvd[l][b].y = MV_W'(r.mvdy[l][b]);
      end
    end
    return rec;
  endfunction

  // The window taker runs up to ahead macroblocks in front of the records,
  // as the syntax decoder does
  int         ahead;
  above_win_t windows[$];

  bit cut;

  task automatic run_slice(int s, int next_first);
    int last;
    int addrs[$];
    last = (next_first > 0) ? next_first : width_mbs * height_mbs;
    for (int addr = int'(slices[s].hdr.first_mb); addr < last; addr++) begin
      if (mbrefs.exists(slices[s].pic * 65536 + addr)) addrs.push_back(addr);
    end
    windows.delete();
    if (overlap > 0 && next_first % width_mbs != 0 && next_first > width_mbs
        && addrs.size() >= 2) begin
      hold_addr   = addrs[addrs.size() - 2];
      last_addr   = addrs[addrs.size() - 1];
      hold_cycles = 0;
      r_hold      = 1'b1;
    end
    @(negedge clk_i);
    above_start_valid       = 1'b1;
    above_start.mb_x        = MBX_W'(int'(slices[s].hdr.first_mb) % width_mbs);
    above_start.mb_y        = MBY_W'(int'(slices[s].hdr.first_mb) / width_mbs);
    above_start.width_mbs   = (MBX_W+1)'(width_mbs);
    @(negedge clk_i);
    above_start_valid = 1'b0;
    fork
      begin
        foreach (addrs[i]) begin
          while ((windows.size() >= ahead || !above_valid) && !cut) @(negedge clk_i);
          if (cut) break;
          above_ready = 1'b1;
          windows.push_back(above_win);
          @(negedge clk_i);
          above_ready = 1'b0;
          repeat ($urandom_range(8)) @(negedge clk_i);
        end
      end
      begin
        foreach (addrs[i]) begin
          int     key;
          bit     force_conceal;
          mbref_t r;
          key = slices[s].pic * 65536 + addrs[i];
          r   = mbrefs[key];
          force_conceal = conceal_every > 0 && (addrs[i] % conceal_every) == conceal_every - 1
                       || r.mbc == "MBC_CONCEAL";
          if (force_conceal) begin
            forced[key]      = 1;
            expect_slot[key] = conceal_source(slices[s].pic);
          end else begin
            last_decoded[slices[s].pic] = s;
          end
          while (windows.size() == 0) @(negedge clk_i);
          repeat ($urandom_range(3)) @(negedge clk_i);
          syn_above = windows.pop_front();
          syn       = make_syn(r, s, force_conceal);
          syn_hdr   = slices[s].hdr;
          syn_valid = 1'b1;
          @(posedge clk_i);
          while (!syn_ready) @(posedge clk_i);
          @(negedge clk_i);
          syn_valid = 1'b0;
          mb_count++;
          if (slices[s].pic == stop_pic && addrs[i] >= stop_mb && !stopped) begin
            stop_slice = s;
            try_stop(addrs[i]);
            if (stopped) break;
          end
        end
        cut = 1'b1;
      end
    join
    cut = 1'b0;
  endtask

  // ==========================================================================
  // Budget stop
  // ==========================================================================

  // With +stop_pic=P the stop comes in picture P, at the first macroblock
  // from +stop_mb on that waits +stop_wait cycles (100 unless given) for its
  // co-located motion. From the start of that picture to the end of the
  // stop, reads of the frame window are answered +late_col cycles late and
  // above-row reads +late_above cycles late.
  localparam int unsigned STOP_CYCLES = 64;

  int stop_wait;

  int stop_pic;
  int stop_mb;
  int stop_above;
  int late_col;
  int late_above;
  bit late_on;
  bit stopped;
  int stop_count;
  int col_missing;
  bit col_waiting;

  // Direct macroblocks that leave their co-located wait without the data,
  // and the entry of another macroblock taken as a macroblock's own
  always_ff @(posedge clk_i) begin
    if (rst_ni && u_mvp.u_direct.phase_q == u_mvp.u_direct.DP_WAIT
        && u_mvp.u_direct.cl_state_i == hv_mvp_pkg::CE_READY
        && u_mvp.u_direct.cl_mb_o != u_mvp.u_direct.mb_i) begin
      check(0, $sformatf("macroblock %0d took the co-located entry of macroblock %0d%s",
                         u_mvp.u_direct.mb_i, u_mvp.u_direct.cl_mb_o, stop ? " under the stop" : ""));
    end
    col_waiting <= rst_ni && u_mvp.u_direct.phase_q == u_mvp.u_direct.DP_WAIT
                && u_mvp.u_direct.cl_state_i != hv_mvp_pkg::CE_READY;
    if (col_waiting && u_mvp.u_direct.phase_q != u_mvp.u_direct.DP_WAIT && stop) begin
      col_missing <= col_missing + 1;
    end
  end

  // With +stop_above=1 the stop comes instead while the window of the next
  // macroblock is not ready and the memory holds the co-located read back
  // behind an above-row read taken stop_wait cycles before
  function automatic bit above_late();
    return !above_valid && rd_queue.size() != 0 && rd_queue[0].win == WIN_WORK
        && cycles - rd_taken[0] >= stop_wait;
  endfunction

  task automatic try_stop(int addr);
    int held;
    held = 0;
    while (u_mvp.state_q != u_mvp.MS_IDLE) begin
      held = (u_mvp.u_direct.phase_q == u_mvp.u_direct.DP_WAIT) ? held + 1 : 0;
      if (stop_above == 0 ? held >= stop_wait : held >= 10 && above_late()) begin
        apply_stop(addr);
        return;
      end
      @(negedge clk_i);
    end
  endtask

  // The stop stays up until the job result, which waits for the last
  // record, as E holds it. The MVP's count leaves out the cycles in which
  // R holds a record back.
  task automatic apply_stop(int addr);
    int mvp_cycles;
    int all_cycles;
    int grant_cycles;
    $display("stop in pic %0d at mb %0d, next window %0s, %0d above reads open",
             slices[stop_slice].pic, addr, above_valid ? "ready" : "not ready",
             u_mvp.u_mem.rd_inflight_q);
    stop       = 1'b1;
    stopped    = 1'b1;
    stop_exact = 1'b1;
    stop_count++;
    mvp_cycles = 0;
    all_cycles = 0;
    while (rec_busy && all_cycles < 20_000) begin
      if (!(mb_valid && !mb_ready)) mvp_cycles++;
      all_cycles++;
      @(negedge clk_i);
    end
    $display("MEASURE stop to last record: %0d cycles, %0d of them the MVP's", all_cycles,
             mvp_cycles);
    check(mvp_cycles <= STOP_CYCLES, $sformatf("last record %0d MVP cycles after the stop, bound %0d",
                                               mvp_cycles, STOP_CYCLES));
    repeat (4) @(negedge clk_i);
    stop    = 1'b0;
    late_on = 1'b0;
    grant_cycles = 0;
    while (work_busy) begin
      grant_cycles++;
      @(negedge clk_i);
    end
    $display("MEASURE grant wait after the job result: %0d cycles", grant_cycles);
  endtask

  // With +switch=N the context is saved and restored before every Nth
  // macroblock of a slice, after the window of that macroblock was taken,
  // as the syntax decoder takes it before it meets the switch point. With
  // +untaken=P, P percent of the switches come before the window is taken,
  // as when the window is not ready in the cycle the decoder meets the point.
  int switch_every;
  int untaken;
  int early;
  int switch_count;

  task automatic start_above(int addr);
    @(negedge clk_i);
    above_start_valid     = 1'b1;
    above_start.mb_x      = MBX_W'(addr % width_mbs);
    above_start.mb_y      = MBY_W'(addr / width_mbs);
    above_start.width_mbs = (MBX_W+1)'(width_mbs);
    @(negedge clk_i);
    above_start_valid = 1'b0;
  endtask

  task automatic take_window(output above_win_t win);
    while (!above_valid) @(negedge clk_i);
    above_ready = 1'b1;
    win         = above_win;
    @(negedge clk_i);
    above_ready = 1'b0;
  endtask

  // List 0 bottom edge of a neighbour in the window against the model's
  // record of that macroblock: availability, slice, class, flags, indices
  // and the vectors of its bottom row
  int window_checks;

  task automatic check_edge(string what, mvp_edge_t edge_rec, int pic, int addr, int slice);
    mbref_t r;
    bit     inter;
    bit     avail;
    int     key;
    key = pic * 65536 + addr;
    if (!mbrefs.exists(key)) return;
    r     = mbrefs[key];
    if (r.slice != slice) return;
    avail = (r.mbc != "MBC_CONCEAL");
    inter = avail && !is_intra(class_of(r.mbc));
    window_checks++;
    check(edge_rec.avail == avail && int'(edge_rec.slice_id) == r.slice
          && edge_rec.intra == (avail && is_intra(class_of(r.mbc))),
          $sformatf("pic %0d %s mb %0d: avail %0d slice %0d intra %0d, model %s slice %0d", pic,
                    what, addr, edge_rec.avail, edge_rec.slice_id, edge_rec.intra, r.mbc,
                    r.slice));
    for (int i = 0; i < 2; i++) begin
      bit pred;
      pred = inter && r.pf[0][2 + i] != 0;
      check(edge_rec.pred[i] == pred && (!pred || int'(edge_rec.ref_idx[i]) == r.ri[0][2 + i]),
            $sformatf("pic %0d %s mb %0d: 8x8 %0d pred %0d ref %0d, model %0d ref %0d", pic, what,
                      addr, 2 + i, edge_rec.pred[i], edge_rec.ref_idx[i], pred, r.ri[0][2 + i]));
    end
    for (int i = 0; i < 4; i++) begin
      int b;
      b = int'(blk_idx(2'(i), 2'd3));
      if (inter && r.pf[0][b / 4] != 0) begin
        check(int'(edge_rec.mv[i].x) == r.mvx[0][b] && int'(edge_rec.mv[i].y) == r.mvy[0][b],
              $sformatf("pic %0d %s mb %0d: bottom mv %0d is (%0d, %0d), model (%0d, %0d)", pic,
                        what, addr, i, int'(edge_rec.mv[i].x), int'(edge_rec.mv[i].y), r.mvx[0][b],
                        r.mvy[0][b]));
      end
    end
  endtask

  // A neighbour of another slice is not available to the macroblock, and
  // when a slice starts inside a row its above-left column may already hold
  // the record of the macroblock on its left, so such neighbours and
  // concealed macroblocks are not checked
  task automatic check_window(above_win_t win, int s, int addr);
    int pic;
    int x;
    int slice;
    pic = slices[s].pic;
    x   = addr % width_mbs;
    if (conceal_every > 0 || addr < width_mbs) return;
    if (mbrefs[pic * 65536 + addr].mbc == "MBC_CONCEAL") return;
    slice = mbrefs[pic * 65536 + addr].slice;
    check(win.b_valid && win.d_valid == (x > 0) && win.c_valid == (x + 1 < width_mbs),
          $sformatf("pic %0d mb %0d: window valid d %0d b %0d c %0d", pic, addr, win.d_valid,
                    win.b_valid, win.c_valid));
    check_edge("above", win.b.mvp, pic, addr - width_mbs, slice);
    if (x > 0) check_edge("above-left", win.d.mvp, pic, addr - width_mbs - 1, slice);
    if (x + 1 < width_mbs) check_edge("above-right", win.c.mvp, pic, addr - width_mbs + 1, slice);
  endtask

  // E restores the syntax decoder before the MVP, so the stream restarts
  // while the MVP's own restore is still to come. E leaves E_RESTORE at the
  // earliest on the edge that ends the MVP's restore, so the request and
  // the hold stay up through the cycle of restore_done.
  task automatic switch_out_and_in(int resume_addr);
    save_req = 1'b1;
    while (!save_done) @(negedge clk_i);
    save_req = 1'b0;
    repeat ($urandom_range(20)) @(negedge clk_i);
    hold = 1'b1;
    start_above(resume_addr);
    repeat ($urandom_range(200)) @(negedge clk_i);
    restore_req = 1'b1;
    while (!restore_done) @(negedge clk_i);
    @(negedge clk_i);
    restore_req = 1'b0;
    repeat ($urandom_range(20)) @(negedge clk_i);
    hold = 1'b0;
    switch_count++;
  endtask

  task automatic run_slice_switched(int s, int next_first);
    int last;
    int addrs[$];
    last = (next_first > 0) ? next_first : width_mbs * height_mbs;
    for (int addr = int'(slices[s].hdr.first_mb); addr < last; addr++) begin
      if (mbrefs.exists(slices[s].pic * 65536 + addr)) addrs.push_back(addr);
    end
    start_above(int'(slices[s].hdr.first_mb));
    foreach (addrs[i]) begin
      int         key;
      bit         force_conceal;
      mbref_t     r;
      above_win_t win;
      key = slices[s].pic * 65536 + addrs[i];
      r   = mbrefs[key];
      force_conceal = conceal_every > 0 && (addrs[i] % conceal_every) == conceal_every - 1
                   || r.mbc == "MBC_CONCEAL";
      if (force_conceal) begin
        forced[key]      = 1;
        expect_slot[key] = conceal_source(slices[s].pic);
      end else begin
        last_decoded[slices[s].pic] = s;
      end
      if (i > 0 && i % switch_every == 0 && untaken > 0 && $urandom_range(99) < untaken) begin
        switch_out_and_in(addrs[i]);
        take_window(win);
      end else begin
        take_window(win);
        if (i > 0 && i % switch_every == 0) begin
          // The window taken is dropped and the stream restarts at the same macroblock
          repeat ($urandom_range(40)) @(negedge clk_i);
          switch_out_and_in(addrs[i]);
          take_window(win);
        end
      end
      check_window(win, s, addrs[i]);
      repeat ($urandom_range(3)) @(negedge clk_i);
      syn_above = win;
      syn       = make_syn(r, s, force_conceal);
      syn_hdr   = slices[s].hdr;
      syn_valid = 1'b1;
      @(posedge clk_i);
      while (!syn_ready) @(posedge clk_i);
      @(negedge clk_i);
      syn_valid = 1'b0;
      mb_count++;
      if (slices[s].pic == stop_pic && addrs[i] >= stop_mb && !stopped) begin
        stop_slice = s;
        try_stop(addrs[i]);
        if (stopped) break;
      end
    end
  endtask

  int mb_count;
  int cycles;
  int col_cycles;
  int col_waits;

  // Cycles a macroblock waits for its co-located motion
  always_ff @(posedge clk_i) begin
    if (rst_ni && (u_mvp.u_direct.phase_q == u_mvp.u_direct.DP_ADDR
                   || u_mvp.u_direct.phase_q == u_mvp.u_direct.DP_WAIT)) begin
      col_cycles <= col_cycles + 1;
      if (u_mvp.u_direct.phase_q == u_mvp.u_direct.DP_ADDR) col_waits <= col_waits + 1;
    end
  end

  initial begin
    int n_slices;
    int seed;
    if (!$value$plusargs("case=%s", case_name)) case_name = "b_spatial";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("conceal=%d", conceal_every)) conceal_every = 0;
    if (!$value$plusargs("ahead=%d", ahead)) ahead = 2;
    if (!$value$plusargs("switch=%d", switch_every)) switch_every = 0;
    if (!$value$plusargs("untaken=%d", untaken)) untaken = 0;
    if (!$value$plusargs("early=%d", early)) early = 0;
    if (!$value$plusargs("stop_pic=%d", stop_pic)) stop_pic = -1;
    if (!$value$plusargs("stop_mb=%d", stop_mb)) stop_mb = 0;
    if (!$value$plusargs("stop_above=%d", stop_above)) stop_above = 0;
    if (!$value$plusargs("late_col=%d", late_col)) late_col = 0;
    if (!$value$plusargs("late_above=%d", late_above)) late_above = 0;
    if (!$value$plusargs("stop_wait=%d", stop_wait)) stop_wait = 100;
    if (!$value$plusargs("overlap=%d", overlap)) overlap = 0;
    r_hold = 1'b0; meets = 0; hold_ends = 0; hold_cycles = 0;
    stop_exact = 1'b0; stop_cuts = 0;
    void'($urandom(seed));
    load_slices();
    load_mbs();
    passed = 0; failed = 0; reported = 0;
    rec_count = 0; mb_count = 0; b_count = 0; direct_count = 0;
    col_cycles = 0; col_waits = 0; switch_count = 0; window_checks = 0;
    hold = 1'b0; save_req = 1'b0; restore_req = 1'b0;
    syn_valid = 1'b0; syn = '0; syn_above = '0; syn_hdr = '0; pic_start = 1'b0;
    ref_valid = 1'b0; ref_entry = '0; ref_hdr = '0; above_start_valid = 1'b0; above_start = '0;
    above_ready = 1'b0;
    stop = 1'b0; stopped = 1'b0; late_on = 1'b0; stop_count = 0; stop_records = 0;
    col_missing = 0; stop_slice = 0; cut = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;

    n_slices = slices.size();
    for (int s = 0; s < n_slices; s++) begin
      int next_first;
      if (!mbrefs.exists(slices[s].pic * 65536 + int'(slices[s].hdr.first_mb))) break;
      if (stopped && slices[s].pic == stop_pic) continue;
      next_first = (s + 1 < n_slices && slices[s + 1].pic == slices[s].pic)
                 ? int'(slices[s + 1].hdr.first_mb) : 0;
      tag_pic[slices[s].hdr.sp_tag] = slices[s].pic;
      // Records of the previous slice leave before its tag is reused
      if (overlap == 0 || s == 0 || slices[s - 1].pic != slices[s].pic) begin
        while (busy || mb_valid) @(negedge clk_i);
      end
      if (slices[s].pic == stop_pic) late_on = 1'b1;
      // With early set, the lists of the next slice follow those of this
      // slice before its first macroblock, as when the front end parses the
      // next slice header ahead of the MVP
      if (early == 0) begin
        send_refs(s);
      end else begin
        if (s == 0) send_refs(s);
        if (s + 1 < n_slices) send_refs(s + 1);
      end
      if (s == 0 || slices[s - 1].pic != slices[s].pic) begin
        @(negedge clk_i);
        pic_start = 1'b1;
        @(negedge clk_i);
        pic_start = 1'b0;
      end
      if (switch_every > 0) run_slice_switched(s, next_first);
      else run_slice(s, next_first);
    end
    while (busy || mb_valid) @(negedge clk_i);
    repeat (200) @(negedge clk_i);
    check(rec_count == mb_count, $sformatf("%0d records for %0d macroblocks", rec_count, mb_count));
    check(mb_count > 0, "no macroblocks");
    $display("%0d macroblocks, %0d B, %0d with direct prediction, %0d switches", mb_count, b_count,
             direct_count, switch_count);
    if (switch_every > 0) begin
      $display("%0d neighbour records checked in the windows", window_checks);
      check(switch_count > 0 && window_checks > 0, "no switch or no window checked");
    end
    if (stop_pic >= 0) begin
      $display("%0d records under the stop, %0d direct macroblocks without co-located data, %0d cut",
               stop_records, col_missing, stop_cuts);
      check(stop_count == 1, "no stop at a co-located wait");
      check(col_missing > 0, "no direct macroblock left without its co-located data");
    end
    if (overlap > 0) begin
      $display("%0d slice starts met the write of the column before, %0d holds ended unmet", meets,
               hold_ends);
      check(meets > 0, "no read met the write of its column");
    end
    if (col_waits > 0) begin
      $display("MEASURE co-located wait: %0d cycles over %0d macroblocks", col_cycles, col_waits);
    end
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("ERROR: watchdog expired after %0d macroblocks, MVP state %s", mb_count,
               u_mvp.state_q.name());
      $display("RESULT: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  initial cycles = 0;

endmodule
