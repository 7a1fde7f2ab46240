// ============================================================================
// hv_dbf_edge.sv : four-line edge filter, two register stages
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_edge
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                          valid_i,
  input logic                          chroma_i,
  input dbf_thr_t                      thr_i,
  input logic     [3:0][BS_W-1:0]      bs_i,
  input logic     [3:0][     3:0][7:0] p_i,
  input logic     [3:0][     3:0][7:0] q_i,

  output logic                 mid_o,
  output logic                 valid_o,
  output logic [3:0][2:0][7:0] p_o,
  output logic [3:0][2:0][7:0] q_o
);

  typedef struct packed {
    logic [2:0][7:0] p;
    logic [2:0][7:0] q;
  } line_out_t;

  function automatic logic [7:0] clip1(input logic signed [11:0] value);
    if (value < 0) begin
      return 8'd0;
    end
    if (value > 12'sd255) begin
      return 8'd255;
    end
    return value[7:0];
  endfunction

  function automatic logic signed [11:0] clip3(
    input logic signed [11:0] low, input logic signed [11:0] high, input logic signed [11:0] value);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic logic [7:0] absdiff(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? (a - b) : (b - a);
  endfunction

  // Decisions of one line, registered between the two stages
  typedef struct packed {
    logic              normal;
    logic              strong_edge;
    logic              ap_small;
    logic              aq_small;
    logic              strong_p;
    logic              strong_q;
    logic signed [5:0] tc0;
    logic signed [5:0] tc;
  } decision_t;

  // Sample decisions of one line, clause 8.7.2.3 and 8.7.2.4
  function automatic decision_t decide(input logic [2:0][7:0] p, input logic [2:0][7:0] q,
                                       input logic [BS_W-1:0] bs, input logic chroma,
                                       input dbf_thr_t thr);
    decision_t       d;
    logic            active;
    logic      [7:0] strong_limit;
    logic      [4:0] tc0;
    active = (bs != '0) && (absdiff(p[0], q[0]) < thr.alpha) &&
      (absdiff(p[1], p[0]) < 8'(thr.beta)) && (absdiff(q[1], q[0]) < 8'(thr.beta));
    d.ap_small = absdiff(p[2], p[0]) < 8'(thr.beta);
    d.aq_small = absdiff(q[2], q[0]) < 8'(thr.beta);
    strong_limit = (thr.alpha >> 2) + 8'd2;
    unique case (bs)
      3'd1:    tc0 = thr.tc0[4:0];
      3'd2:    tc0 = thr.tc0[9:5];
      default: tc0 = thr.tc0[14:10];
    endcase
    d.tc0         = 6'(tc0);
    d.normal      = active && (bs < 3'd4);
    d.strong_edge = active && (bs == 3'd4);
    d.strong_p    = !chroma && d.ap_small && (absdiff(p[0], q[0]) < strong_limit);
    d.strong_q    = !chroma && d.aq_small && (absdiff(p[0], q[0]) < strong_limit);
    if (chroma) begin
      d.tc = 6'(tc0) + 6'sd1;
    end else begin
      d.tc = 6'(tc0) + (d.ap_small ? 6'sd1 : 6'sd0) + (d.aq_small ? 6'sd1 : 6'sd0);
    end
    return d;
  endfunction

  // Filtered samples of one line
  function automatic line_out_t apply(input logic [3:0][7:0] p, input logic [3:0][7:0] q,
                                      input decision_t d, input logic chroma);
    line_out_t          out;
    logic signed [11:0] p0;
    logic signed [11:0] p1;
    logic signed [11:0] p2;
    logic signed [11:0] p3;
    logic signed [11:0] q0;
    logic signed [11:0] q1;
    logic signed [11:0] q2;
    logic signed [11:0] q3;
    logic signed [11:0] tc0;
    logic signed [11:0] tc;
    logic signed [11:0] delta;
    logic signed [11:0] dp1;
    logic signed [11:0] dq1;
    p0    = 12'(p[0]);
    p1    = 12'(p[1]);
    p2    = 12'(p[2]);
    p3    = 12'(p[3]);
    q0    = 12'(q[0]);
    q1    = 12'(q[1]);
    q2    = 12'(q[2]);
    q3    = 12'(q[3]);
    tc0   = 12'(d.tc0);
    tc    = 12'(d.tc);
    out.p = {p[2], p[1], p[0]};
    out.q = {q[2], q[1], q[0]};
    if (d.normal) begin
      delta    = clip3(-tc, tc, (((q0 - p0) <<< 2) + (p1 - q1) + 12'sd4) >>> 3);
      out.p[0] = clip1(p0 + delta);
      out.q[0] = clip1(q0 - delta);
      if (!chroma && d.ap_small) begin
        dp1      = clip3(-tc0, tc0, (p2 + ((p0 + q0 + 12'sd1) >>> 1) - (p1 <<< 1)) >>> 1);
        out.p[1] = 8'(p1 + dp1);
      end
      if (!chroma && d.aq_small) begin
        dq1      = clip3(-tc0, tc0, (q2 + ((p0 + q0 + 12'sd1) >>> 1) - (q1 <<< 1)) >>> 1);
        out.q[1] = 8'(q1 + dq1);
      end
    end else if (d.strong_edge) begin
      if (d.strong_p) begin
        out.p[0] = 8'((p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + 12'sd4) >>> 3);
        out.p[1] = 8'((p2 + p1 + p0 + q0 + 12'sd2) >>> 2);
        out.p[2] = 8'(((p3 <<< 1) + (p2 * 12'sd3) + p1 + p0 + q0 + 12'sd4) >>> 3);
      end else begin
        out.p[0] = 8'(((p1 <<< 1) + p0 + q1 + 12'sd2) >>> 2);
      end
      if (d.strong_q) begin
        out.q[0] = 8'((p1 + (p0 <<< 1) + (q0 <<< 1) + (q1 <<< 1) + q2 + 12'sd4) >>> 3);
        out.q[1] = 8'((p0 + q0 + q1 + q2 + 12'sd2) >>> 2);
        out.q[2] = 8'(((q3 <<< 1) + (q2 * 12'sd3) + q1 + q0 + p0 + 12'sd4) >>> 3);
      end else begin
        out.q[0] = 8'(((q1 <<< 1) + q0 + p1 + 12'sd2) >>> 2);
      end
    end
    return out;
  endfunction

  // ==========================================================================
  // Four lanes: decisions, then filtered samples
  // ==========================================================================

  decision_t [3:0]           decision_q;
  logic      [3:0][3:0][7:0] mid_p_q;
  logic      [3:0][3:0][7:0] mid_q_q;
  logic                      mid_chroma_q;
  logic                      mid_valid_q;
  line_out_t [3:0]           lane_q;
  logic                      valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q <= 1'b0;
      valid_q     <= 1'b0;
    end else begin
      mid_valid_q <= valid_i;
      valid_q     <= mid_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int lane = 0; lane < 4; lane++) begin
        decision_q[lane] <= decide(p_i[lane][2:0], q_i[lane][2:0], bs_i[lane], chroma_i, thr_i);
      end
      mid_p_q      <= p_i;
      mid_q_q      <= q_i;
      mid_chroma_q <= chroma_i;
    end
    if (mid_valid_q) begin
      for (int lane = 0; lane < 4; lane++) begin
        lane_q[lane] <= apply(mid_p_q[lane], mid_q_q[lane], decision_q[lane], mid_chroma_q);
      end
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign p_o[lane] = lane_q[lane].p;
    assign q_o[lane] = lane_q[lane].q;
  end

  assign mid_o   = mid_valid_q;
  assign valid_o = valid_q;

  `HV_ASSERT(a_bs_range,
             !valid_i || (bs_i[0] <= 3'd4 && bs_i[1] <= 3'd4 && bs_i[2] <= 3'd4 && bs_i[3] <= 3'd4))

endmodule
