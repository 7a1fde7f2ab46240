// ============================================================================
// hv_picmgr_list.sv : reference list storage and modification
// ============================================================================

`include "hv_assert.svh"

module hv_picmgr_list
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Initial list, in order
  input  logic             clear_i,
  input  logic             append_i,
  input  logic [ENT_W-1:0] append_ent_i,
  output logic [      5:0] len_o,

  // End of initialization: optional swap of the first two, then truncation
  input logic        finish_i,
  input logic        swap_i,
  input logic [ 5:0] count_i,
  input logic [15:0] frame_num_i,
  input logic [16:0] max_frame_num_i,

  // Modification command of this list
  input  logic        mod_i,
  input  logic [ 2:0] mod_op_i,
  input  logic [16:0] mod_arg_i,
  output logic        mod_err_o,
  output logic        mod_busy_o,

  // Table view
  input logic        [DPB_MAX-1:0] is_short_i,
  input logic        [DPB_MAX-1:0] is_long_i,
  input logic signed [       16:0] pic_num_i [DPB_MAX],
  input logic        [        3:0] long_idx_i[DPB_MAX],

  // Read port for emission
  input  logic [      4:0] rd_idx_i,
  output logic             rd_valid_o,
  output logic [ENT_W-1:0] rd_ent_o
);

  localparam int unsigned LIST_MAX = 32;

  logic        [   ENT_W-1:0] list_q      [LIST_MAX];
  logic        [LIST_MAX-1:0] valid_q;
  logic        [         5:0] len_q;
  logic        [         5:0] mod_idx_q;
  logic        [        16:0] pred_q;

  // Command register, then target register
  logic                       cmd_valid_q;
  logic        [         2:0] cmd_op_q;
  logic        [        16:0] cmd_arg_q;
  logic                       put_valid_q;
  logic        [         4:0] put_idx_q;
  logic        [   ENT_W-1:0] put_ent_q;

  logic        [        16:0] no_wrap;
  logic signed [        16:0] target_num;
  logic                       found;
  logic        [   ENT_W-1:0] target;
  logic                       mod_ok;
  logic                       dup_found;
  logic        [         5:0] dup;

  // ==========================================================================
  // Target of a modification (clause 8.2.4.3)
  // ==========================================================================

  always_comb begin
    logic [16:0] delta;
    delta   = cmd_arg_q + 17'd1;
    no_wrap = pred_q;
    if (cmd_op_q == 3'd0) begin
      no_wrap = (pred_q < delta) ? pred_q - delta + max_frame_num_i : pred_q - delta;
    end else if (cmd_op_q == 3'd1) begin
      no_wrap = (pred_q + delta >= max_frame_num_i) ? pred_q + delta - max_frame_num_i
                                                    : pred_q + delta;
    end
    target_num = (no_wrap > {1'b0, frame_num_i}) ? $signed(no_wrap) - $signed(max_frame_num_i) :
      $signed(no_wrap);
    found = 1'b0;
    target = '0;
    for (int e = DPB_MAX - 1; e >= 0; e--) begin
      if (cmd_op_q == 3'd2) begin
        if (is_long_i[e] && {13'b0, long_idx_i[e]} == cmd_arg_q) begin
          found  = 1'b1;
          target = ENT_W'(e);
        end
      end else if (is_short_i[e] && pic_num_i[e] == target_num) begin
        found  = 1'b1;
        target = ENT_W'(e);
      end
    end
  end

  assign mod_ok = found && (mod_idx_q < count_i);

  // Earlier copy of the target at or after the insertion point
  always_comb begin
    dup_found = 1'b0;
    dup       = '0;
    for (int i = LIST_MAX - 1; i >= 0; i--) begin
      if (5'(i) >= put_idx_q && valid_q[i] && list_q[i] == put_ent_q) begin
        dup_found = 1'b1;
        dup       = 6'(i);
      end
    end
  end

  // ==========================================================================
  // Command pipeline
  // ==========================================================================

  // The command is registered on entry, so that the FIFO output reaches no
  // list register. The prediction and the insertion index move in the
  // target stage, so back-to-back commands see each other's effect.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_op_q    <= '0;
      cmd_arg_q   <= '0;
      put_valid_q <= 1'b0;
      put_idx_q   <= '0;
      put_ent_q   <= '0;
      mod_err_o   <= 1'b0;
    end else begin
      cmd_valid_q <= mod_i;
      if (mod_i) begin
        cmd_op_q  <= mod_op_i;
        cmd_arg_q <= mod_arg_i;
      end
      put_valid_q <= cmd_valid_q && mod_ok;
      put_idx_q   <= mod_idx_q[4:0];
      put_ent_q   <= target;
      mod_err_o   <= cmd_valid_q && !mod_ok;
    end
  end

  assign mod_busy_o = cmd_valid_q || put_valid_q;

  // ==========================================================================
  // List
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      len_q     <= '0;
      mod_idx_q <= '0;
      pred_q    <= '0;
      for (int i = 0; i < LIST_MAX; i++) begin
        list_q[i] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
      len_q   <= '0;
    end else if (append_i) begin
      if (len_q != 6'(LIST_MAX)) begin
        list_q[len_q[4:0]]  <= append_ent_i;
        valid_q[len_q[4:0]] <= 1'b1;
        len_q               <= len_q + 6'd1;
      end
    end else if (finish_i) begin
      // A list 1 equal to list 0 has its first two entries swapped
      if (swap_i && len_q > 6'd1) begin
        list_q[0] <= list_q[1];
        list_q[1] <= list_q[0];
      end
      for (int i = 0; i < LIST_MAX; i++) begin
        if (6'(i) >= count_i) begin
          valid_q[i] <= 1'b0;
        end
      end
      mod_idx_q <= '0;
      pred_q    <= {1'b0, frame_num_i};
    end else begin
      if (cmd_valid_q && mod_ok) begin
        if (cmd_op_q != 3'd2) begin
          pred_q <= no_wrap;
        end
        mod_idx_q <= mod_idx_q + 6'd1;
      end
      if (put_valid_q) begin
        list_q[put_idx_q]  <= put_ent_q;
        valid_q[put_idx_q] <= 1'b1;
        for (int i = 1; i < LIST_MAX; i++) begin
          if (5'(i) > put_idx_q && (!dup_found || 6'(i) <= dup)) begin
            list_q[i]  <= list_q[i-1];
            valid_q[i] <= valid_q[i-1] && (6'(i) < count_i);
          end
        end
      end
    end
  end

  assign len_o      = len_q;
  assign rd_valid_o = valid_q[rd_idx_i];
  assign rd_ent_o   = list_q[rd_idx_i];

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_one_op, $onehot0({clear_i, append_i, finish_i, mod_i}))
  `HV_ASSERT(a_idle_ops, !mod_busy_o || !(clear_i || append_i || finish_i))
  `HV_ASSERT(a_len_range, len_q <= 6'(LIST_MAX))

endmodule
