// ============================================================================
// hv_cabad_dual.sv : two-bin branch-selection decoding datapath
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_dual
  import hv_cabad_pkg::*;
(
  input bin_op_e           op0_i,
  input logic       [ 8:0] range_i,
  input logic       [ 8:0] offset_i,
  input logic       [15:0] bits_i,
  input ctx_state_t        state0_i,

  // Second bin, one candidate for each value of the first
  input bin_op_e    [1:0] op1_i,
  input ctx_state_t [1:0] state1_i,
  input logic       [1:0] same_i,

  output logic             bin0_o,
  output logic             bin1_o,
  output logic             second_o,
  output logic       [8:0] range_o,
  output logic       [8:0] offset_o,
  output logic       [4:0] used_o,
  output ctx_state_t       state0_o,
  output ctx_state_t       state1_o
);

  // ==========================================================================
  // First bin: both outcomes
  // ==========================================================================

  logic [31:0] row0;
  logic [ 7:0] rlps0;
  logic [ 8:0] rmps0;
  logic        lps0;
  logic [ 2:0] shift0;
  logic [ 8:0] residue0;
  logic [ 8:0] lps_offset0;
  logic [ 9:0] widened0;
  logic        over0;

  assign row0        = range_lps_row(state0_i.pstate);
  assign rlps0       = row0[8*range_i[7:6]+:8];
  assign rmps0       = range_i - {1'b0, rlps0};
  assign lps0        = (offset_i >= rmps0);
  assign shift0      = lps_shift(rlps0[7:2]);
  assign residue0    = offset_i - rmps0;
  assign lps_offset0 = 9'(({residue0, bits_i[15:8]} << shift0) >> 8);
  assign widened0    = {offset_i, bits_i[15]};
  assign over0       = (widened0 >= {1'b0, range_i});

  // Path p holds the engine after a first bin of value p
  logic       [1:0][8:0] path_range;
  logic       [1:0][8:0] path_offset;
  logic       [1:0][2:0] path_used;
  ctx_state_t [1:0]      path_state;
  logic                  first;

  always_comb begin
    path_range  = {range_i, range_i};
    path_offset = {offset_i, offset_i};
    path_used   = '0;
    path_state  = {state0_i, state0_i};
    first       = 1'b0;

    if (op0_i == OP_BYP) begin
      first          = over0;
      path_offset[0] = widened0[8:0];
      path_offset[1] = 9'(widened0 - {1'b0, range_i});
      path_used      = {3'd1, 3'd1};
    end else begin
      first                           = lps0 ? !state0_i.mps : state0_i.mps;

      // Most probable symbol
      path_state[state0_i.mps].pstate = trans_mps(state0_i.pstate);
      if (!rmps0[8]) begin
        path_range[state0_i.mps]  = {rmps0[7:0], 1'b0};
        path_offset[state0_i.mps] = {offset_i[7:0], bits_i[15]};
        path_used[state0_i.mps]   = 3'd1;
      end else begin
        path_range[state0_i.mps] = rmps0;
      end

      // Least probable symbol
      path_state[!state0_i.mps].pstate = trans_lps(state0_i.pstate);
      path_state[!state0_i.mps].mps    = (state0_i.pstate == 6'd0) ? !state0_i.mps : state0_i.mps;
      path_range[!state0_i.mps]        = 9'({rlps0, 1'b0} << (shift0 - 3'd1));
      path_offset[!state0_i.mps]       = lps_offset0;
      path_used[!state0_i.mps]         = shift0;
    end
  end

  // ==========================================================================
  // Second bin on each path
  // ==========================================================================

  logic       [1:0]      branch_bin;
  logic       [1:0][8:0] branch_range;
  logic       [1:0][8:0] branch_offset;
  logic       [1:0][3:0] branch_used;
  ctx_state_t [1:0]      branch_state;

  for (genvar p = 0; p < 2; p++) begin : g_branch
    ctx_state_t        state;
    logic       [ 7:0] bits;
    logic       [31:0] row;
    logic       [ 7:0] rlps;
    logic       [ 8:0] rmps;
    logic              lps;
    logic       [ 2:0] shift;
    logic       [ 8:0] residue;
    logic       [ 8:0] lps_offset;
    logic       [ 9:0] widened;
    logic              over;

    assign state      = same_i[p] ? path_state[p] : state1_i[p];
    assign bits       = 8'(bits_i << path_used[p] >> 8);
    assign row        = range_lps_row(state.pstate);
    assign rlps       = row[8*path_range[p][7:6]+:8];
    assign rmps       = path_range[p] - {1'b0, rlps};
    assign lps        = (path_offset[p] >= rmps);
    assign shift      = lps_shift(rlps[7:2]);
    assign residue    = path_offset[p] - rmps;
    assign lps_offset = 9'(({residue, bits} << shift) >> 8);
    assign widened    = {path_offset[p], bits[7]};
    assign over       = (widened >= {1'b0, path_range[p]});

    always_comb begin
      branch_bin[p]    = 1'b0;
      branch_range[p]  = path_range[p];
      branch_offset[p] = path_offset[p];
      branch_used[p]   = {1'b0, path_used[p]};
      branch_state[p]  = state;

      if (op1_i[p] == OP_BYP) begin
        branch_bin[p]    = over;
        branch_offset[p] = over ? 9'(widened - {1'b0, path_range[p]}) : widened[8:0];
        branch_used[p]   = {1'b0, path_used[p]} + 4'd1;
      end else if (op1_i[p] == OP_DEC) begin
        if (lps) begin
          branch_bin[p]          = !state.mps;
          branch_range[p]        = 9'({rlps, 1'b0} << (shift - 3'd1));
          branch_offset[p]       = lps_offset;
          branch_used[p]         = {1'b0, path_used[p]} + {1'b0, shift};
          branch_state[p].pstate = trans_lps(state.pstate);
          branch_state[p].mps    = (state.pstate == 6'd0) ? !state.mps : state.mps;
        end else begin
          branch_bin[p]          = state.mps;
          branch_state[p].pstate = trans_mps(state.pstate);
          if (!rmps[8]) begin
            branch_range[p]  = {rmps[7:0], 1'b0};
            branch_offset[p] = {path_offset[p][7:0], bits[7]};
            branch_used[p]   = {1'b0, path_used[p]} + 4'd1;
          end else begin
            branch_range[p] = rmps;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Selection by the first bin
  // ==========================================================================

  logic taken;

  assign taken = (op1_i[first] == OP_DEC) || (op1_i[first] == OP_BYP);
  assign bin0_o = first;
  assign bin1_o = branch_bin[first];
  assign second_o = taken;
  assign range_o = taken ? branch_range[first] : path_range[first];
  assign offset_o = taken ? branch_offset[first] : path_offset[first];
  assign used_o = taken ? {1'b0, branch_used[first]} : {2'b0, path_used[first]};
  assign state1_o = branch_state[first];
  assign state0_o = (taken && same_i[first] && (op1_i[first] == OP_DEC))
                    ? branch_state[first] : path_state[first];

endmodule
