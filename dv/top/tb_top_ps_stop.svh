// ============================================================================
// tb_top_ps_stop.svh : budget stops in parameter-set stores
// ============================================================================

  // ==========================================================================
  // Jobs of parameter sets alone behind picture jobs
  // ==========================================================================

  int ps_stop_pic_of_au[int];
  int ps_stop_au      [int];
  bit ps_stop_alone   [int];
  int ps_stop_count   = 0;

  // Bytes of an access unit ahead of its first slice NAL unit
  function automatic int unsigned ps_stop_prefix(hv_stream stream, int au);
    int unsigned first;
    int unsigned stop;
    first = stream.au_offset[au];
    stop  = first + stream.au_length[au];
    for (int unsigned i = first; i + 3 < stop; i++) begin
      if (stream.data[i] == 0 && stream.data[i+1] == 0 && stream.data[i+2] == 1 &&
          ((stream.data[i+3] & 8'h1F) == 1 || (stream.data[i+3] & 8'h1F) == 5)) begin
        return ((i > first && stream.data[i-1] == 0) ? i - 1 : i) - first;
      end
    end
    return 0;
  endfunction

  task automatic ps_stop_job_record(hv_stream_run run, rec_words_t words, int job,
                                    longint unsigned budget);
    longint unsigned charged;
    int              au;
    int              status;
    logic     [15:0] errors;
    job_status_e     named;
    string           label;
    au      = ps_stop_au[job];
    charged = charged_of(words);
    status  = int'(words[0][11:8]);
    named   = job_status_e'(words[0][11:8]);
    errors  = words[0][31:16];
    label   = $sformatf("context %0d %s job %0d (%s of unit %0d)", run.ctx, run.stream.name, job,
                        ps_stop_alone[job] ? "parameter sets" : "picture", au);
    tb_check(words[1] == run.job_tag(job), $sformatf("%s: record tag %08h, expected %08h", label,
                                                     words[1], run.job_tag(job)));

    if (status == JOB_TIMEOUT) begin
      ps_stop_count++;
      $display("MEASURE parameter-set stop: %s budget %0d, %0d charged (%0d past), errors %04h",
               label, budget, charged, longint'(charged) - longint'(budget), errors);
      tb_check(ps_stop_alone[job] && errors == 16'(1 << ERR_TIMEOUT) && words[2] == 0,
               $sformatf("%s: timeout with errors %04h, %0d decoded", label, errors, words[2]));
      tb_check_named(charged >= budget && charged <= budget + STOP_SLACK, "budget_bound",
                     $sformatf("%s: timed out after %0d charged cycles, budget %0d, bound %0d",
                               label, charged, budget, budget + STOP_SLACK));
    end else if (ps_stop_alone[job]) begin
      $display("MEASURE parameter-set stop: %s budget %0d, ended after %0d charged", label, budget,
               charged);
      tb_check(status == 0 && errors == 0 && words[2] == 0 && words[3] == 0, $sformatf(
               "%s: status %0d, errors %04h, %0d decoded, %0d concealed, expected an empty job",
               label, status, errors, words[2], words[3]));
      tb_check(charged <= budget, $sformatf("%s: %0d charged cycles over a budget of %0d", label,
                                            charged, budget));
    end else begin
      tb_check(named.name() == run.stream.job_status[au] &&
               errors == 16'(run.stream.job_errors[au]) &&
               words[2] == run.stream.job_decoded[au] &&
               words[3] == run.stream.job_concealed[au], $sformatf(
               "%s: status %0d, errors %04h, %0d decoded, %0d concealed, model %s, %04h, %0d, %0d",
               label, status, errors, words[2], words[3], run.stream.job_status[au],
               16'(run.stream.job_errors[au]), run.stream.job_decoded[au],
               run.stream.job_concealed[au]));
    end
  endtask

  task automatic ps_stop_output_record(hv_stream_run run, rec_words_t words);
    int    owner;
    int    slot;
    int    pic;
    int    errors;
    string label;
    owner = int'(words[4][15:0]);
    slot  = int'(words[0][12:8]);
    label = $sformatf("context %0d %s picture of job %0d (slot %0d)", run.ctx, run.stream.name,
                      owner, slot);
    if (!ps_stop_au.exists(owner) || ps_stop_alone[owner] ||
        !ps_stop_pic_of_au.exists(ps_stop_au[owner])) begin
      tb_fail($sformatf("%s: output record tag %08h names no picture job", label, words[4]));
    end else begin
      pic = ps_stop_pic_of_au[ps_stop_au[owner]];
      tb_check(!words[0][16] && words[1] == 32'(run.stream.pic_poc[pic]), $sformatf(
               "%s: damaged %0d, POC %0d, model POC %0d", label, words[0][16], $signed(words[1]),
               run.stream.pic_poc[pic]));
      errors = run.compare_picture(run.stream.pic_frame[pic], slot, owner, label);
      tb_check(errors == 0, $sformatf("%s: %0d samples differ from the model", label, errors));
    end
    run.drv.write_reg(CREG_SLOT_REL, 32'(slot));
  endtask

  // A picture job and a job of the next unit's parameter sets, posted
  // together, and their records. Returns whether the second job stopped.
  task automatic ps_stop_pair(hv_stream_run run, int pair, int au, longint unsigned budget,
                              bit eos, inout int job, output bit stopped);
    longint unsigned job_budget[2];
    int              ended;
    int              polls;
    int              first;
    int              stops_before;
    first         = job;
    stops_before  = ps_stop_count;
    stopped       = 0;
    job_budget[0] = NO_BUDGET;
    job_budget[1] = budget;
    for (int k = 0; k < 2; k++) begin
      job_desc_t desc;
      int        unit;
      unit               = (k == 0) ? au : (au + 1) % run.stream.au_offset.size();
      ps_stop_au[job]    = unit;
      ps_stop_alone[job] = (k == 1);
      desc               = '0;
      desc.addr          = AXI_ADDR_W'(run.drv.win_base[WIN_BITSTREAM] +
                                       run.stream.au_offset[unit]);
      desc.length        = (k == 0) ? run.stream.au_length[unit] :
                                      ps_stop_prefix(run.stream, unit);
      desc.budget        = 32'(job_budget[k]);
      desc.tag           = run.job_tag(job);
      desc.eos           = (k == 1) && eos;
      desc.nv12_en       = 1'b1;
      desc.nv12_addr     = AXI_ADDR_W'(run.nv12_addr(job));
      desc.nv12_stride   = 16'(run.nv12_stride);
      run.drv.write_desc(desc);
      job++;
    end
    run.drv.write_reg(CREG_DESC_PI, 32'(run.drv.desc_pi));

    ended = 0;
    polls = 0;
    while (ended < 2) begin
      int unsigned count;
      repeat (100) @(posedge clk);
      run.drv.collect(count);
      while (run.drv.records.size() != 0 && ended < 2) begin
        rec_words_t words;
        words = run.drv.records.pop_front();
        if (words[0][7:0] == REC_TYPE_OUTPUT) begin
          ps_stop_output_record(run, words);
        end else begin
          tb_check(words[0][7:0] == REC_TYPE_JOB, $sformatf("context %0d: record type %02h",
                                                            run.ctx, words[0][7:0]));
          ps_stop_job_record(run, words, first + ended, job_budget[ended]);
          ended++;
        end
      end
      polls++;
      if (polls > 3000) begin
        tb_fail($sformatf("context %0d pair %0d: %0d of 2 job records in 300,000 cycles",
                          run.ctx, pair, ended));
        return;
      end
    end
    stopped = (ps_stop_count != stops_before);
  endtask

  // Each picture job is posted with a job of the next unit's parameter sets
  // behind it, whose budget sweeps +from to +to charged cycles in +step.
  // Write responses of +write_low to +write_high cycles keep the write path
  // full of the picture's writes when the parameter sets are stored. With
  // +unit every picture job decodes that unit, which must be an IDR picture.
  // With +fresh every pair runs in a context of its own, enabled for it,
  // and ends the stream.
  task automatic test_ps_stop();
    hv_stream_run    run;
    string           name;
    int              ctx;
    int unsigned     from_budget;
    int unsigned     to_budget;
    int unsigned     step;
    int unsigned     write_low;
    int unsigned     write_high;
    int              fixed_unit;
    bit              fresh;
    int              au;
    int              job;
    bit              stopped;
    longint unsigned budgets [$];

    if (!$value$plusargs("stream=%s", name)) name = "stop/psets_5x3";
    if (!$value$plusargs("ctx=%d", ctx)) ctx = 5;
    if (!$value$plusargs("from=%d", from_budget)) from_budget = 20;
    if (!$value$plusargs("to=%d", to_budget)) to_budget = 600;
    if (!$value$plusargs("step=%d", step)) step = 40;
    if (!$value$plusargs("write_low=%d", write_low)) write_low = 600;
    if (!$value$plusargs("write_high=%d", write_high)) write_high = 1500;
    if (!$value$plusargs("unit=%d", fixed_unit)) fixed_unit = -1;
    fresh = $test$plusargs("fresh");
    hv_tb_pkg::fail_print_limit = hv_tb_pkg::fail_stop_limit;

    // Reads of 140 to 160 cycles, slow write responses
    u_dram.latency_low   = 140;
    u_dram.latency_span  = 20;
    u_dram.tail_permille = 0;
    u_dram.write_low     = write_low;
    u_dram.write_high    = write_high;

    for (longint unsigned budget = from_budget + $urandom_range(step - 1); budget <= to_budget;
         budget += step) begin
      budgets.push_back(budget);
    end
    if (fresh && budgets.size() > NUM_CTX) begin
      tb_fail($sformatf("parameter-set stop: %0d budgets for %0d contexts", budgets.size(),
                        NUM_CTX));
      return;
    end

    au  = (fixed_unit >= 0) ? fixed_unit : 0;
    job = 0;
    foreach (budgets[t]) begin
      if (fresh || t == 0) begin
        run = make_named(fresh ? (ctx + t) % NUM_CTX : ctx, name);
        if (run == null) return;
        foreach (run.stream.pic_job[pic]) ps_stop_pic_of_au[run.stream.pic_job[pic]] = pic;
        run.plan(model.map());
        run.output_size = longint'(2 * budgets.size() + 2) * run.nv12_bytes;
        run.setup(model.map());
        regs.write(REG_CTRL, 32'h1);
        job = 0;
      end
      ps_stop_pair(run, t, au, budgets[t], fresh || t == budgets.size() - 1, job, stopped);
      if (fresh) check_error_bits(run.ctx, stopped ? 32'(1 << ERR_TIMEOUT) : 32'd0,
                                  "parameter-set stop");

      // The IDR unit follows the last, so the picture jobs stay in order
      if (fixed_unit < 0 && !fresh) au = (au + 1) % run.stream.au_offset.size();
    end

    $display("MEASURE parameter-set stop: %s, %0d of %0d jobs of parameter sets stopped", name,
             ps_stop_count, budgets.size());
    tb_check_named(ps_stop_count != 0, "stop_place", $sformatf(
                   "parameter-set stop: none of %0d budgets stopped its job", budgets.size()));
    if (!fresh) check_error_bits(ctx, (ps_stop_count != 0) ? 32'(1 << ERR_TIMEOUT) : 32'd0,
                                 "parameter-set stop");
    check_contained("parameter-set stop");
  endtask

  task automatic run_ps_stop_test(string name, output bit found);
    found = 1;
    case (name)
      "ps_stop": test_ps_stop();
      default:   found = 0;
    endcase
  endtask
