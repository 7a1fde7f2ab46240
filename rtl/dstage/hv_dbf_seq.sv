// ============================================================================
// hv_dbf_seq.sv : deblocking stage sequencer and held macroblock
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_seq
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NUM_CTX-1:0] drain_i,

  // Record at the head of the input queue
  input logic    hq_valid_i,
  input rd_hdr_t head_i,
  input logic    pq_valid_i,
  input logic    last_col_i,

  // Slice geometry
  input dbf_geo_t                geo_i,
  input logic                    geo_valid_i,
  input logic     [SP_TAG_W-1:0] geo_tag_i,
  input logic     [   CTX_W-1:0] geo_ctx_i,
  input logic     [         2:0] geo_word_i,
  input logic                    sp_rd_ready_i,
  input logic                    sp_rdata_valid_i,

  // Memory reads and the above-row prefetch
  input logic                  req_valid_i,
  input logic                  req_ready_i,
  input logic                  rsp_valid_i,
  input logic [AXI_DATA_W-1:0] rsp_data_i,
  input logic                  pf_req_i,
  input logic                  pf_inflight_i,
  input logic                  pf_match_i,
  input logic [         127:0] above_meta_i,

  // Filter, writer, background write-out and NV12 copy
  input logic             filter_done_i,
  input logic             wb_start_i,
  input logic             wb_idle_i,
  input logic             bg_busy_i,
  input logic             bg_hold_i,
  input logic             nv_enable_i,
  input logic [CTX_W-1:0] nv_ctx_i,
  input logic             nv_idle_i,
  input logic             nv_early_open_i,
  input logic             nv_late_open_i,
  input logic             nv_emit_start_i,
  input logic             nv_cap_start_i,

  output dbf_state_e                       state_o,
  output logic       [      4:0]           beat_o,
  output dbf_held_t                        held_o,
  output logic       [      2:0][QP_W-1:0] above_qp_o,
  output logic                             left_is_pending_o,
  output logic                             dispatch_o,
  output logic                             nv_late_o,
  output logic                             nv_full_o,
  output logic       [MBX_W-1:0]           nv_x_o,
  output logic       [MBY_W-1:0]           nv_y_o
);

  dbf_state_e               state_q;
  dbf_state_e               after_wb_q;
  logic       [        4:0] beat_q;
  logic                     nv_late_q;
  logic                     nv_full_q;
  logic       [  MBX_W-1:0] nv_x_q;
  logic       [  MBY_W-1:0] nv_y_q;
  logic       [        1:0] nv_phase_q;
  dbf_state_e               nv_ret_q;

  // Left (pending) macroblock
  logic                     pend_valid_q;
  logic       [  CTX_W-1:0] pend_ctx_q;
  logic       [  MBX_W-1:0] pend_x_q;
  logic       [  MBY_W-1:0] pend_y_q;
  logic       [   QP_W-1:0] pend_qp_y_q;
  logic       [   QP_W-1:0] pend_qp_cb_q;
  logic       [   QP_W-1:0] pend_qp_cr_q;
  dbf_geo_t                 pend_geo_q;
  logic                     pend_written_q;
  logic       [NUM_CTX-1:0] left_saved_q;

  // Above macroblock
  logic       [   QP_W-1:0] above_qp_y_q;
  logic       [   QP_W-1:0] above_qp_cb_q;
  logic       [   QP_W-1:0] above_qp_cr_q;

  // ==========================================================================
  // Head and held macroblock
  // ==========================================================================

  logic       [  CTX_W-1:0] ctx;
  logic       [  MBX_W-1:0] mb_x;
  logic       [  MBY_W-1:0] mb_y;
  logic                     draining;
  logic                     left_is_pending;
  logic                     pend_stale;
  logic                     pend_drop;
  logic                     hold_for_bg;
  logic                     job_wait;

  assign ctx = head_i.hdr.ctx;
  assign mb_x = head_i.hdr.mb_x;
  assign mb_y = head_i.hdr.mb_y;
  assign draining = drain_i[ctx];
  assign left_is_pending = pend_valid_q && (pend_ctx_q == ctx) && (pend_y_q == mb_y)
                        && (mb_x != '0) && (pend_x_q == mb_x - 1'b1);

  // A held macroblock already written at its slice end, which no right
  // neighbour of its own picture will follow
  assign pend_stale = pend_written_q && ((pend_ctx_q != ctx) || head_i.hdr.first_in_pic);

  // A held macroblock of a draining context is dropped before the head is
  // looked at, so the head waits a cycle
  assign pend_drop = pend_valid_q && drain_i[pend_ctx_q];
  // A marker or a new slice waits for a background write-out with NV12
  // steps, because the strips and settings must not change under it
  assign hold_for_bg = (head_i.hdr.kind != REC_MB) || !geo_valid_i
                    || (geo_tag_i != head_i.hdr.sp_tag) || (geo_ctx_i != ctx);
  // A job marker leaves only once every write before it is offered, because
  // its record waits for the answers counted from here
  assign job_wait = (head_i.hdr.kind == REC_JOB) && !(wb_idle_i && nv_idle_i && !bg_busy_i);

  assign dispatch_o = (state_q == ST_IDLE) && hq_valid_i && !pend_drop
                   && !(bg_hold_i && hold_for_bg) && !job_wait;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      after_wb_q     <= ST_IDLE;
      beat_q         <= '0;
      nv_late_q      <= 1'b0;
      nv_full_q      <= 1'b0;
      nv_x_q         <= '0;
      nv_y_q         <= '0;
      nv_phase_q     <= '0;
      nv_ret_q       <= ST_IDLE;
      pend_valid_q   <= 1'b0;
      pend_ctx_q     <= '0;
      pend_x_q       <= '0;
      pend_y_q       <= '0;
      pend_qp_y_q    <= '0;
      pend_qp_cb_q   <= '0;
      pend_qp_cr_q   <= '0;
      pend_geo_q     <= '0;
      pend_written_q <= 1'b0;
      left_saved_q   <= '0;
      above_qp_y_q   <= '0;
      above_qp_cb_q  <= '0;
      above_qp_cr_q  <= '0;
    end else begin
      unique case (state_q)

        // Dispatch on the record at the head
        ST_IDLE: begin
          if (pend_drop) begin
            pend_valid_q <= 1'b0;
          end else if (hq_valid_i && !(bg_hold_i && hold_for_bg) && !job_wait) begin
            unique case (head_i.hdr.kind)
              REC_JOB: begin
                state_q <= ST_POP;
              end
              // Open NV12 strips go out at a slice end as well, because the
              // job may end there and its record must follow their writes
              REC_END: begin
                if (pend_valid_q && (pend_ctx_q == ctx) && !draining && !pend_written_q) begin
                  state_q <= ST_END_FLUSH;
                end else if (!draining && !drain_i[nv_ctx_i] && (nv_early_open_i || nv_late_open_i)) begin
                  nv_ret_q <= ST_POP;
                  state_q  <= ST_NV_FLUSH;
                end else begin
                  state_q <= ST_POP;
                end
              end
              REC_SWITCH: begin
                if (!draining && (nv_early_open_i || nv_late_open_i)) begin
                  nv_ret_q <= ST_IDLE;
                  state_q  <= ST_NV_FLUSH;
                end else if (pend_valid_q && (pend_ctx_q == ctx) && !draining) begin
                  state_q <= ST_SAVE;
                end else begin
                  if (draining) begin
                    left_saved_q[ctx] <= 1'b0;
                    if (pend_ctx_q == ctx) begin
                      pend_valid_q <= 1'b0;
                    end
                  end
                  state_q <= ST_POP;
                end
              end
              default: begin
                beat_q <= '0;
                if (draining) begin
                  left_saved_q[ctx] <= 1'b0;
                  if (pend_ctx_q == ctx) begin
                    pend_valid_q <= 1'b0;
                  end
                  state_q <= ST_DROP;
                end else if (pend_valid_q && pend_stale) begin
                  pend_valid_q <= 1'b0;
                end else if (pend_valid_q && !left_is_pending) begin
                  state_q    <= ST_FLUSH_OTHER;
                  after_wb_q <= ST_IDLE;
                end else if (!geo_valid_i || (geo_tag_i != head_i.hdr.sp_tag) || (geo_ctx_i != ctx)) begin
                  if (nv_early_open_i || nv_late_open_i) begin
                    nv_ret_q <= ST_IDLE;
                    state_q  <= ST_NV_FLUSH;
                  end else begin
                    state_q <= ST_GEO_REQ;
                  end
                end else if ((mb_x != '0) && !pend_valid_q && left_saved_q[ctx]) begin
                  state_q <= ST_RESTORE_REQ;
                end else if (mb_y != '0) begin
                  state_q <= ST_ABOVE_REQ;
                end else begin
                  state_q <= ST_LOAD;
                end
              end
            endcase
          end
        end

        // Flush a left macroblock that no right neighbour will follow
        ST_FLUSH_OTHER: begin
          if (drain_i[pend_ctx_q]) begin
            pend_valid_q <= 1'b0;
            state_q      <= ST_IDLE;
          end else if (wb_start_i) begin
            pend_valid_q <= 1'b0;
            after_wb_q   <= ST_NV_CAP;
            nv_late_q    <= 1'b0;
            nv_full_q    <= (pend_y_q == pend_geo_q.height - 1'b1);
            nv_x_q       <= pend_x_q;
            nv_y_q       <= pend_y_q;
            nv_phase_q   <= '0;
            nv_ret_q     <= ST_IDLE;
            state_q      <= ST_WAIT_WB;
          end
        end

        // The held macroblock is written at a slice end, since its job may
        // end there, and again when its right neighbour has filtered it.
        // Its NV12 lines are captured only then.
        ST_END_FLUSH: begin
          if (draining) begin
            pend_valid_q <= 1'b0;
            state_q      <= ST_POP;
          end else if (wb_start_i) begin
            pend_written_q <= 1'b1;
            after_wb_q     <= ST_NV_FLUSH;
            nv_ret_q       <= ST_POP;
            state_q        <= ST_WAIT_WB;
          end
        end

        ST_WAIT_WB: begin
          if (wb_idle_i) begin
            state_q <= after_wb_q;
          end
        end

        // Slice geometry
        ST_GEO_REQ: begin
          if (sp_rd_ready_i) begin
            state_q <= ST_GEO_WAIT;
          end
        end
        ST_GEO_WAIT: begin
          if (sp_rdata_valid_i) begin
            state_q <= (geo_word_i == 3'd7) ? ST_GEO_DONE : ST_GEO_REQ;
          end
        end

        ST_GEO_DONE: begin
          state_q <= ST_IDLE;
        end

        // Left macroblock from the save record
        ST_RESTORE_REQ: begin
          if (draining && !req_valid_i) begin
            beat_q  <= '0;
            state_q <= ST_DROP;
          end else if (!pf_req_i && req_valid_i && req_ready_i) begin
            beat_q  <= '0;
            state_q <= ST_RESTORE;
          end
        end
        ST_RESTORE: begin
          if (rsp_valid_i && !pf_inflight_i) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == 5'd24) begin
              pend_valid_q      <= 1'b1;
              pend_ctx_q        <= ctx;
              pend_x_q          <= rsp_data_i[MBX_W-1:0];
              pend_y_q          <= rsp_data_i[8+:MBY_W];
              pend_qp_y_q       <= rsp_data_i[16+:QP_W];
              pend_qp_cb_q      <= rsp_data_i[24+:QP_W];
              pend_qp_cr_q      <= rsp_data_i[32+:QP_W];
              pend_geo_q        <= geo_i;
              pend_written_q    <= 1'b0;
              left_saved_q[ctx] <= 1'b0;
              state_q           <= ST_IDLE;
            end
          end
        end

        // Lines above
        ST_ABOVE_REQ: begin
          if (draining) begin
            beat_q  <= '0;
            state_q <= ST_DROP;
          end else if (pf_match_i) begin
            beat_q  <= '0;
            state_q <= ST_ABOVE_COPY;
          end
        end

        // Every prefetched beat in one cycle
        ST_ABOVE_COPY: begin
          above_qp_y_q  <= above_meta_i[QP_W-1:0];
          above_qp_cb_q <= above_meta_i[8+:QP_W];
          above_qp_cr_q <= above_meta_i[16+:QP_W];
          beat_q        <= '0;
          state_q       <= ST_LOAD;
        end
        // Pixels of the current macroblock
        ST_LOAD: begin
          if (pq_valid_i) begin
            beat_q <= beat_q + 1'b1;
          end
          if (pq_valid_i && (beat_q == 5'(PIX_BEATS - 1))) begin
            state_q <= draining ? ST_POP : ST_FILTER_PREP;
          end else if (draining) begin
            state_q <= ST_DROP;
          end
        end

        ST_FILTER_PREP: begin
          state_q <= ST_FILTER;
        end

        ST_FILTER: begin
          if (filter_done_i) begin
            state_q <= ST_WB_LEFT;
          end
        end

        // Left macroblock is final apart from its bottom lines, and the
        // background write-out of the one before has started
        ST_WB_LEFT: begin
          if (draining) begin
            if (pend_ctx_q == ctx) begin
              pend_valid_q <= 1'b0;
            end
            state_q <= ST_POP;
          end else if (!bg_busy_i) begin
            state_q <= ST_SHIFT;
          end
        end

        // The background write-out takes the held and the row-end flush
        ST_SHIFT: begin
          pend_valid_q   <= !last_col_i;
          pend_ctx_q     <= ctx;
          pend_x_q       <= mb_x;
          pend_y_q       <= mb_y;
          pend_qp_y_q    <= head_i.qp_y;
          pend_qp_cb_q   <= head_i.qp_cb;
          pend_qp_cr_q   <= head_i.qp_cr;
          pend_geo_q     <= geo_i;
          pend_written_q <= 1'b0;
          state_q        <= ST_POP;
        end

        // NV12 capture of final lines, emission of a complete strip
        ST_NV_CAP: begin
          if (!nv_enable_i || drain_i[nv_ctx_i]) begin
            state_q <= nv_ret_q;
          end else if (nv_emit_start_i) begin
            state_q <= ST_NV_WAIT;
          end else if (nv_cap_start_i) begin
            nv_phase_q <= 2'd1;
            state_q    <= ST_NV_WAIT;
          end
        end

        ST_NV_WAIT: begin
          if (nv_idle_i) begin
            state_q <= (nv_phase_q == 2'd0) ? ST_NV_CAP : ST_NV_POST;
          end
        end

        ST_NV_POST: begin
          if (nv_emit_start_i) begin
            state_q <= ST_NV_WAIT;
          end else if (nv_idle_i) begin
            state_q <= nv_ret_q;
          end
        end

        // Every open strip out, before its settings or context change
        ST_NV_FLUSH: begin
          if (nv_idle_i && !nv_early_open_i && !nv_late_open_i) begin
            state_q <= nv_ret_q;
          end
        end

        ST_SAVE: begin
          if (drain_i[pend_ctx_q]) begin
            pend_valid_q <= 1'b0;
            state_q      <= ST_POP;
          end else if (wb_start_i) begin
            pend_valid_q      <= 1'b0;
            left_saved_q[ctx] <= 1'b1;
            after_wb_q        <= ST_POP;
            state_q           <= ST_WAIT_WB;
          end
        end

        ST_DROP: begin
          if (pq_valid_i) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == 5'(PIX_BEATS - 1)) begin
              state_q <= ST_POP;
            end
          end
        end

        ST_POP: begin
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase

      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (drain_i[c]) begin
          left_saved_q[c] <= 1'b0;
        end
      end
    end
  end


  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign state_o           = state_q;
  assign beat_o            = beat_q;
  assign left_is_pending_o = left_is_pending;
  assign above_qp_o        = {above_qp_cr_q, above_qp_cb_q, above_qp_y_q};
  assign nv_late_o         = nv_late_q;
  assign nv_full_o         = nv_full_q;
  assign nv_x_o            = nv_x_q;
  assign nv_y_o            = nv_y_q;

  always_comb begin
    held_o         = '0;
    held_o.valid   = pend_valid_q;
    held_o.ctx     = pend_ctx_q;
    held_o.x       = pend_x_q;
    held_o.y       = pend_y_q;
    held_o.qp_y    = pend_qp_y_q;
    held_o.qp_cb   = pend_qp_cb_q;
    held_o.qp_cr   = pend_qp_cr_q;
    held_o.geo     = pend_geo_q;
    held_o.written = pend_written_q;
  end

  logic unused_fields;
  assign unused_fields = ^{rsp_data_i, above_meta_i, head_i};

  `HV_COVER(c_restore, state_q == ST_RESTORE)

endmodule
