// ============================================================================
// hv_fifo_sva.sv : concurrent twins of the hv_fifo proof
// ============================================================================

module hv_fifo_sva #(
  parameter  type         T     = logic             [7:0],
  parameter  int unsigned DEPTH = 4,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             in_valid_i,
  input logic             in_ready_o,
  input T                 in_data_i,
  input logic             out_valid_o,
  input logic             out_ready_i,
  input T                 out_data_o,
  input logic [CNT_W-1:0] count_o
);

  // ==========================================================================
  // Queue model
  // ==========================================================================

  logic push;
  logic pop;
  T     words_q[$];
  int   used;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;
  assign used = words_q.size();

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q.delete();
    end else if (flush_i) begin
      words_q.delete();
    end else begin
      if (pop) begin
        void'(words_q.pop_front());
      end
      if (push) begin
        words_q.push_back(in_data_i);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No overflow and no stall
  a_full_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used == DEPTH) |-> !in_ready_o);
  a_room_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used < DEPTH) |-> in_ready_o);
  a_data_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used != 0) |-> out_valid_o);
  a_empty_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used == 0) |-> !out_valid_o);
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> (int'(count_o) == used));

  // Order, nothing lost or duplicated
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && used != 0) |-> (out_data_o == words_q[0]));

endmodule

bind hv_fifo hv_fifo_sva #(
  .T    (T),
  .DEPTH(DEPTH)
) u_fifo_sva (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .flush_i    (flush_i),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o),
  .count_o    (count_o)
);
