// ============================================================================
// tb_mbsyn_prof.svh : cycle split of the macroblock syntax decoder
// ============================================================================

// The including bench defines PROF_MBSYN, PROF_BENCH, PROF_COEF_STALL and
// PROF_COEF_WRITE. A busy cycle goes to the first bucket that matches below.

typedef enum int {
  PB_SLICE,
  PB_SWITCH,
  PB_HOLD,
  PB_ABOVE,
  PB_MB_START,
  PB_SKIP,
  PB_EOS,
  PB_TYPE,
  PB_INTRA,
  PB_PRED,
  PB_HEADER,
  PB_RES_REQ,
  PB_RES_DEC,
  PB_RES_COEF,
  PB_RES_STEP,
  PB_PCM,
  PB_LAYER_END,
  PB_EMIT_OUT,
  PB_EMIT_ROOM,
  PB_EMIT,
  PB_OTHER,
  PB_COUNT
} prof_bucket_e;

longint prof_cycles [PB_COUNT];
longint prof_reader_wait;
longint prof_cabad_wait;
longint prof_mbs;
longint prof_first;
longint prof_last;
longint prof_now;
longint prof_bins;
longint prof_fires;
longint prof_elems;
longint prof_coefs;
longint prof_e_cycles;
longint prof_e_waiting;
longint prof_e_front;
longint prof_e_end;

initial begin
  foreach (prof_cycles[b]) prof_cycles[b] = 0;
  prof_reader_wait = 0;
  prof_cabad_wait  = 0;
  prof_mbs         = 0;
  prof_first       = -1;
  prof_last        = 0;
  prof_now         = 0;
  prof_bins        = 0;
  prof_fires       = 0;
  prof_elems       = 0;
  prof_coefs       = 0;
  prof_e_cycles    = 0;
  prof_e_waiting   = 0;
  prof_e_front     = 0;
  prof_e_end       = 0;
end

// Cycles in which E holds a context, and those of them with the syntax
// decoder idle (headers, picture ends, restores and the pipeline drain)
`ifdef PROF_ESTAGE
always @(posedge clk_i) begin
  if (rst_ni && `PROF_ESTAGE.state_q != `PROF_ESTAGE.E_IDLE) begin
    prof_e_cycles++;
    if (`PROF_MBSYN.u_seq.state_q == `PROF_MBSYN.u_seq.ST_IDLE || `PROF_MBSYN.u_seq.state_q == `PROF_MBSYN.u_seq.ST_PARK
        || `PROF_MBSYN.u_seq.state_q == `PROF_MBSYN.u_seq.ST_SAVE
        || `PROF_MBSYN.u_seq.state_q == `PROF_MBSYN.u_seq.ST_RESTORE) begin
      prof_e_waiting++;
      if (`PROF_ESTAGE.state_q == `PROF_ESTAGE.E_RUN) prof_e_front++;
      if (`PROF_ESTAGE.state_q == `PROF_ESTAGE.E_DONE) prof_e_end++;
    end
  end
end
`endif

