// ============================================================================
// hv_stage_profile.svh : stage profile, CABAD elements and E output timing
// ============================================================================

// Included inside a bench module that instantiates hv_top as u_dut, with
// clk, rst_n and HV_PROFILE_NOW, the bench's cycle count, defined.

// ==========================================================================
// Stage and unit profile
// ==========================================================================

// Each cycle a unit is blocked (its output offered and not taken), busy
// (working, by its own busy flag or an element in flight) or starved
typedef enum int {
  U_E,
  U_BSFE,
  U_PICMGR,
  U_MBSYN,
  U_CAVLC,
  U_CABAD,
  U_MVP,
  U_R,
  U_IQIT,
  U_INTRA,
  U_MC,
  U_D,
  U_DBF_WB,
  U_DBF_NV12,
  NUM_UNITS
} unit_e;

localparam string UNIT_NAME[NUM_UNITS] = '{
    "E", "E.bsfe", "E.picmgr", "E.mbsyn", "E.cavlc", "E.cabad", "E.mvp",
    "R", "R.iqit", "R.intra", "R.mc",
    "D", "D.wb", "D.nv12"
};

logic [NUM_UNITS-1:0] unit_busy;
logic [NUM_UNITS-1:0] unit_blocked;
longint unsigned      count_busy    [NUM_UNITS];
longint unsigned      count_blocked [NUM_UNITS];
longint unsigned      count_starved [NUM_UNITS];
longint unsigned      profile_cycles;
bit                   profile_on = 0;

// Jobs in flight in the R units that have a done pulse and no output handshake
int unsigned          iqit_jobs;
int unsigned          intra_jobs;

