// ============================================================================
// tb_coefbuf.sv : hv_coefbuf testbench against a slot model
// ============================================================================

`timescale 1ns / 1ps

module tb_coefbuf;

  import hv_pkg::*;

  // ==========================================================================
  // Clock, reset and settings
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  int                                            num_cycles = 100000;
  int                                            errors = 0;
  int                                            checked = 0;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                                          wr_ready;
  logic                                          wr_valid;
  coef_wr_t                                      wr;
  logic                                          commit;
  logic                                          discard;
  logic                                          rd_avail;
  logic                                          rd_en;
  logic        [COEF_RD_ADDR_W-1:0]              rd_addr;
  logic signed [ COEF_RD_LANES-1:0][LEVEL_W-1:0] rd_data;
  logic                                          release_slot;

  hv_coefbuf u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .wr_ready_o(wr_ready),
    .wr_valid_i(wr_valid),
    .wr_i      (wr),
    .commit_i  (commit),
    .discard_i (discard),
    .rd_avail_o(rd_avail),
    .rd_en_i   (rd_en),
    .rd_addr_i (rd_addr),
    .rd_data_o (rd_data),
    .release_i (release_slot)
  );

  // ==========================================================================
  // Driving
  // ==========================================================================

  task automatic idle();
    wr_valid     = 1'b0;
    wr           = '0;
    commit       = 1'b0;
    discard      = 1'b0;
    rd_en        = 1'b0;
    rd_addr      = '0;
    release_slot = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #0.1;
    idle();
  endtask

  task automatic write(input int idx, input int level);
    wr_valid = 1'b1;
    wr.idx   = COEF_IDX_W'(idx);
    wr.level = LEVEL_W'(level);
    step();
  endtask

  // Reads one group of the head slot and checks one lane
  task automatic expect_lane(input int idx, input int level);
    rd_en   = 1'b1;
    rd_addr = COEF_RD_ADDR_W'(idx / COEF_RD_LANES);
    step();
    checked++;
    if (rd_data[idx%COEF_RD_LANES] !== LEVEL_W'(level)) begin
      errors++;
      $display("ERROR: coefficient %0d read %0d, expected %0d", idx, rd_data[idx%COEF_RD_LANES],
               level);
    end
  endtask

  // Fill every slot, the last ones empty, then discard while full: the
  // head slot must keep its coefficients
  task automatic discard_full();
    write(11, 8192);
    commit = 1'b1;
    step();
    for (int s = 1; s < COEF_SLOTS; s++) begin
      commit  = 1'b1;
      discard = 1'b1;
      step();
    end
    if (wr_ready) begin
      errors++;
      $display("ERROR: room with every slot committed");
    end
    discard = 1'b1;
    step();
    expect_lane(11, 8192);
    expect_lane(12, 0);
    for (int s = 0; s < COEF_SLOTS; s++) begin
      release_slot = 1'b1;
      step();
    end
  endtask

  // Random writes, commits, discards and reads against a slot model
  task automatic random_traffic();
    logic signed [LEVEL_W-1:0] model   [COEF_SLOTS][COEF_PER_MB];
    int                        wr_slot;
    int                        rd_slot;
    int                        used;
    for (int s = 0; s < COEF_SLOTS; s++) begin
      for (int i = 0; i < COEF_PER_MB; i++) begin
        model[s][i] = '0;
      end
    end
    wr_slot = 0;
    rd_slot = 0;
    used    = 0;
    for (int cycle = 0; cycle < num_cycles; cycle++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 40) begin
        int idx;
        idx      = $urandom_range(COEF_PER_MB - 1);
        wr_valid = 1'b1;
        wr.idx   = COEF_IDX_W'(idx);
        wr.level = LEVEL_W'($urandom);
        if (wr_ready) begin
          model[wr_slot][idx] = wr.level;
        end
      end else if (pick < 50 && used < COEF_SLOTS) begin
        commit  = 1'b1;
        wr_slot = (wr_slot + 1) % COEF_SLOTS;
        used++;
      end else if (pick < 53) begin
        discard = 1'b1;
        if (used < COEF_SLOTS) begin
          for (int i = 0; i < COEF_PER_MB; i++) begin
            model[wr_slot][i] = '0;
          end
        end
      end else if (pick < 80 && used != 0) begin
        int group;
        group   = $urandom_range(COEF_PER_MB / COEF_RD_LANES - 1);
        rd_en   = 1'b1;
        rd_addr = COEF_RD_ADDR_W'(group);
        step();
        for (int lane = 0; lane < COEF_RD_LANES; lane++) begin
          checked++;
          if (rd_data[lane] !== model[rd_slot][COEF_RD_LANES*group+lane]) begin
            errors++;
            if (errors <= 10) begin
              $display("ERROR: slot %0d coefficient %0d read %0d, expected %0d", rd_slot,
                       COEF_RD_LANES * group + lane, rd_data[lane],
                       model[rd_slot][COEF_RD_LANES*group+lane]);
            end
          end
        end
        continue;
      end else if (used != 0) begin
        release_slot = 1'b1;
        for (int i = 0; i < COEF_PER_MB; i++) begin
          model[rd_slot][i] = '0;
        end
        rd_slot = (rd_slot + 1) % COEF_SLOTS;
        used--;
      end
      step();
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    string test;
    void'($value$plusargs("cycles=%d", num_cycles));
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    idle();
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    step();

    case (test)
      "discard_full": discard_full();
      default:        random_traffic();
    endcase

    $display("RESULT: %0d passed, %0d failed", checked - errors, errors);
    $finish;
  end

endmodule
