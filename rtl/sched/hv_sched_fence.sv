// ============================================================================
// hv_sched_fence.sv : job-boundary markers and per-job write fence
// ============================================================================

`include "hv_assert.svh"

module hv_sched_fence
  import hv_pkg::*;
#(
  parameter  int unsigned FIFO_DEPTH = 14,
  parameter  int unsigned MARK_SLOTS = 2,
  localparam int unsigned CNT_W      = $clog2(FIFO_DEPTH + MARK_SLOTS + 1),
  localparam int unsigned E_CNT_W    = $clog2(FIFO_DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Job ends of E, passed on to the scheduler
  input  logic             e_done_valid_i,
  output logic             e_done_ready_o,
  input  logic [CTX_W-1:0] e_done_ctx_i,
  output logic             s_done_valid_o,
  input  logic             s_done_ready_i,

  // Records of E into the E-to-R buffer
  input  logic                  e_mb_valid_i,
  output logic                  e_mb_ready_o,
  input  mb_rec_t               e_mb_i,
  output logic                  buf_valid_o,
  input  logic                  buf_ready_i,
  output mb_rec_t               buf_o,
  input  logic    [  CNT_W-1:0] buf_count_i,
  output logic    [E_CNT_W-1:0] e_count_o,

  // Head of the buffer towards R, and its pop
  input  logic                  head_valid_i,
  input  rec_kind_e             head_kind_i,
  input  logic      [CTX_W-1:0] head_ctx_i,
  input  logic                  head_pop_i,
  output logic                  head_hold_o,

  // Headers from R to D
  input  logic                  r_hdr_valid_i,
  output logic                  r_hdr_ready_o,
  input  rec_kind_e             r_hdr_kind_i,
  input  logic      [CTX_W-1:0] r_hdr_ctx_i,
  output logic                  d_hdr_valid_o,
  input  logic                  d_hdr_ready_i,

  // Write clients of R and D
  input logic r_wreq_valid_i,
  input logic r_wreq_ready_i,
  input logic r_wrsp_valid_i,
  input logic r_wrsp_ready_i,
  input logic d_wreq_valid_i,
  input logic d_wreq_ready_i,
  input logic d_wrsp_valid_i,
  input logic d_wrsp_ready_i,

  // Marker taken by D once its earlier writes are issued
  input logic             d_mark_valid_i,
  input logic [CTX_W-1:0] d_mark_ctx_i,

  // Every R and D write before the marker is answered
  output logic               fence_valid_o,
  output logic [  CTX_W-1:0] fence_ctx_o,
  output logic [NUM_CTX-1:0] busy_o,

  // Job end whose marker has no place in the buffer yet
  output logic [NUM_CTX-1:0] mark_wait_o
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned REM_W = 6;

  // ==========================================================================
  // Marker after each job end
  // ==========================================================================

  logic                               mark_valid;
  logic    [               CTX_W-1:0] mark_ctx;
  logic                               mark_room;
  logic    [             NUM_CTX-1:0] mark_wait_q;
  logic    [$clog2(MARK_SLOTS+1)-1:0] marks_q;
  logic                               mark_push;
  logic                               done_take;
  mb_rec_t                            mark;

  // E keeps its own view of the buffer, so its normal and spare entries are
  // counted without the markers, which have slots of their own
  assign e_count_o      = E_CNT_W'(buf_count_i - CNT_W'(marks_q));

  // A job end never waits for a marker place, because a stopped job's
  // result must not depend on the fences that free those places. A context
  // starts no job while its marker waits, so one queue row per context is
  // enough and the queue never runs full.
  assign e_done_ready_o = s_done_ready_i && mark_room;
  assign s_done_valid_o = e_done_valid_i && mark_room;
  assign done_take      = e_done_valid_i && e_done_ready_o;

  hv_fifo #(
    .T    (logic [CTX_W-1:0]),
    .DEPTH(NUM_CTX)
  ) u_mark_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (done_take),
    .in_ready_o (mark_room),
    .in_data_i  (e_done_ctx_i),
    .out_valid_o(mark_valid),
    .out_ready_i(mark_push),
    .out_data_o (mark_ctx),
    .count_o    ()
  );

  always_comb begin
    mark          = '0;
    mark.hdr.kind = REC_JOB;
    mark.hdr.ctx  = mark_ctx;
  end

  // E goes first, because its records after a stop must never wait
  assign mark_push = mark_valid && !e_mb_valid_i && buf_ready_i && (marks_q != $bits(
    marks_q
  )'(MARK_SLOTS));
  assign buf_valid_o = e_mb_valid_i || mark_push;
  assign buf_o = e_mb_valid_i ? e_mb_i : mark;
  assign e_mb_ready_o = buf_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_wait_q <= '0;
      marks_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (done_take && (e_done_ctx_i == CTX_W'(c))) begin
          mark_wait_q[c] <= 1'b1;
        end else if (mark_push && (mark_ctx == CTX_W'(c))) begin
          mark_wait_q[c] <= 1'b0;
        end
      end
      case ({
        mark_push, head_pop_i && (head_kind_i == REC_JOB)
      })
        2'b10:   marks_q <= marks_q + 1'b1;
        2'b01:   marks_q <= marks_q - 1'b1;
        default: marks_q <= marks_q;
      endcase
    end
  end

  // ==========================================================================
  // Writes in flight per client
  // ==========================================================================

  logic [REM_W-1:0] r_open_q;
  logic [REM_W-1:0] d_open_q;
  logic             r_rsp;
  logic             d_rsp;

  assign r_rsp = r_wrsp_valid_i && r_wrsp_ready_i;
  assign d_rsp = d_wrsp_valid_i && d_wrsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_open_q <= '0;
      d_open_q <= '0;
    end else begin
      r_open_q <= r_open_q + REM_W'(r_wreq_valid_i && r_wreq_ready_i) - REM_W'(r_rsp);
      d_open_q <= d_open_q + REM_W'(d_wreq_valid_i && d_wreq_ready_i) - REM_W'(d_rsp);
    end
  end

  // ==========================================================================
  // Fence entries, one per marker between R and its answers
  // ==========================================================================

  // Each write client answers in request order, so a marker waits for as
  // many answers as its client had open or offered when the marker passed.
  // R offers a started write until it is taken, and D issues the marker only
  // once its own writes before it are offered.
  logic [ENTRIES-1:0]            ent_valid_q;
  logic [ENTRIES-1:0]            ent_dseen_q;
  logic [ENTRIES-1:0][CTX_W-1:0] ent_ctx_q;
  logic [ENTRIES-1:0][REM_W-1:0] ent_rrem_q;
  logic [ENTRIES-1:0][REM_W-1:0] ent_drem_q;
  logic [  PTR_W-1:0]            head_q;
  logic [  PTR_W-1:0]            tail_q;
  logic [  PTR_W-1:0]            dptr_q;
  logic [    PTR_W:0]            used_q;

  logic                          r_mark;
  logic                          r_mark_take;
  logic                          full;
  logic                          head_done;
  logic [  REM_W-1:0]            r_snap;
  logic [  REM_W-1:0]            d_snap;

  assign full = (used_q == (PTR_W + 1)'(ENTRIES));
  assign r_mark = r_hdr_valid_i && (r_hdr_kind_i == REC_JOB);
  assign d_hdr_valid_o = r_hdr_valid_i && !(r_mark && full);
  assign r_hdr_ready_o = d_hdr_ready_i && !(r_mark && full);
  assign r_mark_take = r_mark && d_hdr_ready_i && !full;

  assign r_snap = r_open_q + REM_W'(r_wreq_valid_i) - REM_W'(r_rsp);
  assign d_snap = d_open_q + REM_W'(d_wreq_valid_i) - REM_W'(d_rsp);

  assign head_done     = ent_valid_q[head_q] && ent_dseen_q[head_q] &&
                         (ent_rrem_q[head_q] == '0) && (ent_drem_q[head_q] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      ent_dseen_q <= '0;
      ent_ctx_q   <= '0;
      ent_rrem_q  <= '0;
      ent_drem_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      dptr_q      <= '0;
      used_q      <= '0;
    end else begin
      for (int i = 0; i < int'(ENTRIES); i++) begin
        if (r_rsp && (ent_rrem_q[i] != '0)) begin
          ent_rrem_q[i] <= ent_rrem_q[i] - 1'b1;
        end
        if (d_rsp && (ent_drem_q[i] != '0)) begin
          ent_drem_q[i] <= ent_drem_q[i] - 1'b1;
        end
      end

      if (r_mark_take) begin
        ent_valid_q[tail_q] <= 1'b1;
        ent_dseen_q[tail_q] <= 1'b0;
        ent_ctx_q[tail_q]   <= r_hdr_ctx_i;
        ent_rrem_q[tail_q]  <= r_snap;
        ent_drem_q[tail_q]  <= '0;
        tail_q              <= tail_q + 1'b1;
      end

      if (d_mark_valid_i) begin
        ent_dseen_q[dptr_q] <= 1'b1;
        ent_drem_q[dptr_q]  <= d_snap;
        dptr_q              <= dptr_q + 1'b1;
      end

      if (head_done) begin
        ent_valid_q[head_q] <= 1'b0;
        head_q              <= head_q + 1'b1;
      end

      used_q <= used_q + (PTR_W + 1)'(r_mark_take) - (PTR_W + 1)'(head_done);
    end
  end

  assign fence_valid_o = head_done;
  assign fence_ctx_o   = ent_ctx_q[head_q];

  // ==========================================================================
  // Next job of a context behind its marker
  // ==========================================================================

  // The records of a job wait at the head of the buffer until the job before
  // it in the same context has its fence, because its reference reads may
  // name the slot that the job before is still writing
  logic [NUM_CTX-1:0][1:0] open_q;
  logic                    open_push;

  assign open_push   = head_pop_i && (head_kind_i == REC_JOB);
  assign head_hold_o = head_valid_i && (head_kind_i != REC_JOB) && (open_q[head_ctx_i] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        case ({
          open_push && (head_ctx_i == CTX_W'(c)), head_done && (ent_ctx_q[head_q] == CTX_W'(c))
        })
          2'b10:   open_q[c] <= open_q[c] + 1'b1;
          2'b01:   open_q[c] <= open_q[c] - 1'b1;
          default: open_q[c] <= open_q[c];
        endcase
      end
    end
  end

  // The scheduler starts no job of the marker's context until the marker
  // is in the buffer, so the next job's records always come behind it
  assign mark_wait_o = mark_wait_q;

  always_comb begin
    busy_o = mark_wait_o;
    for (int i = 0; i < int'(ENTRIES); i++) begin
      if (ent_valid_q[i]) begin
        busy_o[ent_ctx_q[i]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_d_mark_known, !d_mark_valid_i || (ent_valid_q[dptr_q] && !ent_dseen_q[dptr_q]))
  `HV_ASSERT(a_d_mark_order, !d_mark_valid_i || (ent_ctx_q[dptr_q] == d_mark_ctx_i))
  `HV_ASSERT(a_r_open, !r_rsp || (r_open_q != '0))
  `HV_ASSERT(a_d_open, !d_rsp || (d_open_q != '0))
  `HV_ASSERT(a_open_room, !open_push || (open_q[head_ctx_i] != 2'd3))
  // The marker of a job enters the buffer ahead of every record of the
  // context's next job, which the hold at the head relies on
  `HV_ASSERT(a_mark_first, !(e_mb_valid_i && mark_wait_q[e_mb_i.hdr.ctx]))
  `HV_ASSERT(a_mark_once, !(done_take && mark_wait_q[e_done_ctx_i]))
  `HV_ASSERT(a_mark_room, !e_done_valid_i || mark_room)
  `HV_ASSERT(a_marks_room, !mark_push || (buf_count_i < CNT_W'(FIFO_DEPTH + MARK_SLOTS)))

endmodule
