// ============================================================================
// hv_mvp_wr.sv : above record and co-located motion writes
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_wr
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_mvp_pkg::*;
#(
  parameter int unsigned PEND      = 4,
  parameter int unsigned REC_BEATS = 4,
  parameter int unsigned COL_BEATS = 8
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] work_base_i,
  input logic                  pic_start_i,

  // Above record writes in raster order
  input  logic                      aw_valid_i,
  output logic                      aw_ready_o,
  input  logic       [MBADDR_W-1:0] aw_addr_i,
  input  logic       [   MBX_W-1:0] aw_x_i,
  input  edge_t                     aw_data_i,
  input  list_edge_t                aw_l1_i,
  output logic       [   MBX_W-1:0] ab_x_o,
  input  logic                      ab_hold_i,

  // Co-located motion writes
  input  logic                    cw_valid_i,
  output logic                    cw_ready_o,
  input  logic [  AXI_ADDR_W-1:0] cw_addr_i,
  input  logic [      SLOT_W-1:0] cw_slot_i,
  input  logic [8*AXI_DATA_W-1:0] cw_data_i,

  // Writer position, and the columns with a write pending
  input  logic                           set_issued_i,
  input  logic [MBADDR_W-1:0]            set_issued_addr_i,
  output logic [MBADDR_W-1:0]            issued_o,
  output logic [    PEND-1:0]            pend_valid_o,
  output logic [    PEND-1:0][MBX_W-1:0] pend_x_o,

  // Memory client
  output logic      mv_wreq_valid_o,
  input  logic      mv_wreq_ready_i,
  output mem_req_t  mv_wreq_o,
  output logic      mv_wdat_valid_o,
  input  logic      mv_wdat_ready_i,
  output mem_wdat_t mv_wdat_o,
  input  logic      mv_wrsp_valid_i,
  output logic      mv_wrsp_ready_o,
  input  mem_wrsp_t mv_wrsp_i,

  // Frame slots with a co-located write not yet answered
  output logic [NUM_SLOTS-1:0] col_dirty_o,

  output logic idle_o,
  output logic queue_idle_o
);

  logic [MBADDR_W-1:0]            issued_q;
  logic [    PEND-1:0]            pend_valid_q;
  logic [    PEND-1:0][MBX_W-1:0] pend_x_q;

  assign issued_o     = issued_q;
  assign pend_valid_o = pend_valid_q;
  assign pend_x_o     = pend_x_q;

  typedef enum logic [1:0] {
    WS_IDLE,
    WS_REQ,
    WS_DATA
  } wr_state_e;

  wr_state_e                            wr_state_q;
  logic                                 wr_col_q;
  logic      [                     2:0] wr_beat_q;
  logic      [                     1:0] wr_pend_q;

  logic                                 ab_valid_q;
  logic      [               MBX_W-1:0] ab_x_q;
  logic      [                     1:0] ab_pend_q;
  logic      [REC_BEATS*AXI_DATA_W-1:0] ab_data_q;
  logic                                 cb_valid_q;
  logic      [          AXI_ADDR_W-1:0] cb_addr_q;
  logic      [              SLOT_W-1:0] cb_slot_q;
  logic      [        8*AXI_DATA_W-1:0] cb_data_q;
  logic      [                     4:0] col_out_q;

  logic      [                     1:0] pend_free;
  logic                                 pend_any_free;

  always_comb begin
    pend_free     = '0;
    pend_any_free = 1'b0;
    for (int p = PEND - 1; p >= 0; p--) begin
      if (!pend_valid_q[p]) begin
        pend_free     = 2'(p);
        pend_any_free = 1'b1;
      end
    end
  end

  assign aw_ready_o = !ab_valid_q && pend_any_free;
  assign ab_x_o     = ab_x_q;
  assign cw_ready_o = !cb_valid_q && (col_out_q != 5'd31);

  always_comb begin
    mv_wreq_valid_o = (wr_state_q == WS_REQ);
    mv_wreq_o       = '0;
    mv_wreq_o.ctx   = ctx_i;
    if (wr_col_q) begin
      mv_wreq_o.win  = WIN_FRAME;
      mv_wreq_o.addr = cb_addr_q;
      mv_wreq_o.len  = AXI_LEN_W'(COL_BEATS - 1);
      mv_wreq_o.swz  = 1'b1;
      mv_wreq_o.slot = cb_slot_q;
      mv_wreq_o.tag  = 8'h80;
    end else begin
      mv_wreq_o.win  = WIN_WORK;
      mv_wreq_o.addr = work_base_i + AXI_ADDR_W'(WK_ABOVE_E) + AXI_ADDR_W'({ab_x_q, 6'd0});
      mv_wreq_o.len  = AXI_LEN_W'(REC_BEATS - 1);
      mv_wreq_o.tag  = MEM_TAG_W'(wr_pend_q);
    end

    mv_wdat_valid_o = (wr_state_q == WS_DATA);
    mv_wdat_o.strb  = '1;
    if (wr_col_q) begin
      mv_wdat_o.data = cb_data_q[wr_beat_q*AXI_DATA_W+:AXI_DATA_W];
      mv_wdat_o.last = (wr_beat_q == 3'(COL_BEATS - 1));
    end else begin
      mv_wdat_o.data = ab_data_q[wr_beat_q[1:0]*AXI_DATA_W+:AXI_DATA_W];
      mv_wdat_o.last = (wr_beat_q == 3'(REC_BEATS - 1));
    end
  end

  assign mv_wrsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q   <= WS_IDLE;
      wr_col_q     <= 1'b0;
      wr_beat_q    <= '0;
      wr_pend_q    <= '0;
      ab_valid_q   <= 1'b0;
      ab_x_q       <= '0;
      ab_pend_q    <= '0;
      cb_valid_q   <= 1'b0;
      cb_addr_q    <= '0;
      cb_slot_q    <= '0;
      col_out_q    <= '0;
      pend_valid_q <= '0;
      pend_x_q     <= '0;
      issued_q     <= '0;
    end else begin
      // Above record accepted: it is pending until its response
      if (aw_valid_i && aw_ready_o) begin
        ab_valid_q              <= 1'b1;
        ab_x_q                  <= aw_x_i;
        ab_pend_q               <= pend_free;
        pend_valid_q[pend_free] <= 1'b1;
        pend_x_q[pend_free]     <= aw_x_i;
      end

      // Writer position advances only in raster order from the picture start
      if (pic_start_i) begin
        issued_q <= '0;
      end else if (set_issued_i) begin
        issued_q <= set_issued_addr_i;
      end else if (aw_valid_i && aw_ready_o && aw_addr_i == issued_q) begin
        issued_q <= issued_q + 1'b1;
      end
      if (cw_valid_i && cw_ready_o) begin
        cb_valid_q <= 1'b1;
        cb_addr_q  <= cw_addr_i;
        cb_slot_q  <= cw_slot_i;
      end

      case (wr_state_q)
        WS_IDLE: begin
          wr_beat_q <= '0;
          if (ab_valid_q && !ab_hold_i) begin
            wr_col_q   <= 1'b0;
            wr_pend_q  <= ab_pend_q;
            wr_state_q <= WS_REQ;
          end else if (cb_valid_q) begin
            wr_col_q   <= 1'b1;
            wr_state_q <= WS_REQ;
          end
        end
        WS_REQ: begin
          if (mv_wreq_ready_i) begin
            wr_state_q <= WS_DATA;
          end
        end
        WS_DATA: begin
          if (mv_wdat_ready_i) begin
            wr_beat_q <= wr_beat_q + 1'b1;
            if (mv_wdat_o.last) begin
              wr_state_q <= WS_IDLE;
              if (wr_col_q) begin
                cb_valid_q <= 1'b0;
              end else begin
                ab_valid_q <= 1'b0;
              end
            end
          end
        end
        default: wr_state_q <= WS_IDLE;
      endcase

      // Responses
      if (mv_wrsp_valid_i && !mv_wrsp_i.tag[7]) begin
        pend_valid_q[mv_wrsp_i.tag[1:0]] <= 1'b0;
      end
      case ({
        wr_state_q == WS_REQ && wr_col_q && mv_wreq_ready_i, mv_wrsp_valid_i && mv_wrsp_i.tag[7]
      })
        2'b10:   col_out_q <= col_out_q + 1'b1;
        2'b01:   col_out_q <= col_out_q - 1'b1;
        default: col_out_q <= col_out_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_valid_i && aw_ready_o) begin
      ab_data_q <= (REC_BEATS * AXI_DATA_W)'({aw_l1_i, aw_data_i});
    end
    if (cw_valid_i && cw_ready_o) begin
      cb_data_q <= cw_data_i;
    end
  end

  // ==========================================================================
  // Slots with co-located writes outstanding
  // ==========================================================================

  // A slot is marked from the accept of a write until no co-located write
  // is left, because a count per slot would cost 32 counters for a wait
  // that only the first read of a picture sees
  logic                 col_quiet;
  logic [NUM_SLOTS-1:0] col_dirty_q;

  assign col_quiet   = !cb_valid_q && (col_out_q == '0);
  assign col_dirty_o = col_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_dirty_q <= '0;
    end else if (cw_valid_i && cw_ready_o) begin
      col_dirty_q <= (col_quiet ? '0 : col_dirty_q) | (NUM_SLOTS'(1) << cw_slot_i);
    end else if (col_quiet) begin
      col_dirty_q <= '0;
    end
  end

  // Writes still to be issued, as against issued writes waiting for responses
  assign queue_idle_o = !ab_valid_q && !cb_valid_q && (wr_state_q == WS_IDLE);

  assign idle_o = !ab_valid_q && !cb_valid_q && (pend_valid_q == '0) && (col_out_q == '0)
                      && (wr_state_q == WS_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  assign unused_rsp = ^{mv_wrsp_i.err, mv_wrsp_i.tag[6:2]};
  /* verilator lint_on UNUSEDSIGNAL */

  `HV_ASSERT_HANDSHAKE(a_wr_req, mv_wreq_valid_o, mv_wreq_ready_i, mv_wreq_o)
  `HV_ASSERT_HANDSHAKE(a_wr_dat, mv_wdat_valid_o, mv_wdat_ready_i, mv_wdat_o)
  `HV_ASSERT(a_pend_resp,
             !(mv_wrsp_valid_i && !mv_wrsp_i.tag[7]) || pend_valid_q[mv_wrsp_i.tag[1:0]])

endmodule
