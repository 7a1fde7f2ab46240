// ============================================================================
// tb_top_budget_bound.svh : stop bound of budgets run out mid-picture
// ============================================================================

  // ==========================================================================
  // Victim groups
  // ==========================================================================

  // Access units of a group: an IDR picture, two further pictures and the
  // picture under test, which no later picture of the group reads (a P
  // picture of two reference frames, or a non-reference B picture). With
  // +under the picture under test is an earlier one of the group.
  localparam int BOUND_GROUP = 4;

  typedef struct {
    int              job;
    longint unsigned budget;
    longint unsigned charged;
    int              decoded;
    int              status;
  } bound_stop_t;

  int          bound_au         [int];
  logic [15:0] bound_index      [int];
  bit          bound_stopped    [int];
  bit          bound_whole      [int];
  int          bound_decoded    [int];
  int          bound_outputs    [int];
  bit          bound_damaged    [int];
  bound_stop_t bound_stops      [$];
  int          bound_next_job   = 0;
  int          bound_pic_of_au  [int];
  logic [15:0] bound_errors_due = '0;
  int unsigned bound_error_gap  = 0;
  int          bound_under      = BOUND_GROUP - 1;

  function automatic longint bound_past(bound_stop_t stop);
    return longint'(stop.charged) - longint'(stop.budget);
  endfunction

  function automatic bit bound_seen(int decoded);
    foreach (bound_stops[i]) if (bound_stops[i].decoded == decoded) return 1;
    return 0;
  endfunction

  task automatic bound_job_record(hv_stream_run run, rec_words_t words, int job,
                                  longint unsigned budget);
    longint unsigned charged;
    int              au;
    int              status;
    logic     [15:0] errors;
    logic     [15:0] model_errors;
    job_status_e     named;
    string           label;
    au           = bound_au[job];
    charged      = charged_of(words);
    status       = int'(words[0][11:8]);
    named        = job_status_e'(words[0][11:8]);
    errors       = words[0][31:16];
    model_errors = 16'(run.stream.job_errors[au]);
    label        = $sformatf("context %0d %s job %0d (unit %0d)", run.ctx, run.stream.name, job, au);
    tb_check(words[1] == run.job_tag(job) && words[6][15:0] == bound_index[job] && words[7] == 0,
             $sformatf("%s: record tag %08h, index %0d, word 7 %08h", label, words[1],
                       words[6][15:0], words[7]));
    bound_errors_due |= errors;
    bound_stopped[job] = (status == JOB_TIMEOUT);
    bound_decoded[job] = int'(words[2]);
    bound_whole[job]   = (status == JOB_TIMEOUT) && words[2] == run.stream.job_decoded[au];

    if (status == JOB_TIMEOUT) begin
      bound_stop_t stop;
      stop.job     = job;
      stop.budget  = budget;
      stop.charged = charged;
      stop.decoded = int'(words[2]);
      stop.status  = status;
      bound_stops.push_back(stop);
      $display("MEASURE budget bound: %s budget %0d, %0d charged (%0d past), %0d decoded, %0d concealed, errors %04h",
               label, budget, charged, longint'(charged) - longint'(budget), words[2], words[3],
               errors);
      tb_check(errors[ERR_TIMEOUT] && (errors & ~16'h1880) == 0, $sformatf(
               "%s: timeout with errors %04h, expected bit 7", label, errors));

      // A stop in slice data leaves a picture, whose marking runs
      if (words[2] != 0 && model_errors[ERR_DPB_OVERFLOW]) begin
        bound_errors_due[ERR_DPB_OVERFLOW] = 1'b1;
        tb_check_named(errors[ERR_DPB_OVERFLOW], "stop_errors", $sformatf(
                       "%s: stopped after %0d decoded with errors %04h, its marking removes a reference (bit 11)",
                       label, words[2], errors));
      end else if (!model_errors[ERR_DPB_OVERFLOW]) begin
        tb_check(!errors[ERR_DPB_OVERFLOW], $sformatf(
                 "%s: timeout with errors %04h, the model removes no reference", label, errors));
      end
      tb_check_named(charged >= budget && charged <= budget + STOP_SLACK, "budget_bound",
                     $sformatf("%s: timed out after %0d charged cycles, budget %0d, bound %0d",
                               label, charged, budget, budget + STOP_SLACK));
    end else begin
      tb_check(named.name() == run.stream.job_status[au] &&
               errors == model_errors && words[2] == run.stream.job_decoded[au] &&
               words[3] == run.stream.job_concealed[au], $sformatf(
               "%s: status %0d, errors %04h, %0d decoded, %0d concealed, model %s, %04h, %0d, %0d",
               label, status, errors, words[2], words[3], run.stream.job_status[au], model_errors,
               run.stream.job_decoded[au], run.stream.job_concealed[au]));
      tb_check(charged <= budget, $sformatf("%s: %0d charged cycles over a budget of %0d", label,
                                            charged, budget));
    end
  endtask

  task automatic bound_output_record(hv_stream_run run, rec_words_t words);
    int    owner;
    int    slot;
    string label;
    owner = int'(words[4][15:0]);
    slot  = int'(words[0][12:8]);
    label = $sformatf("context %0d %s picture of job %0d (slot %0d)", run.ctx, run.stream.name,
                      owner, slot);
    if (words[4][31:16] != run.job_tag(0) >> 16 || !bound_stopped.exists(owner)) begin
      tb_fail($sformatf("%s: output record tag %08h names no ended job", label, words[4]));
      run.drv.write_reg(CREG_SLOT_REL, 32'(slot));
      return;
    end
    bound_outputs[owner] = bound_outputs.exists(owner) ? bound_outputs[owner] + 1 : 1;
    bound_damaged[owner] = words[0][16];

    if (!bound_stopped[owner]) begin
      int pic;
      int errors;
      int au;
      bit damaged;
      au      = bound_au[owner];
      pic     = bound_pic_of_au[au];
      damaged = (run.stream.job_errors[au] & 'h3F) != 0 || run.stream.job_concealed[au] != 0;
      tb_check(words[0][16] == damaged, $sformatf("%s: damaged flag %0d, model %0d", label,
                                                  words[0][16], damaged));
      tb_check(words[1] == 32'(run.stream.pic_poc[pic]), $sformatf(
               "%s: POC %0d, model %0d", label, $signed(words[1]), run.stream.pic_poc[pic]));
      errors = run.compare_picture(run.stream.pic_frame[pic], slot, owner, label);
      tb_check(errors == 0, $sformatf("%s: %0d samples differ from the model", label, errors));
    end else if (!words[0][16] && bound_pic_of_au.exists(bound_au[owner])) begin
      // A stopped job's picture output as clean must be the model's
      int pic;
      int errors;
      pic    = bound_pic_of_au[bound_au[owner]];
      errors = run.compare_picture(run.stream.pic_frame[pic], slot, owner, label);
      tb_check_named(errors == 0, "stop_pixels", $sformatf(
                     "%s: stopped after its last macroblock and output as clean, %0d samples differ from the model",
                     label, errors));
    end
    run.drv.write_reg(CREG_SLOT_REL, 32'(slot));
  endtask

  // One group posted at once, the budget on its last job. Returns the
  // charged cycles of that job, or 0 when a record did not come.
  task automatic bound_group(hv_stream_run run, int group, longint unsigned budget, bit last,
                             output longint unsigned charged);
    int              first;
    int              ended;
    int              polls;
    longint unsigned budgets[BOUND_GROUP];
    rec_words_t      held   [$];
    first   = bound_next_job;
    charged = 0;
    for (int i = 0; i < BOUND_GROUP; i++) begin
      job_desc_t desc;
      int        au;
      au                          = BOUND_GROUP * group + i;
      budgets[i]                  = (i == bound_under) ? budget : NO_BUDGET;
      bound_au[bound_next_job]    = au;
      bound_index[bound_next_job] = run.drv.desc_pi;
      desc                        = '0;
      desc.addr        = AXI_ADDR_W'(run.drv.win_base[WIN_BITSTREAM] + run.stream.au_offset[au]);
      desc.length      = run.stream.au_length[au];
      desc.budget      = 32'(budgets[i]);
      desc.tag         = run.job_tag(bound_next_job);
      desc.eos         = last && (i == BOUND_GROUP - 1);
      desc.nv12_en     = 1'b1;
      desc.nv12_addr   = AXI_ADDR_W'(run.nv12_addr(bound_next_job));
      desc.nv12_stride = 16'(run.nv12_stride);
      run.drv.write_desc(desc);
      bound_next_job++;
    end
    run.drv.write_reg(CREG_DESC_PI, 32'(run.drv.desc_pi));

    ended = 0;
    polls = 0;
    while (ended < BOUND_GROUP) begin
      int unsigned count;
      repeat (100) @(posedge clk);
      run.drv.collect(count);
      while (run.drv.records.size() != 0 && ended < BOUND_GROUP) begin
        rec_words_t words;
        words = run.drv.records.pop_front();
        if (words[0][7:0] == REC_TYPE_OUTPUT) begin
          held.push_back(words);
        end else begin
          tb_check(words[0][7:0] == REC_TYPE_JOB, $sformatf("context %0d: record type %02h",
                                                            run.ctx, words[0][7:0]));
          bound_job_record(run, words, first + ended, budgets[ended]);
          if (ended == bound_under) charged = charged_of(words);
          ended++;

          // A job's own picture can be output ahead of its job record
          while (held.size() != 0) bound_output_record(run, held.pop_front());
        end
      end
      polls++;
      if (polls > 3000) begin
        tb_fail($sformatf("context %0d group %0d: %0d of %0d job records in 300,000 cycles",
                          run.ctx, group, ended, BOUND_GROUP));
        return;
      end
    end

    // ERROR against the bits due from the group, then cleared
    if (bound_error_gap != 0) begin
      logic [31:0] value;
      repeat (bound_error_gap) @(posedge clk);
      run.drv.read_reg(CREG_ERROR, value);
      tb_check_named(value == 32'(bound_errors_due), "error_reg", $sformatf(
                     "context %0d group %0d: ERROR %08h %0d cycles after the last job record, expected %04h",
                     run.ctx, group, value, bound_error_gap, bound_errors_due));
      run.drv.write_reg(CREG_ERROR, value);
      bound_errors_due = '0;
    end
  endtask

  // Extra latency of the reads of the co-located motion area of every
  // frame slot, taken in 4 KB pieces so that each piece keeps its place
  // under the bank pattern of its slot
  task automatic bound_slow_colocated(hv_stream_run run, int unsigned delay);
    longint unsigned mbs;
    mbs = longint'(run.stream.width_mbs * run.stream.height_mbs);
    for (int slot = 0; slot < run.slot_count; slot++) begin
      longint unsigned first;
      longint unsigned stop;
      first = run.drv.win_base[WIN_FRAME] + longint'(slot) * run.slot_stride + 384 * mbs;
      stop  = first + 128 * mbs;
      while (first < stop) begin
        longint unsigned piece;
        piece = ((first | 64'hFFF) + 1 < stop) ? (first | 64'hFFF) + 1 - first : stop - first;
        u_dram.add_slow_reads(longint'(swizzle(AXI_ADDR_W'(first), SLOT_W'(slot), model.map())),
                              piece, delay);
        first += piece;
      end
    end
    tb_note($sformatf("budget bound: co-located reads of %0d slots %0d cycles late", run.slot_count,
                      delay));
  endtask

  // A job that ended by itself has one clean picture, and a stopped job
  // that decoded a macroblock keeps its picture, output as damaged unless
  // every macroblock was decoded. A stop after the last macroblock was
  // counted can still meet it inside the entropy stage, so that picture may
  // be output as damaged, and as clean only when it is exact.
  task automatic bound_check_pictures(hv_stream_run run);
    foreach (bound_stopped[job]) begin
      int    seen;
      string label;
      seen  = bound_outputs.exists(job) ? bound_outputs[job] : 0;
      label = $sformatf("context %0d %s job %0d", run.ctx, run.stream.name, job);
      if (!bound_stopped[job]) begin
        tb_check(seen == 1, $sformatf("%s: %0d output records, expected 1", label, seen));
      end else if (bound_decoded[job] != 0) begin
        tb_check(seen == 1 && (bound_damaged[job] || bound_whole[job]), $sformatf(
                 "%s: stopped after %0d decoded macroblocks, %0d output records, damaged %0d",
                 label, bound_decoded[job], seen, seen ? bound_damaged[job] : 0));
      end else begin
        tb_check(seen <= 1 && (seen == 0 || bound_damaged[job]), $sformatf(
                 "%s: stopped before its first macroblock, %0d output records, damaged %0d",
                 label, seen, seen ? bound_damaged[job] : 0));
      end
    end
  endtask

  // ==========================================================================
  // Budget sweeps
  // ==========================================================================

  // The victim's first group runs without a budget and gives the charge C
  // of the picture under test. The later groups give that picture budgets
  // from +from to +to percent of C in +step cycles, starting at a random
  // offset inside the first step. With +window set, every budget within
  // +window cycles of the anchors is then tried. The anchors are the first
  // stops at up to +anchors slice starts, drawn at random (a stop with a
  // whole number of +slice_mbs slices decoded), and the stops of the +worst
  // largest overshoots. +slice_cover requires a stop at every slice start.
  task automatic test_budget_bound();
    hv_stream_run    victim;
    hv_stream_run    neighbours[$];
    string           name;
    int              ctx;
    int unsigned     slow_read;
    int unsigned     switch_n;
    int unsigned     from_percent;
    int unsigned     to_percent;
    int unsigned     step;
    int unsigned     window;
    int unsigned     worst_count;
    int unsigned     slice_mbs;
    int unsigned     max_groups;
    int unsigned     anchor_count;
    int unsigned     weight;
    int unsigned     quantum;
    int unsigned     slow_colocated;
    int unsigned     latency_low;
    int unsigned     latency_span;
    int unsigned     write_delay;
    string           neighbour;
    int              groups;
    int              total_mbs;
    longint unsigned charge;
    longint unsigned budgets[$];
    longint unsigned anchors[$];
    longint          worst;
    int              worst_job;
    int              in_data;
    bit              slice_hit[int];
    logic     [31:0] error_bits;

    if (!$value$plusargs("stream=%s", name)) name = "streams/budget_refs_4x3";
    if (!$value$plusargs("ctx=%d", ctx)) ctx = 7;
    if (!$value$plusargs("slow_read=%d", slow_read)) slow_read = 0;
    if (!$value$plusargs("from=%d", from_percent)) from_percent = 30;
    if (!$value$plusargs("to=%d", to_percent)) to_percent = 100;
    if (!$value$plusargs("step=%d", step)) step = 50;
    if (!$value$plusargs("window=%d", window)) window = 0;
    if (!$value$plusargs("worst=%d", worst_count)) worst_count = 2;
    if (!$value$plusargs("slice_mbs=%d", slice_mbs)) slice_mbs = 0;
    if (!$value$plusargs("max_groups=%d", max_groups)) max_groups = 200;
    if (!$value$plusargs("anchors=%d", anchor_count)) anchor_count = 8;
    if (!$value$plusargs("weight=%d", weight)) weight = 1;
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 256;
    if (!$value$plusargs("slow_colocated=%d", slow_colocated)) slow_colocated = 0;
    if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 0;
    if (!$value$plusargs("neighbour=%s", neighbour)) neighbour = "streams/arb_3x2";
    if (!$value$plusargs("error_gap=%d", bound_error_gap)) bound_error_gap = 0;
    if (!$value$plusargs("under=%d", bound_under)) bound_under = BOUND_GROUP - 1;

    // A sweep can fail more checks than the usual print limit, and the
    // expected-failure list accepts a run only when each one is printed
    hv_tb_pkg::fail_print_limit = hv_tb_pkg::fail_stop_limit;

    // Memory timing drawn per burst, with long tails
    u_dram.mean_latency  = 150;
    u_dram.tail_permille = 30;
    u_dram.tail_latency  = 900;
    u_dram.gap_percent   = 25;
    u_dram.write_delay   = write_delay;

    // Or a narrow window without tails, as +latency_low and +latency_span give
    if ($value$plusargs("latency_low=%d", latency_low)) begin
      if (!$value$plusargs("latency_span=%d", latency_span)) latency_span = 20;
      u_dram.latency_low   = latency_low;
      u_dram.latency_span  = latency_span;
      u_dram.tail_permille = 0;
    end
    regs.write(REG_QUANTUM, 32'(quantum));

    victim = make_named(ctx, name);
    if (victim == null) return;
    groups    = victim.stream.au_offset.size() / BOUND_GROUP;
    total_mbs = victim.stream.width_mbs * victim.stream.height_mbs;
    foreach (victim.stream.pic_job[pic]) bound_pic_of_au[victim.stream.pic_job[pic]] = pic;
    victim.weight = weight;
    victim.plan(model.map());
    victim.output_size = longint'(BOUND_GROUP * max_groups) * victim.nv12_bytes;
    victim.setup(model.map());
    if (slow_read != 0) begin
      u_dram.add_slow_reads(victim.drv.win_base[WIN_FRAME], victim.drv.win_size[WIN_FRAME],
                            slow_read);
    end
    if (slow_colocated != 0) bound_slow_colocated(victim, slow_colocated);

    // Clean neighbours, with switch points inside rows
    if ($test$plusargs("neighbours")) begin
      int neighbour_ctx[2] = '{8, 21};
      if (!$value$plusargs("switch_n=%d", switch_n)) switch_n = $urandom_range(4, 1);
      regs.write(REG_SWITCH_N, 32'(switch_n));
      foreach (neighbour_ctx[i]) begin
        hv_stream_run run;
        run = make_named(neighbour_ctx[i], neighbour);
        if (run == null) return;
        run.max_cycles = 64'd100_000_000;
        run.setup(model.map());
        neighbours.push_back(run);
      end
      tb_note($sformatf("budget bound: two neighbours, SWITCH_N %0d", switch_n));
    end
    regs.write(REG_CTRL, 32'h1);
    foreach (neighbours[i]) begin
      automatic int k = i;
      fork
        neighbours[k].run();
      join_none
    end

    // Charge of the picture under test
    bound_group(victim, 0, NO_BUDGET, 1'b0, charge);
    tb_check(charge != 0, "budget bound: no charge measured for the picture under test");
    if (charge == 0) return;
    $display("MEASURE budget bound: %s, picture under test charged %0d cycles without a budget",
             name, charge);

    // Coarse sweep
    for (longint unsigned budget = charge * from_percent / 100 + $urandom_range(step - 1);
         budget <= charge * to_percent / 100; budget += step) begin
      budgets.push_back(budget);
    end
    for (int t = 0; t < budgets.size(); t++) begin
      longint unsigned charged;
      if (bound_next_job >= BOUND_GROUP * (max_groups - 1)) begin
        tb_fail($sformatf("budget bound: %0d groups used before budget %0d of the sweep",
                          max_groups, t));
        break;
      end
      bound_group(victim, (t + 1) % groups, budgets[t], 1'b0, charged);
    end

    // Slice starts the sweep missed, tried halfway between the budgets
    // that stopped before and after them
    if (slice_mbs != 0 && $test$plusargs("slice_cover")) begin
      for (int k = 1; k * int'(slice_mbs) < total_mbs; k++) begin
        for (int attempt = 0; attempt < 4 && !bound_seen(k * int'(slice_mbs)); attempt++) begin
          longint unsigned below;
          longint unsigned above;
          longint unsigned charged;
          below = 0;
          above = 0;
          foreach (bound_stops[i]) begin
            if (bound_stops[i].decoded > k * int'(slice_mbs) &&
                (above == 0 || bound_stops[i].budget < above)) begin
              above = bound_stops[i].budget;
            end
          end
          foreach (bound_stops[i]) begin
            if (bound_stops[i].decoded < k * int'(slice_mbs) && bound_stops[i].budget < above &&
                bound_stops[i].budget > below) begin
              below = bound_stops[i].budget;
            end
          end
          if (above == 0 || below == 0 || above - below < 2) break;
          if (bound_next_job >= BOUND_GROUP * (max_groups - 1)) break;
          bound_group(victim, (bound_next_job / BOUND_GROUP) % groups, (below + above) / 2, 1'b0,
                      charged);
        end
      end
    end

    // Anchors of the fine sweep
    if (window != 0) begin
      bound_stop_t ranked[$];
      if (slice_mbs != 0) begin
        for (int k = 1; k * int'(slice_mbs) < total_mbs; k++) begin
          foreach (bound_stops[i]) begin
            if (bound_stops[i].decoded == k * int'(slice_mbs)) begin
              anchors.push_back(bound_stops[i].budget);
              break;
            end
          end
        end

        // A random choice of the slice starts, so that seeds differ
        for (int i = anchors.size() - 1; i > 0; i--) begin
          int              j;
          longint unsigned swap;
          j          = $urandom_range(i, 0);
          swap       = anchors[i];
          anchors[i] = anchors[j];
          anchors[j] = swap;
        end
        while (anchors.size() > anchor_count) void'(anchors.pop_back());
      end
      ranked = bound_stops;
      for (int i = 0; i < ranked.size() && i < int'(worst_count); i++) begin
        int pick;
        pick = i;
        for (int j = i + 1; j < ranked.size(); j++) begin
          if (bound_past(ranked[j]) > bound_past(ranked[pick])) pick = j;
        end
        anchors.push_back(ranked[pick].budget);
        ranked[pick] = ranked[i];
      end
      budgets.delete();
      foreach (anchors[a]) begin
        for (longint unsigned budget = anchors[a] - window; budget <= anchors[a] + window;
             budget++) begin
          bit seen;
          seen = 0;
          foreach (budgets[b]) if (budgets[b] == budget) seen = 1;
          if (!seen) budgets.push_back(budget);
        end
      end
      $display("MEASURE budget bound: %0d anchors, %0d budgets within %0d cycles of them",
               anchors.size(), budgets.size(), window);
      for (int t = 0; t < budgets.size(); t++) begin
        longint unsigned charged;
        if (bound_next_job >= BOUND_GROUP * (max_groups - 1)) begin
          tb_fail($sformatf("budget bound: %0d groups used before budget %0d of the fine sweep",
                            max_groups, t));
          break;
        end
        bound_group(victim, (t + 1) % groups, budgets[t], 1'b0, charged);
      end
    end

    // Closing group, which outputs every picture left in the DPB
    begin
      longint unsigned charged;
      bound_group(victim, 0, NO_BUDGET, 1'b1, charged);
    end

    foreach (neighbours[i]) neighbours[i].abort = 1;
    foreach (neighbours[i]) while (!neighbours[i].done) @(posedge clk);
    repeat (2000) @(posedge clk);

    // Placement, overshoot and pictures
    worst     = 0;
    worst_job = -1;
    in_data   = 0;
    foreach (bound_stops[i]) begin
      if (worst_job < 0 || bound_past(bound_stops[i]) > worst) begin
        worst     = bound_past(bound_stops[i]);
        worst_job = bound_stops[i].job;
      end
      if (bound_stops[i].decoded > 0 && bound_stops[i].decoded < total_mbs) in_data++;
      if (slice_mbs != 0 && bound_stops[i].decoded % int'(slice_mbs) == 0) begin
        slice_hit[bound_stops[i].decoded / int'(slice_mbs)] = 1;
      end
    end
    $display("MEASURE budget bound: %s, %0d stops, %0d of them in slice data, worst overshoot %0d cycles (job %0d), bound %0d",
             name, bound_stops.size(), in_data, worst, worst_job, STOP_SLACK);
    tb_check_named(in_data != 0, "stop_place", $sformatf(
                   "budget bound: none of %0d stops came in slice data", bound_stops.size()));
    if (slice_mbs != 0 && $test$plusargs("slice_cover")) begin
      for (int k = 1; k * int'(slice_mbs) < total_mbs; k++) begin
        tb_check_named(slice_hit.exists(k), "stop_place", $sformatf(
                       "budget bound: no stop at the start of slice %0d", k));
      end
    end
    bound_check_pictures(victim);
    ctx_drv[ctx].read_reg(CREG_ERROR, error_bits);
    tb_check_named(error_bits == 32'(bound_errors_due), "error_reg", $sformatf(
                   "budget bound: context %0d ERROR %08h after %0d stops, expected %04h",
                   ctx, error_bits, bound_stops.size(), bound_errors_due));
    foreach (neighbours[i]) check_error_bits(neighbours[i].ctx, 32'd0, "budget bound neighbour");
    check_contained("budget bound");
    victim.report();
    foreach (neighbours[i]) neighbours[i].report();
  endtask

  task automatic run_budget_bound_test(string name, output bit found);
    found = 1;
    case (name)
      "budget_bound": test_budget_bound();
      default:        found = 0;
    endcase
  endtask
