// ============================================================================
// tb_top_mb_trace.svh : macroblock trace of one context and picture
// ============================================================================

// Records of context +mbtrace=C in picture +mbtrace_pic=P (decoding order,
// counted from the first macroblock seen), from column +mbtrace_x=X on
int mbtrace_ctx;
int mbtrace_pic;
int mbtrace_x;
int mbtrace_e_pic [NUM_CTX];
int mbtrace_r_pic [NUM_CTX];
int mbtrace_beat;
bit mbtrace_on;
bit mbtrace_r_active;

initial begin
  mbtrace_on = $value$plusargs("mbtrace=%d", mbtrace_ctx);
  if (!$value$plusargs("mbtrace_pic=%d", mbtrace_pic)) mbtrace_pic = 0;
  if (!$value$plusargs("mbtrace_x=%d", mbtrace_x)) mbtrace_x = 0;
  for (int c = 0; c < NUM_CTX; c++) begin
    mbtrace_e_pic[c] = -1;
    mbtrace_r_pic[c] = -1;
  end
  mbtrace_beat     = 0;
  mbtrace_r_active = 0;
end

always @(posedge clk) begin
  if (rst_n && powered && mbtrace_on) begin
    // E output
    if (u_dut.u_estage.mb_valid_o && u_dut.u_estage.mb_ready_i) begin
      automatic mb_rec_t rec = u_dut.u_estage.mb_o;
      if (rec.hdr.kind == REC_MB && rec.hdr.first_in_pic) mbtrace_e_pic[rec.hdr.ctx]++;
      if (int'(rec.hdr.ctx) == mbtrace_ctx && mbtrace_e_pic[mbtrace_ctx] == mbtrace_pic) begin
        if (rec.hdr.kind != REC_MB) begin
          $display("MBTRACE %0d E marker %s tag %0d", top_cycle, rec.hdr.kind.name(),
                   rec.hdr.sp_tag);
        end else if (int'(rec.hdr.mb_x) >= mbtrace_x) begin
          $display("MBTRACE %0d E mb %0d %0d tag %0d %s mv0 %0d %0d slot0 %0d pf %b qp %0d",
                   top_cycle, rec.hdr.mb_x, rec.hdr.mb_y, rec.hdr.sp_tag, rec.mbc.name(),
                   $signed(rec.mv[0][0].x), $signed(rec.mv[0][0].y), rec.ref_slot[0][0],
                   rec.pred_flag[0], rec.qp_y);
        end
      end
    end

    // R output
    if (u_dut.rd_hdr_valid && u_dut.rd_hdr_ready) begin
      automatic rd_hdr_t hdr = u_dut.rd_hdr;
      if (hdr.hdr.kind == REC_MB && hdr.hdr.first_in_pic) mbtrace_r_pic[hdr.hdr.ctx]++;
      mbtrace_r_active = (int'(hdr.hdr.ctx) == mbtrace_ctx) &&
                         (mbtrace_r_pic[mbtrace_ctx] == mbtrace_pic) &&
                         (hdr.hdr.kind == REC_MB) && (int'(hdr.hdr.mb_x) >= mbtrace_x);
      mbtrace_beat = 0;
      if (mbtrace_r_active) begin
        $display("MBTRACE %0d R mb %0d %0d tag %0d qp %0d", top_cycle, hdr.hdr.mb_x,
                 hdr.hdr.mb_y, hdr.hdr.sp_tag, hdr.qp_y);
      end
    end
    if (u_dut.rd_pix_valid && u_dut.rd_pix_ready) begin
      if (mbtrace_r_active) begin
        $display("MBTRACE %0d R beat %0d %032h", top_cycle, mbtrace_beat, u_dut.rd_pix.data);
      end
      mbtrace_beat++;
    end

    // MC windows and slice parameter words
    if (u_dut.u_rstage.u_mc.win_valid && u_dut.u_rstage.u_mc.win_ready
        && int'(u_dut.u_rstage.u_mc.win.ctx) == mbtrace_ctx
        && mbtrace_r_pic[mbtrace_ctx] >= mbtrace_pic - 1 && mbtrace_r_pic[mbtrace_ctx] <= mbtrace_pic) begin
      automatic hv_mc_pkg::mc_win_t win = u_dut.u_rstage.u_mc.win;
      $display("MBTRACE %0d MC win mb %0d %0d blk %0d kind %s slot %0d wp %s den %0d w %0d o %0d tag %0d",
               top_cycle, u_dut.u_rstage.u_mc.u_front.rec_q.hdr.mb_x,
               u_dut.u_rstage.u_mc.u_front.rec_q.hdr.mb_y, win.blk, win.kind.name(), win.slot,
               win.wp.mode.name(), win.wp.luma_den, $signed(win.wp.wgt[0].w),
               $signed(win.wp.wgt[0].o), u_dut.u_rstage.u_mc.u_front.rec_q.hdr.sp_tag);
    end
    if (u_dut.u_rstage.u_mc.u_front.state_q != 0
        && int'(u_dut.u_rstage.u_mc.u_front.rec_q.hdr.ctx) == mbtrace_ctx
        && mbtrace_r_pic[mbtrace_ctx] >= mbtrace_pic - 1 && mbtrace_r_pic[mbtrace_ctx] <= mbtrace_pic) begin
      if (u_dut.u_rstage.u_mc.sp_rd_valid_o && u_dut.u_rstage.u_mc.sp_rd_ready_i) begin
        $display("MBTRACE %0d MC sp read entry %0d word %h", top_cycle,
                 u_dut.u_rstage.u_mc.sp_rd_o.entry, u_dut.u_rstage.u_mc.sp_rd_o.word);
      end
      if (u_dut.u_rstage.u_mc.sp_rdata_valid_i) begin
        $display("MBTRACE %0d MC sp data %h", top_cycle, u_dut.u_rstage.u_mc.sp_rdata_i);
      end
    end

    // Slice parameter table traffic
    if (mbtrace_r_pic[mbtrace_ctx] >= mbtrace_pic - 1 && mbtrace_r_pic[mbtrace_ctx] <= mbtrace_pic) begin
    if (u_dut.sp_wr_valid && (u_dut.sp_wr.word == 9'h60 || u_dut.sp_wr.word == 9'h61)) begin
      $display("MBTRACE %0d SP write entry %0d word %h data %h", top_cycle, u_dut.sp_wr.entry,
               u_dut.sp_wr.word, u_dut.sp_wr.data);
    end
    if (u_dut.sp_alloc_req && u_dut.sp_alloc_gnt) begin
      $display("MBTRACE %0d SP alloc %0d", top_cycle, u_dut.sp_alloc_tag);
    end
    for (int f = 0; f < 2; f++) begin
      if (u_dut.sp_free_valid[f]) begin
        $display("MBTRACE %0d SP free %0d by %0d", top_cycle, u_dut.sp_free_tag[f], f);
      end
    end
    end

    // D traffic of the context
    if (u_dut.u_mem.rd_req_valid_i[RD_DBF] === 1'b1 && u_dut.u_mem.rd_req_ready_o[RD_DBF] === 1'b1
        && int'(u_dut.u_mem.rd_req_i[RD_DBF].ctx) == mbtrace_ctx
        && mbtrace_r_pic[mbtrace_ctx] == mbtrace_pic) begin
      $display("MBTRACE %0d D read %h len %0d win %0d", top_cycle,
               u_dut.u_mem.rd_req_i[RD_DBF].addr, u_dut.u_mem.rd_req_i[RD_DBF].len,
               u_dut.u_mem.rd_req_i[RD_DBF].win);
    end
    if (u_dut.wreq_valid[WR_DBF] === 1'b1 && u_dut.wreq_ready[WR_DBF] === 1'b1
        && int'(u_dut.wreq[WR_DBF].ctx) == mbtrace_ctx
        && mbtrace_r_pic[mbtrace_ctx] == mbtrace_pic) begin
      $display("MBTRACE %0d D write %h len %0d win %0d", top_cycle, u_dut.wreq[WR_DBF].addr,
               u_dut.wreq[WR_DBF].len, u_dut.wreq[WR_DBF].win);
    end
  end
end