always_comb begin
  unit_busy    = '0;
  unit_blocked = '0;

  // E stage and its units
  unit_blocked[U_E]        = u_dut.u_estage.mb_valid_o && !u_dut.u_estage.mb_ready_i;
  unit_busy[U_E]           = u_dut.u_estage.busy_o;
  unit_blocked[U_BSFE]     = (u_dut.u_estage.u_front.u_bsfe.slice_valid_o &&
                              !u_dut.u_estage.u_front.u_bsfe.slice_ready_i) ||
                             (u_dut.u_estage.u_front.u_bsfe.pm_valid_o &&
                              !u_dut.u_estage.u_front.u_bsfe.pm_ready_i);
  unit_busy[U_BSFE]        = u_dut.u_estage.u_front.u_bsfe.busy_o;
  unit_blocked[U_PICMGR]   = u_dut.u_estage.u_front.u_picmgr.out_valid_o &&
                             !u_dut.u_estage.u_front.u_picmgr.out_ready_i;
  unit_busy[U_PICMGR]      = u_dut.u_estage.u_front.u_picmgr.busy_o;
  unit_blocked[U_MBSYN]    = u_dut.u_estage.u_syn.u_mbsyn.syn_valid_o &&
                             !u_dut.u_estage.u_syn.u_mbsyn.syn_ready_i;
  unit_busy[U_MBSYN]       = u_dut.u_estage.u_syn.u_mbsyn.busy_o;
  unit_blocked[U_CAVLC]    = u_dut.u_estage.u_syn.u_cavlc.coef_wr_valid_o &&
                             !u_dut.u_estage.u_syn.u_cavlc.coef_wr_ready_i;
  unit_busy[U_CAVLC]       = u_dut.u_estage.u_syn.u_cavlc.busy_o &&
                             u_dut.u_estage.u_syn.u_cavlc.br_valid_i;
  unit_blocked[U_CABAD]    = u_dut.u_estage.u_syn.u_cabad.coef_wr_valid_o &&
                             !u_dut.u_estage.u_syn.u_cabad.coef_wr_ready_i;
  unit_busy[U_CABAD]       = !u_dut.u_estage.u_syn.u_cabad.idle_o &&
                             u_dut.u_estage.u_syn.u_cabad.br_valid_i;
  unit_blocked[U_MVP]      = u_dut.u_estage.u_mvp.mb_valid_o &&
                             !u_dut.u_estage.u_mvp.mb_ready_i;
  unit_busy[U_MVP]         = u_dut.u_estage.u_mvp.busy_o;

  // R stage and its units
  unit_blocked[U_R]        = (u_dut.u_rstage.hdr_valid_o && !u_dut.u_rstage.hdr_ready_i) ||
                             (u_dut.u_rstage.pix_valid_o && !u_dut.u_rstage.pix_ready_i);
  unit_busy[U_R]           = u_dut.u_rstage.busy_o;
  unit_busy[U_IQIT]        = iqit_jobs != 0;
  unit_busy[U_INTRA]       = intra_jobs != 0 &&
                             !(u_dut.u_rstage.u_intra.inter_ready_o &&
                               !u_dut.u_rstage.u_intra.inter_valid_i);
  unit_blocked[U_MC]       = u_dut.u_rstage.u_mc.pred_valid_o &&
                             !u_dut.u_rstage.u_mc.pred_ready_i;
  unit_busy[U_MC]          = u_dut.u_rstage.u_mc.busy_o;

  // D stage and its writers
  unit_blocked[U_D]        = (u_dut.u_dbf.dbf_wreq_valid_o && !u_dut.u_dbf.dbf_wreq_ready_i) ||
                             (u_dut.u_dbf.dbf_wdat_valid_o && !u_dut.u_dbf.dbf_wdat_ready_i);
  unit_busy[U_D]           = u_dut.u_dbf.busy_o;
  unit_blocked[U_DBF_WB]   = (u_dut.u_dbf.u_wb.wreq_valid_o && !u_dut.u_dbf.u_wb.wreq_ready_i) ||
                             (u_dut.u_dbf.u_wb.wdat_valid_o && !u_dut.u_dbf.u_wb.wdat_ready_i);
  unit_busy[U_DBF_WB]      = !u_dut.u_dbf.u_wb.idle_o;
  unit_blocked[U_DBF_NV12] = (u_dut.u_dbf.u_nv12.wreq_valid_o &&
                              !u_dut.u_dbf.u_nv12.wreq_ready_i) ||
                             (u_dut.u_dbf.u_nv12.wdat_valid_o &&
                              !u_dut.u_dbf.u_nv12.wdat_ready_i);
  unit_busy[U_DBF_NV12]    = !u_dut.u_dbf.u_nv12.idle_o;
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    iqit_jobs  <= 0;
    intra_jobs <= 0;
  end else begin
    iqit_jobs <= iqit_jobs +
                 ((u_dut.u_rstage.u_iqit.job_valid_i && u_dut.u_rstage.u_iqit.job_ready_o) ? 1 : 0) -
                 ((u_dut.u_rstage.u_iqit.done_o && iqit_jobs != 0) ? 1 : 0);
    intra_jobs <= intra_jobs +
                  ((u_dut.u_rstage.u_intra.job_valid_i && u_dut.u_rstage.u_intra.job_ready_o) ? 1 : 0) -
                  ((u_dut.u_rstage.u_intra.done_o && intra_jobs != 0) ? 1 : 0);
  end
end

always @(posedge clk) begin
  if (rst_n && profile_on) begin
    profile_cycles++;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_blocked[u]) count_blocked[u]++;
      else if (unit_busy[u]) count_busy[u]++;
      else count_starved[u]++;
    end
  end
end

function automatic void profile_clear();
  profile_cycles = 0;
  for (int u = 0; u < NUM_UNITS; u++) begin
    count_busy[u]    = 0;
    count_blocked[u] = 0;
    count_starved[u] = 0;
  end
endfunction

