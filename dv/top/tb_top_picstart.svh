// ============================================================================
// tb_top_picstart.svh : picture start cost with and without a switch
// ============================================================================

  // ==========================================================================
  // Grant to first macroblock monitor
  // ==========================================================================

  // A picture start runs from the grant of a new job to the job's first
  // macroblock record out of E. It counts as a switch when E last served
  // another context, so the picture manager and the front end load the
  // context's state. The first job of a context carries its parameter sets
  // and is kept apart.
  typedef enum int {
    PS_FIRST,
    PS_SAME,
    PS_SWITCH,
    PS_KINDS
  } picstart_kind_e;

  localparam string PICSTART_NAME[PS_KINDS] = '{"first job", "same context", "after a switch"};

  int              picstart_last_ctx = -1;
  bit              picstart_open    [NUM_CTX];
  picstart_kind_e  picstart_kind    [NUM_CTX];
  longint unsigned picstart_grant   [NUM_CTX];
  bit              picstart_started [NUM_CTX];
  longint unsigned picstart_sum     [PS_KINDS];
  longint unsigned picstart_max     [PS_KINDS];
  int unsigned     picstart_count   [PS_KINDS];

  always @(posedge clk) begin
    if (rst_n && powered) begin
      if (u_dut.u_estage.grant_valid_i && u_dut.u_estage.grant_ready_o) begin
        automatic int granted = int'(u_dut.u_estage.grant_i.ctx);
        if (u_dut.u_estage.grant_i.new_job) begin
          picstart_open[granted]  = 1;
          picstart_grant[granted] = top_cycle;
          if (!picstart_started[granted]) picstart_kind[granted] = PS_FIRST;
          else if (picstart_last_ctx == granted) picstart_kind[granted] = PS_SAME;
          else picstart_kind[granted] = PS_SWITCH;
          picstart_started[granted] = 1;
        end else begin
          // A resume before the first macroblock is not a picture start
          picstart_open[granted] = 0;
        end
        picstart_last_ctx = granted;
      end

      if (u_dut.u_estage.mb_valid_o && u_dut.u_estage.mb_ready_i &&
          u_dut.u_estage.mb_o.hdr.kind == REC_MB) begin
        automatic int             ctx = int'(u_dut.u_estage.mb_o.hdr.ctx);
        automatic picstart_kind_e kind = picstart_kind[ctx];
        automatic longint unsigned cost;
        if (picstart_open[ctx] && u_dut.u_estage.mb_o.hdr.first_in_pic) begin
          cost = top_cycle - picstart_grant[ctx];
          picstart_sum[kind] += cost;
          picstart_count[kind]++;
          if (cost > picstart_max[kind]) picstart_max[kind] = cost;
        end
        picstart_open[ctx] = 0;
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  // The bound is a quarter of the time that a picture of the conforming
  // set's smallest size (64x64, 16 macroblocks) has at the throughput target
  // of 300 cycles a macroblock, so that picture starts leave at least three
  // quarters of it to the macroblocks.
  localparam int unsigned PICSTART_MBS       = 16;
  localparam int unsigned PICSTART_TARGET    = 300;
  localparam int unsigned PICSTART_BOUND     = PICSTART_MBS * PICSTART_TARGET / 4;

  function automatic void picstart_report(string label, picstart_kind_e need);
    for (int k = 0; k < PS_KINDS; k++) begin
      if (picstart_count[k] == 0) continue;
      $display("MEASURE picture start %s, %s: %0d pictures, mean %0d, worst %0d cycles from grant to first macroblock out of E (bound %0d)",
               label, PICSTART_NAME[k], picstart_count[k], picstart_sum[k] / picstart_count[k],
               picstart_max[k], PICSTART_BOUND);
      if (k != PS_FIRST) begin
        tb_check(picstart_max[k] <= PICSTART_BOUND, $sformatf(
                 "%s: picture start %s took %0d cycles, bound %0d", label, PICSTART_NAME[k],
                 picstart_max[k], PICSTART_BOUND));
      end
    end
    tb_check(picstart_count[need] != 0, $sformatf("%s: no picture start %s was seen", label,
                                                  PICSTART_NAME[need]));
  endfunction

  // One stream alone: every job after the first starts without a switch
  task automatic test_picstart_alone();
    string        name;
    hv_stream_run run;
    if (!$value$plusargs("stream=%s", name)) name = "cavlc_p";
    run = make_named(0, name);
    if (run == null) return;
    run.setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run.run();
    run.report();
    picstart_report(name, PS_SAME);
  endtask

  // Two streams with a small quantum, so that each job of one context
  // follows a job of the other
  task automatic test_picstart_switch();
    hv_stream_run runs [$];
    string        names [2] = '{"cavlc_p", "cabac_p"};
    int           ctx   [2] = '{5, 22};
    void'($value$plusargs("s0=%s", names[0]));
    void'($value$plusargs("s1=%s", names[1]));
    regs.write(REG_QUANTUM, 32'd64);
    for (int i = 0; i < 2; i++) begin
      hv_stream_run run;
      run = make_named(ctx[i], names[i]);
      if (run == null) return;
      runs.push_back(run);
    end
    foreach (runs[i]) runs[i].setup(model.map());
    regs.write(REG_CTRL, 32'h1);
    run_together(runs);
    report_all(runs);
    picstart_report({names[0], " and ", names[1]}, PS_SWITCH);
  endtask

  task automatic run_picstart_test(string name, output bit found);
    found = 1;
    case (name)
      "picstart_alone":  test_picstart_alone();
      "picstart_switch": test_picstart_switch();
      default:           found = 0;
    endcase
  endtask
