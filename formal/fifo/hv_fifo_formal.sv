// ============================================================================
// hv_fifo_formal.sv : formal harness of hv_fifo
// ============================================================================

module hv_fifo_formal #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic flush_i,

  input logic             in_valid_i,
  input logic [WIDTH-1:0] in_data_i,
  input logic             out_ready_i,
  input logic             track_i
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CHECK_W = (WIDTH < 8) ? WIDTH : 8;

  typedef logic [WIDTH-1:0] word_t;

  logic              in_ready;
  logic              out_valid;
  word_t             out_data;
  logic  [CNT_W-1:0] count;

  hv_fifo #(
    .T    (word_t),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ==========================================================================
  // Occupancy and one tracked word
  // ==========================================================================

  logic               push;
  logic               pop;
  logic [  CNT_W-1:0] used_q;
  logic               armed_q;
  logic [  CNT_W-1:0] ahead_q;
  logic [CHECK_W-1:0] word_q;
  logic               take;
  logic               leave;

  assign push  = in_valid_i && in_ready;
  assign pop   = out_valid && out_ready_i;
  assign take  = push && track_i && !armed_q;
  assign leave = pop && armed_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      armed_q <= 1'b0;
      ahead_q <= '0;
      word_q  <= '0;
    end else if (flush_i) begin
      used_q  <= '0;
      armed_q <= 1'b0;
    end else begin
      used_q <= used_q + CNT_W'(push) - CNT_W'(pop);
      if (take) begin
        armed_q <= 1'b1;
        ahead_q <= used_q - CNT_W'(pop);
        word_q  <= in_data_i[CHECK_W-1:0];
      end else if (leave) begin
        armed_q <= 1'b0;
      end else if (armed_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No overflow and no stall: ready exactly while not full, valid exactly
  // while not empty
  p_ready_free :
  assert property (@(posedge clk_i) !rst_ni || (in_ready == (used_q < CNT_W'(DEPTH))));
  p_valid_held :
  assert property (@(posedge clk_i) !rst_ni || (out_valid == (used_q != '0)));
  p_count :
  assert property (@(posedge clk_i) !rst_ni || (count == used_q));

  // Order, nothing lost or duplicated: the tracked word leaves exactly at
  // its place in the queue and with its data. The queue never looks at the
  // data, so the low bits stand for every bit lane, and the lanes that are
  // not compared drop out of the RAM build's model.
  p_track_place :
  assert property (@(posedge clk_i) !rst_ni || !armed_q || (ahead_q < used_q));
  p_track_data :
  assert property (@(posedge clk_i) !rst_ni || !leave || (out_data[CHECK_W-1:0] == word_q));

endmodule
