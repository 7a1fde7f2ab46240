// ============================================================================
// hv_dbf_edge.sv : four-line edge filter, one register stage
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_edge
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  input  logic                       valid_i,
  input  logic                       chroma_i,
  input  dbf_thr_t                   thr_i,
  input  logic [3:0][BS_W-1:0]       bs_i,
  input  logic [3:0][3:0][7:0]       p_i,
  input  logic [3:0][3:0][7:0]       q_i,

  output logic                       valid_o,
  output logic [3:0][2:0][7:0]       p_o,
  output logic [3:0][2:0][7:0]       q_o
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

  function automatic logic signed [11:0] clip3(input logic signed [11:0] low,
                                               input logic signed [11:0] high,
                                               input logic signed [11:0] value);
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

  // One line across the edge, clause 8.7.2.3 and 8.7.2.4
  function automatic line_out_t filter_line(input logic [3:0][7:0] p,
                                            input logic [3:0][7:0] q,
                                            input logic [BS_W-1:0] bs,
                                            input logic            chroma,
                                            input dbf_thr_t        thr);
    line_out_t               out;
    logic                    active;
    logic                    ap_small;
    logic                    aq_small;
    logic                    strong_p;
    logic                    strong_q;
    logic signed [11:0]      p0;
    logic signed [11:0]      p1;
    logic signed [11:0]      p2;
    logic signed [11:0]      p3;
    logic signed [11:0]      q0;
    logic signed [11:0]      q1;
    logic signed [11:0]      q2;
    logic signed [11:0]      q3;
    logic signed [11:0]      tc0;
    logic signed [11:0]      tc;
    logic signed [11:0]      delta;
    logic signed [11:0]      dp1;
    logic signed [11:0]      dq1;
    logic [7:0]              strong_limit;

    p0 = 12'(p[0]);
    p1 = 12'(p[1]);
    p2 = 12'(p[2]);
    p3 = 12'(p[3]);
    q0 = 12'(q[0]);
    q1 = 12'(q[1]);
    q2 = 12'(q[2]);
    q3 = 12'(q[3]);

    out.p = {p[2], p[1], p[0]};
    out.q = {q[2], q[1], q[0]};

    // Sample decision
    active = (bs != '0)
          && (absdiff(p[0], q[0]) < thr.alpha)
          && (absdiff(p[1], p[0]) < 8'(thr.beta))
          && (absdiff(q[1], q[0]) < 8'(thr.beta));
    ap_small     = absdiff(p[2], p[0]) < 8'(thr.beta);
    aq_small     = absdiff(q[2], q[0]) < 8'(thr.beta);
    strong_limit = (thr.alpha >> 2) + 8'd2;

    unique case (bs)
      3'd1:    tc0 = 12'(thr.tc0[4:0]);
      3'd2:    tc0 = 12'(thr.tc0[9:5]);
      default: tc0 = 12'(thr.tc0[14:10]);
    endcase

    if (active && (bs < 3'd4)) begin
      // Normal filter
      if (chroma) begin
        tc = tc0 + 12'sd1;
      end else begin
        tc = tc0 + (ap_small ? 12'sd1 : 12'sd0) + (aq_small ? 12'sd1 : 12'sd0);
      end
      delta = clip3(-tc, tc, (((q0 - p0) <<< 2) + (p1 - q1) + 12'sd4) >>> 3);
      out.p[0] = clip1(p0 + delta);
      out.q[0] = clip1(q0 - delta);
      if (!chroma && ap_small) begin
        dp1 = clip3(-tc0, tc0, (p2 + ((p0 + q0 + 12'sd1) >>> 1) - (p1 <<< 1)) >>> 1);
        out.p[1] = 8'(p1 + dp1);
      end
      if (!chroma && aq_small) begin
        dq1 = clip3(-tc0, tc0, (q2 + ((p0 + q0 + 12'sd1) >>> 1) - (q1 <<< 1)) >>> 1);
        out.q[1] = 8'(q1 + dq1);
      end
    end else if (active) begin
      // Strong filter, bS 4
      strong_p = !chroma && ap_small && (absdiff(p[0], q[0]) < strong_limit);
      strong_q = !chroma && aq_small && (absdiff(p[0], q[0]) < strong_limit);
      if (strong_p) begin
        out.p[0] = 8'((p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + 12'sd4) >>> 3);
        out.p[1] = 8'((p2 + p1 + p0 + q0 + 12'sd2) >>> 2);
        out.p[2] = 8'(((p3 <<< 1) + (p2 * 12'sd3) + p1 + p0 + q0 + 12'sd4) >>> 3);
      end else begin
        out.p[0] = 8'(((p1 <<< 1) + p0 + q1 + 12'sd2) >>> 2);
      end
      if (strong_q) begin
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
  // Four lanes, registered
  // ==========================================================================

  line_out_t [3:0] lane_d;
  line_out_t [3:0] lane_q;
  logic            valid_q;

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign lane_d[lane] = filter_line(p_i[lane], q_i[lane], bs_i[lane], chroma_i, thr_i);
    assign p_o[lane]    = lane_q[lane].p;
    assign q_o[lane]    = lane_q[lane].q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      lane_q <= lane_d;
    end
  end

  assign valid_o = valid_q;

  `HV_ASSERT(a_bs_range, !valid_i || (bs_i[0] <= 3'd4 && bs_i[1] <= 3'd4 && bs_i[2] <= 3'd4 && bs_i[3] <= 3'd4))

endmodule
