// ============================================================================
// hv_estage_port.sv : save record port shared by the E units
// ============================================================================

`include "hv_assert.svh"

module hv_estage_port
  import hv_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input unit_e unit_i,
  input logic  quit_i,

  // Unit side, one owner at a time
  input  logic      [UNITS-1:0] u_req_valid_i,
  input  mem_req_t  [UNITS-1:0] u_req_i,
  input  logic      [UNITS-1:0] u_rsp_ready_i,
  input  logic      [UNITS-1:0] u_wreq_valid_i,
  input  mem_req_t  [UNITS-1:0] u_wreq_i,
  input  logic      [UNITS-1:0] u_wdat_valid_i,
  input  mem_wdat_t [UNITS-1:0] u_wdat_i,
  input  logic      [UNITS-1:0] u_wrsp_ready_i,
  output logic                  unit_req_ready_o,
  output logic                  unit_rsp_valid_o,
  output logic                  unit_wreq_ready_o,
  output logic                  unit_wdat_ready_o,
  output logic                  unit_wrsp_valid_o,

  // Memory clients RD_ESAVE and WR_ESAVE
  output logic      esv_req_valid_o,
  input  logic      esv_req_ready_i,
  output mem_req_t  esv_req_o,
  input  logic      esv_rsp_valid_i,
  output logic      esv_rsp_ready_o,
  output logic      esv_wreq_valid_o,
  input  logic      esv_wreq_ready_i,
  output mem_req_t  esv_wreq_o,
  output logic      esv_wdat_valid_o,
  input  logic      esv_wdat_ready_i,
  output mem_wdat_t esv_wdat_o,
  input  logic      esv_wrsp_valid_i,
  output logic      esv_wrsp_ready_o,
  input  mem_wrsp_t esv_wrsp_i,

  // Writes in flight, answers owed to units and response errors
  output logic writes_open_o,
  output logic answers_owed_o,
  input  logic unit_done_i,
  input  logic err_clear_i,
  output logic err_o
);

  localparam int unsigned OPEN_W = 8;

  // ==========================================================================
  // Reads
  // ==========================================================================

  assign esv_req_valid_o  = u_req_valid_i[unit_i];
  assign esv_req_o        = u_req_i[unit_i];
  assign esv_rsp_ready_o  = u_rsp_ready_i[unit_i];
  assign unit_req_ready_o = esv_req_ready_i;
  assign unit_rsp_valid_o = esv_rsp_valid_i;

  // ==========================================================================
  // Writes
  // ==========================================================================

  // After a quit, a write that has not reached the memory port is taken
  // here and dropped, so a unit in the middle of its save ends at once. A
  // request already shown to the memory port must stay until it is taken,
  // and its beats pass with it. The memory unit takes beats ahead of their
  // request, so the beats still owed are counted rather than flagged per
  // burst, and a beat passes after a quit while any are owed or while a
  // shown request waits.
  localparam int unsigned OWED_W = AXI_LEN_W + 3;

  logic                     wreq_shown_q;
  logic signed [OWED_W-1:0] beats_owed_q;
  logic                     wreq_pass;
  logic                     wdat_pass;
  logic                     wreq_take;
  logic                     wdat_take;

  assign wreq_pass         = !quit_i || wreq_shown_q;
  assign wdat_pass         = !quit_i || wreq_shown_q || (beats_owed_q > 0);

  assign esv_wreq_valid_o  = u_wreq_valid_i[unit_i] && wreq_pass;
  assign esv_wreq_o        = u_wreq_i[unit_i];
  assign esv_wdat_valid_o  = u_wdat_valid_i[unit_i] && wdat_pass;
  assign esv_wdat_o        = u_wdat_i[unit_i];
  assign unit_wreq_ready_o = wreq_pass ? esv_wreq_ready_i : 1'b1;
  assign unit_wdat_ready_o = wdat_pass ? esv_wdat_ready_i : 1'b1;

  assign wreq_take         = esv_wreq_valid_o && esv_wreq_ready_i;
  assign wdat_take         = esv_wdat_valid_o && esv_wdat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreq_shown_q <= 1'b0;
      beats_owed_q <= '0;
    end else begin
      wreq_shown_q <= esv_wreq_valid_o && !esv_wreq_ready_i;
      beats_owed_q <= beats_owed_q
                    + (wreq_take ? OWED_W'(esv_wreq_o.len) + OWED_W'(1) : '0)
                    - OWED_W'(wdat_take);
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================

  // A save write is answered to its unit as soon as its request is taken, so
  // the units issue their regions back to back instead of waiting a memory
  // round trip per burst. The real responses only decrement the open count
  // and collect the error bit.
  logic              unit_wreq_take;
  logic              unit_wrsp_take;
  logic [OPEN_W-1:0] wr_open_q;
  logic [OPEN_W-1:0] rsp_owed_q;
  logic              err_q;

  assign unit_wreq_take    = u_wreq_valid_i[unit_i] && unit_wreq_ready_o;
  assign esv_wrsp_ready_o  = 1'b1;
  assign unit_wrsp_valid_o = (rsp_owed_q != '0);
  assign unit_wrsp_take    = unit_wrsp_valid_o && u_wrsp_ready_i[unit_i];
  assign writes_open_o     = (wr_open_q != '0);
  assign answers_owed_o    = (rsp_owed_q != '0);
  assign err_o             = err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q  <= '0;
      rsp_owed_q <= '0;
      err_q      <= 1'b0;
    end else begin
      wr_open_q  <= wr_open_q + OPEN_W'(wreq_take) - OPEN_W'(esv_wrsp_valid_i);
      rsp_owed_q <= rsp_owed_q + OPEN_W'(unit_wreq_take) - OPEN_W'(unit_wrsp_take);
      if (esv_wrsp_valid_i && esv_wrsp_i.err) begin
        err_q <= 1'b1;
      end else if (err_clear_i) begin
        err_q <= 1'b0;
      end
    end
  end

  // Save writes carry no tag of their own
  logic unused_rsp;
  assign unused_rsp = ^esv_wrsp_i.tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_open_room, !(wreq_take && (&wr_open_q)))
  `HV_ASSERT(a_open_known, !(esv_wrsp_valid_i && !writes_open_o))
  `HV_ASSERT(a_owed_room, !(unit_wreq_take && (&rsp_owed_q)))
  `HV_ASSERT(a_owed_at_done, !unit_done_i || (rsp_owed_q == OPEN_W'(unit_wrsp_take)))
  `HV_ASSERT(
    a_one_owner,
    (u_req_valid_i | u_wreq_valid_i) == '0 || ((u_req_valid_i | u_wreq_valid_i) & ~(UNITS'(1) << unit_i)) == '0)

endmodule
