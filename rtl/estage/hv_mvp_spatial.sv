// ============================================================================
// hv_mvp_spatial.sv : spatial direct references and vectors
// ============================================================================

module hv_mvp_spatial
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
  // Reference indices of A, B and C per list, and their MinPositive
  input  logic [1:0][5:0] ref_a_i,
  input  logic [1:0][5:0] ref_b_i,
  input  logic [1:0][5:0] ref_c_i,
  output logic [1:0][5:0] ref_o,

  // Indices and predictors taken for the macroblock
  input logic [1:0][5:0] ref_i,
  input mv_t  [1:0]      mvp_i,
  input logic            zero_i,

  // Co-located macroblock
  /* verilator lint_off UNUSEDSIGNAL */
  input col_mb_t col_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic    col_long_i,
  input logic    inference_i,

  output mv_t  [1:0][15:0]               mv_o,
  output logic [1:0][ 3:0]               pred_o,
  output logic [1:0][ 3:0][REFIDX_W-1:0] ref_idx_o
);

  function automatic logic [5:0] min_positive(input logic [5:0] a, input logic [5:0] b);
    if (!a[5] && !b[5]) begin
      return (a < b) ? a : b;
    end
    return ($signed(a) > $signed(b)) ? a : b;
  endfunction

  function automatic logic unit_length(input logic signed [MV_W-1:0] value);
    return value >= -MV_W'(1) && value <= MV_W'(1);
  endfunction

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      ref_o[l] = min_positive(ref_a_i[l], min_positive(ref_b_i[l], ref_c_i[l]));
    end
  end

  // colZeroFlag only with a short-term RefPicList1[0]
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      logic [3:0] source;
      logic       col_zero;
      source = inference_i ? corner_blk(2'(b >> 2)) : 4'(b);
      col_zero = !col_long_i && !col_i.entry[b >> 2].intra && col_i.entry[b >> 2].ref_idx == '0
              && unit_length(col_i.mv[source].x) && unit_length(col_i.mv[source].y);
      for (int l = 0; l < 2; l++) begin
        if (ref_i[l][5] || zero_i || (ref_i[l] == '0 && col_zero)) begin
          mv_o[l][b] = '0;
        end else begin
          mv_o[l][b] = mvp_i[l];
        end
      end
    end
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < 4; k++) begin
        pred_o[l][k]    = !ref_i[l][5];
        ref_idx_o[l][k] = REFIDX_W'(ref_i[l]);
      end
    end
  end

endmodule
