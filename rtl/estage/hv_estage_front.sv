// ============================================================================
// hv_estage_front.sv : front end, picture manager and entry release
// ============================================================================

`include "hv_assert.svh"

module hv_estage_front
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration
  input ctx_cfg_t   [NUM_CTX-1:0] ctx_cfg_i,
  input frame_cfg_t               frame_cfg_i,
  input glb_cfg_t                 glb_cfg_i,
  input logic       [NUM_CTX-1:0] drain_i,

  // Grant, job and switch points
  input  logic                  grant_take_i,
  input  grant_t                grant_i,
  input  logic      [CTX_W-1:0] ctx_i,
  input  logic                  job_valid_i,
  output logic                  job_ready_o,
  output logic                  job_end_valid_o,
  input  logic                  job_end_ready_i,
  output bsfe_end_t             job_end_o,
  input  logic                  job_done_valid_i,
  input  logic                  job_done_ready_i,
  input  logic      [CTX_W-1:0] job_done_ctx_i,
  input  logic                  stop_i,
  output logic                  sp_valid_o,
  output sp_req_t               sp_o,
  input  logic                  sp_ack_i,
  input  logic                  sp_yield_i,
  input  logic                  switched_i,

  // Save and restore of the front end
  input  logic      save_req_i,
  output logic      save_done_o,
  input  logic      restore_req_i,
  output logic      restore_done_o,
  output logic      sv_req_valid_o,
  input  logic      sv_req_ready_i,
  output mem_req_t  sv_req_o,
  input  logic      sv_rsp_valid_i,
  output logic      sv_rsp_ready_o,
  input  mem_rsp_t  sv_rsp_i,
  output logic      sv_wreq_valid_o,
  input  logic      sv_wreq_ready_i,
  output mem_req_t  sv_wreq_o,
  output logic      sv_wdat_valid_o,
  input  logic      sv_wdat_ready_i,
  output mem_wdat_t sv_wdat_o,
  input  logic      sv_wrsp_valid_i,
  output logic      sv_wrsp_ready_o,
  input  mem_wrsp_t sv_wrsp_i,

  // Bit reader and slice headers to the syntax decoder
  output logic                      br_valid_o,
  output br_view_t                  br_view_o,
  input  logic                      br_take_i,
  input  logic       [         5:0] br_count_i,
  output logic                      slice_valid_o,
  input  logic                      slice_ready_i,
  output slice_hdr_t                slice_o,
  input  logic                      slice_end_i,
  input  logic                      slice_err_i,
  input  logic       [MBADDR_W-1:0] slice_last_mb_i,
  input  logic                      col_wait_i,
  input  logic                      col_cut_i,
  output logic                      ref_valid_o,
  output ref_entry_t                ref_o,

  // Slice parameter table
  output logic                     bsfe_alloc_req_o,
  input  logic                     spt_alloc_req_i,
  input  logic                     spt_alloc_gnt_i,
  input  logic      [SP_TAG_W-1:0] spt_alloc_tag_i,
  output logic                     bsfe_wr_valid_o,
  output sp_wr_t                   bsfe_wr_o,
  output logic                     spt_free_valid_o,
  output logic      [SP_TAG_W-1:0] spt_free_tag_o,
  input  logic                     mb_valid_i,
  input  logic                     mb_ready_i,
  input  rec_kind_e                mb_kind_i,
  input  logic      [SP_TAG_W-1:0] mb_tag_i,

  // Picture manager outputs and slot releases
  output logic                                  out_valid_o,
  input  logic                                  out_ready_i,
  output out_rec_t                              out_o,
  output logic     [  CTX_W-1:0]                out_ctx_o,
  input  logic                                  slot_rel_valid_i,
  input  logic     [  CTX_W-1:0]                slot_rel_ctx_i,
  input  logic     [ SLOT_W-1:0]                slot_rel_slot_i,
  output logic     [NUM_CTX-1:0]                slot_free_o,
  output logic     [NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held_o,

  // Memory clients RD_BSFE and WR_BSFE
  output logic      bsfe_req_valid_o,
  input  logic      bsfe_req_ready_i,
  output mem_req_t  bsfe_req_o,
  input  logic      bsfe_rsp_valid_i,
  output logic      bsfe_rsp_ready_o,
  input  mem_rsp_t  bsfe_rsp_i,
  output logic      bsfe_wreq_valid_o,
  input  logic      bsfe_wreq_ready_i,
  output mem_req_t  bsfe_wreq_o,
  output logic      bsfe_wdat_valid_o,
  input  logic      bsfe_wdat_ready_i,
  output mem_wdat_t bsfe_wdat_o,
  input  logic      bsfe_wrsp_valid_i,
  output logic      bsfe_wrsp_ready_o,
  input  mem_wrsp_t bsfe_wrsp_i,

  // Memory clients RD_PICMGR and WR_PICMGR
  output logic      pm_req_valid_o,
  input  logic      pm_req_ready_i,
  output mem_req_t  pm_req_o,
  input  logic      pm_rsp_valid_i,
  output logic      pm_rsp_ready_o,
  input  mem_rsp_t  pm_rsp_i,
  output logic      pm_wreq_valid_o,
  input  logic      pm_wreq_ready_i,
  output mem_req_t  pm_wreq_o,
  output logic      pm_wdat_valid_o,
  input  logic      pm_wdat_ready_i,
  output mem_wdat_t pm_wdat_o,
  input  logic      pm_wrsp_valid_i,
  output logic      pm_wrsp_ready_o,
  input  mem_wrsp_t pm_wrsp_i,

  // Errors of a dropped picture-end answer
  output logic             late_err_valid_o,
  output logic [CTX_W-1:0] late_err_ctx_o,
  output logic [ERR_W-1:0] late_err_code_o,

  output logic [NUM_CTX-1:0] busy_o
);

  // ==========================================================================
  // Front end and picture manager
  // ==========================================================================

  logic                    pm_valid;
  logic                    pm_ready;
  logic                    pm_idle;
  logic                    pm_drop;
  logic                    pm_leave;
  logic                    pm_stop;
  pm_req_t                 pm_req;
  logic                    mgr_valid;
  logic                    mgr_ready;
  logic                    mgr_idle;
  pm_req_t                 mgr_req;
  logic                    mgr_result_valid;
  logic                    pm_cmd_valid;
  logic                    pm_cmd_ready;
  ref_cmd_t                pm_cmd;
  logic                    pm_result_valid;
  pm_rsp_t                 pm_result;
  logic     [ NUM_CTX-1:0] bsfe_busy;
  logic     [ NUM_CTX-1:0] picmgr_busy;
  logic                    bsfe_free_valid;
  logic     [SP_TAG_W-1:0] bsfe_free_tag;

  hv_bsfe u_bsfe (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_cfg_i       (ctx_cfg_i),
    .frame_cfg_i     (frame_cfg_i),
    .drain_i         (drain_i),
    .job_valid_i     (job_valid_i),
    .job_ready_o     (job_ready_o),
    .job_i           (grant_i),
    .job_end_valid_o (job_end_valid_o),
    .job_end_ready_i (job_end_ready_i),
    .job_end_o       (job_end_o),
    .stop_i          (stop_i),
    .sp_valid_o      (sp_valid_o),
    .sp_o            (sp_o),
    .sp_ack_i        (sp_ack_i),
    .sp_yield_i      (sp_yield_i),
    .save_req_i      (save_req_i),
    .save_done_o     (save_done_o),
    .restore_req_i   (restore_req_i),
    .restore_done_o  (restore_done_o),
    .sv_req_valid_o  (sv_req_valid_o),
    .sv_req_ready_i  (sv_req_ready_i),
    .sv_req_o        (sv_req_o),
    .sv_rsp_valid_i  (sv_rsp_valid_i),
    .sv_rsp_ready_o  (sv_rsp_ready_o),
    .sv_rsp_i        (sv_rsp_i),
    .sv_wreq_valid_o (sv_wreq_valid_o),
    .sv_wreq_ready_i (sv_wreq_ready_i),
    .sv_wreq_o       (sv_wreq_o),
    .sv_wdat_valid_o (sv_wdat_valid_o),
    .sv_wdat_ready_i (sv_wdat_ready_i),
    .sv_wdat_o       (sv_wdat_o),
    .sv_wrsp_valid_i (sv_wrsp_valid_i),
    .sv_wrsp_ready_o (sv_wrsp_ready_o),
    .sv_wrsp_i       (sv_wrsp_i),
    .bs_req_valid_o  (bsfe_req_valid_o),
    .bs_req_ready_i  (bsfe_req_ready_i),
    .bs_req_o        (bsfe_req_o),
    .bs_rsp_valid_i  (bsfe_rsp_valid_i),
    .bs_rsp_ready_o  (bsfe_rsp_ready_o),
    .bs_rsp_i        (bsfe_rsp_i),
    .bs_wreq_valid_o (bsfe_wreq_valid_o),
    .bs_wreq_ready_i (bsfe_wreq_ready_i),
    .bs_wreq_o       (bsfe_wreq_o),
    .bs_wdat_valid_o (bsfe_wdat_valid_o),
    .bs_wdat_ready_i (bsfe_wdat_ready_i),
    .bs_wdat_o       (bsfe_wdat_o),
    .bs_wrsp_valid_i (bsfe_wrsp_valid_i),
    .bs_wrsp_ready_o (bsfe_wrsp_ready_o),
    .bs_wrsp_i       (bsfe_wrsp_i),
    .br_valid_o      (br_valid_o),
    .br_view_o       (br_view_o),
    .br_take_i       (br_take_i),
    .br_count_i      (br_count_i),
    .slice_valid_o   (slice_valid_o),
    .slice_ready_i   (slice_ready_i),
    .slice_o         (slice_o),
    .slice_end_i     (slice_end_i),
    .slice_err_i     (slice_err_i),
    .slice_last_mb_i (slice_last_mb_i),
    .col_wait_i      (col_wait_i),
    .col_cut_i       (col_cut_i),
    .spt_alloc_req_o (bsfe_alloc_req_o),
    .spt_alloc_gnt_i (spt_alloc_gnt_i),
    .spt_alloc_tag_i (spt_alloc_tag_i),
    .spt_wr_valid_o  (bsfe_wr_valid_o),
    .spt_wr_o        (bsfe_wr_o),
    .spt_free_valid_o(bsfe_free_valid),
    .spt_free_tag_o  (bsfe_free_tag),
    .pm_valid_o      (pm_valid),
    .pm_ready_i      (pm_ready),
    .pm_idle_i       (pm_idle),
    .pm_drop_o       (pm_drop),
    .pm_leave_o      (pm_leave),
    .pm_stop_o       (pm_stop),
    .pm_o            (pm_req),
    .pm_cmd_valid_o  (pm_cmd_valid),
    .pm_cmd_ready_i  (pm_cmd_ready),
    .pm_cmd_o        (pm_cmd),
    .pm_rsp_valid_i  (pm_result_valid),
    .pm_rsp_i        (pm_result),
    .ref_valid_i     (ref_valid_o),
    .ref_i           (ref_o),
    .slice_open_o    (),
    .busy_o          (bsfe_busy)
  );

  hv_picmgr u_picmgr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_cfg_i       (ctx_cfg_i),
    .frame_cfg_i     (frame_cfg_i),
    .glb_cfg_i       (glb_cfg_i),
    .drain_i         (drain_i),
    .grant_valid_i   (grant_take_i),
    .grant_ctx_i     (grant_i.ctx),
    .pm_valid_i      (mgr_valid),
    .pm_ready_o      (mgr_ready),
    .pm_idle_o       (mgr_idle),
    .pm_drop_i       (pm_drop),
    .pm_i            (mgr_req),
    .cmd_valid_i     (pm_cmd_valid),
    .cmd_ready_o     (pm_cmd_ready),
    .cmd_i           (pm_cmd),
    .pm_rsp_valid_o  (mgr_result_valid),
    .pm_rsp_o        (pm_result),
    .ref_valid_o     (ref_valid_o),
    .ref_o           (ref_o),
    .out_valid_o     (out_valid_o),
    .out_ready_i     (out_ready_i),
    .out_o           (out_o),
    .out_ctx_o       (out_ctx_o),
    .slot_rel_valid_i(slot_rel_valid_i),
    .slot_rel_ctx_i  (slot_rel_ctx_i),
    .slot_rel_slot_i (slot_rel_slot_i),
    .slot_free_o     (slot_free_o),
    .slot_held_o     (slot_held_o),
    .wk_req_valid_o  (pm_req_valid_o),
    .wk_req_ready_i  (pm_req_ready_i),
    .wk_req_o        (pm_req_o),
    .wk_rsp_valid_i  (pm_rsp_valid_i),
    .wk_rsp_ready_o  (pm_rsp_ready_o),
    .wk_rsp_i        (pm_rsp_i),
    .wk_wreq_valid_o (pm_wreq_valid_o),
    .wk_wreq_ready_i (pm_wreq_ready_i),
    .wk_wreq_o       (pm_wreq_o),
    .wk_wdat_valid_o (pm_wdat_valid_o),
    .wk_wdat_ready_i (pm_wdat_ready_i),
    .wk_wdat_o       (pm_wdat_o),
    .wk_wrsp_valid_i (pm_wrsp_valid_i),
    .wk_wrsp_ready_o (pm_wrsp_ready_o),
    .wk_wrsp_i       (pm_wrsp_i),
    .busy_o          (picmgr_busy)
  );

  // ==========================================================================
  // Picture end holder
  // ==========================================================================

  // Picture ends and flushes reach the picture manager through one register,
  // so a stopped job can end before the picture manager takes its request.
  // A slice start goes straight through, and only while the holder is empty
  // and owes no answer, so that every answer is matched to its request.
  logic    end_full_q;
  pm_req_t end_req_q;
  logic    end_owed_q;
  logic    end_left_q;
  logic    end_offer;
  logic    end_take;
  logic    end_sent;
  logic    end_answer;

  // A stopped job's picture end that finds the holder busy is parked here,
  // one for each context, so the job ends without waiting for the picture
  // manager. Parked requests enter the holder ahead of a new offer.
  typedef struct packed {
    pm_kind_e    kind;
    logic        first;
    logic        eos;
    logic        damaged;
    logic [31:0] tag;
    logic [5:0]  slot_count;
  } parked_t;

  logic    [NUM_CTX-1:0] park_q;
  parked_t [NUM_CTX-1:0] parked_q;
  logic                  park_take;
  logic                  park_load;
  logic    [  CTX_W-1:0] park_pick;
  pm_req_t               park_req;
  logic                  holder_free;

  always_comb begin
    park_pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (park_q[c]) begin
        park_pick = CTX_W'(c);
      end
    end
  end

  always_comb begin
    park_req                  = '0;
    park_req.kind             = parked_q[park_pick].kind;
    park_req.first            = parked_q[park_pick].first;
    park_req.eos              = parked_q[park_pick].eos;
    park_req.damaged          = parked_q[park_pick].damaged;
    park_req.slice.ctx        = park_pick;
    park_req.slice.tag        = parked_q[park_pick].tag;
    park_req.slice.slot_count = parked_q[park_pick].slot_count;
  end

  assign holder_free      = !end_full_q && !end_owed_q;
  assign park_load        = holder_free && (park_q != '0);
  assign end_offer        = pm_valid && (pm_req.kind != PM_SLICE);
  assign end_take         = end_offer && holder_free && !park_load;
  assign park_take        = end_offer && pm_stop && !end_take;
  assign end_sent         = end_full_q && mgr_ready;
  assign end_answer       = end_owed_q && mgr_result_valid;

  assign mgr_valid        = end_full_q || (pm_valid && !end_offer);
  assign mgr_req          = end_full_q ? end_req_q : pm_req;
  assign pm_ready         = end_offer ? (end_take || park_take) : mgr_ready;
  assign pm_idle          = mgr_idle && holder_free && (park_q == '0);

  // The answer of a picture end whose job has left is dropped, and its
  // errors go to the scheduler for that job's record
  assign pm_result_valid  = mgr_result_valid && !(end_answer && end_left_q);
  assign late_err_valid_o = end_answer && end_left_q && (pm_result.errors != '0);
  assign late_err_ctx_o   = end_req_q.slice.ctx;
  assign late_err_code_o  = pm_result.errors;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_full_q <= 1'b0;
      end_req_q  <= '0;
      end_owed_q <= 1'b0;
      end_left_q <= 1'b0;
      park_q     <= '0;
      parked_q   <= '0;
    end else begin
      if (park_load) begin
        end_full_q        <= 1'b1;
        end_req_q         <= park_req;
        park_q[park_pick] <= 1'b0;
      end else if (end_take) begin
        end_full_q <= 1'b1;
        end_req_q  <= pm_req;
      end else if (end_sent) begin
        end_full_q <= 1'b0;
      end
      if (end_sent) begin
        end_owed_q <= 1'b1;
      end else if (end_answer) begin
        end_owed_q <= 1'b0;
      end
      if (park_load) begin
        end_left_q <= 1'b1;
      end else if (end_answer) begin
        end_left_q <= 1'b0;
      end else if (pm_leave) begin
        end_left_q <= 1'b1;
      end
      if (park_take) begin
        park_q[pm_req.slice.ctx] <= 1'b1;
        parked_q[pm_req.slice.ctx] <= '{
          kind: pm_req.kind,
          first: pm_req.first,
          eos: pm_req.eos,
          damaged: pm_req.damaged,
          tag: pm_req.slice.tag,
          slot_count: pm_req.slice.slot_count
        };
      end
    end
  end

  // ==========================================================================
  // Entry allocated at a restore
  // ==========================================================================

  // A restore allocates the entry of the saved image before the syntax
  // decoder's record is read. When the context is drained during the
  // restore, that record reads as zeros, the decoder takes up no slice, and
  // no end marker ever names the entry. E therefore keeps the entry until an
  // end marker of it leaves, and frees it directly after the job result if
  // none did. No record can name it then, because the pipe is empty.
  logic                resume_live_q;
  logic [SP_TAG_W-1:0] resume_entry_q;
  logic                resume_free_q;
  logic                resume_alloc;
  logic                resume_ended;
  logic                job_done_take;

  assign resume_alloc = spt_alloc_req_i && spt_alloc_gnt_i && !bsfe_alloc_req_o;
  assign resume_ended  = mb_valid_i && mb_ready_i && mb_kind_i == REC_END
                      && mb_tag_i == resume_entry_q;
  assign job_done_take = job_done_valid_i && job_done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_live_q  <= 1'b0;
      resume_entry_q <= '0;
      resume_free_q  <= 1'b0;
    end else begin
      resume_free_q <= resume_live_q && !resume_ended && job_done_take;
      if (resume_alloc) begin
        resume_live_q  <= 1'b1;
        resume_entry_q <= spt_alloc_tag_i;
      end else if (resume_ended || job_done_take) begin
        resume_live_q <= 1'b0;
      end
    end
  end

  assign spt_free_valid_o = bsfe_free_valid || resume_free_q;
  assign spt_free_tag_o = resume_free_q ? resume_entry_q : bsfe_free_tag;

  // A picture end in the holder or not yet answered keeps its context busy,
  // so the job record follows the output records of its bumping and the
  // errors of its answer
  assign busy_o = bsfe_busy | picmgr_busy | park_q
               | ((end_full_q || end_owed_q) ? (NUM_CTX'(1) << end_req_q.slice.ctx) : '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Slice parameter entries that E has allocated and not yet released, with
  // their contexts. E releases an entry by its end marker or by a direct
  // free, once each.
  logic [SP_ENTRIES-1:0]            entry_live_q;
  logic [SP_ENTRIES-1:0][CTX_W-1:0] entry_ctx_q;
  logic [SP_ENTRIES-1:0]            entry_release;
  logic [SP_ENTRIES-1:0]            entry_kept;
  logic                             end_out;

  assign end_out = mb_valid_i && mb_ready_i && mb_kind_i == REC_END;

  always_comb begin
    entry_release = '0;
    if (end_out) begin
      entry_release[mb_tag_i] = 1'b1;
    end
    if (spt_free_valid_o) begin
      entry_release[spt_free_tag_o] = 1'b1;
    end
    entry_kept = entry_live_q & ~entry_release;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_live_q <= '0;
      entry_ctx_q  <= '0;
    end else begin
      entry_live_q <= entry_kept;
      if (spt_alloc_req_i && spt_alloc_gnt_i) begin
        entry_live_q[spt_alloc_tag_i] <= 1'b1;
        entry_ctx_q[spt_alloc_tag_i]  <= ctx_i;
      end
    end
  end

  function automatic logic ctx_holds(
    logic [SP_ENTRIES-1:0] live, logic [SP_ENTRIES-1:0][CTX_W-1:0] owner, logic [CTX_W-1:0] ctx);
    for (int e = 0; e < SP_ENTRIES; e++) begin
      if (live[e] && owner[e] == ctx) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  `HV_ASSERT(a_entry_alloc_free,
             !(spt_alloc_req_i && spt_alloc_gnt_i) || !entry_live_q[spt_alloc_tag_i])
  `HV_ASSERT(a_entry_end_once, !end_out || entry_live_q[mb_tag_i])
  `HV_ASSERT(a_entry_free_once, !spt_free_valid_o || entry_live_q[spt_free_tag_o])
  `HV_ASSERT(a_entry_one_release, !(end_out && spt_free_valid_o && mb_tag_i == spt_free_tag_o))
  `HV_ASSERT(a_entry_rec_live, !(mb_valid_i && mb_kind_i == REC_MB) || entry_live_q[mb_tag_i])
  `HV_ASSERT(a_entry_none_at_done, !$past(job_done_take) || !ctx_holds(entry_kept, entry_ctx_q,
                                                                       $past(job_done_ctx_i)))
  `HV_ASSERT(a_entry_none_at_switch, !switched_i || !ctx_holds(entry_kept, entry_ctx_q, ctx_i))
`endif

  `HV_ASSERT(a_one_free, !(bsfe_free_valid && resume_free_q))
  `HV_ASSERT(a_end_leave_owed, !pm_leave || end_take || park_take || end_full_q || end_owed_q)
  `HV_ASSERT(a_park_once, !park_take || !park_q[pm_req.slice.ctx])
  `HV_ASSERT(a_park_not_held,
             !park_take || !(end_full_q || end_owed_q) || end_req_q.slice.ctx != pm_req.slice.ctx)
  `HV_ASSERT(a_start_no_end, !(pm_valid && !end_offer) || (!end_full_q && !end_owed_q))
  `HV_ASSERT(a_resume_alloc_idle, !resume_alloc || !resume_live_q || resume_ended)

endmodule
