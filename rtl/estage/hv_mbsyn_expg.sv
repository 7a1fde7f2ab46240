// ============================================================================
// hv_mbsyn_expg.sv : Exp-Golomb and fixed-length code decoder
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_expg
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     [31:0] bits_i,
  input cv_code_e        code_i,
  input logic     [ 5:0] nbits_i,
  input logic     [ 5:0] te_max_i,

  output logic signed [31:0] value_o,
  output logic        [ 5:0] len_o,
  output logic               err_o
);

  logic [ 5:0] lz;
  logic [31:0] code_num;

  // Leading zeros
  always_comb begin
    lz = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (bits_i[i]) begin
        lz = 6'(31 - i);
      end
    end
  end

  // Only codes of 31 bits or fewer fit the view, which covers every macroblock element
  assign code_num = (lz > 6'd15) ? '0 : (bits_i >> (6'd31 - {lz[4:0], 1'b0})) - 32'd1;

  always_comb begin
    len_o   = {lz[4:0], 1'b1};
    value_o = $signed(code_num);
    err_o   = (lz > 6'd15);
    case (code_i)
      CV_SE: begin
        if (code_num[0]) begin
          value_o = $signed((code_num + 32'd1) >> 1);
        end else begin
          value_o = -$signed(code_num >> 1);
        end
      end
      CV_TE: begin
        if (te_max_i == 6'd1) begin
          value_o = {31'd0, !bits_i[31]};
          len_o   = 6'd1;
          err_o   = 1'b0;
        end
      end
      CV_BIT: begin
        value_o = {31'd0, bits_i[31]};
        len_o   = 6'd1;
        err_o   = 1'b0;
      end
      CV_MODE: begin
        value_o = bits_i[31] ? 32'sd8 : {29'd0, bits_i[30:28]};
        len_o   = bits_i[31] ? 6'd1 : 6'd4;
        err_o   = 1'b0;
      end
      CV_BITS: begin
        value_o = $signed(bits_i >> (6'd32 - nbits_i));
        len_o   = nbits_i;
        err_o   = 1'b0;
      end
      default: ;
    endcase
  end

  `HV_ASSERT(a_bits_range, code_i != CV_BITS || (nbits_i != '0 && nbits_i <= 6'd8))

endmodule
