// ============================================================================
// tb_fifo.sv : hv_fifo testbench against a queue model
// ============================================================================

`timescale 1ns / 1ps

module tb_fifo;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  int num_cycles = 100000;
  int push_pct   = 60;
  int pop_pct    = 60;
  int swap_every = 0;
  int flush_pct  = 0;
  int errors     = 0;
  int checked    = 0;

  // The RAM build is over the 4,096-bit threshold and the flop build under it
  localparam int unsigned WIDTH      = 128;
  localparam int unsigned RAM_DEPTH  = 48;
  localparam int unsigned FLOP_DEPTH = 6;
  localparam int unsigned BUILDS     = 2;

  typedef logic [WIDTH-1:0] word_t;

  // ==========================================================================
  // Designs
  // ==========================================================================

  logic  [BUILDS-1:0] in_valid;
  logic  [BUILDS-1:0] in_ready;
  word_t [BUILDS-1:0] in_data;
  logic  [BUILDS-1:0] out_valid;
  logic  [BUILDS-1:0] out_ready;
  word_t [BUILDS-1:0] out_data;
  logic  [BUILDS-1:0] flush;
  logic  [5:0]        ram_count;
  logic  [2:0]        flop_count;

  hv_fifo #(
    .T     (word_t),
    .DEPTH (RAM_DEPTH)
  ) u_ram_fifo (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .flush_i     (flush[0]),
    .in_valid_i  (in_valid[0]),
    .in_ready_o  (in_ready[0]),
    .in_data_i   (in_data[0]),
    .out_valid_o (out_valid[0]),
    .out_ready_i (out_ready[0]),
    .out_data_o  (out_data[0]),
    .count_o     (ram_count)
  );

  hv_fifo #(
    .T     (word_t),
    .DEPTH (FLOP_DEPTH)
  ) u_flop_fifo (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .flush_i     (flush[1]),
    .in_valid_i  (in_valid[1]),
    .in_ready_o  (in_ready[1]),
    .in_data_i   (in_data[1]),
    .out_valid_o (out_valid[1]),
    .out_ready_i (out_ready[1]),
    .out_data_o  (out_data[1]),
    .count_o     (flop_count)
  );

  // ==========================================================================
  // Queue model, cycle for cycle
  // ==========================================================================

  word_t model [BUILDS][$];
  int    depth [BUILDS];
  int    next_word [BUILDS];

  function automatic int count_of(input int b);
    return (b == 0) ? int'(ram_count) : int'(flop_count);
  endfunction

  task automatic check(input int b);
    bit want_valid;
    want_valid = model[b].size() != 0;
    checked++;
    if (out_valid[b] !== want_valid || in_ready[b] !== (model[b].size() < depth[b]) ||
        count_of(b) != model[b].size() || (want_valid && out_data[b] !== model[b][0])) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR build %0d at %0t: valid %b ready %b count %0d, model holds %0d",
                 b, $time, out_valid[b], in_ready[b], count_of(b), model[b].size());
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int cycle_push;
    int cycle_pop;
    void'($value$plusargs("cycles=%d", num_cycles));
    void'($value$plusargs("push_pct=%d", push_pct));
    void'($value$plusargs("pop_pct=%d", pop_pct));
    void'($value$plusargs("swap=%d", swap_every));
    void'($value$plusargs("flush_pct=%d", flush_pct));
    depth[0]  = RAM_DEPTH;
    depth[1]  = FLOP_DEPTH;
    in_valid  = '0;
    out_ready = '0;
    flush     = '0;
    in_data   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #0.5;

    cycle_push = push_pct;
    cycle_pop  = pop_pct;
    for (int cycle = 0; cycle < num_cycles; cycle++) begin
      // Rates swap between filling and draining phases
      if (swap_every > 0 && cycle % swap_every == 0 && cycle > 0) begin
        int held;
        held       = cycle_push;
        cycle_push = cycle_pop;
        cycle_pop  = held;
      end

      for (int b = 0; b < BUILDS; b++) begin
        in_valid[b]  = ($urandom_range(99) < cycle_push);
        out_ready[b] = ($urandom_range(99) < cycle_pop);
        flush[b]     = ($urandom_range(999) < 10 * flush_pct);
        in_data[b]   = {$urandom, $urandom, $urandom, 32'(next_word[b])};
      end

      #1;
      for (int b = 0; b < BUILDS; b++) begin
        check(b);
      end

      @(posedge clk);
      for (int b = 0; b < BUILDS; b++) begin
        bit pushed;
        bit popped;
        pushed = in_valid[b] && (model[b].size() < depth[b]);
        popped = out_ready[b] && (model[b].size() != 0);
        if (flush[b]) begin
          model[b].delete();
        end else begin
          if (popped) begin
            void'(model[b].pop_front());
          end
          if (pushed) begin
            model[b].push_back(in_data[b]);
            next_word[b]++;
          end
        end
      end

      // Inputs change away from the clock edge
      #0.5;
    end

    $display("fifo: %0d words through the RAM build, %0d through the flop build",
             next_word[0], next_word[1]);
    $display("RESULT: %0d passed, %0d failed", checked - errors, errors);
    $finish;
  end

endmodule