always @(posedge clk_i) begin
  if (rst_ni && `PROF_COEF_WRITE) prof_coefs++;
end

`ifdef PROF_CABAD
always @(posedge clk_i) begin
  if (rst_ni && `PROF_CABAD.fire) begin
    prof_fires++;
    prof_bins += `PROF_CABAD.second ? 2 : 1;
  end
  if (rst_ni && `PROF_CABAD.se_req_valid_i && `PROF_CABAD.se_req_ready_o) prof_elems++;
end
`endif

function automatic prof_bucket_e prof_pick();
  unique case (`PROF_MBSYN.u_seq.state_q)
    `PROF_MBSYN.u_seq.ST_SLICE, `PROF_MBSYN.u_seq.ST_GAP, `PROF_MBSYN.u_seq.ST_CINIT, `PROF_MBSYN.u_seq.ST_CALIGN,
    `PROF_MBSYN.u_seq.ST_EINIT, `PROF_MBSYN.u_seq.ST_END, `PROF_MBSYN.u_seq.ST_FLUSH, `PROF_MBSYN.u_seq.ST_FLUSH_END,
    `PROF_MBSYN.u_seq.ST_ERR:
      return PB_SLICE;
    `PROF_MBSYN.u_seq.ST_SP, `PROF_MBSYN.u_seq.ST_SWITCH:
      return PB_SWITCH;
    `PROF_MBSYN.u_seq.ST_MB: begin
      if (`PROF_MBSYN.hold_i) return PB_HOLD;
      if (!`PROF_MBSYN.u_seq.above_have_q) return PB_ABOVE;
      return PB_MB_START;
    end
    `PROF_MBSYN.u_seq.ST_SKIP_RUN, `PROF_MBSYN.u_seq.ST_SKIP_FLAG:
      return PB_SKIP;
    `PROF_MBSYN.u_seq.ST_EOS:
      return PB_EOS;
    `PROF_MBSYN.u_seq.ST_SKIP_EMIT, `PROF_MBSYN.u_seq.ST_EMIT: begin
      if (`PROF_MBSYN.u_seq.emit_mb) return PB_EMIT;
      if (!`PROF_MBSYN.u_seq.out_free) return PB_EMIT_OUT;
      return PB_EMIT_ROOM;
    end
    `PROF_MBSYN.u_seq.ST_LAYER: begin
      unique case (`PROF_MBSYN.u_mb.state_q)
        `PROF_MBSYN.u_mb.M_TYPE:  return PB_TYPE;
        `PROF_MBSYN.u_mb.M_INTRA: return PB_INTRA;
        `PROF_MBSYN.u_mb.M_PRED:  return PB_PRED;
        `PROF_MBSYN.u_mb.M_CBP, `PROF_MBSYN.u_mb.M_T8X8, `PROF_MBSYN.u_mb.M_QPD:
          return PB_HEADER;
        `PROF_MBSYN.u_mb.M_PCM:   return PB_PCM;
        `PROF_MBSYN.u_mb.M_RES: begin
          if (`PROF_MBSYN.u_mb.u_res.open_q == '0 && (`PROF_MBSYN.u_mb.u_res.skip
              || `PROF_MBSYN.u_mb.u_res.phase_q == `PROF_MBSYN.u_mb.u_res.RP_DONE))
            return PB_RES_STEP;
          if (`PROF_MBSYN.u_seq.cabac) begin
            if (`PROF_MBSYN.u_elem.out_q == '0) return PB_RES_REQ;
            return PB_RES_DEC;
          end
          if (`PROF_MBSYN.u_mb.u_res.open_q == '0) return PB_RES_REQ;
          if (`PROF_COEF_STALL) return PB_RES_COEF;
          return PB_RES_DEC;
        end
        default: return PB_LAYER_END;
      endcase
    end
    default: return PB_OTHER;
  endcase
endfunction

always @(posedge clk_i) begin
  prof_now <= prof_now + 1;
  if (rst_ni && `PROF_MBSYN.u_seq.state_q != `PROF_MBSYN.u_seq.ST_IDLE
      && `PROF_MBSYN.u_seq.state_q != `PROF_MBSYN.u_seq.ST_PARK
      && `PROF_MBSYN.u_seq.state_q != `PROF_MBSYN.u_seq.ST_SAVE
      && `PROF_MBSYN.u_seq.state_q != `PROF_MBSYN.u_seq.ST_RESTORE) begin
    prof_cycles[prof_pick()]++;
    if (`PROF_MBSYN.u_elem.req_i.need && `PROF_MBSYN.u_elem.req_i.from_reader
        && !`PROF_MBSYN.br_valid_i)
      prof_reader_wait++;
    if (`PROF_MBSYN.u_elem.req_i.need && !`PROF_MBSYN.u_elem.req_i.from_reader
        && !`PROF_MBSYN.u_elem.rsp_o.done)
      prof_cabad_wait++;
  end
  if (rst_ni && `PROF_MBSYN.u_seq.emit_mb) begin
    prof_mbs++;
    if (prof_first < 0) prof_first = prof_now;
    prof_last = prof_now;
  end
end

task automatic prof_report();
  longint busy;
  string  names [PB_COUNT];
  names = '{"slice", "switch", "hold", "above", "mb_start", "skip", "end_of_slice",
            "mb_type", "intra_modes", "prediction", "cbp_t8x8_qpd", "res_request",
            "res_decode", "res_coef_stall", "res_step", "pcm", "layer_end", "emit_wait_out",
            "emit_wait_room", "emit", "other"};
  busy = 0;
  foreach (prof_cycles[b]) busy += prof_cycles[b];
  if (prof_mbs == 0) begin
    $display("MEASURE %s mbsyn no macroblocks", `PROF_BENCH);
    return;
  end
  $display("MEASURE %s mbsyn macroblocks %0d span %0d cycles per macroblock %.1f busy %.1f",
           `PROF_BENCH, prof_mbs, prof_last - prof_first,
           real'(prof_last - prof_first) / real'(prof_mbs), real'(busy) / real'(prof_mbs));
  if (prof_e_cycles != 0) begin
    $display("MEASURE %s E held %.1f cycles per macroblock, syntax decoder idle for %.1f of them (%.1f waiting on a slice, %.1f in the job end)",
             `PROF_BENCH, real'(prof_e_cycles) / real'(prof_mbs),
             real'(prof_e_waiting) / real'(prof_mbs), real'(prof_e_front) / real'(prof_mbs),
             real'(prof_e_end) / real'(prof_mbs));
  end
  foreach (prof_cycles[b]) begin
    if (prof_cycles[b] != 0) begin
      $display("MEASURE %s mbsyn %-15s %8.1f cycles per macroblock", `PROF_BENCH, names[b],
               real'(prof_cycles[b]) / real'(prof_mbs));
    end
  end
  $display("MEASURE %s mbsyn coefficients written %.1f per macroblock", `PROF_BENCH,
           real'(prof_coefs) / real'(prof_mbs));
  $display("MEASURE %s mbsyn %-15s %8.1f cycles per macroblock", `PROF_BENCH, "reader_wait",
           real'(prof_reader_wait) / real'(prof_mbs));
  $display("MEASURE %s mbsyn %-15s %8.1f cycles per macroblock", `PROF_BENCH, "cabad_wait",
           real'(prof_cabad_wait) / real'(prof_mbs));
  if (prof_fires != 0) begin
    $display("MEASURE %s cabad elements %.1f bins %.1f engine cycles %.1f per macroblock, %.2f bins per engine cycle, %.2f bins per cabad_wait cycle",
             `PROF_BENCH, real'(prof_elems) / real'(prof_mbs), real'(prof_bins) / real'(prof_mbs),
             real'(prof_fires) / real'(prof_mbs), real'(prof_bins) / real'(prof_fires),
             real'(prof_bins) / real'(prof_cabad_wait));
  end
endtask
