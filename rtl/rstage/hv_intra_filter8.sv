// ============================================================================
// hv_intra_filter8.sv : Intra 8x8 reference sample filter
// ============================================================================

module hv_intra_filter8
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input  logic [     15:0][PIX_W-1:0] top_i,
  input  logic [      7:0][PIX_W-1:0] left_i,
  input  logic [PIX_W-1:0]            corner_i,
  input  logic                        avail_top_i,
  input  logic                        avail_left_i,
  input  logic                        avail_corner_i,
  output logic [     15:0][PIX_W-1:0] top_o,
  output logic [      7:0][PIX_W-1:0] left_o,
  output logic [PIX_W-1:0]            corner_o
);

  function automatic logic [PIX_W-1:0] tap3(input logic [PIX_W-1:0] a, input logic [PIX_W-1:0] b,
                                            input logic [PIX_W-1:0] c);
    return PIX_W'((10'(a) + 10'(b) + 10'(b) + 10'(c) + 10'd2) >> 2);
  endfunction

  // Top row, the above-right half already substituted when missing
  always_comb begin
    top_o[0] = avail_corner_i ? tap3(corner_i, top_i[0], top_i[1]) :
      tap3(top_i[0], top_i[0], top_i[1]);
    for (int x = 1; x < 15; x++) begin
      top_o[x] = tap3(top_i[x-1], top_i[x], top_i[x+1]);
    end
    top_o[15] = tap3(top_i[14], top_i[15], top_i[15]);
  end

  // Left column
  always_comb begin
    left_o[0] = avail_corner_i ? tap3(corner_i, left_i[0], left_i[1]) :
      tap3(left_i[0], left_i[0], left_i[1]);
    for (int y = 1; y < 7; y++) begin
      left_o[y] = tap3(left_i[y-1], left_i[y], left_i[y+1]);
    end
    left_o[7] = tap3(left_i[6], left_i[7], left_i[7]);
  end

  // Corner
  always_comb begin
    if (avail_top_i && avail_left_i) begin
      corner_o = tap3(top_i[0], corner_i, left_i[0]);
    end else if (avail_top_i) begin
      corner_o = tap3(corner_i, corner_i, top_i[0]);
    end else if (avail_left_i) begin
      corner_o = tap3(corner_i, corner_i, left_i[0]);
    end else begin
      corner_o = corner_i;
    end
  end

endmodule
