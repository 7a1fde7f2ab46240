// ============================================================================
// hv_rstage_above.sv : above-row and restore reads of R
// ============================================================================

`include "hv_assert.svh"

module hv_rstage_above
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Context configuration and drain
  input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_i,
  input logic     [NUM_CTX-1:0] drain_i,

  // Record queue
  input  logic      [RQ_DEPTH-1:0] rq_valid_i,
  input  rd_entry_t [RQ_DEPTH-1:0] rq_i,
  input  logic      [RQ_IDX_W-1:0] head_i,
  input  logic      [RQ_IDX_W-1:0] tail_i,
  input  logic                     push_i,
  output logic      [RQ_DEPTH-1:0] done_o,

  // Neighbours of the record under reconstruction
  input  logic   [RQ_IDX_W-1:0] recon_i,
  output above_t                recon_above_o,

  // Writes in flight
  input pending_t [WQ_DEPTH-1:0] pend_i,

  // Left-state restore of the head record
  input  logic                  restore_valid_i,
  input  logic [     CTX_W-1:0] restore_ctx_i,
  input  logic [AXI_ADDR_W-1:0] restore_base_i,
  output logic                  restore_issue_o,

  // Memory read client RD_INTRA
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output mem_req_t req_o,
  input  logic     rsp_take_i,
  input  mem_rsp_t rsp_i
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic     [  RQ_DEPTH-1:0]      done_q;
  logic     [  RQ_DEPTH-1:0][2:0] beat_q;
  above_t   [  RQ_DEPTH-1:0]      above_q;
  logic     [  RQ_IDX_W-1:0]      ptr_q;
  logic                           req_valid_q;
  mem_req_t                       req_q;
  mem_req_t                       req_next;
  logic     [     CTX_W-1:0]      rd_ctx;
  logic     [     MBX_W-1:0]      rd_x;
  logic     [     MBY_W-1:0]      rd_y;
  logic     [AXI_ADDR_W-1:0]      rd_base;
  logic                           candidate;
  logic                           needed;
  logic                           blocked;
  logic                           restore_blocked;
  logic                           rd_issue;
  logic                           beat_take;
  logic     [  RQ_IDX_W-1:0]      beat_idx;

  // ==========================================================================
  // Next read
  // ==========================================================================

  // Every macroblock below the first row reads its own column, because its
  // bottom-right above sample is the corner of the next macroblock. It reads
  // the next column too when the above-right macroblock is available. The
  // read waits only for older records of another row that write one of
  // these columns, and for their writes in flight.
  assign rd_ctx = rq_i[ptr_q].ctx;
  assign rd_x   = rq_i[ptr_q].mb_x;
  assign rd_y   = rq_i[ptr_q].mb_y;

  always_comb begin
    logic [RQ_IDX_W-1:0] age;
    candidate = rq_valid_i[ptr_q] && !done_q[ptr_q] && (beat_q[ptr_q] == '0);
    needed    = rq_i[ptr_q].mb && !rq_i[ptr_q].noop && !drain_i[rd_ctx] && (rd_y != '0);
    blocked   = 1'b0;
    age       = ptr_q - head_i;
    for (int i = 0; i < int'(RQ_DEPTH); i++) begin
      logic [RQ_IDX_W-1:0] rel;
      rel = RQ_IDX_W'(i) - head_i;
      if (rq_valid_i[i] && rel < age && rq_i[i].mb && rq_i[i].ctx == rd_ctx &&
          rq_i[i].mb_y != rd_y && (rq_i[i].mb_x == rd_x || rq_i[i].mb_x == rd_x + 1'b1)) begin
        blocked = 1'b1;
      end
    end
    for (int i = 0; i < int'(WQ_DEPTH); i++) begin
      if (pend_i[i].valid && !pend_i[i].save && pend_i[i].ctx == rd_ctx &&
          (pend_i[i].col == rd_x || pend_i[i].col == rd_x + 1'b1)) begin
        blocked = 1'b1;
      end
    end
    rd_base = {ctx_cfg_i[rd_ctx].win[WIN_WORK].base, PAGE_SHIFT'(0)};
  end

  always_comb begin
    restore_blocked = 1'b0;
    for (int i = 0; i < int'(WQ_DEPTH); i++) begin
      if (pend_i[i].valid && pend_i[i].save && pend_i[i].ctx == restore_ctx_i) begin
        restore_blocked = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================

  // A request is held in a register until it is taken, so a drain or a
  // restore that turns up meanwhile cannot change it
  assign restore_issue_o = restore_valid_i && !restore_blocked && !req_valid_q;
  assign rd_issue        = candidate && needed && !blocked && !restore_issue_o && !req_valid_q;

  always_comb begin
    req_next     = '0;
    req_next.win = WIN_WORK;
    if (restore_issue_o) begin
      req_next.ctx  = restore_ctx_i;
      req_next.addr = restore_base_i + AXI_ADDR_W'(WK_SAVE_R);
      req_next.len  = AXI_LEN_W'(SAVE_BEATS - 1);
      req_next.tag  = RESTORE_TAG;
    end else begin
      req_next.ctx = rd_ctx;
      req_next.addr = rd_base + AXI_ADDR_W'(WK_ABOVE_R) +
                      AXI_ADDR_W'(WK_ABOVE_R_MB) * AXI_ADDR_W'(rd_x);
      req_next.len  = rq_i[ptr_q].above_right ? AXI_LEN_W'(ABOVE_READ_BEATS - 1) :
                                                AXI_LEN_W'(ABOVE_BEATS - 1);
      req_next.tag = MEM_TAG_W'(ptr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (restore_issue_o || rd_issue) begin
      req_valid_q <= 1'b1;
      req_q       <= req_next;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;

  // ==========================================================================
  // Read progress per record
  // ==========================================================================

  assign beat_take   = rsp_take_i && (rsp_i.tag != RESTORE_TAG);
  assign beat_idx    = rsp_i.tag[RQ_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q  <= '0;
      done_q <= '0;
      beat_q <= '0;
    end else begin
      if (push_i) begin
        done_q[tail_i] <= 1'b0;
        beat_q[tail_i] <= '0;
      end
      if (candidate && !needed) begin
        done_q[ptr_q] <= 1'b1;
        ptr_q         <= ptr_q + 1'b1;
      end else if (rd_issue) begin
        beat_q[ptr_q] <= 3'd1;
        ptr_q         <= ptr_q + 1'b1;
      end
      if (beat_take) begin
        if (rsp_i.last) begin
          done_q[beat_idx] <= 1'b1;
        end else begin
          beat_q[beat_idx] <= beat_q[beat_idx] + 1'b1;
        end
      end
    end
  end

  // Response beats: 1 luma row, 2 chroma rows, 3 and 4 unused, 5 above right
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      case (beat_q[beat_idx])
        3'd1:    above_q[beat_idx].luma <= rsp_i.data;
        3'd2: begin
          above_q[beat_idx].cb <= rsp_i.data[63:0];
          above_q[beat_idx].cr <= rsp_i.data[127:64];
        end
        3'd5:    above_q[beat_idx].luma_right <= rsp_i.data[63:0];
        default: ;
      endcase
    end
  end

  assign done_o        = done_q;
  assign recon_above_o = above_q[recon_i];

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_req, req_valid_o, req_ready_i, req_o)
  `HV_COVER(c_read_error, rsp_take_i && rsp_i.err)
  `HV_ASSERT(
    a_rsp_tag,
    !rsp_take_i || rsp_i.tag == RESTORE_TAG || (int'(rsp_i.tag) < RQ_DEPTH && rq_valid_i[beat_idx]))

endmodule
