// ============================================================================
// hv_bsfe_save.sv : front-end save record transfers
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_save
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] work_base_i,

  // Record in and out
  input  logic       save_start_i,
  input  bsfe_save_t save_rec_i,
  output logic       save_done_o,
  input  logic       restore_start_i,
  output logic       restore_done_o,
  output bsfe_save_t restore_rec_o,
  output logic       restore_err_o,
  input  logic       restore_drop_i,

  // Job-end state of each context, read one cycle after kept_ctx_i
  input  logic       [CTX_W-1:0] kept_ctx_i,
  output bsfe_kept_t             kept_o,

  // Work window
  output logic      req_valid_o,
  input  logic      req_ready_i,
  output mem_req_t  req_o,
  input  logic      rsp_valid_i,
  output logic      rsp_ready_o,
  input  mem_rsp_t  rsp_i,
  output logic      wreq_valid_o,
  input  logic      wreq_ready_i,
  output mem_req_t  wreq_o,
  output logic      wdat_valid_o,
  input  logic      wdat_ready_i,
  output mem_wdat_t wdat_o,
  input  logic      wrsp_valid_i,
  output logic      wrsp_ready_o,
  input  mem_wrsp_t wrsp_i
);

  localparam int unsigned SAVE_BEATS = 4;

  typedef enum logic [2:0] {
    X_IDLE,
    X_RD_REQ,
    X_RD_DATA,
    X_WR_REQ,
    X_WR_DATA,
    X_WR_RSP
  } xfer_state_e;

  xfer_state_e                             state_q;
  logic        [                      1:0] beat_q;
  logic        [SAVE_BEATS*AXI_DATA_W-1:0] bits_q;
  logic        [SAVE_BEATS*AXI_DATA_W-1:0] restore_bits;

  // The last beat is merged in as it arrives
  always_comb begin
    restore_bits = bits_q;
    if (rsp_valid_i) begin
      restore_bits[AXI_DATA_W*beat_q+:AXI_DATA_W] = rsp_i.data;
    end
  end

  assign restore_rec_o  = bsfe_save_t'(restore_bits[$bits(bsfe_save_t)-1:0]);
  assign restore_done_o = (state_q == X_RD_DATA) && rsp_valid_i && rsp_i.last;
  assign restore_err_o  = rsp_i.err;
  assign save_done_o    = (state_q == X_WR_RSP) && wrsp_valid_i;

  // ==========================================================================
  // Bursts
  // ==========================================================================

  always_comb begin
    req_o      = '0;
    req_o.ctx  = ctx_i;
    req_o.win  = WIN_WORK;
    req_o.addr = work_base_i + AXI_ADDR_W'(WK_SAVE_E);
    req_o.len  = AXI_LEN_W'(SAVE_BEATS - 1);
  end

  assign req_valid_o  = (state_q == X_RD_REQ);
  assign rsp_ready_o  = (state_q == X_RD_DATA);
  assign wreq_valid_o = (state_q == X_WR_REQ);
  assign wreq_o       = req_o;
  assign wdat_valid_o = (state_q == X_WR_DATA);
  assign wrsp_ready_o = (state_q == X_WR_RSP);

  always_comb begin
    wdat_o      = '0;
    wdat_o.data = bits_q[AXI_DATA_W*beat_q+:AXI_DATA_W];
    wdat_o.strb = '1;
    wdat_o.last = (beat_q == 2'(SAVE_BEATS - 1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= X_IDLE;
      beat_q  <= '0;
      bits_q  <= '0;
    end else begin
      unique case (state_q)
        X_IDLE: begin
          beat_q <= '0;
          if (restore_start_i) begin
            state_q <= X_RD_REQ;
          end else if (save_start_i) begin
            bits_q  <= (SAVE_BEATS * AXI_DATA_W)'(save_rec_i);
            state_q <= X_WR_REQ;
          end
        end
        // A dropped restore leaves at once. The save port keeps a request
        // it has shown and drops the beats still to come.
        X_RD_REQ: begin
          if (restore_drop_i) begin
            state_q <= X_IDLE;
          end else if (req_ready_i) begin
            state_q <= X_RD_DATA;
          end
        end
        X_RD_DATA: begin
          if (restore_drop_i && !restore_done_o) begin
            state_q <= X_IDLE;
          end else if (rsp_valid_i) begin
            bits_q[AXI_DATA_W*beat_q+:AXI_DATA_W] <= rsp_i.data;
            beat_q                                <= beat_q + 2'd1;
            if (rsp_i.last) begin
              state_q <= X_IDLE;
            end
          end
        end
        X_WR_REQ: begin
          if (wreq_ready_i) begin
            state_q <= X_WR_DATA;
          end
        end
        X_WR_DATA: begin
          if (wdat_ready_i) begin
            beat_q <= beat_q + 2'd1;
            if (beat_q == 2'(SAVE_BEATS - 1)) begin
              state_q <= X_WR_RSP;
            end
          end
        end
        X_WR_RSP: begin
          if (wrsp_valid_i) begin
            state_q <= X_IDLE;
          end
        end
        default: begin
          state_q <= X_IDLE;
        end
      endcase
    end
  end

  logic unused_save;
  assign unused_save = ^{wrsp_i, rsp_i.tag, restore_bits};

  // ==========================================================================
  // Job-end state kept on chip
  // ==========================================================================

  // Written with the snapshot of each save, so that a job stopped during
  // its restore can end without waiting for the record read
  bsfe_kept_t kept_now;

  always_comb begin
    kept_now.errors      = save_rec_i.errors;
    kept_now.failed      = save_rec_i.failed;
    kept_now.pic_open    = save_rec_i.pic_open;
    kept_now.pic_damaged = save_rec_i.pic_damaged;
    kept_now.pic_full    = save_rec_i.pic_full;
  end

  hv_ram_1r1w #(
    .WIDTH($bits(bsfe_kept_t)),
    .DEPTH(NUM_CTX)
  ) u_kept (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   ((state_q == X_IDLE) && save_start_i && !restore_start_i),
    .waddr_i(ctx_i),
    .wdata_i(kept_now),
    .re_i   (1'b1),
    .raddr_i(kept_ctx_i),
    .rdata_o(kept_o)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE_ABORT(a_req, req_valid_o, req_ready_i, req_o, restore_drop_i)
  `HV_ASSERT_HANDSHAKE(a_wreq, wreq_valid_o, wreq_ready_i, wreq_o)
  `HV_ASSERT_HANDSHAKE(a_wdat, wdat_valid_o, wdat_ready_i, wdat_o)
  `HV_ASSERT(a_start_idle, !(save_start_i || restore_start_i) || state_q == X_IDLE)
  `HV_ASSERT(a_save_fits, $bits(bsfe_save_t) <= SAVE_BEATS * AXI_DATA_W)
  `HV_ASSERT(a_drop_in_read, !restore_drop_i || state_q inside {X_IDLE, X_RD_REQ, X_RD_DATA})

endmodule
