// ============================================================================
// hv_intra_pred_nxn.sv : Intra 4x4 and 8x8 block predictor
// ============================================================================

module hv_intra_pred_nxn
  import hv_pkg::*;
  import hv_rstage_pkg::*;
#(
  parameter int unsigned N = 4
) (
  input  logic [  2*N-1:0][PIX_W-1:0]            top_i,
  input  logic [    N-1:0][PIX_W-1:0]            left_i,
  input  logic [PIX_W-1:0]                       corner_i,
  input  logic                                   avail_top_i,
  input  logic                                   avail_left_i,
  input  logic [      3:0]                       mode_i,
  output logic [    N-1:0][    N-1:0][PIX_W-1:0] pred_o
);

  // Edge samples run from the bottom of the left column up to the corner and
  // along the top row, with the end samples repeated once on either side.
  localparam int C = N + 1;
  localparam int unsigned EDGE = 3 * N + 3;
  localparam int unsigned LOG2_N = $clog2(N);
  localparam int unsigned SUM_W = PIX_W + LOG2_N + 1;

  logic [ EDGE-1:0][PIX_W-1:0] edge_px;
  logic [ EDGE-1:0][PIX_W-1:0] avg2;
  logic [ EDGE-1:0][PIX_W-1:0] avg3;
  logic [SUM_W-1:0]            sum_top;
  logic [SUM_W-1:0]            sum_left;
  logic [PIX_W-1:0]            dc;

  // ==========================================================================
  // Edge and its 2-tap and 3-tap filtered forms
  // ==========================================================================

  always_comb begin
    edge_px[0] = left_i[N-1];
    for (int i = 0; i < int'(N); i++) begin
      edge_px[1+i] = left_i[N-1-i];
    end
    edge_px[C] = corner_i;
    for (int i = 0; i < int'(2 * N); i++) begin
      edge_px[C+1+i] = top_i[i];
    end
    edge_px[EDGE-1] = top_i[2*N-1];
  end

  always_comb begin
    avg2 = '0;
    avg3 = '0;
    for (int k = 0; k < int'(EDGE) - 1; k++) begin
      avg2[k] = PIX_W'((10'(edge_px[k]) + 10'(edge_px[k+1]) + 10'd1) >> 1);
    end
    for (int k = 1; k < int'(EDGE) - 1; k++) begin
      avg3[k] = PIX_W'((10'(edge_px[k-1]) + 10'(2 * edge_px[k]) + 10'(edge_px[k+1]) + 10'd2) >> 2);
    end
  end

  // Index clamp for the selections below, whose unused branches can point
  // past the edge
  function automatic int unsigned clamp(input int k);
    if (k < 0) begin
      return 0;
    end
    if (k > int'(EDGE) - 1) begin
      return EDGE - 1;
    end
    return k;
  endfunction

  // ==========================================================================
  // DC value
  // ==========================================================================

  always_comb begin
    sum_top  = '0;
    sum_left = '0;
    for (int i = 0; i < int'(N); i++) begin
      sum_top  = sum_top + SUM_W'(top_i[i]);
      sum_left = sum_left + SUM_W'(left_i[i]);
    end
    if (avail_top_i && avail_left_i) begin
      dc = PIX_W'((sum_top + sum_left + SUM_W'(N)) >> (LOG2_N + 1));
    end else if (avail_left_i) begin
      dc = PIX_W'((sum_left + SUM_W'(N / 2)) >> LOG2_N);
    end else if (avail_top_i) begin
      dc = PIX_W'((sum_top + SUM_W'(N / 2)) >> LOG2_N);
    end else begin
      dc = 8'd128;
    end
  end

  // ==========================================================================
  // Sample selection per mode
  // ==========================================================================

  always_comb begin
    for (int y = 0; y < int'(N); y++) begin
      for (int x = 0; x < int'(N); x++) begin
        int z;
        z = 0;
        case (mode_i)
          4'd0: pred_o[y][x] = top_i[x];
          4'd1: pred_o[y][x] = left_i[y];
          4'd2: pred_o[y][x] = dc;
          4'd3: pred_o[y][x] = avg3[clamp(C+2+x+y)];
          4'd4: pred_o[y][x] = avg3[clamp(C+x-y)];
          4'd5: begin
            z = 2 * x - y;
            if (z >= 0 && z % 2 == 0) begin
              pred_o[y][x] = avg2[clamp(C+x-y/2)];
            end else if (z > 0) begin
              pred_o[y][x] = avg3[clamp(C+x-y/2)];
            end else if (z == -1) begin
              pred_o[y][x] = avg3[clamp(C)];
            end else begin
              pred_o[y][x] = avg3[clamp(C+1+2*x-y)];
            end
          end
          4'd6: begin
            z = 2 * y - x;
            if (z >= 0 && z % 2 == 0) begin
              pred_o[y][x] = avg2[clamp(C-1-y+x/2)];
            end else if (z > 0) begin
              pred_o[y][x] = avg3[clamp(C-y+x/2)];
            end else if (z == -1) begin
              pred_o[y][x] = avg3[clamp(C)];
            end else begin
              pred_o[y][x] = avg3[clamp(C-1+x-2*y)];
            end
          end
          4'd7: begin
            if (y % 2 == 0) begin
              pred_o[y][x] = avg2[clamp(C+1+x+y/2)];
            end else begin
              pred_o[y][x] = avg3[clamp(C+2+x+y/2)];
            end
          end
          default: begin
            z = x + 2 * y;
            if (z < 2 * int'(N) - 3 && z % 2 == 0) begin
              pred_o[y][x] = avg2[clamp(C-2-y-x/2)];
            end else if (z < 2 * int'(N) - 3) begin
              pred_o[y][x] = avg3[clamp(C-2-y-x/2)];
            end else if (z == 2 * int'(N) - 3) begin
              pred_o[y][x] = avg3[clamp(1)];
            end else begin
              pred_o[y][x] = edge_px[1];
            end
          end
        endcase
      end
    end
  end

endmodule
