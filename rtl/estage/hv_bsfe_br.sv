// ============================================================================
// hv_bsfe_br.sv : RBSP bit reader with a 32-bit view
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_br
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
#(
  parameter  int unsigned LANES  = 4,
  localparam int unsigned LANE_W = $clog2(LANES + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic       start_i,
  input logic [2:0] start_bits_i,
  input logic       start_past_end_i,

  // Bytes arrive without the last one held back, so an open unit is not
  // known to have more data
  input logic             eager_i,
  input logic [OFS_W-1:0] start_end_ofs_i,

  // RBSP bytes, in_count_i of them from in_i; ready takes LANES
  input  logic                    in_valid_i,
  input  logic       [LANE_W-1:0] in_count_i,
  output logic                    in_ready_o,
  input  rbsp_byte_t [ LANES-1:0] in_i,

  // View and take
  output logic           view_valid_o,
  output br_view_t       view_o,
  input  logic           take_i,
  input  logic     [5:0] count_i,

  // Rest of the NAL unit dropped, then the next one opened
  input  logic       skip_i,
  input  logic       next_nal_i,
  output logic       past_end_o,
  output logic [3:0] popped_o,

  // Position of the next unread bit
  output logic                   head_valid_o,
  output rbsp_byte_t             head_o,
  output logic       [OFS_W-1:0] end_ofs_o
);

  // Room for a full input beside the 72-bit window, so input and takes
  // can both run every cycle
  localparam int unsigned DEPTH = 8 + LANES;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned VIEW_N = 9;

  rbsp_byte_t              items_q      [DEPTH];
  logic        [CNT_W-1:0] count_q;
  logic        [      2:0] bit_ofs_q;
  logic        [      5:0] pend_q;
  logic        [      6:0] pos_q;
  logic                    past_end_q;
  logic                    overrun_q;
  logic        [OFS_W-1:0] end_ofs_q;

  logic        [      2:0] pos_bits;
  logic                    past_end;
  logic                    pend_overrun;
  logic        [OFS_W-1:0] end_ofs;
  logic        [     71:0] window;
  logic        [     71:0] shifted;
  logic                    unused_low;
  logic                    end_in_buf;
  logic        [      3:0] in_zeros;
  logic        [      7:0] last_data;
  logic signed [      7:0] last_end;
  logic                    last_valid;
  logic signed [      7:0] rem_bits;
  logic signed [      7:0] ones_q;
  logic signed [      7:0] ones;
  logic signed [      7:0] ones_after;
  logic                    pend_last;
  logic        [CNT_W-1:0] pend_pop;
  logic        [CNT_W-1:0] avail;
  logic        [CNT_W-1:0] pop;
  logic                    pop_last;
  logic                    push;
  logic        [CNT_W-1:0] kept;

  // ==========================================================================
  // Pending take
  // ==========================================================================

  // A take is registered and applied in the next cycle, so the count from
  // the syntax decoders ends at a flop. Every output below is formed after
  // the pending take, as if it had been applied at once. The position after
  // the pending take is registered beside it, so the view needs no adder.

  always_comb begin
    end_in_buf = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      end_in_buf = end_in_buf || items_q[i].last;
    end
  end

  // Bytes read by the pending take alone. A skip drops the buffer on top of
  // it, but only in the update, because the skip request depends on the
  // end flag below.
  assign pend_last = !past_end_q && end_in_buf && (CNT_W'(pos_q[6:3]) >= count_q);
  assign pend_pop  = past_end_q ? '0 : (pend_last ? count_q : CNT_W'(pos_q[6:3]));
  assign avail     = count_q - pend_pop;
  assign past_end  = past_end_q || pend_last;

  always_comb begin
    pop      = pend_pop;
    pop_last = pend_last;
    if (skip_i && !past_end_q) begin
      pop      = count_q;
      pop_last = end_in_buf;
    end
  end

  assign kept = count_q - pop;

  always_comb begin
    pos_bits = bit_ofs_q;
    if (pend_last) begin
      pos_bits = '0;
    end else if (!past_end_q) begin
      pos_bits = pos_q[2:0];
    end
  end

  assign end_ofs = pend_last ? items_q[count_q-1'b1].ofs + 1'b1 : end_ofs_q;

  // A take whose last bit lies beyond the last byte marks the unit as cut
  // short, which a consumer sees as a truncation rather than a syntax error
  assign pend_overrun = (pend_q != '0)
                     && (past_end_q || (end_in_buf && (8'(pos_q) > 8'({count_q, 3'b000}))));

  always_comb begin
    ones = ones_q;
    if (!past_end_q) begin
      ones = ones_q - $signed({2'b0, pend_q});
    end
    if (ones < -8'sd32) begin
      ones = -8'sd32;
    end
  end

  // ==========================================================================
  // View
  // ==========================================================================

  // Slots at and above count_q are kept empty, so the window and the end
  // flag need no select by the count
  always_comb begin
    for (int i = 0; i < VIEW_N; i++) begin
      window[71-8*i-:8] = items_q[i].data;
    end
  end

  assign shifted    = window << pos_q;
  assign unused_low = ^shifted[39:0];

  // Distance from the next bit to the last one bit buffered, so the stop
  // bit is known whatever item closes the unit
  always_comb begin
    last_valid = 1'b0;
    last_data  = '0;
    last_end   = '0;
    for (int j = 0; j < LANES; j++) begin
      if (LANE_W'(j) < in_count_i && in_i[j].data != 8'h00) begin
        last_valid = 1'b1;
        last_data  = in_i[j].data;
        last_end   = 8'(8 * (j + 1));
      end
    end
    in_zeros = 4'd8;
    for (int b = 7; b >= 0; b--) begin
      if (last_data[b]) begin
        in_zeros = 4'(b);
      end
    end
  end

  assign rem_bits = $signed({1'b0, avail, 3'b000}) - $signed({5'b0, pos_bits});

  // At least 32 bits after the bit offset
  assign view_valid_o = past_end || end_in_buf || (avail > CNT_W'(4))
                     || (avail == CNT_W'(4) && pos_bits == '0);
  always_comb begin
    view_o           = '0;
    view_o.bit_ofs   = pos_bits;
    view_o.overrun   = overrun_q || pend_overrun;
    view_o.bits_left = 6'd32;
    if (past_end) begin
      view_o.at_end    = 1'b1;
      view_o.bits_left = '0;
    end else begin
      view_o.bits      = shifted[71:40];
      view_o.more_data = (!end_in_buf && !eager_i) || (ones > 8'sd1);
      view_o.at_end    = end_in_buf && (ones <= 8'sd0);
      if (end_in_buf && ones <= 8'sd32) begin
        view_o.bits_left = (ones <= 8'sd1) ? 6'd0 : 6'(ones - 8'sd1);
      end
    end
  end

  // ==========================================================================
  // Take, skip and fill
  // ==========================================================================

  always_comb begin
    ones_after = ones;
    if (push && last_valid) begin
      ones_after = rem_bits + last_end - $signed({4'b0, in_zeros});
    end
  end

  assign in_ready_o   = (avail <= CNT_W'(DEPTH - LANES)) && !end_in_buf && !past_end;
  assign push         = in_valid_i && in_ready_o;
  assign past_end_o   = past_end;
  assign popped_o     = pop;
  assign head_valid_o = (avail != '0);
  assign head_o       = items_q[pend_pop];
  assign end_ofs_o    = end_ofs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      bit_ofs_q  <= '0;
      pend_q     <= '0;
      pos_q      <= '0;
      past_end_q <= 1'b0;
      overrun_q  <= 1'b0;
      end_ofs_q  <= '0;
      ones_q     <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        items_q[i] <= '0;
      end
    end else if (start_i) begin
      for (int i = 0; i < DEPTH; i++) begin
        items_q[i] <= '0;
      end
      count_q    <= '0;
      bit_ofs_q  <= start_bits_i;
      pend_q     <= '0;
      pos_q      <= {4'b0, start_bits_i};
      past_end_q <= start_past_end_i;
      overrun_q  <= 1'b0;
      end_ofs_q  <= start_end_ofs_i;
      ones_q     <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i + int'(pop) < DEPTH) begin
          items_q[i] <= items_q[i+int'(pop)];
        end else begin
          items_q[i] <= '0;
        end
      end
      if (push) begin
        for (int j = 0; j < LANES; j++) begin
          if (LANE_W'(j) < in_count_i) begin
            items_q[kept+CNT_W'(j)] <= in_i[j];
          end
        end
      end
      count_q   <= kept + (push ? CNT_W'(in_count_i) : '0);
      ones_q    <= ones_after;
      bit_ofs_q <= pop_last ? 3'd0 : pos_bits;
      pend_q    <= take_i ? count_i : '0;
      pos_q     <= {4'b0, pop_last ? 3'd0 : pos_bits} + (take_i ? {1'b0, count_i} : 7'd0);
      if (pop_last) begin
        past_end_q <= 1'b1;
        end_ofs_q  <= items_q[count_q-1'b1].ofs + 1'b1;
      end
      if (pend_overrun) begin
        overrun_q <= 1'b1;
      end
      if (next_nal_i) begin
        past_end_q <= 1'b0;
        overrun_q  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_take_count, !take_i || (count_i <= 6'd32))
  `HV_ASSERT(a_bits_left, view_o.bits_left <= 6'd32)
  `HV_ASSERT(a_take_valid, !take_i || view_valid_o)
  `HV_ASSERT(a_pop_range, pop <= count_q)
  `HV_ASSERT(a_skip_alone, !skip_i || !take_i)
  `HV_ASSERT(a_pos_sum, pos_q == {4'b0, bit_ofs_q} + {1'b0, pend_q})
  `HV_ASSERT(a_count_range, count_q <= CNT_W'(DEPTH))
  `HV_ASSERT(a_empty_slots, count_q == CNT_W'(DEPTH) || items_q[count_q] == '0)
  `HV_ASSERT(a_in_count, !in_valid_i || (in_count_i != '0 && in_count_i <= LANE_W'(LANES)))
  `HV_ASSERT_KNOWN(a_view_valid_known, view_valid_o)

endmodule
