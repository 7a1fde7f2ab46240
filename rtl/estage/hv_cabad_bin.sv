// ============================================================================
// hv_cabad_bin.sv : single-bin arithmetic decoding step
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_bin
  import hv_cabad_pkg::*;
(
  input bin_op_e          op_i,
  input logic       [8:0] range_i,
  input logic       [8:0] offset_i,
  input logic       [7:0] bits_i,
  input ctx_state_t       state_i,

  output logic             bin_o,
  output logic       [8:0] range_o,
  output logic       [8:0] offset_o,
  output logic       [3:0] used_o,
  output ctx_state_t       state_o
);

  logic [31:0] row;
  logic [ 7:0] rlps;
  logic [ 8:0] rmps;
  logic [ 8:0] rterm;
  logic        lps;
  logic [ 2:0] shift;
  logic [ 8:0] residue;
  logic [ 9:0] widened;
  logic        over;
  logic [ 8:0] lps_offset;

  assign row        = range_lps_row(state_i.pstate);
  assign rlps       = row[8*range_i[7:6]+:8];
  assign rmps       = range_i - {1'b0, rlps};
  assign lps        = (offset_i >= rmps);
  assign shift      = lps_shift(rlps[7:2]);
  assign residue    = offset_i - rmps;
  assign lps_offset = 9'(({residue, bits_i} << shift) >> 8);
  assign rterm      = range_i - 9'd2;
  assign widened    = {offset_i, bits_i[7]};
  assign over       = (widened >= {1'b0, range_i});

  always_comb begin
    bin_o    = 1'b0;
    range_o  = range_i;
    offset_o = offset_i;
    used_o   = '0;
    state_o  = state_i;

    unique case (op_i)
      // Context-coded bin
      OP_DEC: begin
        if (lps) begin
          bin_o          = !state_i.mps;
          range_o        = 9'({rlps, 1'b0} << (shift - 3'd1));
          offset_o       = lps_offset;
          used_o         = {1'b0, shift};
          state_o.pstate = trans_lps(state_i.pstate);
          state_o.mps    = (state_i.pstate == 6'd0) ? !state_i.mps : state_i.mps;
        end else begin
          bin_o          = state_i.mps;
          state_o.pstate = trans_mps(state_i.pstate);
          if (!rmps[8]) begin
            range_o  = {rmps[7:0], 1'b0};
            offset_o = {offset_i[7:0], bits_i[7]};
            used_o   = 4'd1;
          end else begin
            range_o = rmps;
          end
        end
      end

      // Bypass bin
      OP_BYP: begin
        bin_o    = over;
        offset_o = over ? 9'(widened - {1'b0, range_i}) : widened[8:0];
        used_o   = 4'd1;
      end

      // Terminate bin: no renormalization after a 1
      OP_TERM: begin
        if (offset_i >= rterm) begin
          bin_o   = 1'b1;
          range_o = rterm;
        end else if (!rterm[8]) begin
          range_o  = {rterm[7:0], 1'b0};
          offset_o = {offset_i[7:0], bits_i[7]};
          used_o   = 4'd1;
        end else begin
          range_o = rterm;
        end
      end

      default: begin
      end
    endcase
  end

endmodule
