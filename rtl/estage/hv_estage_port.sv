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

  input logic quit_i,

  // Restores open, and those a stop drops in this cycle
  input logic [UNITS-1:0] restore_req_i,
  input logic [UNITS-1:0] restore_drop_i,

  // Unit side, several units at a time
  input  logic      [UNITS-1:0] u_req_valid_i,
  input  mem_req_t  [UNITS-1:0] u_req_i,
  input  logic      [UNITS-1:0] u_rsp_ready_i,
  input  logic      [UNITS-1:0] u_wreq_valid_i,
  input  mem_req_t  [UNITS-1:0] u_wreq_i,
  input  logic      [UNITS-1:0] u_wdat_valid_i,
  input  mem_wdat_t [UNITS-1:0] u_wdat_i,
  input  logic      [UNITS-1:0] u_wrsp_ready_i,
  output logic      [UNITS-1:0] unit_req_ready_o,
  output logic      [UNITS-1:0] unit_rsp_valid_o,
  output logic      [UNITS-1:0] unit_wreq_ready_o,
  output logic      [UNITS-1:0] unit_wdat_ready_o,
  output logic      [UNITS-1:0] unit_wrsp_valid_o,

  // Memory clients RD_ESAVE and WR_ESAVE
  output logic      esv_req_valid_o,
  input  logic      esv_req_ready_i,
  output mem_req_t  esv_req_o,
  input  logic      esv_rsp_valid_i,
  output logic      esv_rsp_ready_o,
  input  mem_rsp_t  esv_rsp_i,
  output logic      esv_wreq_valid_o,
  input  logic      esv_wreq_ready_i,
  output mem_req_t  esv_wreq_o,
  output logic      esv_wdat_valid_o,
  input  logic      esv_wdat_ready_i,
  output mem_wdat_t esv_wdat_o,
  input  logic      esv_wrsp_valid_i,
  output logic      esv_wrsp_ready_o,
  input  mem_wrsp_t esv_wrsp_i,

  // Reads in flight, writes in flight, answers owed and response errors
  output logic             reads_open_o,
  output logic             writes_open_o,
  output logic             answers_owed_o,
  input  logic [UNITS-1:0] unit_done_i,
  input  logic             err_clear_i,
  output logic             err_o
);

  localparam int unsigned OPEN_W = 8;
  localparam int unsigned UNIT_W = $bits(unit_e);

  // ==========================================================================
  // Reads
  // ==========================================================================

  // The unit rides in the tag, so each beat is routed back to its unit.
  // Beats return in request order, so the short records go first and the
  // entry image, whose 70 beats fill the response buffer, goes last.
  localparam unit_e READ_ORDER[UNITS] = '{U_CNT, U_BSFE, U_MBSYN, U_MVP, U_CABAD, U_SPIMG};

  unit_e    rd_pick;
  unit_e    rd_owner;
  unit_e    rd_held_q;
  logic     rd_shown_q;
  mem_req_t rd_req_q;
  mem_req_t rd_pick_req;
  unit_e    rsp_unit;
  logic     rd_take;
  logic     rsp_drop;
  logic     rsp_last;

  always_comb begin
    rd_pick = U_SPIMG;
    for (int k = UNITS - 1; k >= 0; k--) begin
      if (u_req_valid_i[READ_ORDER[k]]) begin
        rd_pick = READ_ORDER[k];
      end
    end
  end

  always_comb begin
    rd_pick_req     = u_req_i[rd_pick];
    rd_pick_req.tag = MEM_TAG_W'(rd_pick);
  end

  // A request shown to the memory port is offered from a copy held here
  // until it is taken, because a dropped restore withdraws its unit's
  // request at once
  assign rd_owner        = rd_shown_q ? rd_held_q : rd_pick;
  assign esv_req_valid_o = rd_shown_q || u_req_valid_i[rd_pick];
  assign esv_req_o       = rd_shown_q ? rd_req_q : rd_pick_req;
  assign rd_take         = esv_req_valid_o && esv_req_ready_i;

  always_comb begin
    unit_req_ready_o           = '0;
    unit_req_ready_o[rd_owner] = esv_req_ready_i;
  end

  // Beats of a dropped restore are taken here and go to no unit
  logic [UNITS-1:0] drop_q;

  assign rsp_unit        = unit_e'(esv_rsp_i.tag[UNIT_W-1:0]);
  assign rsp_drop        = drop_q[rsp_unit] || restore_drop_i[rsp_unit];
  assign esv_rsp_ready_o = rsp_drop || u_rsp_ready_i[rsp_unit];
  assign rsp_last        = esv_rsp_valid_i && esv_rsp_ready_o && esv_rsp_i.last;

  always_comb begin
    unit_rsp_valid_o           = '0;
    unit_rsp_valid_o[rsp_unit] = esv_rsp_valid_i && !rsp_drop;
  end

  // Read bursts of each unit not yet answered in full
  logic [UNITS-1:0][OPEN_W-1:0] rd_open_q;
  logic [UNITS-1:0][OPEN_W-1:0] rd_open_d;
  logic                         rd_shown_d;
  logic [UNITS-1:0]             rd_owed_d;

  always_comb begin
    rd_shown_d = esv_req_valid_o && !esv_req_ready_i;
    for (int u = 0; u < UNITS; u++) begin
      rd_open_d[u] = rd_open_q[u] + OPEN_W'(rd_take && (rd_owner == unit_e'(u)))
                   - OPEN_W'(rsp_last && (rsp_unit == unit_e'(u)));
      rd_owed_d[u] = (rd_open_d[u] != '0) || (rd_shown_d && (rd_owner == unit_e'(u)));
    end
  end

  assign reads_open_o = (rd_open_q != '0) || rd_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_shown_q <= 1'b0;
      rd_held_q  <= U_BSFE;
      rd_req_q   <= '0;
      rd_open_q  <= '0;
      drop_q     <= '0;
    end else begin
      rd_shown_q <= rd_shown_d;
      rd_held_q  <= rd_owner;
      if (!rd_shown_q) begin
        rd_req_q <= rd_pick_req;
      end
      rd_open_q <= rd_open_d;
      drop_q    <= (drop_q | restore_drop_i) & rd_owed_d;
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  // A burst keeps the write side until both its request and its last beat
  // are taken, in either order, because the memory unit takes beats in
  // request order.
  unit_e wr_pick;
  unit_e wr_owner;
  unit_e wr_held_q;
  logic  wr_busy_q;
  logic  wr_req_done_q;
  logic  wr_last_done_q;
  logic  burst_req_done;
  logic  burst_last_done;
  logic  burst_end;

  always_comb begin
    wr_pick = U_BSFE;
    for (int u = UNITS - 1; u >= 0; u--) begin
      if (u_wreq_valid_i[u]) begin
        wr_pick = unit_e'(u);
      end
    end
  end

  assign wr_owner = wr_busy_q ? wr_held_q : wr_pick;

  // After a quit every request and beat of a unit is taken at once and
  // dropped, so no unit waits for the memory. A request already shown to
  // the memory port stays offered from its copy here until it is taken, and
  // a beat shown likewise. The beats still owed to the requests that the
  // memory took are then sent from here with no byte strobe set, because
  // the record of the abandoned save is never read. The memory unit may
  // take beats ahead of their request, so the beats owed are counted, not
  // flagged per burst.
  localparam int unsigned OWED_W = AXI_LEN_W + 3;

  logic                     wreq_shown_q;
  logic                     wdat_shown_q;
  mem_req_t                 wreq_q;
  mem_wdat_t                wdat_q;
  mem_wdat_t                fill_beat;
  logic signed [OWED_W-1:0] beats_owed_q;
  logic                     fill_valid;
  logic                     wreq_take;
  logic                     wdat_take;
  logic                     owner_wreq_ready;
  logic                     owner_wdat_ready;
  logic                     owner_wreq_take;
  logic                     owner_wdat_take;

  always_comb begin
    fill_beat      = '0;
    fill_beat.last = (beats_owed_q == OWED_W'(1));
  end

  assign fill_valid = wdat_shown_q || (beats_owed_q > 0);

  assign esv_wreq_valid_o = wreq_shown_q || (u_wreq_valid_i[wr_owner] && !quit_i && !wr_req_done_q);
  assign esv_wreq_o = wreq_shown_q ? wreq_q : u_wreq_i[wr_owner];
  assign esv_wdat_valid_o = quit_i ? fill_valid : u_wdat_valid_i[wr_owner];
  assign esv_wdat_o       = (quit_i && !wdat_shown_q) ? fill_beat
                          : wdat_shown_q ? wdat_q : u_wdat_i[wr_owner];
  assign owner_wreq_ready = !wr_req_done_q && (quit_i || esv_wreq_ready_i);
  assign owner_wdat_ready = quit_i || esv_wdat_ready_i;

  always_comb begin
    unit_wreq_ready_o           = '0;
    unit_wdat_ready_o           = '0;
    unit_wreq_ready_o[wr_owner] = owner_wreq_ready;
    unit_wdat_ready_o[wr_owner] = owner_wdat_ready;
  end

  assign wreq_take       = esv_wreq_valid_o && esv_wreq_ready_i;
  assign wdat_take       = esv_wdat_valid_o && esv_wdat_ready_i;
  assign owner_wreq_take = u_wreq_valid_i[wr_owner] && owner_wreq_ready;
  assign owner_wdat_take = u_wdat_valid_i[wr_owner] && owner_wdat_ready;
  assign burst_req_done  = wr_req_done_q || owner_wreq_take;
  assign burst_last_done = wr_last_done_q || (owner_wdat_take && u_wdat_i[wr_owner].last);
  assign burst_end       = burst_req_done && burst_last_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreq_shown_q   <= 1'b0;
      wdat_shown_q   <= 1'b0;
      wreq_q         <= '0;
      wdat_q         <= '0;
      beats_owed_q   <= '0;
      wr_busy_q      <= 1'b0;
      wr_held_q      <= U_BSFE;
      wr_req_done_q  <= 1'b0;
      wr_last_done_q <= 1'b0;
    end else begin
      wreq_shown_q <= esv_wreq_valid_o && !esv_wreq_ready_i;
      wdat_shown_q <= esv_wdat_valid_o && !esv_wdat_ready_i;
      wreq_q <= esv_wreq_o;
      wdat_q <= esv_wdat_o;
      beats_owed_q <= beats_owed_q
                    + (wreq_take ? OWED_W'(esv_wreq_o.len) + OWED_W'(1) : '0)
                    - OWED_W'(wdat_take);
      wr_held_q <= wr_owner;
      if (burst_end) begin
        wr_busy_q      <= 1'b0;
        wr_req_done_q  <= 1'b0;
        wr_last_done_q <= 1'b0;
      end else begin
        wr_busy_q      <= wr_busy_q || (u_wreq_valid_i != '0);
        wr_req_done_q  <= burst_req_done;
        wr_last_done_q <= burst_last_done;
      end
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================

  // A save write is answered to its unit as soon as its request is taken, so
  // the units issue their regions back to back instead of waiting a memory
  // round trip per burst. The real responses only decrement the open count
  // and collect the error bit.
  logic [ UNITS-1:0]             unit_wreq_take;
  logic [ UNITS-1:0]             unit_wrsp_take;
  logic [ UNITS-1:0][OPEN_W-1:0] rsp_owed_q;
  logic [OPEN_W-1:0]             wr_open_q;
  logic                          err_q;

  always_comb begin
    unit_wreq_take           = '0;
    unit_wreq_take[wr_owner] = owner_wreq_take;
    for (int u = 0; u < UNITS; u++) begin
      unit_wrsp_valid_o[u] = (rsp_owed_q[u] != '0);
      unit_wrsp_take[u]    = unit_wrsp_valid_o[u] && u_wrsp_ready_i[u];
    end
  end

  assign esv_wrsp_ready_o = 1'b1;
  // A request or beat still owed to the memory after a quit counts as open,
  // so the next grant waits for it
  assign writes_open_o = (wr_open_q != '0) || wreq_shown_q || wdat_shown_q || (beats_owed_q != '0);
  assign answers_owed_o = (rsp_owed_q != '0);
  assign err_o = err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q  <= '0;
      rsp_owed_q <= '0;
      err_q      <= 1'b0;
    end else begin
      wr_open_q <= wr_open_q + OPEN_W'(wreq_take) - OPEN_W'(esv_wrsp_valid_i);
      for (int u = 0; u < UNITS; u++) begin
        rsp_owed_q[u] <= rsp_owed_q[u] + OPEN_W'(unit_wreq_take[u]) - OPEN_W'(unit_wrsp_take[u]);
      end
      if (esv_wrsp_valid_i && esv_wrsp_i.err) begin
        err_q <= 1'b1;
      end else if (err_clear_i) begin
        err_q <= 1'b0;
      end
    end
  end

  // Save writes carry no tag of their own, and the units take the read data
  logic unused_rsp;
  assign unused_rsp = ^{esv_wrsp_i.tag, esv_rsp_i.tag[MEM_TAG_W-1:UNIT_W], esv_rsp_i.data,
                        esv_rsp_i.err};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_open_room, !(wreq_take && (&wr_open_q)))
  `HV_ASSERT(a_open_known, !(esv_wrsp_valid_i && !writes_open_o))
  `HV_ASSERT(a_read_room, !(rd_take && (&rd_open_q[rd_owner])))
  `HV_ASSERT(a_rsp_known, !esv_rsp_valid_i || (rd_open_q[rsp_unit] != '0))
  `HV_ASSERT(a_rsp_unit, !esv_rsp_valid_i || esv_rsp_i.tag < MEM_TAG_W'(UNITS))
  `HV_ASSERT(a_owed_room, !(owner_wreq_take && (&rsp_owed_q[wr_owner])))
  `HV_ASSERT_HANDSHAKE(a_esv_req, esv_req_valid_o, esv_req_ready_i, esv_req_o)
  `HV_ASSERT(a_beats_of_owner, (u_wdat_valid_i & ~(UNITS'(1) << wr_owner)) == '0)

  for (genvar u = 0; u < UNITS; u++) begin : g_read
    `HV_ASSERT(a_beat_in_restore, !unit_rsp_valid_o[u] || restore_req_i[u])
    `HV_ASSERT(a_dropped_asks_none, !(drop_q[u] && u_req_valid_i[u]))
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_owed
    `HV_ASSERT(a_owed_at_done, !unit_done_i[u] || (rsp_owed_q[u] == OPEN_W'(unit_wrsp_take[u])))
  end

endmodule
