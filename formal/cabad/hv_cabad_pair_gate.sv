// ============================================================================
// hv_cabad_pair_gate.sv : the two-bin datapath under proof
// ============================================================================

module hv_cabad_pair
  import hv_cabad_pkg::*;
(
  input  bin_op_e          op0_i,
  input  logic [8:0]       range_i,
  input  logic [8:0]       offset_i,
  input  logic [15:0]      bits_i,
  input  ctx_state_t       state0_i,
  input  bin_op_e    [1:0] op1_i,
  input  ctx_state_t [1:0] state1_i,
  input  logic       [1:0] same_i,

  output logic             bin0_o,
  output logic             bin1_o,
  output logic             second_o,
  output logic [8:0]       range_o,
  output logic [8:0]       offset_o,
  output logic [4:0]       used_o,
  output ctx_state_t       state0_o,
  output ctx_state_t       state1_o
);

  logic       bin0;
  logic       bin1;
  logic       second;
  logic [8:0] range;
  logic [8:0] offset;
  logic [4:0] used;
  ctx_state_t state0;
  ctx_state_t state1;

  hv_cabad_dual u_dual (
    .op0_i    (op0_i),
    .range_i  (range_i),
    .offset_i (offset_i),
    .bits_i   (bits_i),
    .state0_i (state0_i),
    .op1_i    (op1_i),
    .state1_i (state1_i),
    .same_i   (same_i),
    .bin0_o   (bin0),
    .bin1_o   (bin1),
    .second_o (second),
    .range_o  (range),
    .offset_o (offset),
    .used_o   (used),
    .state0_o (state0),
    .state1_o (state1)
  );

  logic legal_dut;

  hv_cabad_pair_domain u_legal_dut (
    .op0_i    (op0_i),
    .range_i  (range_i),
    .offset_i (offset_i),
    .op1_i    (op1_i),
    .same_i   (same_i),
    .legal_o  (legal_dut)
  );

  always_comb begin
    bin0_o   = legal_dut && bin0;
    bin1_o   = legal_dut && bin1;
    second_o = legal_dut && second;
    range_o  = legal_dut ? range : '0;
    offset_o = legal_dut ? offset : '0;
    used_o   = legal_dut ? used : '0;
    state0_o = legal_dut ? state0 : '0;
    state1_o = legal_dut ? state1 : '0;
  end

endmodule
