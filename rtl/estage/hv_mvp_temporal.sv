// ============================================================================
// hv_mvp_temporal.sv : temporal direct vectors and list 0 indices
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_temporal
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                  start_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input col_mb_t               col_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input ref_list_t             list0_i,
  input logic      [POC_W-1:0] col_poc_i,
  input logic      [POC_W-1:0] cur_poc_i,
  input logic                  inference_i,

  output logic                     done_o,
  output mv_t  [1:0][        15:0] mv_o,
  output logic [3:0][REFIDX_W-1:0] ref0_o
);

  localparam int unsigned MUL_W = DSF_W + MV_W;

  typedef struct packed {
    logic [3:0]          blk;
    logic [REFIDX_W-1:0] ref0;
    logic                long_term;
    mv_t                 mv_col;
  } item_t;

  function automatic logic signed [MV_W-1:0] scale_mv(input logic signed [MUL_W-1:0] product);
    logic signed [MUL_W-1:0] value;
    value = (product + MUL_W'(128)) >>> 8;
    if (value < -MUL_W'(32768)) begin
      return -MV_W'(32768);
    end else if (value > MUL_W'(32767)) begin
      return MV_W'(32767);
    end
    return MV_W'(value);
  endfunction

  // ==========================================================================
  // Issue: one 4x4 block a cycle, co-located block and MapColToList0
  // ==========================================================================

  logic             running_q;
  logic       [4:0] issue_q;
  logic       [4:0] written_q;
  logic             t1_valid_q;
  item_t            t1_q;
  item_t            issue;
  /* verilator lint_off UNUSEDSIGNAL */
  col_entry_t       entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [3:0] source;

  always_comb begin
    source    = inference_i ? corner_blk(issue_q[3:2]) : issue_q[3:0];
    entry     = col_i.entry[issue_q[3:2]];
    issue     = '0;
    issue.blk = issue_q[3:0];
    if (!entry.intra) begin
      issue.mv_col = col_i.mv[source];
      for (int i = NUM_REFS - 1; i >= 0; i--) begin
        if (list0_i[i].valid && list0_i[i].slot == SLOT_W'(entry.slot)) begin
          issue.ref0 = REFIDX_W'(i);
        end
      end
    end
  end

  // ==========================================================================
  // DistScaleFactor of the list 0 picture and the co-located picture
  // ==========================================================================

  logic                    scale_valid;
  logic signed [DSF_W-1:0] dsf;
  logic                    td_zero;
  item_t                   scale_tag;
  item_t                   t1_item;

  always_comb begin
    t1_item           = t1_q;
    t1_item.long_term = list0_i[t1_q.ref0].long_term;
  end

  hv_mvp_scale #(
    .TAG_W($bits(item_t))
  ) u_scale (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (t1_valid_q),
    .cur_poc_i(cur_poc_i),
    .poc0_i   (list0_i[t1_q.ref0].poc),
    .poc1_i   (col_poc_i),
    .tag_i    (t1_item),
    .valid_o  (scale_valid),
    .dsf_o    (dsf),
    .td_zero_o(td_zero),
    .tag_o    (scale_tag)
  );

  // ==========================================================================
  // Vectors: mvL0 = (DistScaleFactor * mvCol + 128) >> 8, mvL1 = mvL0 - mvCol
  // ==========================================================================

  logic                    t6_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                   t6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    t6_copy_q;
  logic signed [MUL_W-1:0] t6_x_q;
  logic signed [MUL_W-1:0] t6_y_q;
  mv_t                     mv0;
  mv_t                     mv1;

  always_comb begin
    mv0 = t6_q.mv_col;
    mv1 = '0;
    if (!t6_copy_q) begin
      mv0.x = scale_mv(t6_x_q);
      mv0.y = scale_mv(t6_y_q);
      mv1.x = mv0.x - t6_q.mv_col.x;
      mv1.y = mv0.y - t6_q.mv_col.y;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      issue_q    <= '0;
      written_q  <= '0;
      t1_valid_q <= 1'b0;
      t6_valid_q <= 1'b0;
      done_o     <= 1'b0;
    end else begin
      done_o     <= 1'b0;
      t1_valid_q <= running_q && issue_q[4] == 1'b0;
      t6_valid_q <= scale_valid;
      if (start_i) begin
        running_q <= 1'b1;
        issue_q   <= '0;
        written_q <= '0;
      end else if (running_q) begin
        if (!issue_q[4]) begin
          issue_q <= issue_q + 1'b1;
        end
        if (t6_valid_q) begin
          written_q <= written_q + 1'b1;
          if (written_q == 5'd15) begin
            running_q <= 1'b0;
            done_o    <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    t1_q      <= issue;
    t6_q      <= scale_tag;
    t6_copy_q <= scale_tag.long_term || td_zero;
    t6_x_q    <= MUL_W'(dsf) * MUL_W'(scale_tag.mv_col.x);
    t6_y_q    <= MUL_W'(dsf) * MUL_W'(scale_tag.mv_col.y);
    if (t6_valid_q) begin
      mv_o[0][t6_q.blk]     <= mv0;
      mv_o[1][t6_q.blk]     <= mv1;
      ref0_o[t6_q.blk[3:2]] <= t6_q.ref0;
    end
  end

  `HV_ASSERT(a_no_restart, !(start_i && running_q))

endmodule
