// ============================================================================
// hv_sched_arb.sv : weighted deficit round robin with latency class
// ============================================================================

`include "hv_assert.svh"

module hv_sched_arb
  import hv_pkg::*;
  import hv_sched_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [       19:0]      quantum_i,
  input logic [NUM_CTX-1:0][3:0] weight_i,
  input logic [NUM_CTX-1:0]      latency_i,
  input logic [NUM_CTX-1:0]      clear_i,
  input logic [NUM_CTX-1:0]      backlogged_i,

  // Contexts waiting for E, those of them ready now, and the scan set
  input logic [NUM_CTX-1:0] cand_i,
  input logic [NUM_CTX-1:0] runnable_i,
  input logic [NUM_CTX-1:0] want_i,

  // Holder, charged every cycle it holds E
  input logic             charge_i,
  input logic [CTX_W-1:0] hold_ctx_i,
  input logic             hold_sp_i,

  output sched_dec_e               dec_o,
  output logic       [  CTX_W-1:0] dec_ctx_o,
  input  logic                     commit_i,
  output logic       [NUM_CTX-1:0] credit_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  localparam int unsigned FRESH_PER_TURN = NUM_CTX;
  localparam int unsigned FRESH_W = $clog2(FRESH_PER_TURN + 1);

  // Credit a context may gather while it waits backlogged, in quanta times
  // its weight
  localparam int unsigned OWED_QUANTA = 4;

  // A pass of the scan that finds no context to take E doubles the credit
  // that the next pass adds, up to this shift, so that the rounds that repay
  // a debt far above weight * QUANTUM take a few passes and not thousands
  localparam int unsigned BOOST_MAX = DEF_W - WQ_W - 1;
  localparam int unsigned BOOST_W = (BOOST_MAX > 1) ? $clog2(BOOST_MAX + 1) : 1;

  // Bound on grants to other contexts while a context waits runnable with
  // a positive deficit. The scan reaches it within two rounds (2N turns).
  // Each turn admits at most N preemptions on the fresh rule, each context
  // at most one preemption on credit per pass of the scan (3N in two
  // rounds), and every preemption is followed by at most one return.
  // 2N + 2 * (2N * N + 3N) = 4N^2 + 8N. Grants to contexts passed over with
  // credit are not part of this sum. Each of them spends credit of its own,
  // but a context with very short jobs can take several in one round. Nor
  // are grants made when no context due E can run, which go to contexts
  // with credit first, in an order of their own.
  localparam int unsigned GRANT_BOUND = 4 * NUM_CTX * NUM_CTX + 8 * NUM_CTX;

  typedef enum logic [1:0] {
    PH_FIND = 2'd0,
    PH_MUL  = 2'd1,
    PH_UPD  = 2'd2
  } scan_phase_e;

  typedef enum logic [2:0] {
    PICK_NONE    = 3'd0,
    PICK_PREEMPT = 3'd1,
    PICK_RETURN  = 3'd2,
    PICK_OWED    = 3'd3,
    PICK_NEXT    = 3'd4,
    PICK_RUN_ON  = 3'd5
  } pick_kind_e;

  logic signed [  DEF_W-1:0] deficit_q        [NUM_CTX];
  logic        [NUM_CTX-1:0] def_pos;
  logic        [NUM_CTX-1:0] lat_used_q;
  logic        [NUM_CTX-1:0] fresh_q;
  logic        [NUM_CTX-1:0] backlogged_q;
  logic        [NUM_CTX-1:0] owed_q;
  logic                      fresh_block_q;
  logic        [FRESH_W-1:0] fresh_count_q;
  logic        [  CTX_W-1:0] lat_ptr_q;
  logic        [  CTX_W-1:0] turn_q;
  logic                      turn_valid_q;
  logic        [  CTX_W-1:0] next_q;
  logic                      next_valid_q;
  logic        [  CTX_W-1:0] run_on_q;
  logic                      charge_q;

  scan_phase_e               phase_q;
  logic        [  CTX_W-1:0] scan_ptr_q;
  logic        [  CTX_W-1:0] scan_ctx_q;
  logic        [   WQ_W-1:0] scan_wq_q;
  logic        [  DEF_W-1:0] scan_wq_m1_q;
  logic        [  DEF_W-1:0] scan_inc_q;
  logic        [  DEF_W-1:0] scan_inc_m1_q;
  logic        [  DEF_W-1:0] scan_room_q;
  logic        [  DEF_W-1:0] scan_owed_cap_q;
  logic        [  DEF_W-1:0] scan_owed_room_q;
  logic        [BOOST_W-1:0] boost_q;
  logic                      pass_found_q;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      def_pos[c] = !deficit_q[c][DEF_W-1] && (deficit_q[c] != '0);
    end
  end

  // ==========================================================================
  // Rotating priority pick
  // ==========================================================================

  // First request at or above start, wrapping past the last context
  function automatic logic [CTX_W:0] pick_from(input logic [NUM_CTX-1:0] req,
                                               input logic [CTX_W-1:0] start);
    logic [NUM_CTX-1:0] upper;
    upper = req & ({NUM_CTX{1'b1}} << start);
    return (upper != '0) ? lowest_set(upper) : lowest_set(req);
  endfunction

  // Positions start..stop, wrapping past the last context
  function automatic logic [NUM_CTX-1:0] span(input logic [CTX_W-1:0] start,
                                              input logic [CTX_W-1:0] stop);
    logic [NUM_CTX-1:0] from_start;
    logic [NUM_CTX-1:0] to_stop;
    from_start = {NUM_CTX{1'b1}} << start;
    to_stop    = ~({NUM_CTX{1'b1}} << ((CTX_W + 1)'(stop) + 1'b1));
    return (stop >= start) ? (from_start & to_stop) : (from_start | to_stop);
  endfunction

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic       [NUM_CTX-1:0] hold_mask;
  logic       [NUM_CTX-1:0] others;
  logic                     normal_waiting;
  logic                     fresh_ok;
  logic       [NUM_CTX-1:0] credit_ok;
  logic       [NUM_CTX-1:0] fresh_grant_ok;
  logic       [NUM_CTX-1:0] lat_contend;
  logic       [    CTX_W:0] lat_pick;
  logic                     hold_def_pos;
  logic       [NUM_CTX-1:0] owed_contend;
  logic       [    CTX_W:0] owed_pick;
  logic       [NUM_CTX-1:0] run_on_contend;
  logic       [    CTX_W:0] run_on_credit;
  logic       [    CTX_W:0] run_on_any;
  pick_kind_e               pick_kind;
  logic       [  CTX_W-1:0] pick_ctx;

  assign hold_mask = hold_sp_i ? (NUM_CTX'(1) << hold_ctx_i) : '0;
  assign others = cand_i & ~hold_mask;
  assign normal_waiting = |(others & ~latency_i);
  assign fresh_ok = !fresh_block_q || !normal_waiting;
  assign credit_ok = def_pos & ~lat_used_q;
  assign fresh_grant_ok = fresh_q & {NUM_CTX{fresh_ok && (fresh_count_q < FRESH_W'(FRESH_PER_TURN))}};
  assign lat_contend = others & latency_i & (credit_ok | fresh_grant_ok);
  assign lat_pick = pick_from(lat_contend, lat_ptr_q + 1'b1);
  assign hold_def_pos = def_pos[hold_ctx_i];
  assign owed_contend = others & owed_q & def_pos;
  assign owed_pick = pick_from(owed_contend, turn_q + 1'b1);
  assign run_on_contend = others & runnable_i;
  assign run_on_credit = pick_from(run_on_contend & def_pos, run_on_q + 1'b1);
  assign run_on_any = pick_from(run_on_contend, run_on_q + 1'b1);

  // A latency contender takes E first, then a holder with credit keeps it,
  // then the preempted turn returns, then a context passed over with credit,
  // then the next context of the round.
  //
  // When none of them can run yet, E is not left idle. A holder at its
  // switch point runs on, and a free E goes to a context that can run, one
  // with credit first, in round-robin order of their own. The debt of such
  // a grant is repaid by the round like any other.
  always_comb begin
    dec_o     = DEC_IDLE;
    pick_kind = PICK_NONE;
    pick_ctx  = lat_pick[CTX_W-1:0];
    if (lat_pick[CTX_W]) begin
      pick_kind = PICK_PREEMPT;
    end else if (hold_sp_i && hold_def_pos) begin
      dec_o = DEC_CONTINUE;
    end else if (turn_valid_q && others[turn_q] && def_pos[turn_q]) begin
      pick_kind = PICK_RETURN;
      pick_ctx  = turn_q;
    end else if (owed_pick[CTX_W]) begin
      pick_kind = PICK_OWED;
      pick_ctx  = owed_pick[CTX_W-1:0];
    end else if (next_valid_q && hold_sp_i && (next_q == hold_ctx_i)) begin
      pick_kind = PICK_NEXT;
      pick_ctx  = next_q;
      dec_o     = DEC_CONTINUE;
    end else if (next_valid_q && others[next_q]) begin
      pick_kind = PICK_NEXT;
      pick_ctx  = next_q;
    end

    if (dec_o == DEC_IDLE && pick_kind != PICK_NONE && runnable_i[pick_ctx]) begin
      dec_o = DEC_GRANT;
    end

    if (dec_o == DEC_IDLE) begin
      if (hold_sp_i) begin
        pick_kind = PICK_NONE;
        dec_o     = DEC_CONTINUE;
      end else if (run_on_any[CTX_W]) begin
        pick_kind = PICK_RUN_ON;
        pick_ctx  = run_on_credit[CTX_W] ? run_on_credit[CTX_W-1:0] : run_on_any[CTX_W-1:0];
        dec_o     = DEC_GRANT;
      end else if ((pick_kind != PICK_NONE) || (others != '0)) begin
        dec_o = DEC_WAIT;
      end
    end
  end

  assign dec_ctx_o = pick_ctx;
  assign credit_o  = def_pos;

  logic commit_grant;
  logic commit_turn;

  assign commit_grant = commit_i && (dec_o == DEC_GRANT) && !hold_sp_i;
  assign commit_turn  = commit_i && (pick_kind == PICK_NEXT) &&
                        ((dec_o == DEC_CONTINUE) || commit_grant);

  // ==========================================================================
  // Scan for the next context of the round
  // ==========================================================================

  logic [  CTX_W:0] find;
  logic             find_wrap;
  logic [ WQ_W-1:0] wq_calc;
  logic [DEF_W-1:0] inc_calc;
  logic [DEF_W-1:0] owed_cap_calc;
  logic [      3:0] scan_weight;
  logic             scan_upd;
  logic             next_lost;
  logic             turn_stall;

  // Backlogged contexts that cannot run yet are scanned too, so that they
  // are credited for the round instead of being passed over.
  assign find = pick_from(want_i | backlogged_i, scan_ptr_q);

  // The scan waits at the context whose turn it is while that context still
  // has credit. Replenishing it early would clip its credit at the cap.
  assign turn_stall  = turn_valid_q && (find[CTX_W-1:0] == turn_q) && def_pos[turn_q] &&
                       want_i[turn_q];
  assign scan_weight = (weight_i[scan_ctx_q] == '0) ? 4'd1 : weight_i[scan_ctx_q];
  assign wq_calc = WQ_W'(scan_weight) * WQ_W'(quantum_i);
  assign inc_calc = DEF_W'(wq_calc) << boost_q;
  assign owed_cap_calc = DEF_W'(wq_calc) * DEF_W'(OWED_QUANTA);

  // The pointer has passed the last context since the step before
  assign find_wrap = (find[CTX_W-1:0] <= scan_ctx_q);
  assign scan_upd = (phase_q == PH_UPD);
  assign next_lost = next_valid_q && !want_i[next_q];

  // Credit is capped at one quantum times weight. A pass adds the boosted
  // credit, and the sum passes the cap exactly when the deficit is above the
  // cap less that credit, which is compared ahead of the sum. When the holder
  // is replenished in a cycle it is charged, the charge comes off the result
  // too.
  //
  // A context that waits backlogged with credit keeps gaining it at every
  // pass, up to OWED_QUANTA times the cap. The pointer passes it once a
  // round, and when every other context is in debt the rounds that repay
  // that debt follow one another within a few cycles. Clipping the waiting
  // context at the cap in those rounds took its share away from it.
  logic                    upd_charged;
  logic                    upd_full;
  logic                    upd_owed_full;
  logic signed [DEF_W-1:0] upd_cap;
  logic signed [DEF_W-1:0] upd_inc;
  logic signed [DEF_W-1:0] upd_sum;
  logic signed [DEF_W-1:0] upd_val;
  logic signed [DEF_W-1:0] hold_dec;

  assign upd_charged   = charge_i && (scan_ctx_q == hold_ctx_i);
  assign upd_cap       = upd_charged ? scan_wq_m1_q : DEF_W'(scan_wq_q);
  assign upd_inc       = upd_charged ? scan_inc_m1_q : scan_inc_q;
  assign upd_sum       = deficit_q[scan_ctx_q] + upd_inc;
  assign upd_full      = (deficit_q[scan_ctx_q] > $signed(scan_room_q));
  assign upd_owed_full = (deficit_q[scan_ctx_q] > $signed(scan_owed_room_q));

  always_comb begin
    if (!owed_q[scan_ctx_q]) begin
      upd_val = upd_full ? upd_cap : upd_sum;
    end else begin
      upd_val = upd_owed_full ? $signed(scan_owed_cap_q) : upd_sum;
    end
  end

  always_comb begin
    hold_dec = deficit_q[hold_ctx_i];
    if (hold_dec != {1'b1, {(DEF_W - 1) {1'b0}}}) begin
      hold_dec = hold_dec - 1'b1;
    end
  end

  // ==========================================================================
  // Deficit table
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        deficit_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (clear_i[c]) begin
          deficit_q[c] <= '0;
        end else if (scan_upd && (scan_ctx_q == CTX_W'(c))) begin
          deficit_q[c] <= upd_val;
        end else if (charge_i && (hold_ctx_i == CTX_W'(c))) begin
          deficit_q[c] <= hold_dec;
        end
      end
    end
  end

  // ==========================================================================
  // Round state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q          <= PH_FIND;
      scan_ptr_q       <= '0;
      scan_ctx_q       <= '0;
      scan_wq_q        <= '0;
      scan_wq_m1_q     <= '0;
      scan_inc_q       <= '0;
      scan_inc_m1_q    <= '0;
      scan_room_q      <= '0;
      boost_q          <= '0;
      pass_found_q     <= 1'b0;
      scan_owed_cap_q  <= '0;
      scan_owed_room_q <= '0;
      next_q           <= '0;
      next_valid_q     <= 1'b0;
      turn_q           <= '0;
      turn_valid_q     <= 1'b0;
      run_on_q         <= '1;
      charge_q         <= 1'b0;
      lat_used_q       <= '0;
    end else begin
      charge_q <= charge_i;

      if (commit_grant && (pick_kind == PICK_RUN_ON)) begin
        run_on_q <= pick_ctx;
      end

      // Step of the scan
      unique case (phase_q)
        PH_FIND: begin
          if (!next_valid_q && find[CTX_W] && !turn_stall) begin
            scan_ctx_q <= find[CTX_W-1:0];
            scan_ptr_q <= find[CTX_W-1:0] + 1'b1;
            lat_used_q <= lat_used_q & ~span(scan_ptr_q, find[CTX_W-1:0]);
            phase_q    <= PH_MUL;
            if (find_wrap) begin
              pass_found_q <= 1'b0;
              if (pass_found_q) begin
                boost_q <= '0;
              end else if (boost_q != BOOST_W'(BOOST_MAX)) begin
                boost_q <= boost_q + 1'b1;
              end
            end
          end
        end
        PH_MUL: begin
          scan_wq_q        <= wq_calc;
          scan_wq_m1_q     <= DEF_W'(wq_calc) - 1'b1;
          scan_inc_q       <= inc_calc;
          scan_inc_m1_q    <= inc_calc - 1'b1;
          scan_room_q      <= DEF_W'(wq_calc) - inc_calc;
          scan_owed_cap_q  <= owed_cap_calc;
          scan_owed_room_q <= owed_cap_calc - inc_calc;
          phase_q          <= PH_UPD;
        end
        default: begin
          if (!upd_val[DEF_W-1] && (upd_val != '0) && want_i[scan_ctx_q]) begin
            next_q       <= scan_ctx_q;
            next_valid_q <= 1'b1;
            pass_found_q <= 1'b1;
          end
          phase_q <= PH_FIND;
        end
      endcase

      if (next_lost) begin
        next_valid_q <= 1'b0;
        scan_ptr_q   <= next_q + 1'b1;
      end

      // A new turn restarts the scan behind it
      if (commit_turn) begin
        turn_q       <= pick_ctx;
        turn_valid_q <= 1'b1;
        next_valid_q <= 1'b0;
        scan_ptr_q   <= pick_ctx + 1'b1;
        phase_q      <= PH_FIND;
      end

      // A preemption on credit is allowed once a round, one on the fresh
      // rule up to FRESH_PER_TURN times a turn.
      if (commit_grant && (pick_kind == PICK_PREEMPT) && credit_ok[pick_ctx]) begin
        lat_used_q[pick_ctx] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Credit of contexts passed over
  // ==========================================================================

  // A context keeps its claim while it is backlogged and has credit. The
  // claim is taken when the scan credits it while it cannot run, when its
  // chosen turn is lost, when its turn moves on with credit left, and when
  // it leaves E with credit left.
  logic               upd_owed;
  logic               release_credit;
  logic [NUM_CTX-1:0] owed_d;

  assign upd_owed       = scan_upd && !upd_val[DEF_W-1] && (upd_val != '0);
  assign release_credit = charge_q && !charge_i && def_pos[hold_ctx_i] && backlogged_i[hold_ctx_i];

  always_comb begin
    owed_d = owed_q & backlogged_i & def_pos;

    if (scan_upd) begin
      owed_d[scan_ctx_q] = upd_owed && !want_i[scan_ctx_q];
    end

    if (next_lost) begin
      owed_d[next_q] = def_pos[next_q];
    end

    if (commit_turn && turn_valid_q && (turn_q != pick_ctx) && def_pos[turn_q]) begin
      owed_d[turn_q] = backlogged_i[turn_q];
    end

    // A holder that leaves E with credit, at a job end or preempted
    if (release_credit) begin
      owed_d[hold_ctx_i] = 1'b1;
    end

    owed_d = owed_d & ~clear_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // ==========================================================================
  // Latency class state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= '0;
      backlogged_q  <= '0;
      fresh_block_q <= 1'b0;
      fresh_count_q <= '0;
      lat_ptr_q     <= '1;
    end else begin
      if (commit_turn) begin
        fresh_count_q <= '0;
      end else if (commit_grant && (pick_kind == PICK_PREEMPT) && !credit_ok[pick_ctx]) begin
        fresh_count_q <= fresh_count_q + 1'b1;
      end

      backlogged_q <= backlogged_i;
      fresh_q      <= (fresh_q | (backlogged_i & ~backlogged_q & latency_i)) & backlogged_i;

      if (commit_grant) begin
        fresh_q[pick_ctx] <= 1'b0;
        if (pick_kind == PICK_PREEMPT) begin
          lat_ptr_q <= pick_ctx;
          if (!def_pos[pick_ctx]) begin
            fresh_block_q <= 1'b1;
          end
        end else if (!latency_i[pick_ctx]) begin
          fresh_block_q <= 1'b0;
        end
      end else if (commit_i && (dec_o == DEC_CONTINUE) && !latency_i[hold_ctx_i]) begin
        fresh_block_q <= 1'b0;
      end

      if (!normal_waiting) begin
        fresh_block_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_commit_decided, !commit_i || (dec_o == DEC_GRANT) || (dec_o == DEC_CONTINUE))
  `HV_ASSERT(a_grant_runnable, !commit_grant || runnable_i[pick_ctx])
  `HV_ASSERT(a_cap, !scan_upd || ($signed({upd_val[DEF_W-1], upd_val}) <= $signed
             ({1'b0, (owed_q[scan_ctx_q] ? scan_owed_cap_q : DEF_W'(scan_wq_q))})))

`ifndef SYNTHESIS
  // Grants to others while a context waits runnable with credit
  logic [NUM_CTX-1:0][15:0] wait_grants_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_grants_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!(runnable_i[c] && def_pos[c]) || (commit_grant && (pick_ctx == CTX_W'(c)))) begin
          wait_grants_q[c] <= '0;
        end else if (commit_grant) begin
          wait_grants_q[c] <= wait_grants_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_CTX; g++) begin : g_bound
    `HV_ASSERT(a_grant_bound, wait_grants_q[g] <= 16'(GRANT_BOUND))
  end
`endif

endmodule