function automatic void profile_report(string label, longint unsigned macroblocks);
  if (macroblocks == 0) macroblocks = 1;
  $display("PERF profile %s cycles %0d mbs %0d", label, profile_cycles, macroblocks);
  for (int u = 0; u < NUM_UNITS; u++) begin
    $display("PERF unit %s %s busy %0d starved %0d blocked %0d", label, UNIT_NAME[u],
             count_busy[u], count_starved[u], count_blocked[u]);
  end
endfunction

// ==========================================================================
// CABAD elements, by request handshake and response
// ==========================================================================

longint unsigned cabad_requests;
longint unsigned cabad_responses;
longint unsigned cabad_element_cycles;
longint unsigned cabad_init_cycles;
bit              cabad_in_init;
int unsigned     cabad_open;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cabad_open    <= 0;
    cabad_in_init <= 1'b0;
  end else begin
    if (profile_on && cabad_open != 0) begin
      if (cabad_in_init) cabad_init_cycles++;
      else cabad_element_cycles++;
    end
    if (u_dut.u_estage.u_syn.u_cabad.se_req_valid_i && u_dut.u_estage.u_syn.u_cabad.se_req_ready_o) begin
      if (profile_on) cabad_requests++;
      cabad_in_init <= u_dut.u_estage.u_syn.u_cabad.se_req_i.kind inside {SE_ENGINE_INIT, SE_SLICE_INIT,
                                                                    SE_SAVE, SE_RESTORE};
    end
    if (u_dut.u_estage.u_syn.u_cabad.se_rsp_valid_o && profile_on) cabad_responses++;
    cabad_open <= cabad_open +
                  ((u_dut.u_estage.u_syn.u_cabad.se_req_valid_i &&
                    u_dut.u_estage.u_syn.u_cabad.se_req_ready_o) ? 1 : 0) -
                  ((u_dut.u_estage.u_syn.u_cabad.se_rsp_valid_o && cabad_open != 0) ? 1 : 0);
  end
end

// ==========================================================================
// Macroblock records leaving E, grants and job ends
// ==========================================================================

longint unsigned grant_cycle      [NUM_CTX];
bit              pic_open         [NUM_CTX];
longint unsigned last_mb_cycle    [NUM_CTX];
bit              last_mb_seen     [NUM_CTX];
longint unsigned last_pic_cycle   [NUM_CTX];
bit              pic_end_open     [NUM_CTX];
longint unsigned row_start_cycle  [NUM_CTX];
longint unsigned row_longest      [NUM_CTX];
longint unsigned row_total        [NUM_CTX];
int unsigned     rows_done        [NUM_CTX];
longint unsigned mbs_out          [NUM_CTX];
longint unsigned pic_start_sum;
longint unsigned pic_start_count;
longint unsigned pic_end_sum;
longint unsigned pic_end_count;
longint unsigned slice_gap_sum;
longint unsigned slice_gap_count;
longint unsigned mb_gap_sum;
longint unsigned mb_gap_count;
int              watch_ctx = -1;
longint unsigned watch_first_mb;
bit              watch_seen;

wire     e_out_fire  = u_dut.u_estage.mb_valid_o && u_dut.u_estage.mb_ready_i;
wire     grant_fire  = u_dut.u_estage.grant_valid_i && u_dut.u_estage.grant_ready_o;
wire     done_fire   = u_dut.u_estage.job_done_valid_o && u_dut.u_estage.job_done_ready_i;
mb_rec_t e_out;
grant_t  grant_now;
assign e_out     = u_dut.u_estage.mb_o;
assign grant_now = u_dut.u_estage.grant_i;

