// ============================================================================
// tb_mbsyn.sv : syntax decoder testbench on model dumps
// ============================================================================

`timescale 1ns / 1ps

`ifdef WITH_MVP
module tb_mvp;
`else
module tb_mbsyn;
`endif
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;

  localparam int unsigned WATCHDOG = 1_000_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic         slice_valid;
  logic         slice_ready;
  slice_hdr_t   slice_hdr;
  logic         pic_start;
  logic         slice_end;
  logic         slice_err;
  logic         err_valid;
  logic [ERR_W-1:0] err_bits;
  logic         sp_valid;
  sp_kind_e     sp_kind;
  logic         sp_ack;
  logic         sp_yield;
  logic         parked;
  logic         save_req;
  logic         save_done;
  logic         restore_req;
  logic         restore_done;
  logic         sv_req_valid;
  logic         sv_req_ready;
  mem_req_t     sv_req;
  logic         sv_rsp_valid;
  logic         sv_rsp_ready;
  mem_rsp_t     sv_rsp;
  logic         sv_wreq_valid;
  logic         sv_wreq_ready;
  mem_req_t     sv_wreq;
  logic         sv_wdat_valid;
  logic         sv_wdat_ready;
  mem_wdat_t    sv_wdat;
  logic         sv_wrsp_valid;
  logic         sv_wrsp_ready;
  mem_wrsp_t    sv_wrsp;
  logic         br_valid;
  br_view_t     br_view;
  logic         br_take;
  logic [5:0]   br_count;
  logic         se_req_valid;
  logic         se_req_ready;
  se_req_t      se_req;
  logic         se_ahead;
  logic   [1:0] se_prev;
  logic         se_drop;
  cavlc_nb_t    res_nb;
  logic         se_rsp_valid;
  se_rsp_t      se_rsp;
  logic         res_req_valid;
  logic         res_req_ready;
  cavlc_req_t   res_req;
  logic         res_rsp_valid;
  cavlc_rsp_t   res_rsp;
  logic         pcm_wr_valid;
  logic         pcm_wr_ready;
  coef_wr_t     pcm_wr;
  logic         coef_room;
  logic         coef_commit;
  logic         coef_discard;
  logic         above_start_valid;
  above_start_t above_start;
  logic         above_valid;
  logic         above_ready;
  above_win_t   above_win;
  logic         syn_valid;
  logic         syn_ready;
  mb_syn_t      syn;
  above_win_t   syn_above;
  syn_edge_t    syn_edge;
  slice_hdr_t   syn_hdr;
  logic         busy;
  logic [7:0]   switch_n;
  logic         syn_ready_rnd;
  logic         mvp_save_req;
  logic         mvp_restore_req;
  logic         stop;
  logic         job_end;

  hv_mbsyn u_mbsyn (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .switch_n_i          (switch_n),
    .work_base_i         (40'h10_0000),
    .stop_i              (stop),
    .hold_i              (1'b0),
    .ctx_i               (5'd3),
    .slice_valid_i       (slice_valid),
    .slice_ready_o       (slice_ready),
    .slice_i             (slice_hdr),
    .pic_start_o         (pic_start),
    .slice_end_o         (slice_end),
    .slice_err_o         (slice_err),
    .slice_last_mb_o     (),
    .err_valid_o         (err_valid),
    .err_o               (err_bits),
    .job_end_i           (job_end),
    .sp_valid_o          (sp_valid),
    .sp_kind_o           (sp_kind),
    .sp_ack_i            (sp_ack),
    .sp_yield_i          (sp_yield),
    .parked_o            (parked),
    .save_req_i          (save_req),
    .save_done_o         (save_done),
    .restore_req_i       (restore_req),
    .restore_done_o      (restore_done),
    .resume_tag_valid_i  (1'b0),
    .resume_tag_i        (slice_hdr.sp_tag),
    .sv_req_valid_o      (sv_req_valid),
    .sv_req_ready_i      (sv_req_ready),
    .sv_req_o            (sv_req),
    .sv_rsp_valid_i      (sv_rsp_valid),
    .sv_rsp_ready_o      (sv_rsp_ready),
    .sv_rsp_i            (sv_rsp),
    .sv_wreq_valid_o     (sv_wreq_valid),
    .sv_wreq_ready_i     (sv_wreq_ready),
    .sv_wreq_o           (sv_wreq),
    .sv_wdat_valid_o     (sv_wdat_valid),
    .sv_wdat_ready_i     (sv_wdat_ready),
    .sv_wdat_o           (sv_wdat),
    .sv_wrsp_valid_i     (sv_wrsp_valid),
    .sv_wrsp_ready_o     (sv_wrsp_ready),
    .sv_wrsp_i           (sv_wrsp),
    .br_valid_i          (br_valid),
    .br_view_i           (br_view),
    .br_take_o           (br_take),
    .br_count_o          (br_count),
    .se_req_valid_o      (se_req_valid),
    .se_req_ready_i      (se_req_ready),
    .se_req_o            (se_req),
    .se_ahead_o          (se_ahead),
    .se_prev_o           (se_prev),
    .se_drop_o           (se_drop),
    .se_rsp_valid_i      (se_rsp_valid),
    .se_rsp_i            (se_rsp),
    .res_req_valid_o     (res_req_valid),
    .res_req_ready_i     (res_req_ready),
    .res_req_o           (res_req),
    .res_nb_o            (res_nb),
    .res_rsp_valid_i     (res_rsp_valid),
    .res_rsp_i           (res_rsp),
    .pcm_wr_valid_o      (pcm_wr_valid),
    .pcm_wr_ready_i      (pcm_wr_ready),
    .pcm_wr_o            (pcm_wr),
    .coef_room_i         (coef_room),
    .coef_commit_o       (coef_commit),
    .coef_discard_o      (coef_discard),
    .above_start_valid_o (above_start_valid),
    .above_start_o       (above_start),
    .above_valid_i       (above_valid),
    .above_ready_o       (above_ready),
    .above_i             (above_win),
    .syn_valid_o         (syn_valid),
    .syn_ready_i         (syn_ready),
    .syn_o               (syn),
    .syn_above_o         (syn_above),
    .syn_edge_o          (syn_edge),
    .syn_hdr_o           (syn_hdr),
    .cur_hdr_o           (),
    .busy_o              (busy)
  );

  // ==========================================================================
  // Dump records
  // ==========================================================================

  typedef struct {
    int         pic;
    int         number;
    slice_hdr_t hdr;
  } slice_t;

  typedef struct {
    string kind;
    int    mb;
    int    ctx_inc;
    int    aux;
    int    value;
    string cat;
    int    coef_base;
    int    max_coeff;
    int    num_coeff;
    int    nc;
    int    nc_dc;
    int    start_idx;
    int    interleave;
  } elem_t;

  typedef struct {
    int    pic;
    int    mb;
    string mbc;
    string part;
    string sub[4];
    int    t8x8;
    int    qp_y;
    int    qp_cb;
    int    qp_cr;
    int    i16_mode;
    int    chroma_mode;
    int    nb_avail;
    int    cbf;
    int    mode[16];
    int    ri[4];
    int    pf[4];
    int    rs[4];
    int    ri1[4];
    int    pf1[4];
    int    direct16;
    int    direct8;
    int    mvdx[2][16];
    int    mvdy[2][16];
    int    mvx[16];
    int    mvy[16];
    int    nz[16];
    int    dbf[5];
    int    bs_v[16];
    int    bs_h[16];
  } mbref_t;

  slice_t  slices[$];
  elem_t   elems[$][$];
  int      elem_pic[$];
  mbref_t  mbrefs[int];
  int      pcm_bytes[int][384];
  string   case_name;
  int      max_pics;
  int      seed;

  function automatic int enum_slice_type(string name);
    if (name == "SLICE_P") return 0;
    if (name == "SLICE_B") return 1;
    return 2;
  endfunction

  function automatic int enum_wp(string name);
    if (name == "WP_EXPLICIT") return 1;
    if (name == "WP_IMPLICIT") return 2;
    return 0;
  endfunction

  task automatic fail_load(string what);
    $display("ERROR: %s", what);
    $display("RESULT: 0 passed, 1 failed");
    $finish;
  endtask

  task automatic load_slices();
    int    fd;
    string line;
    string key;
    int    pic, sl, first_mb, idr, nri, fnum, w, h, cabac, cidc, qp, cqo, cqo2, t8;
    int    ci, ds, d8, nr0, nr1, dbf, ao, bo, sid, slot, poc;
    string st;
    string wp;
    fd = $fopen($sformatf("dv/tests/cases/%s.slice.txt", case_name), "r");
    if (fd == 0) fail_load("no slice file");
    while ($fgets(line, fd)) begin
      if (line.len() < 6 || line.substr(0, 4) != "SLICE") continue;
      void'($sscanf(line, "%s %d %d %d %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d",
                    key, pic, sl, first_mb, st, idr, nri, fnum, w, h, cabac, cidc, qp, cqo, cqo2,
                    t8, ci, ds, d8, wp, nr0, nr1, dbf, ao, bo, sid, slot, poc));
      begin
        slice_t s;
        s.pic                      = pic;
        s.number                   = sl;
        s.hdr                      = '0;
        s.hdr.ctx                  = 5'd3;
        s.hdr.sp_tag               = 3'(slices.size());
        s.hdr.first_mb             = MBADDR_W'(first_mb);
        s.hdr.slice_type           = slice_type_e'(enum_slice_type(st));
        s.hdr.idr                  = idr[0];
        s.hdr.nal_ref_idc          = 2'(nri);
        s.hdr.frame_num            = 16'(fnum);
        s.hdr.width_mbs            = (MBX_W+1)'(w);
        s.hdr.height_mbs           = MBY_W'(h);
        s.hdr.cabac                = cabac[0];
        s.hdr.cabac_init_idc       = 2'(cidc);
        s.hdr.slice_qp             = QP_W'(qp);
        s.hdr.chroma_qp_ofs        = 5'(cqo);
        s.hdr.chroma_qp_ofs2       = 5'(cqo2);
        s.hdr.t8x8_mode            = t8[0];
        s.hdr.constrained_intra    = ci[0];
        s.hdr.direct_spatial       = ds[0];
        s.hdr.direct_8x8_inference = d8[0];
        s.hdr.wp_mode              = wp_mode_e'(enum_wp(wp));
        s.hdr.num_ref_l0           = 6'(nr0);
        s.hdr.num_ref_l1           = 6'(nr1);
        s.hdr.dbf_idc              = 2'(dbf);
        s.hdr.alpha_off            = 5'(ao);
        s.hdr.beta_off             = 5'(bo);
        s.hdr.slice_id             = 8'(sid);
        s.hdr.cur_slot             = SLOT_W'(slot);
        s.hdr.cur_poc              = POC_W'(poc);
        slices.push_back(s);
      end
    end
    $fclose(fd);
  endtask

  task automatic load_elems();
    int    fd;
    string line;
    string key;
    string kind;
    string cat;
    int    a, b, c, d, e, f, g, h, n;
    int    count;
    int    offset;
    elem_t el;
    elem_t empty_q[$];
    fd = $fopen($sformatf("dv/tests/cases/%s.se.txt", case_name), "r");
    if (fd == 0) fail_load("no syntax element file");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      el = '{kind: "", mb: 0, ctx_inc: 0, aux: 0, value: 0, cat: "", coef_base: 0,
             max_coeff: 0, num_coeff: 0, nc: 0, nc_dc: 0, start_idx: 0, interleave: 0};
      if (key == "SLICE") begin
        void'($sscanf(line, "%s %d", key, a));
        elems.push_back(empty_q);
        elem_pic.push_back(a);
      end else if (key == "SE") begin
        count = $sscanf(line, "%s %d %s %d %h %d %s %d %d %d", key, el.mb, el.kind, el.ctx_inc,
                        el.aux, el.value, el.cat, el.coef_base, el.max_coeff, el.num_coeff);
        elems[elems.size()-1].push_back(el);
      end else if (key == "CV") begin
        void'($sscanf(line, "%s %d %s %d %d %d %d %d %d %d", key, el.mb, el.cat, el.nc, el.nc_dc,
                      el.coef_base, el.start_idx, el.max_coeff, el.interleave, el.num_coeff));
        el.kind = "CV";
        elems[elems.size()-1].push_back(el);
      end else if (key == "PCM") begin
        void'($sscanf(line, "%s %d", key, el.mb));
        el.kind = "PCM";
        elems[elems.size()-1].push_back(el);
      end
    end
    $fclose(fd);
  endtask

  function automatic int parse_ints(string line, int skip, ref int values[$]);
    int    pos;
    int    start;
    int    index;
    values.delete();
    pos   = 0;
    index = 0;
    while (pos < line.len()) begin
      while (pos < line.len() && (line[pos] == " " || line[pos] == "\n")) pos++;
      if (pos >= line.len()) break;
      start = pos;
      while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
      if (index >= skip) begin
        values.push_back(line.substr(start, pos - 1).atoi());
      end
      index++;
    end
    return values.size();
  endfunction

  task automatic load_mbs();
    int    fd;
    string line;
    string key;
    int    pic, mb, x, y, sl;
    int    values[$];
    fd = $fopen($sformatf("dv/tests/cases/%s.mb.txt", case_name), "r");
    if (fd == 0) fail_load("no macroblock file");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s %d %d", key, pic, mb));
      if (key == "MB") begin
        mbref_t r;
        string  mbc, part, s0, s1, s2, s3;
        int     t8, qy, qcb, qcr, i16, cm, nba, cbf, cf, d16, d8;
        void'($sscanf(line, "%s %d %d %d %d %d %s %s %s %s %s %s %d %d %d %d %d %d %h %h %d %d %h",
                      key, pic, mb, x, y, sl, mbc, part, s0, s1, s2, s3, t8, qy, qcb, qcr,
                      i16, cm, nba, cbf, cf, d16, d8));
        r.direct16 = d16; r.direct8 = d8;
        r.pic = pic; r.mb = mb; r.mbc = mbc; r.part = part;
        r.sub[0] = s0; r.sub[1] = s1; r.sub[2] = s2; r.sub[3] = s3;
        r.t8x8 = t8; r.qp_y = qy; r.qp_cb = qcb; r.qp_cr = qcr; r.i16_mode = i16;
        r.chroma_mode = cm; r.nb_avail = nba; r.cbf = cbf;
        mbrefs[pic * 65536 + mb] = r;
      end else if (key == "MODE") begin
        void'(parse_ints(line, 3, values));
        for (int i = 0; i < 16; i++) mbrefs[pic * 65536 + mb].mode[i] = values[i];
      end else if (key == "MOT") begin
        void'(parse_ints(line, 3, values));
        if (values[0] == 0) begin
          for (int i = 0; i < 4; i++) begin
            mbrefs[pic * 65536 + mb].pf[i] = values[1 + i];
            mbrefs[pic * 65536 + mb].ri[i] = values[5 + i];
            mbrefs[pic * 65536 + mb].rs[i] = values[9 + i];
          end
          for (int i = 0; i < 16; i++) begin
            mbrefs[pic * 65536 + mb].mvx[i] = values[13 + 2 * i];
            mbrefs[pic * 65536 + mb].mvy[i] = values[14 + 2 * i];
          end
        end else begin
          for (int i = 0; i < 4; i++) begin
            mbrefs[pic * 65536 + mb].pf1[i] = values[1 + i];
            mbrefs[pic * 65536 + mb].ri1[i] = values[5 + i];
          end
        end
      end else if (key == "MVD") begin
        void'(parse_ints(line, 3, values));
        for (int i = 0; i < 16; i++) begin
          mbrefs[pic * 65536 + mb].mvdx[values[0]][i] = values[1 + 2 * i];
          mbrefs[pic * 65536 + mb].mvdy[values[0]][i] = values[2 + 2 * i];
        end
      end else if (key == "NZ") begin
        void'(parse_ints(line, 3, values));
        for (int i = 0; i < 16; i++) mbrefs[pic * 65536 + mb].nz[i] = values[i];
      end else if (key == "DBF") begin
        void'(parse_ints(line, 3, values));
        for (int i = 0; i < 5; i++) mbrefs[pic * 65536 + mb].dbf[i] = values[i];
        for (int i = 0; i < 16; i++) begin
          mbrefs[pic * 65536 + mb].bs_v[i] = values[5 + i];
          mbrefs[pic * 65536 + mb].bs_h[i] = values[21 + i];
        end
      end
    end
    $fclose(fd);
  endtask

  task automatic load_pcm();
    int    fd;
    string line;
    string key;
    int    pic, mb;
    int    values[$];
    fd = $fopen($sformatf("dv/tests/cases/%s.px.txt", case_name), "r");
    if (fd == 0) return;
    while ($fgets(line, fd)) begin
      if (line.len() < 4 || line.substr(0, 2) != "REC") continue;
      void'($sscanf(line, "%s %d %d", key, pic, mb));
      void'(parse_ints(line, 3, values));
      for (int i = 0; i < 384; i++) pcm_bytes[pic * 65536 + mb][i] = values[i];
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int passed;
  int failed;
  int errors_reported;
  int cur_pic;
  int syn_pic [8];

  task automatic check(bit ok, string what);
    if (!ok) begin
      failed++;
      if (errors_reported < 40) begin
        $display("ERROR: %s", what);
      end
      errors_reported++;
    end else begin
      passed++;
    end
  endtask

  function automatic string mbc_name(mb_class_e mbc);
    return mbc.name();
  endfunction

  // Syntax decoder records against the model
  task automatic check_syn(mb_syn_t rec, int pic);
    mbref_t r;
    int     addr;
    int     key;
    string  where;
    addr  = int'(rec.hdr.mb_y) * int'(syn_hdr.width_mbs) + int'(rec.hdr.mb_x);
    key   = pic * 65536 + addr;
    where = $sformatf("pic %0d mb %0d", pic, addr);
    if (!mbrefs.exists(key)) begin
      return;
    end
    r = mbrefs[key];
    if (pic == dropped_pic && addr >= dropped_lo && addr <= dropped_hi) begin
      check(rec.mbc == MBC_CONCEAL && rec.qp_y == '0 && rec.cbf == '0,
            $sformatf("%s in the gap is %s", where, rec.mbc.name()));
      return;
    end
    check(rec.mbc.name() == r.mbc, $sformatf("%s mbc %s, model %s", where, rec.mbc.name(), r.mbc));
    check(rec.part.name() == r.part || (r.mbc != "MBC_P" && r.mbc != "MBC_B" && r.mbc != "MBC_B_SKIP"),
          $sformatf("%s part %s, model %s", where, rec.part.name(), r.part));
    check(int'(rec.t8x8) == r.t8x8, $sformatf("%s t8x8 %0d, model %0d", where, rec.t8x8, r.t8x8));
    check(int'(rec.qp_y) == r.qp_y && int'(rec.qp_cb) == r.qp_cb && int'(rec.qp_cr) == r.qp_cr,
          $sformatf("%s qp %0d %0d %0d, model %0d %0d %0d", where, rec.qp_y, rec.qp_cb,
                    rec.qp_cr, r.qp_y, r.qp_cb, r.qp_cr));
    check(int'(rec.i16_mode) == r.i16_mode && int'(rec.chroma_mode) == r.chroma_mode,
          $sformatf("%s modes %0d %0d, model %0d %0d", where, rec.i16_mode, rec.chroma_mode,
                    r.i16_mode, r.chroma_mode));
    check(int'(rec.nb_avail) == r.nb_avail,
          $sformatf("%s nb_avail %h, model %h", where, rec.nb_avail, r.nb_avail));
    check(int'(rec.cbf) == r.cbf, $sformatf("%s cbf %h, model %h", where, rec.cbf, r.cbf));
    for (int i = 0; i < 16; i++) begin
      if (int'(rec.intra_mode[i]) != r.mode[i]) begin
        check(0, $sformatf("%s intra mode %0d is %0d, model %0d", where, i, rec.intra_mode[i],
                           r.mode[i]));
        break;
      end
    end
    if (r.mbc == "MBC_P") begin
      for (int k = 0; k < 4; k++) begin
        check(rec.sub_part[k].name() == r.sub[k],
              $sformatf("%s sub %0d %s, model %s", where, k, rec.sub_part[k].name(), r.sub[k]));
        check(int'(rec.ref_idx[0][k]) == r.ri[k],
              $sformatf("%s ref_idx %0d is %0d, model %0d", where, k, rec.ref_idx[0][k], r.ri[k]));
      end
    end
    // B records: direct flags, and lists, ref_idx and mvd of the coded partitions
    if (r.mbc == "MBC_B" || r.mbc == "MBC_B_SKIP") begin
      check(int'(rec.direct16) == r.direct16 && int'(rec.direct8) == r.direct8,
            $sformatf("%s direct %0d %h, model %0d %h", where, rec.direct16, rec.direct8,
                      r.direct16, r.direct8));
      for (int k = 0; k < 4; k++) begin
        check(rec.sub_part[k].name() == r.sub[k],
              $sformatf("%s sub %0d %s, model %s", where, k, rec.sub_part[k].name(), r.sub[k]));
        if (!r.direct8[k]) begin
          check(int'(rec.pred_flag[0][k]) == r.pf[k] && int'(rec.pred_flag[1][k]) == r.pf1[k],
                $sformatf("%s lists of %0d are %0d %0d, model %0d %0d", where, k,
                          rec.pred_flag[0][k], rec.pred_flag[1][k], r.pf[k], r.pf1[k]));
          check((r.pf[k] == 0 || int'(rec.ref_idx[0][k]) == r.ri[k])
                && (r.pf1[k] == 0 || int'(rec.ref_idx[1][k]) == r.ri1[k]),
                $sformatf("%s ref_idx of %0d are %0d %0d, model %0d %0d", where, k,
                          rec.ref_idx[0][k], rec.ref_idx[1][k], r.ri[k], r.ri1[k]));
        end
      end
    end
    if (r.mbc == "MBC_P" || r.mbc == "MBC_B" || r.mbc == "MBC_B_SKIP") begin
      for (int l = 0; l < 2; l++) begin
        for (int i = 0; i < 16; i++) begin
          if (int'(rec.mvd[l][i].x) != r.mvdx[l][i] || int'(rec.mvd[l][i].y) != r.mvdy[l][i]) begin
            check(0, $sformatf("%s mvd %0d of list %0d is (%0d, %0d), model (%0d, %0d)", where,
                               i, l, rec.mvd[l][i].x, rec.mvd[l][i].y, r.mvdx[l][i],
                               r.mvdy[l][i]));
            l = 2;
            break;
          end
        end
      end
    end
  endtask

`ifdef WITH_MVP
  task automatic check_rec(mb_rec_t rec, int pic, int width);
    mbref_t r;
    int     addr;
    int     key;
    string  where;
    addr  = int'(rec.hdr.mb_y) * width + int'(rec.hdr.mb_x);
    key   = pic * 65536 + addr;
    where = $sformatf("pic %0d mb %0d", pic, addr);
    if (!mbrefs.exists(key)) begin
      return;
    end
    if (pic == dropped_pic && addr >= dropped_lo && addr <= dropped_hi) begin
      return;
    end
    r = mbrefs[key];
    for (int i = 0; i < 16; i++) begin
      if (int'(rec.mv[0][i].x) != r.mvx[i] || int'(rec.mv[0][i].y) != r.mvy[i]) begin
        check(0, $sformatf("%s mv %0d is (%0d, %0d), model (%0d, %0d)", where, i,
                           rec.mv[0][i].x, rec.mv[0][i].y, r.mvx[i], r.mvy[i]));
        break;
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (r.pf[k] != 0) begin
        check(int'(rec.ref_slot[0][k]) == r.rs[k],
              $sformatf("%s ref slot %0d is %0d, model %0d", where, k, rec.ref_slot[0][k], r.rs[k]));
      end
    end
    check(int'(rec.dbf.filter_left) == r.dbf[0] && int'(rec.dbf.filter_top) == r.dbf[1]
          && int'(rec.dbf.filter_inner) == r.dbf[2],
          $sformatf("%s filter flags %0d %0d %0d, model %0d %0d %0d", where, rec.dbf.filter_left,
                    rec.dbf.filter_top, rec.dbf.filter_inner, r.dbf[0], r.dbf[1], r.dbf[2]));
    // Edges against concealed gap macroblocks have strength 0, unlike the model's decode
    for (int e = 0; e < 4; e++) begin
      for (int s = 0; s < 4; s++) begin
        bit skip_v;
        bit skip_h;
        skip_v = (e == 0) && pic == dropped_pic && rec.hdr.mb_x != 0
              && addr - 1 >= dropped_lo && addr - 1 <= dropped_hi;
        skip_h = (e == 0) && pic == dropped_pic && addr - width >= dropped_lo
              && addr - width <= dropped_hi;
        if ((!skip_v && int'(rec.dbf.bs_v[e][s]) != r.bs_v[4 * e + s])
            || (!skip_h && int'(rec.dbf.bs_h[e][s]) != r.bs_h[4 * e + s])) begin
          check(0, $sformatf("%s bs edge %0d seg %0d is v%0d h%0d, model v%0d h%0d", where, e, s,
                             rec.dbf.bs_v[e][s], rec.dbf.bs_h[e][s], r.bs_v[4 * e + s],
                             r.bs_h[4 * e + s]));
          e = 4;
          break;
        end
      end
    end
  endtask
`endif

  // ==========================================================================
  // Bit reader model: CAVLC elements coded from the dump, I_PCM bytes
  // ==========================================================================

  bit   bits[$];
  int   bit_pos;

  function automatic void put_bits(int value, int count);
    for (int i = count - 1; i >= 0; i--) begin
      bits.push_back(value[i]);
    end
  endfunction

  function automatic void put_ue(int value);
    int code;
    int len;
    code = value + 1;
    len  = $clog2(code + 1) - 1;
    put_bits(0, len);
    put_bits(code, len + 1);
  endfunction

  function automatic void put_se(int value);
    put_ue(value > 0 ? 2 * value - 1 : -2 * value);
  endfunction

  int cbp_code_intra[48] = '{47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46,
                            16, 3, 5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1, 2, 4,
                            8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41};
  int cbp_code_inter[48] = '{0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13,
                            14, 6, 9, 31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
                            17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

  // Encode the CAVLC slice data of the dump, with the mb_type of each
  // macroblock deciding the cbp column
  function automatic void build_cavlc(int index, slice_hdr_t hdr);
    int    mb_type;
    bit    intra;
    elem_t el;
    bits.delete();
    intra = 0;
    for (int i = 0; i < elems[index].size(); i++) begin
      el = elems[index][i];
      case (el.kind)
        "SE_MB_SKIP", "SE_SUB_MB_TYPE", "SE_CHROMA_PRED": put_ue(el.value);
        "SE_MB_TYPE": begin
          put_ue(el.value);
          intra = (hdr.slice_type == SLICE_I) || (hdr.slice_type == SLICE_P && el.value >= 5)
               || (hdr.slice_type == SLICE_B && el.value >= 23);
        end
        "SE_REF_IDX": begin
          // te(v) with a range of 1 is one inverted bit
          if ((el.aux[2] ? hdr.num_ref_l1 : hdr.num_ref_l0) == 2) put_bits(el.value == 0 ? 1 : 0, 1);
          else put_ue(el.value);
        end
        "SE_MVD_X", "SE_MVD_Y", "SE_QP_DELTA": put_se(el.value);
        "SE_CBP": begin
          for (int k = 0; k < 48; k++) begin
            if ((intra ? cbp_code_intra[k] : cbp_code_inter[k]) == el.value) begin
              put_ue(k);
              break;
            end
          end
        end
        "SE_PREV_INTRA", "SE_T8X8": put_bits(el.value, 1);
        "SE_REM_INTRA": put_bits(el.value, 3);
        "PCM": begin
          while (bits.size() % 8 != 0) bits.push_back(1'b0);
          for (int k = 0; k < 384; k++) put_bits(pcm_bytes[elem_pic[index] * 65536 + el.mb][k], 8);
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void build_cabac(int index);
    elem_t el;
    bits.delete();
    for (int i = 0; i < elems[index].size(); i++) begin
      el = elems[index][i];
      if (el.kind == "PCM") begin
        while (bits.size() % 8 != 0) bits.push_back(1'b0);
        for (int k = 0; k < 384; k++) put_bits(pcm_bytes[elem_pic[index] * 65536 + el.mb][k], 8);
      end
    end
  endfunction

  int bit_base;

  always_comb begin
    br_view           = '0;
    br_view.bit_ofs   = 3'(bit_pos);
    br_view.more_data = (bit_pos < bits.size());
    br_view.at_end    = (bit_pos > bits.size());
    for (int i = 0; i < 32; i++) begin
      if (bit_pos + i < bits.size()) begin
        br_view.bits[31-i] = bits[bit_pos+i];
      end
    end
  end

  // ==========================================================================
  // CABAD and CAVLC models: compare requests, answer from the dump
  // ==========================================================================

  int     slice_index;
  int     elem_index;
  elem_t  se_open [$];
  int     rsp_delay;
  int     last_flag;
  elem_t  res_open [$];
  int     res_delay;
  int     last_total;
  int     pcm_index;

  function automatic elem_t next_elem(bit want_cv);
    elem_t el;
    while (elem_index < elems[slice_index].size()) begin
      el = elems[slice_index][elem_index];
      elem_index++;
      if (el.kind == "PCM" || (want_cv && el.kind != "CV")) continue;
      // The syntax decoder asks for prev_intra4x4_pred_mode_flag and
      // rem_intra4x4_pred_mode as one element, answered 8 for a set flag
      if (!want_cv && el.kind == "SE_PREV_INTRA") begin
        el.aux = 1;
        if (el.value != 0) begin
          el.value = 8;
        end else if (elem_index < elems[slice_index].size()
                     && elems[slice_index][elem_index].kind == "SE_REM_INTRA") begin
          el.value = elems[slice_index][elem_index].value;
          elem_index++;
        end
      end
      return el;
    end
    el.kind = "NONE";
    return el;
  endfunction


  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      se_rsp_valid  <= 1'b0;
      res_rsp_valid <= 1'b0;
      se_open.delete();
      rsp_delay     <= 0;
      res_open.delete();
      res_delay     <= 0;
    end else begin
      se_rsp_valid  <= 1'b0;
      res_rsp_valid <= 1'b0;
      se_req_ready  <= ($urandom_range(99) < 70);
      res_req_ready <= ($urandom_range(99) < 70);
      br_valid      <= ($urandom_range(99) < 85);
      coef_room     <= ($urandom_range(99) < 90);
      syn_ready_rnd <= ($urandom_range(99) < 75);
      pcm_wr_ready  <= ($urandom_range(99) < 80);

      if (br_take) begin
        bit_pos <= bit_pos + int'(br_count);
      end

      // Elements are answered in order. An ahead request may wait behind one
      // open element, and its prev bits take that element's coded flag.
      if (se_drop || stop) begin
        se_open.delete();
      end else if (se_open.size() != 0) begin
        if (rsp_delay == 0) begin
          se_rsp_valid     <= 1'b1;
          se_rsp.value     <= se_open[0].value;
          se_rsp.num_coeff <= 7'(se_open[0].num_coeff);
          se_rsp.err       <= 1'b0;
          void'(se_open.pop_front());
          rsp_delay <= $urandom_range(4);
        end else begin
          rsp_delay <= rsp_delay - 1;
        end
      end

      if (se_req_valid && se_req_ready) begin
        elem_t el;
        int    inc;
        el  = next_elem(0);
        inc = int'(se_req.ctx_inc);
        for (int n = 0; n < 2; n++) begin
          if (se_ahead && se_prev[n]) inc = (inc & ~(1 << n)) | (last_flag << n);
        end
        check(se_open.size() <= (se_ahead ? 1 : 0),
              $sformatf("slice %0d element %0d: request with %0d elements open", slice_index,
                        elem_index, se_open.size()));
        check(el.kind == se_req.kind.name(),
              $sformatf("slice %0d element %0d: kind %s, model %s (mb %0d)", slice_index,
                        elem_index, se_req.kind.name(), el.kind, el.mb));
        if (el.kind == se_req.kind.name() && el.kind != "SE_SLICE_INIT"
            && el.kind != "SE_ENGINE_INIT" && el.kind != "SE_END_OF_SLICE") begin
          check(inc == el.ctx_inc,
                $sformatf("slice %0d mb %0d %s: ctx_inc %0d (prev %b), model %0d", slice_index,
                          el.mb, el.kind, inc, se_prev, el.ctx_inc));
          check(int'(se_req.aux) == el.aux,
                $sformatf("slice %0d mb %0d %s: aux %h, model %h", slice_index, el.mb, el.kind,
                          se_req.aux, el.aux));
        end
        if (el.kind == "SE_RESIDUAL") begin
          check(se_req.cat.name() == el.cat && int'(se_req.coef_base) == el.coef_base
                && int'(se_req.max_coeff) == el.max_coeff,
                $sformatf("slice %0d mb %0d residual %s %0d %0d, model %s %0d %0d", slice_index,
                          el.mb, se_req.cat.name(), se_req.coef_base, se_req.max_coeff, el.cat,
                          el.coef_base, el.max_coeff));
        end
        last_flag = el.value & 1;
        if (se_open.size() == 0) begin
          rsp_delay <= $urandom_range(4);
        end
        se_open.push_back(el);
      end

      // Blocks are answered in order, and one may wait behind the block in
      // decode. Neighbours marked in prev take the total_coeff of the block
      // before.
      if (stop) begin
        res_open.delete();
      end else if (res_open.size() != 0) begin
        if (res_delay == 0) begin
          res_rsp_valid       <= 1'b1;
          res_rsp.total_coeff <= 5'(res_open[0].num_coeff);
          res_rsp.err         <= 1'b0;
          res_rsp.trunc       <= 1'b0;
          void'(res_open.pop_front());
          res_delay <= $urandom_range(6);
        end else begin
          res_delay <= res_delay - 1;
        end
      end

      if (res_req_valid && res_req_ready) begin
        elem_t el;
        int    nc;
        int    tc_a;
        int    tc_b;
        el   = next_elem(1);
        nc   = int'(res_req.nc);
        tc_a = res_nb.prev[0] ? last_total : int'(res_nb.tc_a);
        tc_b = res_nb.prev[1] ? last_total : int'(res_nb.tc_b);
        if (res_nb.prev != 2'b00) begin
          unique case (res_nb.ok)
            2'b11:   nc = (tc_a + tc_b + 1) >> 1;
            2'b01:   nc = tc_a;
            2'b10:   nc = tc_b;
            default: nc = 0;
          endcase
        end
        check(res_open.size() <= 1,
              $sformatf("slice %0d mb %0d CAVLC block with %0d blocks open", slice_index, el.mb,
                        res_open.size()));
        check(el.kind == "CV" && res_req.cat.name() == el.cat && nc == el.nc
              && int'(res_req.nc_chroma_dc) == el.nc_dc && int'(res_req.coef_base) == el.coef_base
              && int'(res_req.start_idx) == el.start_idx && int'(res_req.max_coeff) == el.max_coeff
              && int'(res_req.interleave) == el.interleave,
              $sformatf("slice %0d mb %0d CAVLC block %s nc %0d (prev %b) base %0d, model %s %s nc %0d base %0d",
                        slice_index, el.mb, res_req.cat.name(), nc, res_nb.prev,
                        res_req.coef_base, el.kind, el.cat, el.nc, el.coef_base));
        last_total = el.num_coeff;
        if (res_open.size() == 0) begin
          res_delay <= $urandom_range(6);
        end
        res_open.push_back(el);
      end

      if (pcm_wr_valid && pcm_wr_ready) begin
        pcm_index <= pcm_index + 1;
      end
    end
  end

  // ==========================================================================
  // Save record memory
  // ==========================================================================

  logic [AXI_DATA_W-1:0] save_mem [64];
  int                    sv_wbeat;
  int                    sv_rbeat;
  int                    sv_rlen;
  bit                    sv_wrsp_pend;
  bit                    sv_rd_active;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sv_wrsp_valid <= 1'b0;
      sv_rsp_valid  <= 1'b0;
      sv_wrsp_pend  <= 0;
      sv_rd_active  <= 0;
      sv_wbeat      <= 0;
    end else begin
      sv_req_ready  <= ($urandom_range(99) < 50);
      sv_wreq_ready <= ($urandom_range(99) < 50);
      sv_wdat_ready <= ($urandom_range(99) < 60);
      if (sv_wdat_valid && sv_wdat_ready) begin
        save_mem[sv_wbeat] <= sv_wdat.data;
        sv_wbeat           <= sv_wdat.last ? 0 : sv_wbeat + 1;
        if (sv_wdat.last) sv_wrsp_pend <= 1;
      end
      if (sv_wrsp_valid && sv_wrsp_ready) begin
        sv_wrsp_valid <= 1'b0;
      end else if (sv_wrsp_pend) begin
        sv_wrsp_valid <= 1'b1;
        sv_wrsp       <= '0;
        sv_wrsp_pend  <= 0;
      end
      if (sv_req_valid && sv_req_ready) begin
        sv_rd_active <= 1;
        sv_rbeat     <= 0;
        sv_rlen      <= int'(sv_req.len);
      end
      if (sv_rsp_valid && sv_rsp_ready) begin
        sv_rsp_valid <= 1'b0;
        sv_rbeat     <= sv_rbeat + 1;
        if (sv_rbeat == sv_rlen) sv_rd_active <= 0;
      end else if (sv_rd_active && !sv_rsp_valid && $urandom_range(1)) begin
        sv_rsp_valid  <= 1'b1;
        sv_rsp.data   <= save_mem[sv_rbeat];
        sv_rsp.last   <= (sv_rbeat == sv_rlen);
        sv_rsp.tag    <= '0;
        sv_rsp.err    <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Above neighbours
  // ==========================================================================

`ifdef WITH_MVP
  `include "tb_mvp_chain.svh"
`else
  syn_edge_t edge_mem [65536];
  int        above_addr;
  int        above_x;
  int        above_y;
  int        above_w;
  bit        above_run;

  always_comb begin
    above_win   = '0;
    above_valid = above_run;
    if (above_y > 0) begin
      above_win.b_valid = 1'b1;
      above_win.b.syn   = edge_mem[above_addr - above_w];
      above_win.d_valid = (above_x > 0);
      if (above_x > 0) above_win.d.syn = edge_mem[above_addr - above_w - 1];
      above_win.c_valid = (above_x + 1 < above_w);
      if (above_x + 1 < above_w) above_win.c.syn = edge_mem[above_addr - above_w + 1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      above_run <= 0;
    end else begin
      if (above_start_valid) begin
        above_run  <= 1;
        above_w    <= int'(above_start.width_mbs);
        above_x    <= int'(above_start.mb_x);
        above_y    <= int'(above_start.mb_y);
        above_addr <= int'(above_start.mb_y) * int'(above_start.width_mbs) + int'(above_start.mb_x);
      end else if (above_valid && above_ready) begin
        if (trace != 0) $display("window %0d: b %0d avail %0d slice %0d", above_addr,
                                 above_win.b_valid, above_win.b.syn.avail, above_win.b.syn.slice_id);
        above_addr <= above_addr + 1;
        if (above_x + 1 == above_w) begin
          above_x <= 0;
          above_y <= above_y + 1;
        end else begin
          above_x <= above_x + 1;
        end
      end
      if (syn_valid && syn_ready && syn.hdr.kind == REC_MB) begin
        edge_mem[int'(syn.hdr.mb_y) * int'(syn_hdr.width_mbs) + int'(syn.hdr.mb_x)] <= syn_edge;
      end
    end
  end

  assign syn_ready = syn_ready_rnd;
`endif

  // ==========================================================================
  // Records out
  // ==========================================================================

  int mb_count;
  int end_count;
  int switch_count;
  int missing_count;
  int expect_missing;

  // Macroblocks concealed for no slice are reported once a held slice end is released
  always_ff @(posedge clk_i) begin
    if (rst_ni && err_valid && err_bits[ERR_MISSING_MB]) begin
      missing_count <= missing_count + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && syn_valid && syn_ready) begin
      case (syn.hdr.kind)
        REC_MB: begin
          mb_count <= mb_count + 1;
          // Concealed records of a held slice end belong to that slice's picture
          check_syn(syn, syn_pic[syn.hdr.sp_tag]);
        end
        REC_END:    end_count <= end_count + 1;
        default:    switch_count <= switch_count + 1;
      endcase
    end
  end

  // Switch points: with +switch every one yields, then save and restore
  int  do_switch;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sp_ack   <= 1'b0;
      sp_yield <= 1'b0;
    end else begin
      sp_ack   <= sp_valid && !sp_ack && ($urandom_range(3) == 0);
      sp_yield <= (do_switch != 0);
    end
  end

  initial begin
    save_req        = 1'b0;
    restore_req     = 1'b0;
    mvp_save_req    = 1'b0;
    mvp_restore_req = 1'b0;
    forever begin
      @(negedge clk_i);
      if (parked) begin
        repeat ($urandom_range(5)) @(negedge clk_i);
        fork
          begin
            save_req = 1'b1;
            while (!save_done) @(negedge clk_i);
            save_req = 1'b0;
          end
`ifdef WITH_MVP
          begin
            mvp_save_req = 1'b1;
            while (!mvp_save_done) @(negedge clk_i);
            mvp_save_req = 1'b0;
          end
`endif
        join
        repeat ($urandom_range(20)) @(negedge clk_i);
        fork
          begin
            restore_req = 1'b1;
            while (!restore_done) @(negedge clk_i);
            restore_req = 1'b0;
          end
`ifdef WITH_MVP
          begin
            mvp_restore_req = 1'b1;
            while (!mvp_restore_done) @(negedge clk_i);
            mvp_restore_req = 1'b0;
          end
`endif
        join
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int cycles;
  int trace;
  int expect_errors;
  int stop_at;
  int drop_slice;
  int job_each;
  int alias_pics;
  int dropped_lo;
  int dropped_hi;
  int dropped_pic;

  function automatic bit pic_has_conceal(int pic);
    foreach (mbrefs[key]) begin
      if (key / 65536 == pic && mbrefs[key].mbc == "MBC_CONCEAL") return 1;
    end
    return 0;
  endfunction

`ifndef WITH_MVP
  always @(posedge clk_i) begin
    if (trace != 0 && rst_ni && u_mbsyn.u_seq.state_q != $past(u_mbsyn.u_seq.state_q)) begin
      $display("%0t state %s mb %0d bit %0d", $time, u_mbsyn.u_seq.state_q.name(), u_mbsyn.u_seq.u_pos.mb_addr_q,
               bit_pos);
    end
  end
`endif

  initial begin
    int n_slices;
    bit gap_only;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("errors=%d", expect_errors)) expect_errors = 0;
    if (!$value$plusargs("stop_at=%d", stop_at)) stop_at = 0;
    if (!$value$plusargs("drop=%d", drop_slice)) drop_slice = -1;
    if (!$value$plusargs("job_each=%d", job_each)) job_each = 0;
    if (!$value$plusargs("alias=%d", alias_pics)) alias_pics = 0;
    // The model conceals a dropped slice as macroblocks no slice covered
    if (!$value$plusargs("missing=%d", expect_missing)) begin
      expect_missing = (expect_errors != 0 || drop_slice >= 0) ? 1 : 0;
    end
    dropped_lo  = -1;
    dropped_hi  = -1;
    dropped_pic = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "cavlc_i";
    if (!$value$plusargs("switch=%d", do_switch)) do_switch = 0;
    if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = 8'd16;
    void'($urandom(seed));
    load_slices();
    load_elems();
    load_mbs();
    load_pcm();
`ifdef WITH_MVP
    load_refs();
    ref_valid = 1'b0;
    ref_entry = '0;
`endif
    n_slices = elems.size();
    if (n_slices == 0 || mbrefs.size() == 0) fail_load("empty dump");

    // Every picture on the frame slot and POC of the first, as pictures of
    // other contexts can be
    if (alias_pics != 0) begin
      foreach (slices[s]) begin
        slices[s].hdr.cur_slot = slices[0].hdr.cur_slot;
        slices[s].hdr.cur_poc  = slices[0].hdr.cur_poc;
      end
    end

    passed = 0; failed = 0; errors_reported = 0;
    mb_count = 0; end_count = 0; switch_count = 0; missing_count = 0;
    slice_valid = 1'b0;
    slice_hdr   = '0;
    stop        = 1'b0;
    job_end     = 1'b0;
    bit_pos     = 0;
    slice_index = 0;
    elem_index  = 0;
    pcm_index   = 0;
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;

    for (int s = 0; s < n_slices; s++) begin
      // A dropped slice leaves a gap that the next slice of the picture conceals
      // The last slice of a picture leaves a tail that the picture end conceals
      if (s == drop_slice) begin
        dropped_pic = slices[s].pic;
        dropped_lo  = int'(slices[s].hdr.first_mb);
        if (s + 1 < n_slices && slices[s + 1].pic == slices[s].pic) begin
          dropped_hi = int'(slices[s + 1].hdr.first_mb) - 1;
        end else begin
          dropped_hi = int'(slices[s].hdr.width_mbs) * int'(slices[s].hdr.height_mbs) - 1;
        end
        continue;
      end
      @(negedge clk_i);
      slice_index = s;
      elem_index  = 0;
      cur_pic     = slices[s].pic;
      syn_pic[slices[s].hdr.sp_tag] = slices[s].pic;
      if (slices[s].hdr.cabac) build_cabac(s);
      else build_cavlc(s, slices[s].hdr);
      bit_pos     = 0;
`ifdef WITH_MVP
      tag_pic[slices[s].hdr.sp_tag] = slices[s].pic;
      send_refs(slices[s].pic, slices[s].number);
`endif
      slice_hdr   = slices[s].hdr;
      if (trace != 0) $display("slice %0d: first %0d qp %0d type %0d cabac %0d, %0d bits", s,
                               slice_hdr.first_mb, slice_hdr.slice_qp, slice_hdr.slice_type,
                               slice_hdr.cabac, bits.size());
      slice_valid = 1'b1;
      while (!slice_ready) @(negedge clk_i);
      @(negedge clk_i);
      slice_valid = 1'b0;
      if (stop_at != 0 && s == n_slices / 2) begin
        // Stop in mid-slice: the slice must close with its end marker at once.
        // The stop comes after stop_at cycles or at the slice's first record,
        // whichever is first, because a short slice can end within stop_at.
        int waited;
        int first_count;
        first_count = mb_count;
        for (int c = 0; c < stop_at && mb_count == first_count; c++) @(negedge clk_i);
        stop = 1'b1;
        waited = 0;
        while (!slice_end && waited < 200) begin
          @(negedge clk_i);
          waited++;
        end
        stop = 1'b0;
        check(waited < 200, "no slice end within 200 cycles of the stop");
        repeat (50) @(negedge clk_i);
        check(u_mbsyn.u_seq.state_q == u_mbsyn.u_seq.ST_IDLE && !syn_valid, "syntax decoder idle after a stop");
        $display("stopped after %0d macroblocks, end in %0d cycles", mb_count, waited);
        $display("RESULT: %0d passed, %0d failed", passed, failed);
        $finish;
      end
      while (!slice_end) @(negedge clk_i);
      // A slice after a dropped one reports the gap it concealed, also when
      // the context was switched out in between
      gap_only = (drop_slice >= 0) && (err_bits == (ERR_W'(1) << ERR_MISSING_MB));
      if (drop_slice >= 0 && s == drop_slice + 1 && slices[s].pic == dropped_pic) begin
        check(slice_err && err_bits[ERR_MISSING_MB],
              $sformatf("slice %0d after the gap ended with slice error %0d, error bits %h", s,
                        slice_err, err_bits));
      end
      if (slice_err && expect_errors != 0) begin
        // The model conceals from the failing macroblock on
        check(pic_has_conceal(slices[s].pic), $sformatf("slice %0d error %h, model conceals nothing",
                                                        s, err_bits));
      end else if (!slices[s].hdr.cabac) begin
        check(!slice_err || gap_only, $sformatf("slice %0d ended with error bits %h", s, err_bits));
        check(bit_pos == bits.size(), $sformatf("slice %0d took %0d of %0d bits", s, bit_pos,
                                                bits.size()));
      end else begin
        check(!slice_err || gap_only, $sformatf("slice %0d ended with error bits %h", s, err_bits));
      end
      check(elem_index == elems[s].size() || slices[s].hdr.cabac == 0 || slice_err,
            $sformatf("slice %0d used %0d of %0d elements", s, elem_index, elems[s].size()));
      repeat (4) @(negedge clk_i);

      // One job per picture, each ended once its last slice is in
      if (job_each != 0 && s + 1 < n_slices && slices[s + 1].pic != slices[s].pic) begin
        repeat (20) @(negedge clk_i);
        job_end = 1'b1;
        repeat (2) @(negedge clk_i);
        while (busy) @(negedge clk_i);
        job_end = 1'b0;
        repeat (4) @(negedge clk_i);
      end
    end
    // Job end: a held slice end conceals the rest of its picture
    repeat (20) @(negedge clk_i);
    job_end = 1'b1;
    repeat (2) @(negedge clk_i);
    while (busy) @(negedge clk_i);
    job_end = 1'b0;
    repeat (2000) @(negedge clk_i);
`ifdef WITH_MVP
    check(rec_count == mb_count, $sformatf("%0d records out of the MVP for %0d macroblocks",
                                           rec_count, mb_count));
    check_colmv(n_slices);
`endif
    check(end_count == n_slices - (drop_slice >= 0 ? 1 : 0),
          $sformatf("%0d slice end markers for %0d slices", end_count, n_slices));
    check(mb_count > 0, "no macroblocks");
    check(mb_count == mbrefs.size(), $sformatf("%0d macroblock records for %0d in the model's pictures",
                                               mb_count, mbrefs.size()));
    check((missing_count > 0) == (expect_missing != 0),
          $sformatf("%0d MISSING_MB reports, %0s expected", missing_count,
                    expect_missing != 0 ? "some" : "none"));
    $display("%0d macroblocks, %0d switches", mb_count, switch_count);
    prof_report();
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle split of the decoder. The element, residual, output and room
  // stand-ins stall at random, so the split includes their stalls.
`define PROF_MBSYN u_mbsyn
`define PROF_BENCH "mbsyn"
`define PROF_COEF_STALL 1'b0
`define PROF_COEF_WRITE (pcm_wr_valid && pcm_wr_ready)
`include "tb_mbsyn_prof.svh"

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("ERROR: watchdog expired in slice %0d, element %0d, state %s", slice_index,
               elem_index, u_mbsyn.u_seq.state_q.name());
`ifdef WITH_MVP
      $display("MVP state %s, save %s, writes idle %0d, out %0d ready %0d, kind %s aw %0d cw %0d",
               u_mvp.state_q.name(), u_mvp.u_save.state_q.name(), u_mvp.writes_idle,
               u_mvp.out_valid_q, mb_ready, u_mvp.syn_q.hdr.kind.name(), u_mvp.aw_ready,
               u_mvp.cw_ready);
`endif
      $display("RESULT: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  initial cycles = 0;

endmodule
