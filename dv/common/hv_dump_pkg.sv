// ============================================================================
// hv_dump_pkg.sv : readers of the model's slice and macroblock dumps
// ============================================================================

package hv_dump_pkg;

  import hv_pkg::*;

  localparam string DUMP_DIR = "dv/tests/cases";

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct {
    int         pic;
    int         number;
    int         width_mbs;
    int         height_mbs;
    slice_hdr_t hdr;
  } dump_slice_t;

  // One macroblock of the .mb.txt file, lists indexed first
  typedef struct {
    int    pic;
    int    addr;
    int    x;
    int    y;
    int    slice;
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
    int    conceal;
    int    direct16;
    int    direct8;
    int    mode[16];
    int    pf[2][4];
    int    ri[2][4];
    int    rs[2][4];
    int    mvx[2][16];
    int    mvy[2][16];
    int    mvdx[2][16];
    int    mvdy[2][16];
    int    impl[4];
    int    nz[16];
    int    dbf[5];
    int    bs_v[16];
    int    bs_h[16];
  } dump_mb_t;

  // ==========================================================================
  // Lines
  // ==========================================================================

  function automatic int dump_key(int pic, int addr);
    return pic * 65536 + addr;
  endfunction

  // Integer fields of a line after the first skip words
  function automatic int parse_ints(string line, int skip, ref int values[$]);
    int pos;
    int start;
    int index;
    values.delete();
    pos   = 0;
    index = 0;
    while (pos < line.len()) begin
      while (pos < line.len() && (line[pos] == " " || line[pos] == "\n")) pos++;
      if (pos >= line.len()) break;
      start = pos;
      while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
      if (index >= skip) values.push_back(line.substr(start, pos - 1).atoi());
      index++;
    end
    return values.size();
  endfunction

  function automatic slice_type_e slice_type_of(string name);
    if (name == "SLICE_P") return slice_type_e'(0);
    if (name == "SLICE_B") return slice_type_e'(1);
    return slice_type_e'(2);
  endfunction

  function automatic wp_mode_e wp_mode_of(string name);
    if (name == "WP_EXPLICIT") return wp_mode_e'(1);
    if (name == "WP_IMPLICIT") return wp_mode_e'(2);
    return wp_mode_e'(0);
  endfunction

  // SLICE line of the .slice.txt file. The header is built for context 3
  // with the slice parameter tag of its index in the file.
  function automatic dump_slice_t parse_slice(string line, int index);
    dump_slice_t s;
    string       key;
    string       kind;
    string       wp;
    int          pic, number, first_mb, idr, nri, fnum, w, h, cabac, cidc, qp, cqo, cqo2, t8;
    int          ci, ds, d8, nr0, nr1, dbf, ao, bo, sid, slot, poc;
    void'($sscanf(line, "%s %d %d %d %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d",
                  key, pic, number, first_mb, kind, idr, nri, fnum, w, h, cabac, cidc, qp, cqo,
                  cqo2, t8, ci, ds, d8, wp, nr0, nr1, dbf, ao, bo, sid, slot, poc));
    s.pic                      = pic;
    s.number                   = number;
    s.width_mbs                = w;
    s.height_mbs               = h;
    s.hdr                      = '0;
    s.hdr.ctx                  = 5'd3;
    s.hdr.sp_tag               = 3'(index);
    s.hdr.first_mb             = MBADDR_W'(first_mb);
    s.hdr.slice_type           = slice_type_of(kind);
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
    s.hdr.wp_mode              = wp_mode_of(wp);
    s.hdr.num_ref_l0           = 6'(nr0);
    s.hdr.num_ref_l1           = 6'(nr1);
    s.hdr.dbf_idc              = 2'(dbf);
    s.hdr.alpha_off            = 5'(ao);
    s.hdr.beta_off             = 5'(bo);
    s.hdr.slice_id             = 8'(sid);
    s.hdr.cur_slot             = SLOT_W'(slot);
    s.hdr.cur_poc              = POC_W'(poc);
    return s;
  endfunction

  // ==========================================================================
  // Files
  // ==========================================================================

  // Every SLICE line of a case, in file order
  function automatic bit read_slices(string case_name, ref dump_slice_t slices[$]);
    int    handle;
    string line;
    string key;
    handle = $fopen($sformatf("%s/%s.slice.txt", DUMP_DIR, case_name), "r");
    if (handle == 0) return 0;
    while ($fgets(line, handle)) begin
      if (line.len() < 6 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key == "SLICE") slices.push_back(parse_slice(line, slices.size()));
    end
    $fclose(handle);
    return 1;
  endfunction

  // Every macroblock of a case by dump_key, and the last picture named
  function automatic bit read_mbs(string case_name, ref dump_mb_t mbs[int], output int max_pic);
    int    handle;
    string line;
    string key;
    int    pic;
    int    addr;
    int    values[$];
    max_pic = -1;
    handle  = $fopen($sformatf("%s/%s.mb.txt", DUMP_DIR, case_name), "r");
    if (handle == 0) return 0;
    while ($fgets(line, handle)) begin
      int list;
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s %d %d", key, pic, addr));
      if (pic > max_pic) max_pic = pic;
      case (key)
        "MB": begin
          dump_mb_t r;
          int       value[20];
          string    word[6];
          r = '{default: 0, mbc: "", part: "", sub: '{default: ""}};
          void'($sscanf(line, "%s %d %d %d %d %d %s %s %s %s %s %s %d %d %d %d %d %d %h %h %d %d %h",
                        key, r.pic, r.addr, r.x, r.y, r.slice, word[0], word[1], word[2], word[3],
                        word[4], word[5], r.t8x8, r.qp_y, r.qp_cb, r.qp_cr, r.i16_mode,
                        r.chroma_mode, r.nb_avail, r.cbf, r.conceal, r.direct16, r.direct8));
          r.mbc = word[0];
          r.part = word[1];
          r.sub = '{word[2], word[3], word[4], word[5]};
          mbs[dump_key(pic, addr)] = r;
        end
        "MODE": begin
          void'(parse_ints(line, 3, values));
          for (int i = 0; i < 16; i++) mbs[dump_key(pic, addr)].mode[i] = values[i];
        end
        "MOT": begin
          void'(parse_ints(line, 3, values));
          list = values[0];
          for (int i = 0; i < 4; i++) begin
            mbs[dump_key(pic, addr)].pf[list][i] = values[1+i];
            mbs[dump_key(pic, addr)].ri[list][i] = values[5+i];
            mbs[dump_key(pic, addr)].rs[list][i] = values[9+i];
          end
          for (int i = 0; i < 16; i++) begin
            mbs[dump_key(pic, addr)].mvx[list][i] = values[13+2*i];
            mbs[dump_key(pic, addr)].mvy[list][i] = values[14+2*i];
          end
        end
        "MVD": begin
          void'(parse_ints(line, 3, values));
          list = values[0];
          for (int i = 0; i < 16; i++) begin
            mbs[dump_key(pic, addr)].mvdx[list][i] = values[1+2*i];
            mbs[dump_key(pic, addr)].mvdy[list][i] = values[2+2*i];
          end
        end
        "IMPL": begin
          void'(parse_ints(line, 3, values));
          for (int i = 0; i < 4; i++) mbs[dump_key(pic, addr)].impl[i] = values[i];
        end
        "NZ": begin
          void'(parse_ints(line, 3, values));
          for (int i = 0; i < 16; i++) mbs[dump_key(pic, addr)].nz[i] = values[i];
        end
        "DBF": begin
          void'(parse_ints(line, 3, values));
          for (int i = 0; i < 5; i++) mbs[dump_key(pic, addr)].dbf[i] = values[i];
          for (int i = 0; i < 16; i++) begin
            mbs[dump_key(pic, addr)].bs_v[i] = values[5+i];
            mbs[dump_key(pic, addr)].bs_h[i] = values[21+i];
          end
        end
        default: ;
      endcase
    end
    $fclose(handle);
    return 1;
  endfunction

endpackage
