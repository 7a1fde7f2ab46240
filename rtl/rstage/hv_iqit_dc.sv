// ============================================================================
// hv_iqit_dc.sv : luma and chroma DC transforms and scaling
// ============================================================================

`include "hv_assert.svh"

module hv_iqit_dc
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // DC levels as the coefficient rows are read
  input logic                      cap_valid_i,
  input logic        [        1:0] cap_plane_i,
  input logic        [        3:0] cap_blk_i,
  input logic                      cap_last_i,
  input logic                      cap_bank_i,
  input logic signed [LEVEL_W-1:0] cap_level_i,

  // Level scales and QP/6 of the macroblock in each bank
  input logic [1:0][2:0][LS_W-1:0] ls_i,
  input logic [1:0][2:0][     3:0] qdiv_i,

  // Scaled DC values and the bank they belong to
  output deq_t [15:0]      luma_o,
  output logic             luma_ok_o,
  output logic             luma_bank_o,
  output deq_t [ 1:0][3:0] chroma_o,
  output logic             chroma_ok_o,
  output logic             chroma_bank_o
);

  localparam int unsigned PROD_W = LEVEL_W + LS_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;

  logic  [15:0][LEVEL_W-1:0]              luma_in_q;
  logic  [ 1:0][        3:0][LEVEL_W-1:0] chroma_in_q;
  logic                                   dcl_go_q;
  logic                                   dcl_bank_q;
  logic                                   dcl_row_valid_q;
  deq_t  [ 3:0][        3:0]              dcl_t_q;
  logic                                   dcl_col_valid_q;
  deq_t  [ 3:0][        3:0]              dcl_f_q;
  logic  [ 2:0]                           dcl_scale_q;
  logic                                   dcl_prod_valid_q;
  logic  [ 1:0]                           dcl_prod_row_q;
  prod_t [ 3:0]                           dcl_prod_q;
  deq_t  [15:0]                           luma_q;
  logic                                   luma_ok_q;
  logic                                   luma_bank_q;
  logic                                   dcc_go_q;
  logic                                   dcc_bank_q;
  logic                                   dcc_had_valid_q;
  deq_t  [ 1:0][        3:0]              dcc_f_q;
  logic  [ 1:0]                           dcc_scale_q;
  logic                                   dcc_prod_valid_q;
  logic                                   dcc_prod_plane_q;
  prod_t [ 3:0]                           dcc_prod_q;
  deq_t  [ 1:0][        3:0]              chroma_q;
  logic                                   chroma_ok_q;
  logic                                   chroma_bank_q;

  // ==========================================================================
  // DC capture
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (cap_valid_i) begin
      if (cap_plane_i == 2'd0) begin
        luma_in_q[cap_blk_i] <= cap_level_i;
      end else begin
        chroma_in_q[cap_plane_i==2'd2][cap_blk_i[1:0]] <= cap_level_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcl_go_q   <= 1'b0;
      dcl_bank_q <= 1'b0;
      dcc_go_q   <= 1'b0;
      dcc_bank_q <= 1'b0;
    end else begin
      dcl_go_q <= cap_valid_i && cap_last_i && (cap_plane_i == 2'd0);
      dcc_go_q <= cap_valid_i && cap_last_i && (cap_plane_i != 2'd0);
      if (cap_valid_i && cap_last_i && (cap_plane_i == 2'd0)) begin
        dcl_bank_q <= cap_bank_i;
      end
      if (cap_valid_i && cap_last_i && (cap_plane_i != 2'd0)) begin
        dcc_bank_q <= cap_bank_i;
      end
    end
  end

  // ==========================================================================
  // Luma DC: Hadamard rows, columns, then one scaled row a cycle
  // ==========================================================================

  function automatic deq_t scale_luma_dc(input prod_t product, input logic [3:0] qdiv);
    if (qdiv >= 4'd6) begin
      return DEQ_W'(product <<< (qdiv - 4'd6));
    end
    return DEQ_W'((product + (prod_t'(1) <<< (4'd5 - qdiv))) >>> (4'd6 - qdiv));
  endfunction

  function automatic deq_t scale_chroma_dc(input prod_t product, input logic [3:0] qdiv);
    if (qdiv >= 4'd5) begin
      return DEQ_W'(product <<< (qdiv - 4'd5));
    end
    return DEQ_W'(product >>> (4'd5 - qdiv));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcl_row_valid_q  <= 1'b0;
      dcl_col_valid_q  <= 1'b0;
      dcl_scale_q      <= '0;
      dcl_prod_valid_q <= 1'b0;
      dcl_prod_row_q   <= '0;
      luma_ok_q        <= 1'b0;
      luma_bank_q      <= 1'b0;
    end else begin
      dcl_row_valid_q  <= dcl_go_q;
      dcl_col_valid_q  <= dcl_row_valid_q;
      dcl_prod_valid_q <= (dcl_scale_q != '0);
      if (dcl_go_q) begin
        luma_ok_q <= 1'b0;
      end
      if (dcl_col_valid_q) begin
        dcl_scale_q <= 3'd4;
      end else if (dcl_scale_q != '0) begin
        dcl_scale_q <= dcl_scale_q - 1'b1;
      end
      if (dcl_scale_q != '0) begin
        dcl_prod_row_q <= 2'(3'd4 - dcl_scale_q);
      end
      if (dcl_prod_valid_q && dcl_prod_row_q == 2'd3) begin
        luma_ok_q   <= 1'b1;
        luma_bank_q <= dcl_bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dcl_go_q) begin
      deq_t [3:0][3:0] c;
      for (int r = 0; r < 4; r++) begin
        for (int col = 0; col < 4; col++) begin
          c[r][col] = DEQ_W'($signed(luma_in_q[8*(r/2)+4*(col/2)+2*(r%2)+(col%2)]));
        end
      end
      for (int r = 0; r < 4; r++) begin
        dcl_t_q[r][0] <= c[r][0] + c[r][1] + c[r][2] + c[r][3];
        dcl_t_q[r][1] <= c[r][0] + c[r][1] - c[r][2] - c[r][3];
        dcl_t_q[r][2] <= c[r][0] - c[r][1] - c[r][2] + c[r][3];
        dcl_t_q[r][3] <= c[r][0] - c[r][1] + c[r][2] - c[r][3];
      end
    end
    if (dcl_row_valid_q) begin
      for (int col = 0; col < 4; col++) begin
        dcl_f_q[0][col] <= dcl_t_q[0][col] + dcl_t_q[1][col] + dcl_t_q[2][col] + dcl_t_q[3][col];
        dcl_f_q[1][col] <= dcl_t_q[0][col] + dcl_t_q[1][col] - dcl_t_q[2][col] - dcl_t_q[3][col];
        dcl_f_q[2][col] <= dcl_t_q[0][col] - dcl_t_q[1][col] - dcl_t_q[2][col] + dcl_t_q[3][col];
        dcl_f_q[3][col] <= dcl_t_q[0][col] - dcl_t_q[1][col] + dcl_t_q[2][col] - dcl_t_q[3][col];
      end
    end
    if (dcl_scale_q != '0) begin
      logic [1:0] r;
      r = 2'(3'd4 - dcl_scale_q);
      for (int col = 0; col < 4; col++) begin
        dcl_prod_q[col] <= PROD_W'(dcl_f_q[r][col]) * $signed({1'b0, ls_i[dcl_bank_q][0]});
      end
    end
    if (dcl_prod_valid_q) begin
      for (int col = 0; col < 4; col++) begin
        luma_q[8*int'(dcl_prod_row_q[1]) + 4*(col/2) + 2*int'(dcl_prod_row_q[0]) + (col%2)] <=
            scale_luma_dc(dcl_prod_q[col], qdiv_i[dcl_bank_q][0]);
      end
    end
  end

  // ==========================================================================
  // Chroma DC: 2x2 Hadamard of both planes, then one scaled plane a cycle
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcc_had_valid_q  <= 1'b0;
      dcc_scale_q      <= '0;
      dcc_prod_valid_q <= 1'b0;
      dcc_prod_plane_q <= 1'b0;
      chroma_ok_q      <= 1'b0;
      chroma_bank_q    <= 1'b0;
    end else begin
      dcc_had_valid_q  <= dcc_go_q;
      dcc_prod_valid_q <= (dcc_scale_q != '0);
      if (dcc_go_q) begin
        chroma_ok_q <= 1'b0;
      end
      if (dcc_had_valid_q) begin
        dcc_scale_q <= 2'd2;
      end else if (dcc_scale_q != '0) begin
        dcc_scale_q <= dcc_scale_q - 1'b1;
      end
      if (dcc_scale_q != '0) begin
        dcc_prod_plane_q <= (dcc_scale_q == 2'd1);
      end
      if (dcc_prod_valid_q && dcc_prod_plane_q) begin
        chroma_ok_q   <= 1'b1;
        chroma_bank_q <= dcc_bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dcc_go_q) begin
      for (int p = 0; p < 2; p++) begin
        deq_t [3:0] c;
        for (int i = 0; i < 4; i++) begin
          c[i] = DEQ_W'($signed(chroma_in_q[p][i]));
        end
        dcc_f_q[p][0] <= c[0] + c[1] + c[2] + c[3];
        dcc_f_q[p][1] <= c[0] - c[1] + c[2] - c[3];
        dcc_f_q[p][2] <= c[0] + c[1] - c[2] - c[3];
        dcc_f_q[p][3] <= c[0] - c[1] - c[2] + c[3];
      end
    end
    if (dcc_scale_q != '0) begin
      logic plane;
      plane = (dcc_scale_q == 2'd1);
      for (int i = 0; i < 4; i++) begin
        dcc_prod_q[i] <= PROD_W'(dcc_f_q[plane][i]) * $signed({1'b0, ls_i[dcc_bank_q][1+plane]});
      end
    end
    if (dcc_prod_valid_q) begin
      for (int i = 0; i < 4; i++) begin
        chroma_q[dcc_prod_plane_q][i] <=
          scale_chroma_dc(dcc_prod_q[i], qdiv_i[dcc_bank_q][1+dcc_prod_plane_q]);
      end
    end
  end

  assign luma_o        = luma_q;
  assign luma_ok_o     = luma_ok_q;
  assign luma_bank_o   = luma_bank_q;
  assign chroma_o      = chroma_q;
  assign chroma_ok_o   = chroma_ok_q;
  assign chroma_bank_o = chroma_bank_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_luma_go_idle,
             !dcl_go_q || (dcl_scale_q == '0 && !dcl_row_valid_q && !dcl_col_valid_q))
  `HV_ASSERT(a_chroma_go_idle, !dcc_go_q || (dcc_scale_q == '0 && !dcc_had_valid_q))

endmodule
