// ============================================================================
// hv_sched.sv : context manager and E-stage scheduler
// ============================================================================

`include "hv_assert.svh"

module hv_sched
  import hv_pkg::*;
  import hv_sched_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration and software indices from the register file
  input ctx_cfg_t [NUM_CTX-1:0]            ctx_cfg_i,
  input glb_cfg_t                          glb_cfg_i,
  input logic                              glb_enable_i,
  input logic     [NUM_CTX-1:0][IDX_W-1:0] desc_pi_i,
  input logic     [NUM_CTX-1:0][IDX_W-1:0] comp_ci_i,
  input logic     [NUM_CTX-1:0]            halt_req_i,

  // Window table port, data in the cycle after the enable
  output logic     win_re_o,
  output wt_addr_t win_raddr_o,
  input  win_cfg_t win_rdata_i,

  // Context status and events to the register file
  output ctx_state_e [NUM_CTX-1:0]            ctx_state_o,
  output logic       [NUM_CTX-1:0]            job_running_o,
  output logic       [NUM_CTX-1:0]            backlogged_o,
  output logic       [NUM_CTX-1:0][IDX_W-1:0] desc_ci_o,
  output logic       [NUM_CTX-1:0][IDX_W-1:0] comp_pi_o,
  output logic       [NUM_CTX-1:0]            irq_set_o,
  output logic       [NUM_CTX-1:0][ERR_W-1:0] err_set_o,
  output logic                                stat_valid_o,
  output logic       [  CTX_W-1:0]            stat_ctx_o,
  output logic       [ MBADDR_W:0]            stat_mbs_o,
  output logic       [ MBADDR_W:0]            stat_conceal_o,
  output logic       [  CYC_W-1:0]            stat_cycles_o,
  output logic                                stat_error_o,

  // Drain and busy
  output logic [NUM_CTX-1:0] drain_o,
  output logic [NUM_CTX-1:0] mem_drain_o,
  input  logic [NUM_CTX-1:0] estage_busy_i,
  input  logic [NUM_CTX-1:0] rstage_busy_i,
  input  logic [NUM_CTX-1:0] dstage_busy_i,
  input  logic [NUM_CTX-1:0] mem_busy_i,
  input  logic [NUM_CTX-1:0] wr_pending_i,
  input  logic               mem_err_valid_i,
  input  logic [  CTX_W-1:0] mem_err_ctx_i,
  input  logic [  ERR_W-1:0] mem_err_code_i,
  input  logic               late_err_valid_i,
  input  logic [  CTX_W-1:0] late_err_ctx_i,
  input  logic [  ERR_W-1:0] late_err_code_i,
  input  logic [NUM_CTX-1:0] slot_free_i,

  // E stage
  output logic                    grant_valid_o,
  input  logic                    grant_ready_i,
  output grant_t                  grant_o,
  input  logic                    sp_valid_i,
  input  sp_req_t                 sp_i,
  output logic                    sp_ack_o,
  output logic                    sp_yield_o,
  input  logic                    switched_i,
  input  logic                    job_done_valid_i,
  output logic                    job_done_ready_o,
  input  job_done_t               job_done_i,
  input  logic                    fence_valid_i,
  input  logic      [  CTX_W-1:0] fence_ctx_i,
  // Job-end marker still outside the E-to-R buffer
  input  logic      [NUM_CTX-1:0] mark_wait_i,
  // The job before the running one still has R or D writes without their
  // responses, or its marker is outside the buffer, so the running job's
  // reference reads wait. It rises two cycles after the job end and falls
  // two cycles after the fence.
  output logic      [NUM_CTX-1:0] fence_wait_o,
  output logic                    stop_o,
  input  logic                    out_valid_i,
  output logic                    out_ready_o,
  input  out_rec_t                out_i,
  input  logic      [  CTX_W-1:0] out_ctx_i,

  // Memory read client RD_SCHED
  output logic     desc_req_valid_o,
  input  logic     desc_req_ready_i,
  output mem_req_t desc_req_o,
  input  logic     desc_rsp_valid_i,
  output logic     desc_rsp_ready_o,
  input  mem_rsp_t desc_rsp_i,

  // Memory write client WR_SCHED
  output logic      comp_wreq_valid_o,
  input  logic      comp_wreq_ready_i,
  output mem_req_t  comp_wreq_o,
  output logic      comp_wdat_valid_o,
  input  logic      comp_wdat_ready_i,
  output mem_wdat_t comp_wdat_o,
  input  logic      comp_wrsp_valid_i,
  output logic      comp_wrsp_ready_o,
  input  mem_wrsp_t comp_wrsp_i
);

  // Completion ring room needed to start a job
  localparam int unsigned JOB_RECORDS = MAX_OUT_PER_JOB + 1;

  // Charged cycles for which a latency-class job keeps E at its header
  // switch points, the start allowance of the latency bound
  localparam int unsigned START_CYCLES = 3000;

  // ==========================================================================
  // Context table
  // ==========================================================================

  ctx_fsm_e [NUM_CTX-1:0]            cstate;
  logic     [NUM_CTX-1:0][IDX_W-1:0] job_idx;
  logic     [NUM_CTX-1:0][IDX_W-1:0] desc_ci;
  logic     [NUM_CTX-1:0][IDX_W-1:0] comp_pi;
  logic     [NUM_CTX-1:0]            desc_loaded;
  logic     [NUM_CTX-1:0]            job_active;
  logic     [NUM_CTX-1:0]            rec_any;
  logic     [NUM_CTX-1:0]            rec_two;
  logic     [NUM_CTX-1:0]            rec_fenced;
  logic     [NUM_CTX-1:0]            rec_next;
  logic     [NUM_CTX-1:0]            rec_entry;
  logic     [NUM_CTX-1:0]            fetch_free;
  logic     [NUM_CTX-1:0][IDX_W-1:0] rec_idx;
  logic     [NUM_CTX-1:0]            room_q;
  logic     [NUM_CTX-1:0][CYC_W-1:0] job_cycles_q;

  // E ownership
  e_fsm_e                            estate_q;
  logic     [  CTX_W-1:0]            hold_ctx_q;
  grant_t                            grant_q;
  logic     [       31:0]            budget_m1_q;
  logic                              budget_zero_q;
  logic                              expired_q;
  logic                              sp_ack_q;
  logic                              sp_yield_q;
  logic                              start_q;

  // ==========================================================================
  // Context sets
  // ==========================================================================

  logic     [NUM_CTX-1:0]            active;
  logic     [NUM_CTX-1:0]            ring_busy;
  logic     [NUM_CTX-1:0]            backlogged;
  logic     [NUM_CTX-1:0]            in_e;
  logic     [NUM_CTX-1:0]            holding;
  logic     [NUM_CTX-1:0]            startable;
  logic     [NUM_CTX-1:0]            ready_now;
  logic     [NUM_CTX-1:0]            runnable;
  logic     [NUM_CTX-1:0]            pending;
  logic     [NUM_CTX-1:0]            cand;
  logic     [NUM_CTX-1:0]            want;
  logic     [NUM_CTX-1:0]            runnable_q;
  logic     [NUM_CTX-1:0]            cand_q;
  logic     [NUM_CTX-1:0]            want_q;
  logic     [NUM_CTX-1:0]            busy;
  logic     [NUM_CTX-1:0]            work;
  logic     [NUM_CTX-1:0]            leave;
  logic     [NUM_CTX-1:0]            cut;
  logic     [NUM_CTX-1:0]            cut_halt;
  logic     [NUM_CTX-1:0]            fetching;
  logic     [NUM_CTX-1:0]            desc_bad;
  logic     [NUM_CTX-1:0]            enable_rise;
  logic     [NUM_CTX-1:0]            need_fetch;
  logic                              charge;

  // Only the quantum is used here, switch intervals are counted in E
  logic                              unused_glb;

  assign unused_glb = ^{glb_cfg_i.switch_n_unused, glb_cfg_i.switch_n, glb_cfg_i.dram_map};

  assign charge     = (estate_q == ES_RUN) || (estate_q == ES_SAVE) || (estate_q == ES_END);

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      active[c]    = (cstate[c] == CS_ACTIVE);
      ring_busy[c] = (desc_pi_i[c] != desc_ci[c]);
      in_e[c]      = (estate_q != ES_FREE) && (hold_ctx_q == CTX_W'(c));
      holding[c]   = charge && (hold_ctx_q == CTX_W'(c));
    end
  end

  // A job may start while the record of the one before is pending, once E
  // has no work of that job left, its write responses included, and the job
  // end's marker is in the E-to-R buffer ahead of the new job's records
  assign backlogged = active & (ring_busy | job_active);
  assign startable  = active & ring_busy & ~job_active & ~rec_two & ~(rec_any & estage_busy_i) &
                      ~mark_wait_i & slot_free_i & room_q & {NUM_CTX{glb_enable_i}};
  assign ready_now  = (active & job_active & {NUM_CTX{glb_enable_i}}) |
                      (startable & desc_loaded & ~desc_bad);
  assign runnable = ready_now & ~in_e;
  assign pending = startable & ~desc_loaded & ~in_e;
  assign cand = runnable | pending;
  assign want = cand | (holding & job_active & active & {NUM_CTX{estate_q == ES_RUN}});
  assign busy = estage_busy_i | rstage_busy_i | dstage_busy_i | mem_busy_i | wr_pending_i;
  assign work = rstage_busy_i | dstage_busy_i;
  assign need_fetch = active & ring_busy & ~desc_loaded & fetch_free;

  // The arbiter sees the sets a cycle late, and a grant is checked against
  // the current state before it is presented.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runnable_q <= '0;
      cand_q     <= '0;
      want_q     <= '0;
    end else begin
      runnable_q <= runnable;
      cand_q     <= cand;
      want_q     <= want;
    end
  end

  // Completion ring room, a cycle late, which only delays a start. A job
  // whose record is pending keeps its own share of the room.
  logic [NUM_CTX-1:0] room;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [IDX_W:0] size;
      logic [IDX_W:0] used;
      logic [IDX_W:0] need;
      size    = (IDX_W + 1)'(1) << ctx_cfg_i[c].comp_ring_log2;
      used    = (IDX_W + 1)'(comp_pi[c] - comp_ci_i[c]);
      need    = rec_any[c] ? (IDX_W + 1)'(2 * JOB_RECORDS) : (IDX_W + 1)'(JOB_RECORDS);
      room[c] = (size >= need) && (used <= size - need);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= room;
    end
  end

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  sched_dec_e                    dec;
  logic       [  CTX_W-1:0]      dec_ctx;
  logic                          commit;
  logic       [NUM_CTX-1:0]      clear_deficit;
  logic       [NUM_CTX-1:0]      latency;
  logic       [NUM_CTX-1:0][3:0] weight;
  logic                          sp_seen;
  logic                          sp_holder;
  logic                          can_continue;
  logic                          hold_sp;
  logic                          start_keep;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      latency[c]       = (ctx_cfg_i[c].cls == CLASS_LATENCY);
      weight[c]        = ctx_cfg_i[c].weight;
      clear_deficit[c] = enable_rise[c];
    end
  end

  assign sp_seen = (estate_q == ES_RUN) && sp_valid_i && !sp_ack_q;
  assign sp_holder = (sp_i.ctx == hold_ctx_q);
  assign can_continue = sp_holder && (sp_i.kind != SP_JOB_END) && active[hold_ctx_q] &&
                        glb_enable_i && !expired_q;
  assign hold_sp = sp_seen && can_continue;

  // A latency-class job is not switched out between its NAL units before
  // its first macroblock, because parameter sets and SEI in front of the
  // first slice would otherwise end its preemption before any macroblock.
  assign start_keep = start_q && (sp_i.kind inside {SP_NAL, SP_BYTES});

  // Turn kept at a job end
  // A holder that ends its job with credit keeps E for its next job, which
  // waits only for E to finish the job before. E is offered to the arbiter as
  // if the holder stood at a switch point, so a latency-class start still
  // comes first. The keep ends when the next job is granted, when the next
  // job waits for anything else (four cycles of grace, since the ready terms
  // are registered) and after KEEP_CYCLES at the latest.
  localparam int unsigned KEEP_CYCLES = 1024;
  localparam int unsigned KEEP_W = $clog2(KEEP_CYCLES + 1);

  logic [NUM_CTX-1:0] credit;
  logic               keep_q;
  logic [ KEEP_W-1:0] keep_count_q;
  logic [        2:0] keep_grace_q;
  logic               keep_free;
  logic               keep_set;
  logic               keep_go;
  logic               keep_end;

  hv_sched_arb u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .quantum_i   (glb_cfg_i.quantum),
    .weight_i    (weight),
    .latency_i   (latency),
    .clear_i     (clear_deficit),
    .backlogged_i(backlogged),
    .cand_i      (cand_q),
    .runnable_i  (runnable_q),
    .want_i      (want_q),
    .charge_i    (charge),
    .hold_ctx_i  (hold_ctx_q),
    .hold_sp_i   (hold_sp || keep_free),
    .dec_o       (dec),
    .dec_ctx_o   (dec_ctx),
    .commit_i    (commit),
    .credit_o    (credit)
  );

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  logic                         load_valid;
  logic      [  CTX_W-1:0]      load_ctx;
  logic                         load_err;
  logic                         e_read;
  logic                         tag_rd;
  logic      [  CTX_W-1:0]      tag_ctx;
  job_desc_t                    rd_desc;
  logic      [NUM_CTX-1:0][3:0] desc_log2;
  logic      [NUM_CTX-1:0][3:0] comp_log2;
  logic                         fetch_win_re;
  wt_addr_t                     fetch_win_raddr;
  logic                         comp_win_re;
  wt_addr_t                     comp_win_raddr;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      desc_log2[c] = ctx_cfg_i[c].desc_ring_log2;
      comp_log2[c] = ctx_cfg_i[c].comp_ring_log2;
    end
  end

  // The fetch has the window table port first, the completion writer waits
  assign win_re_o    = fetch_win_re || comp_win_re;
  assign win_raddr_o = fetch_win_re ? fetch_win_raddr : comp_win_raddr;

  assign e_read      = (estate_q == ES_FREE) && (keep_q ? keep_go : (dec == DEC_GRANT));

  // A resume reads the running job's entry, a new job the next descriptor
  logic             read_entry;

  logic [CTX_W-1:0] grant_ctx;

  assign grant_ctx  = keep_q ? hold_ctx_q : dec_ctx;
  assign read_entry = job_active[grant_ctx] ? job_idx[grant_ctx][0] : desc_ci[grant_ctx][0];

  hv_sched_fetch u_fetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .need_i          (need_fetch),
    .ring_log2_i     (desc_log2),
    .desc_ci_i       (desc_ci),
    .fetching_o      (fetching),
    .bad_o           (desc_bad),
    .load_valid_o    (load_valid),
    .load_ctx_o      (load_ctx),
    .load_err_o      (load_err),
    .win_re_o        (fetch_win_re),
    .win_raddr_o     (fetch_win_raddr),
    .win_rdata_i     (win_rdata_i),
    .rd_en_i         (e_read || tag_rd),
    .rd_ctx_i        (e_read ? grant_ctx : tag_ctx),
    .rd_entry_i      (e_read ? read_entry : rec_entry[tag_ctx]),
    .rd_desc_o       (rd_desc),
    .desc_req_valid_o(desc_req_valid_o),
    .desc_req_ready_i(desc_req_ready_i),
    .desc_req_o      (desc_req_o),
    .desc_rsp_valid_i(desc_rsp_valid_i),
    .desc_rsp_ready_o(desc_rsp_ready_o),
    .desc_rsp_i      (desc_rsp_i)
  );

  // ==========================================================================
  // Completion writer
  // ==========================================================================

  logic                                grant_take;
  logic       [NUM_CTX-1:0]            writable;
  logic                                comp_active;
  logic       [  CTX_W-1:0]            comp_ctx;
  logic                                comp_done;
  comp_done_t                          comp_info;
  logic                                sum_we;
  logic       [  CTX_W-1:0]            sum_ctx;
  logic                                sum_entry;
  job_sum_t                            sum;

  logic       [NUM_CTX-1:0][ERR_W-1:0] job_err;
  logic       [NUM_CTX-1:0][ERR_W-1:0] late_err;

  // The oldest record of a context is written once every R and D write of
  // its job is answered. The next job starts only when E is quiet for the
  // context, so once it has started every E write of the job before is
  // answered. Otherwise, and in a drain, the whole context must be quiet.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      writable[c] = rec_any[c] && (
                    ((cstate[c] == CS_ACTIVE) && rec_fenced[c] && rec_next[c]) ||
                    (((cstate[c] == CS_ACTIVE) || (cstate[c] == CS_FINISH)) &&
                     !busy[c] && !in_e[c]));
    end
  end

  hv_sched_comp u_comp (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .out_valid_i      (out_valid_i),
    .out_ready_o      (out_ready_o),
    .out_i            (out_i),
    .out_ctx_i        (out_ctx_i),
    .sum_we_i         (sum_we),
    .sum_ctx_i        (sum_ctx),
    .sum_entry_i      (sum_entry),
    .sum_i            (sum),
    .start_i          (grant_take && grant_q.new_job),
    .start_ctx_i      (hold_ctx_q),
    .start_behind_i   (rec_any[hold_ctx_q]),
    .eligible_i       (writable),
    .ring_log2_i      (comp_log2),
    .comp_pi_i        (comp_pi),
    .rec_idx_i        (rec_idx),
    .rec_entry_i      (rec_entry),
    .job_err_i        (job_err),
    .late_err_i       (late_err),
    .cut_i            (cut),
    .cut_halt_i       (cut_halt),
    .win_free_i       (!fetch_win_re),
    .win_re_o         (comp_win_re),
    .win_raddr_o      (comp_win_raddr),
    .win_rdata_i      (win_rdata_i),
    .tag_rd_o         (tag_rd),
    .tag_ctx_o        (tag_ctx),
    .tag_gnt_i        (!e_read),
    .tag_i            (rd_desc.tag),
    .active_o         (comp_active),
    .active_ctx_o     (comp_ctx),
    .done_o           (comp_done),
    .done_info_o      (comp_info),
    .comp_wreq_valid_o(comp_wreq_valid_o),
    .comp_wreq_ready_i(comp_wreq_ready_i),
    .comp_wreq_o      (comp_wreq_o),
    .comp_wdat_valid_o(comp_wdat_valid_o),
    .comp_wdat_ready_i(comp_wdat_ready_i),
    .comp_wdat_o      (comp_wdat_o),
    .comp_wrsp_valid_i(comp_wrsp_valid_i),
    .comp_wrsp_ready_o(comp_wrsp_ready_o),
    .comp_wrsp_i      (comp_wrsp_i)
  );

  // ==========================================================================
  // E ownership: grant, switch points, release
  // ==========================================================================

  logic done_take;
  logic done_holder;
  logic release_e;
  logic offer_ok;

  assign job_done_ready_o = 1'b1;
  assign done_take = job_done_valid_i;
  assign done_holder = done_take && charge && (job_done_i.ctx == hold_ctx_q);
  assign release_e = done_holder || (switched_i && ((estate_q == ES_SAVE) || (estate_q == ES_END)));
  assign grant_take = grant_valid_o && grant_ready_i;

  // The grant is decided a cycle before it is offered, and E may take it
  // many cycles later. It is withdrawn once its context is no longer ready,
  // so no job starts after a disable or halt.
  assign offer_ok = ready_now[hold_ctx_q] && !leave[hold_ctx_q];

  always_comb begin
    commit = 1'b0;
    if (estate_q == ES_FREE) begin
      commit = keep_q ? keep_go : (dec == DEC_GRANT);
    end else if (hold_sp && !start_keep && !done_holder) begin
      commit = (dec == DEC_CONTINUE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estate_q      <= ES_FREE;
      hold_ctx_q    <= '0;
      grant_q       <= '0;
      budget_m1_q   <= '0;
      budget_zero_q <= 1'b0;
      sp_ack_q      <= 1'b0;
      sp_yield_q    <= 1'b0;
    end else begin
      sp_ack_q   <= 1'b0;
      sp_yield_q <= 1'b0;
      unique case (estate_q)
        ES_FREE: begin
          if (keep_q) begin
            if (keep_go) begin
              estate_q <= ES_LOAD;
            end
          end else if (dec == DEC_GRANT) begin
            hold_ctx_q <= dec_ctx;
            estate_q   <= ES_LOAD;
          end
        end
        ES_LOAD: begin
          grant_q.ctx     <= hold_ctx_q;
          grant_q.resume  <= job_active[hold_ctx_q];
          grant_q.new_job <= !job_active[hold_ctx_q];
          grant_q.desc    <= rd_desc;
          grant_q.job_seq <= job_active[hold_ctx_q] ? job_idx[hold_ctx_q] : desc_ci[hold_ctx_q];
          estate_q        <= ready_now[hold_ctx_q] ? ES_GRANT : ES_FREE;
        end
        ES_GRANT: begin
          if (grant_take) begin
            budget_m1_q   <= grant_q.desc.budget - 1'b1;
            budget_zero_q <= (grant_q.desc.budget == '0);
            estate_q      <= ES_RUN;
          end else if (!offer_ok) begin
            estate_q <= ES_FREE;
          end
        end
        ES_RUN: begin
          if (done_holder) begin
            estate_q <= ES_FREE;
          end else if (sp_seen) begin
            // A stopped job is left to end itself rather than be saved
            if (sp_holder && expired_q && (sp_i.kind != SP_JOB_END)) begin
              sp_ack_q <= 1'b1;
            end else if (!can_continue) begin
              sp_ack_q   <= 1'b1;
              sp_yield_q <= 1'b1;
              if (sp_holder) begin
                estate_q <= (sp_i.kind == SP_JOB_END) ? ES_END : ES_SAVE;
              end
            end else if (start_keep || dec == DEC_CONTINUE || dec == DEC_IDLE) begin
              sp_ack_q <= 1'b1;
            end else if (dec == DEC_GRANT) begin
              sp_ack_q   <= 1'b1;
              sp_yield_q <= 1'b1;
              estate_q   <= ES_SAVE;
            end
          end
        end
        default: begin
          if (release_e) begin
            estate_q <= ES_FREE;
          end
        end
      endcase

      // A switch point outside a running grant, such as the job-end point
      // after job_done, is released at once.
      if (sp_valid_i && !sp_ack_q && (estate_q != ES_RUN)) begin
        sp_ack_q   <= 1'b1;
        sp_yield_q <= 1'b1;
      end
    end
  end

  assign grant_valid_o = (estate_q == ES_GRANT) && offer_ok;

  assign keep_set = done_holder && active[hold_ctx_q] && !leave[hold_ctx_q] && credit[hold_ctx_q] &&
                    ring_busy[hold_ctx_q] && !rec_any[hold_ctx_q] && glb_enable_i;
  assign keep_free = keep_q && (estate_q == ES_FREE);
  assign keep_go = keep_free && (dec == DEC_CONTINUE) && ready_now[hold_ctx_q] && !leave[hold_ctx_q];
  assign keep_end = keep_free && ((dec == DEC_GRANT) || !active[hold_ctx_q] || leave[hold_ctx_q] ||
                                  !credit[hold_ctx_q] || (keep_grace_q == 3'd4) ||
                                  (keep_count_q == KEEP_W'(KEEP_CYCLES)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q       <= 1'b0;
      keep_count_q <= '0;
      keep_grace_q <= '0;
    end else begin
      if (keep_set) begin
        keep_q       <= 1'b1;
        keep_count_q <= '0;
        keep_grace_q <= '0;
      end else if (keep_go || keep_end) begin
        keep_q <= 1'b0;
      end else if (keep_free) begin
        keep_count_q <= keep_count_q + 1'b1;
        if (!estage_busy_i[hold_ctx_q] && !ready_now[hold_ctx_q]) begin
          keep_grace_q <= keep_grace_q + 1'b1;
        end else begin
          keep_grace_q <= '0;
        end
      end
    end
  end
  assign grant_o    = grant_q;
  assign sp_ack_o   = sp_ack_q;
  assign sp_yield_o = sp_yield_q;

  // A job's first frame-store read comes many cycles after its grant, so the
  // wait of the MVP's reads leaves from a flop
  logic [NUM_CTX-1:0] fence_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_wait_q <= '0;
    end else begin
      fence_wait_q <= (rec_any & ~rec_fenced) | mark_wait_i;
    end
  end

  assign fence_wait_o = fence_wait_q;

  // ==========================================================================
  // Charged cycles and watchdog
  // ==========================================================================

  logic [CYC_W-1:0] hold_cycles;
  logic             spent_next;

  assign hold_cycles = job_cycles_q[hold_ctx_q];

  // The budget is spent in the next cycle when this cycle is its last one.
  // expired_q and the stop flop therefore tell whether the charged cycles
  // have reached the budget in the cycle they are read, and a job that ends
  // or is switched out in that cycle is judged by its final count.
  assign spent_next  = budget_zero_q || (hold_cycles >= CYC_W'(budget_m1_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cycles_q <= '0;
      expired_q    <= 1'b0;
    end else begin
      if (grant_take && grant_q.new_job) begin
        job_cycles_q[hold_ctx_q] <= '0;
      end else if (charge) begin
        job_cycles_q[hold_ctx_q] <= hold_cycles + 1'b1;
      end
      expired_q <= charge && !grant_take && spent_next;
    end
  end

  // Stop flop
  // The stop drives abort logic in every E unit, so it leaves from a flop of
  // its own rather than through the held-context mux, and is set one cycle
  // early from the terms of expired_q.
  //
  // The stop is also sent while E saves the holder after a yield. E then
  // abandons the save and ends the job as it would in ES_RUN. Only the
  // job-end switch point takes the stop away, because the job has ended.
  logic run_exit;
  logic end_exit;
  logic stop_q;

  assign run_exit = sp_seen && !(sp_holder && expired_q && (sp_i.kind != SP_JOB_END)) &&
                    ((!can_continue && sp_holder) ||
                     (can_continue && !start_keep && (dec == DEC_GRANT)));
  assign end_exit = run_exit && (sp_i.kind == SP_JOB_END);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= (((estate_q == ES_RUN) && !done_holder && !end_exit) ||
                 ((estate_q == ES_SAVE) && !release_e)) &&
                spent_next && job_active[hold_ctx_q];
    end
  end

  assign stop_o = stop_q;

  // A budget that runs out in a save or at the job end still marks a timeout
  logic timed_out;

  assign timed_out = expired_q && charge && job_active[hold_ctx_q];

  // Start of a latency-class job, up to its first macroblock switch point
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else if (grant_take) begin
      start_q <= grant_q.new_job && latency[hold_ctx_q];
    end else if ((estate_q != ES_RUN) || (hold_cycles >= CYC_W'(START_CYCLES)) ||
                 (sp_seen && (sp_i.kind inside {SP_INTERVAL, SP_ROW_END, SP_JOB_END}))) begin
      start_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Context states
  // ==========================================================================

  logic [NUM_CTX-1:0] halt_done;

  hv_sched_ctx u_ctx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_cfg_i       (ctx_cfg_i),
    .halt_req_i      (halt_req_i),
    .mem_err_valid_i (mem_err_valid_i),
    .mem_err_ctx_i   (mem_err_ctx_i),
    .mem_err_code_i  (mem_err_code_i),
    .late_err_valid_i(late_err_valid_i),
    .late_err_ctx_i  (late_err_ctx_i),
    .late_err_code_i (late_err_code_i),
    .load_valid_i    (load_valid),
    .load_ctx_i      (load_ctx),
    .load_err_i      (load_err),
    .ring_busy_i     (ring_busy),
    .room_i          (room_q),
    .desc_bad_i      (desc_bad),
    .in_e_i          (in_e),
    .fetching_i      (fetching),
    .busy_i          (busy),
    .work_i          (work),
    .start_i         (grant_take && grant_q.new_job),
    .start_tag_i     (grant_q.desc.tag),
    .hold_ctx_i      (hold_ctx_q),
    .timed_out_i     (timed_out),
    .done_take_i     (done_take),
    .job_done_i      (job_done_i),
    .charge_i        (charge),
    .cycles_i        (job_cycles_q),
    .fence_valid_i   (fence_valid_i),
    .fence_ctx_i     (fence_ctx_i),
    .comp_active_i   (comp_active),
    .comp_ctx_i      (comp_ctx),
    .comp_done_i     (comp_done),
    .comp_records_i  (comp_info.records),
    .cstate_o        (cstate),
    .enable_rise_o   (enable_rise),
    .job_active_o    (job_active),
    .rec_any_o       (rec_any),
    .rec_two_o       (rec_two),
    .rec_fenced_o    (rec_fenced),
    .rec_next_o      (rec_next),
    .rec_entry_o     (rec_entry),
    .fetch_free_o    (fetch_free),
    .desc_loaded_o   (desc_loaded),
    .desc_ci_o       (desc_ci),
    .comp_pi_o       (comp_pi),
    .job_idx_o       (job_idx),
    .rec_idx_o       (rec_idx),
    .halt_done_o     (halt_done),
    .leave_o         (leave),
    .cut_o           (cut),
    .cut_halt_o      (cut_halt),
    .sum_we_o        (sum_we),
    .sum_ctx_o       (sum_ctx),
    .sum_entry_o     (sum_entry),
    .sum_o           (sum),
    .job_err_o       (job_err),
    .late_err_o      (late_err)
  );

  // ==========================================================================
  // Events to the register file
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_set_o      <= '0;
      err_set_o      <= '0;
      stat_valid_o   <= 1'b0;
      stat_ctx_o     <= '0;
      stat_mbs_o     <= '0;
      stat_conceal_o <= '0;
      stat_cycles_o  <= '0;
      stat_error_o   <= 1'b0;
    end else begin
      irq_set_o <= halt_done;
      err_set_o <= '0;
      if (comp_done) begin
        irq_set_o[comp_ctx] <= 1'b1;
        err_set_o[comp_ctx] <= comp_info.errors;
      end
      if (mem_err_valid_i) begin
        err_set_o[mem_err_ctx_i] <= mem_err_code_i |
                                    ((comp_done && comp_ctx == mem_err_ctx_i) ? comp_info.errors : '0);
      end
      stat_valid_o   <= comp_done;
      stat_ctx_o     <= comp_ctx;
      stat_mbs_o     <= comp_info.mbs_decoded;
      stat_conceal_o <= comp_info.mbs_concealed;
      stat_cycles_o  <= comp_info.cycles;
      stat_error_o   <= (comp_info.errors != '0);
    end
  end

  // The stages see the drain until the context turns idle or halted, so
  // none of them starts work for it while its record is written. The memory
  // unit sees it only before the record wait, because the record writes of
  // CS_FINISH must reach memory.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      drain_o[c]     = (cstate[c] == CS_DRAIN) || (cstate[c] == CS_FINISH);
      mem_drain_o[c] = (cstate[c] == CS_DRAIN);
      unique case (cstate[c])
        CS_IDLE:   ctx_state_o[c] = CTX_IDLE;
        CS_ACTIVE: ctx_state_o[c] = CTX_ACTIVE;
        CS_HALTED: ctx_state_o[c] = CTX_HALTED;
        default:   ctx_state_o[c] = CTX_DRAINING;
      endcase
    end
  end

  assign job_running_o = job_active;
  assign backlogged_o  = backlogged;
  assign desc_ci_o     = desc_ci;
  assign comp_pi_o     = comp_pi;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE_ABORT(a_grant, grant_valid_o, grant_ready_i, grant_o, !offer_ok)
  `HV_ASSERT(a_grant_ready_ctx, !grant_valid_o || (active[grant_o.ctx] && !leave[grant_o.ctx]))
  `HV_ASSERT(a_out_job, !out_valid_i || job_active[out_ctx_i] || rec_any[out_ctx_i])
  `HV_ASSERT(a_grant_active, !(grant_valid_o && !$past(grant_valid_o)) || active[grant_o.ctx])
  `HV_ASSERT_KNOWN(a_grant_known, grant_valid_o)
  `HV_ASSERT_KNOWN(a_stop_known, stop_o)
  `HV_ASSERT(a_stop_flop,
             stop_q == (expired_q && (estate_q inside {ES_RUN, ES_SAVE}) && job_active[hold_ctx_q]))
  `HV_ASSERT(
    a_run_exit,
    ((estate_q == ES_RUN) && run_exit && !done_holder) |=> (estate_q inside {ES_SAVE, ES_END}))
  `HV_ASSERT_KNOWN(a_ack_known, sp_ack_o)
  `HV_ASSERT(a_keep_free, !keep_q || (estate_q == ES_FREE))
  // The wait of the MVP's reads is up before the next job of the context
  // can take E
  `HV_ASSERT(
    a_fence_wait_early,
    !(grant_take && grant_q.new_job && rec_any[hold_ctx_q] && !rec_fenced[hold_ctx_q]) || fence_wait_q[hold_ctx_q])
  `HV_ASSERT(a_keep_bound, keep_count_q <= KEEP_W'(KEEP_CYCLES))
  // A job starts behind a pending record only with E quiet for its context
  // and the marker of the job before in the buffer
  `HV_ASSERT(
    a_start_quiet,
    !(grant_take && grant_q.new_job) || (!mark_wait_i[hold_ctx_q] && !(rec_any[hold_ctx_q] && estage_busy_i[hold_ctx_q])))

endmodule
