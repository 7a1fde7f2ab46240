// ============================================================================
// hv_mc_interp.sv : 6-tap luma and bilinear chroma interpolation
// ============================================================================

`include "hv_assert.svh"

module hv_mc_interp
  import hv_pkg::*;
  import hv_mc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                                           smp_valid_i,
  input logic     [  WIN_LUMA-1:0][  WIN_LUMA-1:0][7:0] smp_luma_i,
  input logic     [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cb_i,
  input logic     [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cr_i,
  input logic     [           1:0]                      smp_frac_x_i,
  input logic     [           1:0]                      smp_frac_y_i,
  input logic     [           2:0]                      smp_cfrac_x_i,
  input logic     [           2:0]                      smp_cfrac_y_i,
  input mc_side_t                                       smp_side_i,

  output logic                        out_valid_o,
  output logic     [       15:0][7:0] out_luma_o,
  output logic     [        3:0][7:0] out_cb_o,
  output logic     [        3:0][7:0] out_cr_o,
  output mc_side_t                    out_side_o,
  output logic     [NUM_CTX-1:0]      busy_o
);

  // ==========================================================================
  // Filters
  // ==========================================================================

  localparam int unsigned TAP_W = 16;
  localparam int unsigned MID_W = 22;

  function automatic logic signed [TAP_W-1:0] tap6(input logic [5:0][7:0] p);
    return TAP_W'(signed'({1'b0, p[0]})) - 5 * TAP_W'(signed'({1'b0, p[1]})) +
           20 * TAP_W'(signed'({1'b0, p[2]})) + 20 * TAP_W'(signed'({1'b0, p[3]})) -
           5 * TAP_W'(signed'({1'b0, p[4]})) + TAP_W'(signed'({1'b0, p[5]}));
  endfunction

  function automatic logic signed [MID_W-1:0] tap6_mid(
    input logic signed [TAP_W-1:0] p0, input logic signed [TAP_W-1:0] p1,
    input logic signed [TAP_W-1:0] p2, input logic signed [TAP_W-1:0] p3,
    input logic signed [TAP_W-1:0] p4, input logic signed [TAP_W-1:0] p5);
    return MID_W'(p0) - 5 * MID_W'(p1) + 20 * MID_W'(p2) + 20 * MID_W'(p3) -
           5 * MID_W'(p4) + MID_W'(p5);
  endfunction

  function automatic logic [7:0] avg(input logic [7:0] a, input logic [7:0] b);
    return 8'(({1'b0, a} + {1'b0, b} + 9'd1) >> 1);
  endfunction

  // ==========================================================================
  // Stage 1: horizontal and vertical taps, chroma
  // ==========================================================================

  logic                              s1_valid_q;
  logic signed [TAP_W-1:0]           b1_q        [WIN_LUMA][4];
  logic signed [TAP_W-1:0]           h1_q        [       4][5];
  logic        [      3:0][3:0][7:0] g_q;
  logic        [      3:0][3:0][7:0] gr_q;
  logic        [      3:0][3:0][7:0] gd_q;
  logic        [      1:0]           s1_frac_x_q;
  logic        [      1:0]           s1_frac_y_q;
  logic        [      3:0][7:0]      s1_cb_q;
  logic        [      3:0][7:0]      s1_cr_q;
  mc_side_t                          s1_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= smp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smp_valid_i) begin
      for (int r = 0; r < WIN_LUMA; r++) begin
        for (int c = 0; c < 4; c++) begin
          b1_q[r][c] <= tap6(
            {
              smp_luma_i[r][c+5],
              smp_luma_i[r][c+4],
              smp_luma_i[r][c+3],
              smp_luma_i[r][c+2],
              smp_luma_i[r][c+1],
              smp_luma_i[r][c]
            }
          );
        end
      end
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 5; c++) begin
          h1_q[r][c] <= tap6(
            {
              smp_luma_i[r+5][c+2],
              smp_luma_i[r+4][c+2],
              smp_luma_i[r+3][c+2],
              smp_luma_i[r+2][c+2],
              smp_luma_i[r+1][c+2],
              smp_luma_i[r][c+2]
            }
          );
        end
      end
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          g_q[r][c]  <= smp_luma_i[r+2][c+2];
          gr_q[r][c] <= smp_luma_i[r+2][c+3];
          gd_q[r][c] <= smp_luma_i[r+3][c+2];
        end
      end

      // Chroma: ((8-x)(8-y)A + x(8-y)B + (8-x)yC + xyD + 32) >> 6
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 2; c++) begin
          logic [ 5:0] wa;
          logic [ 5:0] wb;
          logic [ 5:0] wc;
          logic [ 5:0] wd;
          logic [13:0] sum_cb;
          logic [13:0] sum_cr;
          wa = (6'd8 - 6'(smp_cfrac_x_i)) * (6'd8 - 6'(smp_cfrac_y_i));
          wb = 6'(smp_cfrac_x_i) * (6'd8 - 6'(smp_cfrac_y_i));
          wc = (6'd8 - 6'(smp_cfrac_x_i)) * 6'(smp_cfrac_y_i);
          wd = 6'(smp_cfrac_x_i) * 6'(smp_cfrac_y_i);
          if (smp_cfrac_x_i == '0 && smp_cfrac_y_i == '0) begin
            wa = 6'd0;
          end
          sum_cb = 14'(wa) * 14'(smp_cb_i[r][c]) + 14'(wb) * 14'(smp_cb_i[r][c+1]) +
                   14'(wc) * 14'(smp_cb_i[r+1][c]) + 14'(wd) * 14'(smp_cb_i[r+1][c+1]) + 14'd32;
          sum_cr = 14'(wa) * 14'(smp_cr_i[r][c]) + 14'(wb) * 14'(smp_cr_i[r][c+1]) +
                   14'(wc) * 14'(smp_cr_i[r+1][c]) + 14'(wd) * 14'(smp_cr_i[r+1][c+1]) + 14'd32;
          if (smp_cfrac_x_i == '0 && smp_cfrac_y_i == '0) begin
            s1_cb_q[2*r+c] <= smp_cb_i[r][c];
            s1_cr_q[2*r+c] <= smp_cr_i[r][c];
          end else begin
            s1_cb_q[2*r+c] <= 8'(sum_cb >> 6);
            s1_cr_q[2*r+c] <= 8'(sum_cr >> 6);
          end
        end
      end

      s1_frac_x_q <= smp_frac_x_i;
      s1_frac_y_q <= smp_frac_y_i;
      s1_side_q   <= smp_side_i;
    end
  end

  // ==========================================================================
  // Stage 2: centre taps, half-sample rounding
  // ==========================================================================

  logic                              s2_valid_q;
  logic signed [MID_W-1:0]           j1_q        [4][4];
  logic        [      4:0][3:0][7:0] b_q;
  logic        [      3:0][4:0][7:0] h_q;
  logic        [      3:0][3:0][7:0] s2_g_q;
  logic        [      3:0][3:0][7:0] s2_gr_q;
  logic        [      3:0][3:0][7:0] s2_gd_q;
  logic        [      1:0]           s2_frac_x_q;
  logic        [      1:0]           s2_frac_y_q;
  logic        [      3:0][7:0]      s2_cb_q;
  logic        [      3:0][7:0]      s2_cr_q;
  mc_side_t                          s2_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          j1_q[r][c] <= tap6_mid(b1_q[r][c], b1_q[r+1][c], b1_q[r+2][c], b1_q[r+3][c], b1_q[r+4][c],
                                 b1_q[r+5][c]);
        end
      end
      for (int r = 0; r < 5; r++) begin
        for (int c = 0; c < 4; c++) begin
          b_q[r][c] <= clip8(24'(b1_q[r+2][c] + 16) >>> 5);
        end
      end
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 5; c++) begin
          h_q[r][c] <= clip8(24'(h1_q[r][c] + 16) >>> 5);
        end
      end
      s2_g_q      <= g_q;
      s2_gr_q     <= gr_q;
      s2_gd_q     <= gd_q;
      s2_frac_x_q <= s1_frac_x_q;
      s2_frac_y_q <= s1_frac_y_q;
      s2_cb_q     <= s1_cb_q;
      s2_cr_q     <= s1_cr_q;
      s2_side_q   <= s1_side_q;
    end
  end

  // ==========================================================================
  // Stage 3: centre rounding and quarter-sample selection
  // ==========================================================================

  logic s3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          logic        [      7:0] g;
          logic        [      7:0] gr;
          logic        [      7:0] gd;
          logic        [      7:0] b;
          logic        [      7:0] s;
          logic        [      7:0] h;
          logic        [      7:0] m;
          logic        [      7:0] j;
          logic        [      7:0] pel;
          logic signed [MID_W-1:0] j_round;
          g       = s2_g_q[r][c];
          gr      = s2_gr_q[r][c];
          gd      = s2_gd_q[r][c];
          b       = b_q[r][c];
          s       = b_q[r+1][c];
          h       = h_q[r][c];
          m       = h_q[r][c+1];
          j_round = (j1_q[r][c] + MID_W'(512)) >>> 10;
          j       = clip8(24'(j_round));
          unique case ({
            s2_frac_x_q, s2_frac_y_q
          })
            4'b00_00: pel = g;
            4'b00_01: pel = avg(g, h);
            4'b00_10: pel = h;
            4'b00_11: pel = avg(gd, h);
            4'b01_00: pel = avg(g, b);
            4'b01_01: pel = avg(b, h);
            4'b01_10: pel = avg(h, j);
            4'b01_11: pel = avg(h, s);
            4'b10_00: pel = b;
            4'b10_01: pel = avg(b, j);
            4'b10_10: pel = j;
            4'b10_11: pel = avg(j, s);
            4'b11_00: pel = avg(gr, b);
            4'b11_01: pel = avg(b, m);
            4'b11_10: pel = avg(j, m);
            default:  pel = avg(m, s);
          endcase
          out_luma_o[4*r+c] <= pel;
        end
      end
      out_cb_o   <= s2_cb_q;
      out_cr_o   <= s2_cr_q;
      out_side_o <= s2_side_q;
    end
  end

  assign out_valid_o = s3_valid_q;

  // ==========================================================================
  // Busy
  // ==========================================================================

  always_comb begin
    busy_o = '0;
    if (s1_valid_q) begin
      busy_o[s1_side_q.ctx] = 1'b1;
    end
    if (s2_valid_q) begin
      busy_o[s2_side_q.ctx] = 1'b1;
    end
    if (s3_valid_q) begin
      busy_o[out_side_o.ctx] = 1'b1;
    end
  end

  `HV_ASSERT_KNOWN(a_valid_known, s3_valid_q)

endmodule