always @(posedge clk) begin
  if (rst_n) begin
    if (grant_fire && grant_now.new_job) begin
      grant_cycle[grant_now.ctx] = `HV_PROFILE_NOW;
      pic_open[grant_now.ctx]    = 1;
    end

    if (e_out_fire && e_out.hdr.kind == REC_MB) begin
      automatic int c = int'(e_out.hdr.ctx);
      mbs_out[c]++;
      if (e_out.hdr.first_in_pic) begin
        row_start_cycle[c] = `HV_PROFILE_NOW;
        if (pic_open[c] && profile_on) begin
          pic_start_sum += `HV_PROFILE_NOW - grant_cycle[c];
          pic_start_count++;
        end
        pic_open[c] = 0;
      end else if (last_mb_seen[c] && profile_on) begin
        if (e_out.hdr.first_in_slice) begin
          slice_gap_sum += `HV_PROFILE_NOW - last_mb_cycle[c];
          slice_gap_count++;
        end else begin
          mb_gap_sum += `HV_PROFILE_NOW - last_mb_cycle[c];
          mb_gap_count++;
        end
      end
      if (e_out.hdr.row_end) begin
        if (`HV_PROFILE_NOW - row_start_cycle[c] > row_longest[c]) begin
          row_longest[c] = `HV_PROFILE_NOW - row_start_cycle[c];
        end
        row_total[c] += `HV_PROFILE_NOW - row_start_cycle[c];
        rows_done[c]++;
        row_start_cycle[c] = `HV_PROFILE_NOW;
      end
      if (e_out.hdr.last_in_pic) begin
        last_pic_cycle[c] = `HV_PROFILE_NOW;
        pic_end_open[c]   = 1;
        last_mb_seen[c]   = 0;
      end else begin
        last_mb_cycle[c] = `HV_PROFILE_NOW;
        last_mb_seen[c]  = 1;
      end
      if (c == watch_ctx && !watch_seen) begin
        watch_first_mb = `HV_PROFILE_NOW;
        watch_seen     = 1;
      end
    end

    if (done_fire) begin
      automatic int c = int'(u_dut.u_estage.job_done_o.ctx);
      if (pic_end_open[c] && profile_on) begin
        pic_end_sum += `HV_PROFILE_NOW - last_pic_cycle[c];
        pic_end_count++;
      end
      pic_end_open[c] = 0;
    end
  end
end

function automatic void fixed_report();
  $display("PERF fixed picture_start %0d %0d picture_end %0d %0d slice_gap %0d %0d mb_gap %0d %0d",
           pic_start_sum, pic_start_count, pic_end_sum, pic_end_count, slice_gap_sum,
           slice_gap_count, mb_gap_sum, mb_gap_count);
endfunction

// Stage profile and fixed costs in cycles per macroblock, for a log reader
function automatic void profile_summary(string label, longint unsigned macroblocks);
  real per_mb;
  per_mb = (macroblocks != 0) ? 1.0 / real'(macroblocks) : 0.0;
  $display("MEASURE profile %s: %0d cycles, %0d macroblocks", label, profile_cycles, macroblocks);
  for (int u = 0; u < NUM_UNITS; u++) begin
    $display("MEASURE profile %s %-8s busy %7.1f starved %7.1f blocked %7.1f cycles per macroblock",
             label, UNIT_NAME[u], real'(count_busy[u]) * per_mb, real'(count_starved[u]) * per_mb,
             real'(count_blocked[u]) * per_mb);
  end
  if (pic_start_count != 0) begin
    $display("MEASURE profile %s picture start, grant to first macroblock out of E: %0d cycles over %0d pictures",
             label, pic_start_sum / pic_start_count, pic_start_count);
  end
  if (pic_end_count != 0) begin
    $display("MEASURE profile %s picture end, last macroblock out of E to job end: %0d cycles over %0d pictures",
             label, pic_end_sum / pic_end_count, pic_end_count);
  end
  if (slice_gap_count != 0 && mb_gap_count != 0) begin
    $display("MEASURE profile %s slice, gap before a first macroblock less the mean gap: %0d cycles over %0d slices",
             label, slice_gap_sum / slice_gap_count - mb_gap_sum / mb_gap_count, slice_gap_count);
  end
endfunction
