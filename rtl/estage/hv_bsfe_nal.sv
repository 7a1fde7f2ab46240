// ============================================================================
// hv_bsfe_nal.sv : start-code search and emulation-prevention removal
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_nal
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,

  // Restart, either searching for a start code or inside a NAL unit
  input  logic             start_i,
  input  logic             start_in_nal_i,
  input  logic             start_first_i,
  input  logic [1:0]       start_zeros_i,

  // Pass bytes on at once, without holding back the last one
  input  logic             eager_i,

  // Raw bytes
  input  logic             byte_valid_i,
  output logic             byte_ready_o,
  input  logic [7:0]       byte_i,
  input  logic [OFS_W-1:0] byte_ofs_i,
  input  logic             done_i,

  // RBSP bytes
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output rbsp_byte_t       out_o,
  output logic             au_end_o,
  output logic             in_nal_o,
  output logic [1:0]       zeros_o
);

  logic             in_nal_q;
  logic             first_q;
  logic [1:0]       zeros_q;

  // Byte held back until the next nonzero byte shows it is not the last
  logic             held_valid_q;
  logic             held_release_q;
  logic             held_last_q;
  rbsp_byte_t       held_q;

  // Zero run not yet emitted, and the nonzero byte after it
  logic [OFS_W-1:0] run_q;
  logic [OFS_W-1:0] run_ofs_q;
  logic             run_odd_q;
  logic             next_valid_q;
  rbsp_byte_t       next_q;

  logic             take;
  logic             is_zero;
  logic             start_code;
  logic             nal_end;
  logic             ep_byte;
  logic             emit_held;
  logic             emit_zero;
  logic             emit_marker;
  logic             marker_q;
  logic [OFS_W-1:0] marker_ofs_q;
  logic             out_take;
  logic             zero_in;
  logic             held_gone;
  logic             eager;
  logic             eager_hold_q;
  logic             offer_wait;

  // ==========================================================================
  // Input classification
  // ==========================================================================

  // Input waits while a byte or zero run is offered and not taken, so the
  // end of its NAL unit cannot change or withdraw the offer
  assign offer_wait   = out_valid_o && !out_ready_i;
  assign byte_ready_o = !next_valid_q && !held_release_q && !marker_q && !offer_wait;
  assign take         = byte_valid_i && byte_ready_o;
  assign is_zero      = (byte_i == 8'h00);
  assign start_code   = take && (zeros_q >= 2'd2) && (byte_i == 8'h01);

  // Inside a NAL unit: three zeros, a start code or the end of the data
  assign nal_end = in_nal_q && !first_q
                && ((take && (zeros_q >= 2'd2) && (byte_i <= 8'h02))
                    || (done_i && !byte_valid_i && !next_valid_q && !offer_wait));
  assign ep_byte = in_nal_q && !first_q && (zeros_q == 2'd2) && (byte_i == 8'h03);

  // ==========================================================================
  // Output
  // ==========================================================================

  // A byte offered early stays offered until taken, even when the slice
  // data ends in between, so the output handshake never drops its valid
  assign eager       = eager_i || eager_hold_q;
  assign emit_held   = held_valid_q && (held_release_q || eager);
  assign emit_zero   = !held_valid_q && (next_valid_q || eager) && (run_q != '0);
  assign emit_marker = marker_q && !held_valid_q;
  assign out_take    = out_valid_o && out_ready_i;
  assign held_gone   = out_take && emit_held;
  assign zero_in     = take && !nal_end && in_nal_q && !first_q && !ep_byte && is_zero;
  assign out_valid_o = emit_held || emit_zero || emit_marker;
  assign au_end_o    = done_i && !in_nal_q && !held_valid_q && !next_valid_q && !marker_q;
  assign in_nal_o    = in_nal_q && !first_q;
  assign zeros_o     = zeros_q;

  always_comb begin
    out_o = '0;
    if (emit_held) begin
      out_o      = held_q;
      out_o.last = held_last_q;
    end else if (emit_zero) begin
      out_o.ofs   = run_ofs_q;
      out_o.zeros = {1'b0, run_odd_q};
    end else begin
      out_o.last  = 1'b1;
      out_o.ofs   = marker_ofs_q;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_nal_q       <= 1'b0;
      first_q        <= 1'b0;
      zeros_q        <= '0;
      held_valid_q   <= 1'b0;
      held_release_q <= 1'b0;
      held_last_q    <= 1'b0;
      held_q         <= '0;
      run_q          <= '0;
      run_ofs_q      <= '0;
      run_odd_q      <= 1'b0;
      next_valid_q   <= 1'b0;
      next_q         <= '0;
      marker_q       <= 1'b0;
      marker_ofs_q   <= '0;
    end else if (start_i) begin
      in_nal_q       <= start_in_nal_i;
      first_q        <= start_first_i;
      zeros_q        <= start_zeros_i;
      held_valid_q   <= 1'b0;
      held_release_q <= 1'b0;
      held_last_q    <= 1'b0;
      run_q          <= '0;
      run_odd_q      <= 1'b0;
      next_valid_q   <= 1'b0;
      marker_q       <= 1'b0;
    end else begin

      // Emission
      if (out_take) begin
        if (emit_held) begin
          held_valid_q   <= 1'b0;
          held_release_q <= 1'b0;
          held_last_q    <= 1'b0;
        end else if (emit_zero) begin
          run_ofs_q <= run_ofs_q + (run_odd_q ? OFS_W'(2) : OFS_W'(1));
          run_odd_q <= !run_odd_q;
        end else begin
          marker_q <= 1'b0;
        end
      end
      run_q <= run_q + OFS_W'(zero_in) - OFS_W'(out_take && emit_zero);
      if (!held_valid_q && next_valid_q && run_q == '0) begin
        held_valid_q   <= 1'b1;
        held_release_q <= 1'b0;
        held_q         <= next_q;
        next_valid_q   <= 1'b0;
      end

      // Input
      if (nal_end) begin
        in_nal_q <= start_code;
        first_q  <= start_code;
        zeros_q  <= (take && is_zero) ? 2'd3 : 2'd0;
        run_q    <= '0;
        if (held_valid_q && !held_gone) begin
          held_release_q <= 1'b1;
          held_last_q    <= 1'b1;
        end else begin
          // A unit with no byte left shows its end as one zero byte, placed
          // so that the search resumes at the first zero of the start code.
          // Eager output may have passed those zeros on already, so the
          // place comes from the zero count rather than the pending run.
          marker_q     <= 1'b1;
          if (take) begin
            marker_ofs_q <= byte_ofs_i - OFS_W'(zeros_q) - 1'b1;
          end else begin
            marker_ofs_q <= ((run_q != '0) ? run_ofs_q : byte_ofs_i) - 1'b1;
          end
        end
      end else if (in_nal_q && first_q && done_i && !byte_valid_i) begin
        in_nal_q <= 1'b0;
        first_q  <= 1'b0;
      end else if (take) begin
        if (!in_nal_q) begin
          zeros_q  <= is_zero ? ((zeros_q == 2'd3) ? 2'd3 : zeros_q + 1'b1) : 2'd0;
          in_nal_q <= start_code;
          first_q  <= start_code;
        end else if (first_q) begin
          first_q         <= 1'b0;
          zeros_q         <= is_zero ? 2'd1 : 2'd0;
          next_valid_q    <= 1'b1;
          next_q          <= '0;
          next_q.data     <= byte_i;
          next_q.first    <= 1'b1;
          next_q.ofs      <= byte_ofs_i;
          next_q.zeros    <= zeros_q;
        end else if (ep_byte) begin
          zeros_q <= 2'd0;
        end else if (is_zero) begin
          zeros_q <= zeros_q + 1'b1;
          if (run_q == '0) begin
            run_ofs_q <= byte_ofs_i;
            run_odd_q <= zeros_q[0];
          end
        end else begin
          zeros_q        <= 2'd0;
          held_release_q <= held_valid_q && !held_gone;
          next_valid_q   <= 1'b1;
          next_q         <= '0;
          next_q.data    <= byte_i;
          next_q.ofs     <= byte_ofs_i;
          next_q.zeros   <= zeros_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eager_hold_q <= 1'b0;
    end else begin
      eager_hold_q <= !start_i && eager && out_valid_o && !out_ready_i;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_out_hold, (out_valid_o && !out_ready_i && !start_i) |=> out_valid_o)
  `HV_ASSERT(a_out_stable, (out_valid_o && !out_ready_i && !start_i) |=> $stable(out_o))
  `HV_ASSERT(a_one_source, $onehot0({emit_held, emit_zero, emit_marker}))
  `HV_ASSERT(a_zeros_in_nal, !(in_nal_q && !first_q) || zeros_q <= 2'd2)
  `HV_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

endmodule
