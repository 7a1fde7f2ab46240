// ============================================================================
// hv_cabad_pair_gold.sv : two single-bin steps, the reference of the pair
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

  logic       first_bin;
  logic [8:0] first_range;
  logic [8:0] first_offset;
  logic [3:0] first_used;
  ctx_state_t first_state;

  hv_cabad_bin u_first (
    .op_i     (op0_i),
    .range_i  (range_i),
    .offset_i (offset_i),
    .bits_i   (bits_i[15:8]),
    .state_i  (state0_i),
    .bin_o    (first_bin),
    .range_o  (first_range),
    .offset_o (first_offset),
    .used_o   (first_used),
    .state_o  (first_state)
  );

  bin_op_e    op1;
  logic       same;
  logic       taken;
  logic [15:0] rest;
  ctx_state_t second_in;
  logic       second_bin;
  logic [8:0] second_range;
  logic [8:0] second_offset;
  logic [3:0] second_used;
  ctx_state_t second_state;

  assign op1       = op1_i[first_bin];
  assign same      = same_i[first_bin];
  assign taken     = (op1 == OP_DEC) || (op1 == OP_BYP);
  assign rest      = bits_i << first_used;
  assign second_in = same ? first_state : state1_i[first_bin];

  hv_cabad_bin u_second (
    .op_i     (op1),
    .range_i  (first_range),
    .offset_i (first_offset),
    .bits_i   (rest[15:8]),
    .state_i  (second_in),
    .bin_o    (second_bin),
    .range_o  (second_range),
    .offset_o (second_offset),
    .used_o   (second_used),
    .state_o  (second_state)
  );

  logic legal_ref;

  hv_cabad_pair_domain u_legal_ref (
    .op0_i    (op0_i),
    .range_i  (range_i),
    .offset_i (offset_i),
    .op1_i    (op1_i),
    .same_i   (same_i),
    .legal_o  (legal_ref)
  );

  // Outside the legal inputs both sides drive zeros
  always_comb begin
    bin0_o   = legal_ref && first_bin;
    bin1_o   = legal_ref && second_bin;
    second_o = legal_ref && taken;
    range_o  = !legal_ref ? '0 : taken ? second_range : first_range;
    offset_o = !legal_ref ? '0 : taken ? second_offset : first_offset;
    used_o   = !legal_ref ? '0 : {1'b0, first_used} + (taken ? {1'b0, second_used} : 5'd0);
    state1_o = !legal_ref ? '0 : second_state;
    state0_o = !legal_ref ? '0 : (taken && same && op1 == OP_DEC) ? second_state : first_state;
  end

endmodule
