// ============================================================================
// tb_mvp_chain.svh : MVP behind the syntax decoder, with its memory
// ============================================================================

  logic       ref_valid;
  ref_entry_t ref_entry;
  slice_hdr_t ref_hdr = '0;
  logic       mb_valid;
  logic       mb_ready;
  mb_rec_t    mb_rec;
  logic       mvp_busy;

  logic       mvp_save_done;
  logic       mvp_restore_done;
  logic       mvp_sv_req_valid;
  logic       mvp_sv_req_ready;
  mem_req_t   mvp_sv_req;
  logic       mvp_sv_rsp_valid;
  logic       mvp_sv_rsp_ready;
  mem_rsp_t   mvp_sv_rsp;
  logic       mvp_sv_wreq_valid;
  logic       mvp_sv_wreq_ready;
  mem_req_t   mvp_sv_wreq;
  logic       mvp_sv_wdat_valid;
  logic       mvp_sv_wdat_ready;
  mem_wdat_t  mvp_sv_wdat;
  logic       mvp_sv_wrsp_valid;
  logic       mvp_sv_wrsp_ready;
  mem_wrsp_t  mvp_sv_wrsp;

  logic       mv_req_valid;
  logic       mv_req_ready;
  mem_req_t   mv_req;
  logic       mv_rsp_valid;
  logic       mv_rsp_ready;
  mem_rsp_t   mv_rsp;
  logic       mv_wreq_valid;
  logic       mv_wreq_ready;
  mem_req_t   mv_wreq;
  logic       mv_wdat_valid;
  logic       mv_wdat_ready;
  mem_wdat_t  mv_wdat;
  logic       mv_wrsp_valid;
  logic       mv_wrsp_ready;
  mem_wrsp_t  mv_wrsp;

  hv_mvp u_mvp (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .stop_i              (1'b0),
    .ctx_i               (5'd3),
    .work_base_i         (40'h10_0000),
    .frame_base_i        (40'h80_0000),
    .slot_stride_i       (PAGE_W'(16)),
    .syn_valid_i         (syn_valid),
    .syn_ready_o         (syn_ready),
    .syn_i               (syn),
    .syn_above_i         (syn_above),
    .syn_edge_i          (syn_edge),
    .syn_hdr_i           (syn_hdr),
    .pic_start_i         (pic_start),
    .ref_valid_i         (ref_valid),
    .ref_i               (ref_entry),
    .ref_hdr_i           (ref_hdr),
    .hold_i              (1'b0),
    .above_start_valid_i (above_start_valid),
    .above_start_i       (above_start),
    .above_valid_o       (above_valid),
    .above_ready_i       (above_ready),
    .above_o             (above_win),
    .mb_valid_o          (mb_valid),
    .mb_ready_i          (mb_ready),
    .mb_o                (mb_rec),
    .save_req_i          (mvp_save_req),
    .save_done_o         (mvp_save_done),
    .restore_req_i       (mvp_restore_req),
    .restore_done_o      (mvp_restore_done),
    .resume_tag_valid_i  (1'b0),
    .resume_tag_i        (slice_hdr.sp_tag),
    .sv_req_valid_o      (mvp_sv_req_valid),
    .sv_req_ready_i      (mvp_sv_req_ready),
    .sv_req_o            (mvp_sv_req),
    .sv_rsp_valid_i      (mvp_sv_rsp_valid),
    .sv_rsp_ready_o      (mvp_sv_rsp_ready),
    .sv_rsp_i            (mvp_sv_rsp),
    .sv_wreq_valid_o     (mvp_sv_wreq_valid),
    .sv_wreq_ready_i     (mvp_sv_wreq_ready),
    .sv_wreq_o           (mvp_sv_wreq),
    .sv_wdat_valid_o     (mvp_sv_wdat_valid),
    .sv_wdat_ready_i     (mvp_sv_wdat_ready),
    .sv_wdat_o           (mvp_sv_wdat),
    .sv_wrsp_valid_i     (mvp_sv_wrsp_valid),
    .sv_wrsp_ready_o     (mvp_sv_wrsp_ready),
    .sv_wrsp_i           (mvp_sv_wrsp),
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
    .busy_o              (mvp_busy)
  );

  // ==========================================================================
  // Reference lists of every slice, from the slice file
  // ==========================================================================

  typedef struct {
    int pic;
    int slice;
    int idx;
    int slot;
    int poc;
    int long_term;
  } ref_line_t;

  ref_line_t ref_lines[$];

  task automatic load_refs();
    int    fd;
    string line;
    string key;
    ref_line_t r;
    int    list;
    fd = $fopen($sformatf("dv/tests/cases/%s.slice.txt", case_name), "r");
    while ($fgets(line, fd)) begin
      if (line.len() < 4 || line.substr(0, 3) != "REF ") continue;
      void'($sscanf(line, "%s %d %d %d %d %d %d %d", key, r.pic, r.slice, list, r.idx, r.slot,
                    r.poc, r.long_term));
      if (list == 0) ref_lines.push_back(r);
    end
    $fclose(fd);
  endtask

  // Slice index s of the stream is picture pic, slice number within it
  task automatic send_refs(int pic, int slice_no);
    foreach (ref_lines[i]) begin
      if (ref_lines[i].pic == pic && ref_lines[i].slice == slice_no) begin
        @(negedge clk_i);
        ref_hdr             = slices[slice_index].hdr;
        ref_valid           = 1'b1;
        ref_entry           = '0;
        ref_entry.list      = 1'b0;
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

  // ==========================================================================
  // DRAM model for the MVP client: random latency and backpressure
  // ==========================================================================

  logic [AXI_DATA_W-1:0] dram [longint];
  mem_req_t              rd_queue[$];
  int                    rd_beat;
  int                    rd_wait;
  mem_req_t              wr_queue[$];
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

      if (mv_req_valid && mv_req_ready) begin
        rd_queue.push_back(mv_req);
      end
      if (mv_wreq_valid && mv_wreq_ready) begin
        wr_queue.push_back(mv_wreq);
      end

      // Write data in request order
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
      end else if (!mv_wrsp_valid && wrsp_queue.size() != 0) begin
        if (wrsp_wait == 0) begin
          mv_wrsp_valid <= 1'b1;
          mv_wrsp       <= wrsp_queue.pop_front();
          wrsp_wait     <= $urandom_range(30);
        end else begin
          wrsp_wait <= wrsp_wait - 1;
        end
      end

      // Reads in order, after a random latency
      if (mv_rsp_valid && mv_rsp_ready) begin
        mv_rsp_valid <= 1'b0;
        if (rd_beat == int'(rd_queue[0].len)) begin
          void'(rd_queue.pop_front());
          rd_beat <= 0;
          rd_wait <= $urandom_range(40);
        end else begin
          rd_beat <= rd_beat + 1;
        end
      end else if (!mv_rsp_valid && rd_queue.size() != 0) begin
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
  // Save memory of the MVP
  // ==========================================================================

  logic [AXI_DATA_W-1:0] mvp_save_mem [64];
  int                    mvp_wbeat;
  int                    mvp_rbeat;
  int                    mvp_rlen;
  bit                    mvp_wrsp_pend;
  bit                    mvp_rd_active;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mvp_sv_wrsp_valid <= 1'b0;
      mvp_sv_rsp_valid  <= 1'b0;
      mvp_wrsp_pend     <= 0;
      mvp_rd_active     <= 0;
      mvp_wbeat         <= 0;
    end else begin
      mvp_sv_req_ready  <= ($urandom_range(99) < 50);
      mvp_sv_wreq_ready <= ($urandom_range(99) < 50);
      mvp_sv_wdat_ready <= ($urandom_range(99) < 60);
      if (mvp_sv_wdat_valid && mvp_sv_wdat_ready) begin
        mvp_save_mem[mvp_wbeat] <= mvp_sv_wdat.data;
        mvp_wbeat               <= mvp_sv_wdat.last ? 0 : mvp_wbeat + 1;
        if (mvp_sv_wdat.last) mvp_wrsp_pend <= 1;
      end
      if (mvp_sv_wrsp_valid && mvp_sv_wrsp_ready) begin
        mvp_sv_wrsp_valid <= 1'b0;
      end else if (mvp_wrsp_pend) begin
        mvp_sv_wrsp_valid <= 1'b1;
        mvp_sv_wrsp       <= '0;
        mvp_wrsp_pend     <= 0;
      end
      if (mvp_sv_req_valid && mvp_sv_req_ready) begin
        mvp_rd_active <= 1;
        mvp_rbeat     <= 0;
        mvp_rlen      <= int'(mvp_sv_req.len);
      end
      if (mvp_sv_rsp_valid && mvp_sv_rsp_ready) begin
        mvp_sv_rsp_valid <= 1'b0;
        mvp_rbeat        <= mvp_rbeat + 1;
        if (mvp_rbeat == mvp_rlen) mvp_rd_active <= 0;
      end else if (mvp_rd_active && !mvp_sv_rsp_valid && $urandom_range(1)) begin
        mvp_sv_rsp_valid <= 1'b1;
        mvp_sv_rsp.data  <= mvp_save_mem[mvp_rbeat];
        mvp_sv_rsp.last  <= (mvp_rbeat == mvp_rlen);
        mvp_sv_rsp.tag   <= '0;
        mvp_sv_rsp.err   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Records to R
  // ==========================================================================

  int rec_pic;
  int rec_count;
  bit emitted [int];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mb_ready  <= 1'b0;
      rec_count <= 0;
    end else begin
      mb_ready <= ($urandom_range(99) < 70);
      if (mb_valid && mb_ready && mb_rec.hdr.kind == REC_MB) begin
        rec_count <= rec_count + 1;
        check_rec(mb_rec, rec_pic_of(mb_rec.hdr.sp_tag), int'(u_mvp.hdr_q.width_mbs));
        emitted[rec_pic_of(mb_rec.hdr.sp_tag) * 65536 + int'(mb_rec.hdr.mb_y)
                * int'(u_mvp.hdr_q.width_mbs) + int'(mb_rec.hdr.mb_x)] = 1;
      end
    end
  end

  // The slice parameter tag of each record gives its picture
  int tag_pic [8];

  function automatic int rec_pic_of(logic [SP_TAG_W-1:0] tag);
    return tag_pic[tag];
  endfunction

  // ==========================================================================
  // Co-located motion of the last picture held in each slot
  // ==========================================================================

  task automatic check_colmv(int n_slices);
    int     last_pic [NUM_SLOTS];
    int     pic_size;
    mbref_t r;
    foreach (last_pic[i]) last_pic[i] = -1;
    for (int s = 0; s < n_slices; s++) begin
      last_pic[slices[s].hdr.cur_slot] = slices[s].pic;
    end
    pic_size = int'(slices[0].hdr.width_mbs) * int'(slices[0].hdr.height_mbs);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (last_pic[slot] < 0) continue;
      for (int addr = 0; addr < pic_size; addr++) begin
        longint base;
        bit     ok;
        // A slice tail after an error is concealed only by a later slice
        if (!mbrefs.exists(last_pic[slot] * 65536 + addr)) continue;
        if (!emitted.exists(last_pic[slot] * 65536 + addr)) continue;
        if (last_pic[slot] == dropped_pic && addr >= dropped_lo && addr <= dropped_hi) continue;
        r    = mbrefs[last_pic[slot] * 65536 + addr];
        base = 64'h80_0000 + longint'(slot) * 16 * 4096 + 384 * pic_size + 128 * addr;
        ok   = 1;
        for (int b = 0; b < 16; b++) begin
          logic [AXI_DATA_W-1:0] word;
          word = dram_read(base + 16 * (b / 4));
          if (int'($signed(word[32*(b%4) +: 16])) != (r.pf[b/4] != 0 ? r.mvx[b] : 0)
              || int'($signed(word[32*(b%4) + 16 +: 16])) != (r.pf[b/4] != 0 ? r.mvy[b] : 0)) begin
            ok = 0;
          end
        end
        for (int k = 0; k < 4; k++) begin
          logic [AXI_DATA_W-1:0] word;
          logic [63:0]           entry;
          word  = dram_read(base + 64 + 16 * (k / 2));
          entry = word[64*(k%2) +: 64];
          if (entry[0] != (r.pf[k] == 0) || (r.pf[k] != 0 && int'(entry[15:8]) != r.rs[k])
              || (r.pf[k] != 0 && int'(entry[23:16]) != r.ri[k])) begin
            ok = 0;
          end
        end
        check(ok, $sformatf("co-located motion of pic %0d mb %0d in slot %0d", last_pic[slot],
                            addr, slot));
      end
    end
  endtask
