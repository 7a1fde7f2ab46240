// ============================================================================
// tb_top_pkg.sv : stream loader and per-context decode runner
// ============================================================================

package tb_top_pkg;

  import hv_pkg::*;
  import hv_tb_pkg::*;

  localparam string CASE_DIR = "dv/tests/cases";

  // Clock count, advanced by the testbench
  longint unsigned top_cycle = 0;

  // ==========================================================================
  // Stream: Annex B bytes, access units, model results and reference frames
  // ==========================================================================

  class hv_stream;

    string           name;
    byte unsigned    data         [$];
    int unsigned     au_offset    [$];
    int unsigned     au_length    [$];

    // First SPS of the stream
    int              width_mbs;
    int              height_mbs;
    int              dpb_size;
    int              crop_x;
    int              crop_y;
    int              crop_w;
    int              crop_h;

    // Model results per job and per picture
    string           job_status   [$];
    int              job_decoded  [$];
    int              job_concealed[$];
    int              job_errors   [$];
    int              pic_job      [int];
    int              pic_poc      [int];
    int              pic_frame    [int];
    int              frame_count;

    byte unsigned    yuv          [$];

    function new(string name);
      this.name = name;
    endfunction

    function int frame_bytes();
      return crop_w * crop_h + 2 * (crop_w / 2) * (crop_h / 2);
    endfunction

    // ------------------------------------------------------------------------
    // File loading
    // ------------------------------------------------------------------------

    function bit read_binary(string path, ref byte unsigned bytes[$]);
      int handle;
      int value;
      handle = $fopen(path, "rb");
      if (handle == 0) begin
        tb_fail($sformatf("cannot open %s", path));
        return 0;
      end
      bytes.delete();
      value = $fgetc(handle);
      while (value >= 0) begin
        bytes.push_back(byte'(value));
        value = $fgetc(handle);
      end
      $fclose(handle);
      return 1;
    endfunction

    function bit read_slice_file(string path);
      int    handle;
      string line;
      string keyword;
      int    field[24];
      string word;
      int    sps_seen;
      handle = $fopen(path, "r");
      if (handle == 0) begin
        tb_fail($sformatf("cannot open %s", path));
        return 0;
      end
      sps_seen    = 0;
      frame_count = 0;
      while ($fgets(line, handle) != 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        void'($sscanf(line, "%s", keyword));

        case (keyword)
          "SPS": begin
            if (sps_seen == 0) begin
              void'($sscanf(line, "SPS %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                            field[0], field[1], field[2], field[3], field[4], field[5],
                            field[6], field[7], field[8], field[9], field[10], field[11],
                            field[12], field[13], field[14], field[15], field[16], field[17],
                            field[18], field[19], field[20]));
              width_mbs  = field[3];
              height_mbs = field[4];
              dpb_size   = field[16];
              crop_x     = field[17];
              crop_y     = field[18];
              crop_w     = field[19];
              crop_h     = field[20];
            end
            sps_seen++;
          end

          "PIC": begin
            void'($sscanf(line, "PIC %d %d %d %d", field[0], field[1], field[2], field[3]));
            pic_job[field[0]] = field[1];
            pic_poc[field[0]] = field[3];
          end

          // Output POC replaces the decoded one, 0 after
          // memory_management_control_operation 5
          "OUT": begin
            void'($sscanf(line, "OUT %d %d %d %d", field[0], field[1], field[2], field[3]));
            pic_frame[field[1]] = frame_count;
            pic_poc[field[1]]   = field[3];
            frame_count++;
          end

          "JOBEND": begin
            void'($sscanf(line, "JOBEND %d %s %d %d %h", field[0], word, field[1], field[2],
                          field[3]));
            job_status.push_back(word);
            job_decoded.push_back(field[1]);
            job_concealed.push_back(field[2]);
            job_errors.push_back(field[3]);
          end

          default: ;
        endcase
      end
      $fclose(handle);
      return sps_seen != 0;
    endfunction

    // ------------------------------------------------------------------------
    // Access units
    // ------------------------------------------------------------------------

    // A unit starts at a slice whose first_mb_in_slice is 0, together with
    // the non-slice NAL units that directly precede it. first_mb_in_slice
    // is 0 exactly when the first payload bit (ue(v) code "1") is set.
    function void split_units();
      int unsigned nal_start[$];
      int unsigned nal_type [$];
      int unsigned nal_first[$];
      int          pending;
      bit          seen_slice;

      for (int unsigned i = 0; i + 3 < data.size(); i++) begin
        if (data[i] == 0 && data[i+1] == 0 && data[i+2] == 1) begin
          int unsigned start;
          start = (i > 0 && data[i-1] == 0) ? i - 1 : i;
          nal_start.push_back(start);
          nal_type.push_back(data[i+3] & 8'h1F);
          nal_first.push_back((i + 4 < data.size()) ? data[i+4][7] : 0);
          i += 2;
        end
      end

      au_offset.delete();
      au_length.delete();
      pending    = -1;
      seen_slice = 0;
      foreach (nal_start[n]) begin
        bit is_slice;
        is_slice = (nal_type[n] == 1 || nal_type[n] == 5);
        if (!is_slice) begin
          if (pending < 0) pending = n;
        end else begin
          // A stream cut short in front may begin with a slice whose
          // first_mb_in_slice is not 0, which still opens the first unit
          if (nal_first[n] || !seen_slice) begin
            au_offset.push_back(nal_start[(pending >= 0) ? pending : n]);
          end
          pending    = -1;
          seen_slice = 1;
        end
      end
      foreach (au_offset[u]) begin
        int unsigned stop;
        stop = (u + 1 < au_offset.size()) ? au_offset[u+1] : data.size();
        au_length.push_back(stop - au_offset[u]);
      end
    endfunction

    function bit load();
      if (!read_binary($sformatf("%s/%s.h264", CASE_DIR, name), data)) return 0;
      if (!read_binary($sformatf("%s/%s.yuv", CASE_DIR, name), yuv)) return 0;
      if (!read_slice_file($sformatf("%s/%s.slice.txt", CASE_DIR, name))) return 0;
      split_units();
      tb_check(au_offset.size() == job_status.size(), $sformatf(
               "%s: %0d access units found, the model decoded %0d jobs", name, au_offset.size(),
               job_status.size()));
      tb_check(yuv.size() == frame_count * frame_bytes(), $sformatf(
               "%s: reference holds %0d bytes, expected %0d frames of %0d", name, yuv.size(),
               frame_count, frame_bytes()));
      return 1;
    endfunction

    // Reference sample of frame f: plane 0 luma, 1 Cb, 2 Cr
    function byte unsigned ref_sample(int frame, int plane, int x, int y);
      int base;
      base = frame * frame_bytes();
      if (plane == 0) return yuv[base+y*crop_w+x];
      base += crop_w * crop_h;
      if (plane == 2) base += (crop_w / 2) * (crop_h / 2);
      return yuv[base+y*(crop_w/2)+x];
    endfunction

  endclass

  // ==========================================================================
  // Runner: one context decoding one stream
  // ==========================================================================

  typedef enum int {
    EXPECT_MODEL,
    EXPECT_HALT,
    EXPECT_ANY
  } expect_e;

  class hv_stream_run;

    int                     ctx;
    hv_stream               stream;
    hv_ctx_driver           drv;
    hv_reg_agent            regs;
    hv_dram_store           dram;
    virtual hv_axil_if      vif;

    // Set up before setup()
    longint unsigned        region;
    int                     job_count;
    int unsigned            weight          = 1;
    bit                     latency         = 0;
    longint unsigned        budget          = 64'd40_000_000;
    longint unsigned        budgets         [$];
    int                     slot_count;
    longint unsigned        slot_stride;
    longint unsigned        frame_size;
    longint unsigned        output_size;
    int unsigned            nv12_stride;
    int unsigned            nv12_bytes;
    expect_e                mode            = EXPECT_MODEL;
    bit                     check_pixels    = 1;
    int unsigned            poll_gap        = 300;
    longint unsigned        max_cycles      = 64'd1_200_000;
    longint unsigned        bitstream_size  = 64'h0010_0000;
    bit                     hold_slots      = 0;
    bit                     any_status      = 0;
    bit                     check_stat_jobs = 1;
    longint unsigned        timeout_slack   = 100;
    int unsigned            post_batch      = 0;
    int unsigned            start_delay     = 0;
    bit                     nv12_enable     = 1;
    int unsigned            nv12_every      = 1;
    bit                     keep_held       = 0;
    int                     halt_bit        = ERR_WINDOW;
    int unsigned            desc_log2       = 4;
    int unsigned            comp_log2       = 6;

    // Progress
    bit                     abort;
    bit                     done;
    int                     jobs_posted;
    int                     jobs_ended;
    int                     outputs_seen;
    int                     expected_pics   [$];
    logic            [31:0] job_result      [$];
    int                     mismatches;
    int                     halt_seen;
    longint unsigned        start_cycle;
    longint unsigned        end_cycle;
    longint unsigned        mbs_total;
    longint unsigned        charged_total;
    longint unsigned        decoded_total;
    longint unsigned        concealed_total;
    int                     error_jobs;
    int                     held_slots      [$];
    int                     posted_first;
    logic            [15:0] desc_first;
    longint unsigned        doorbell_cycle;
    logic            [15:0] record_index;
    logic            [15:0] irq_covered;
    int                     output_slot     [$];
    int                     output_poc      [$];
    int                     output_job      [$];
    bit                     output_damaged  [$];
    int                     record_concealed[$];
    rec_words_t             taken           [$];
    logic            [15:0] taken_index     [$];

    function new(int ctx, hv_stream stream, hv_ctx_driver drv, hv_reg_agent regs,
                 hv_dram_store dram, virtual hv_axil_if vif, longint unsigned region);
      this.ctx    = ctx;
      this.stream = stream;
      this.drv    = drv;
      this.regs   = regs;
      this.dram   = dram;
      this.vif    = vif;
      this.region = region;
      job_count   = stream.au_offset.size();
    endfunction

    function logic [31:0] job_tag(int job);
      return {8'(ctx), 8'hA5, 16'(job)};
    endfunction

    // NV12 copy of every nv12_every-th job only
    function bit nv12_on(int job);
      return nv12_enable && (nv12_every <= 1 || job % nv12_every == 0);
    endfunction

    function longint unsigned nv12_addr(int job);
      return drv.win_base[WIN_OUTPUT] + longint'(job) * nv12_bytes;
    endfunction

    // ------------------------------------------------------------------------
    // Layout and configuration
    // ------------------------------------------------------------------------

    // Frame store sized for exactly slot_count slots unless frame_size is set
    function void plan(dram_map_t map);
      longint unsigned block;
      longint unsigned slot_bytes;
      block       = pattern_block_bytes(map);
      slot_bytes  = 512 * longint'(stream.width_mbs * stream.height_mbs);
      slot_stride = ((slot_bytes + block - 1) / block) * block;
      if (slot_count == 0) slot_count = stream.dpb_size + 1;
      if (frame_size == 0) frame_size = longint'(slot_count) * slot_stride;
      nv12_stride = ((stream.crop_w + 63) / 64) * 64;
      nv12_bytes  = ((nv12_stride * stream.crop_h * 3 / 2 + 4095) / 4096) * 4096;
      if (output_size == 0) output_size = longint'(job_count) * nv12_bytes;
    endfunction

    task automatic setup(dram_map_t map);
      plan(map);
      // A bitstream window above 1 MB moves clear of the other windows
      drv.set_window(WIN_BITSTREAM, region + ((bitstream_size > 64'h0010_0000) ?
                                              64'h4000_0000 : 64'h0000_0000), bitstream_size);
      drv.set_window(WIN_DESC, region + 64'h0010_0000, 64'h0000_1000);
      drv.set_window(WIN_COMP, region + 64'h0011_0000, 64'h0000_1000);
      drv.set_window(WIN_WORK, region + 64'h0020_0000, 64'h0004_0000);
      drv.set_window(WIN_OUTPUT, region + 64'h0100_0000, output_size);
      drv.set_window(WIN_FRAME, region + 64'h0800_0000, frame_size);
      drv.configure(desc_log2, comp_log2, slot_count, slot_stride, latency, weight);

      // Bitstream, with the tail of the last beat zeroed
      for (int unsigned offset = 0; offset < stream.data.size(); offset += 16) begin
        logic [AXI_DATA_W-1:0] beat;
        beat = '0;
        for (int b = 0; b < 16; b++) begin
          if (offset + b < stream.data.size()) beat[8*b+:8] = stream.data[offset+b];
        end
        dram.write_beat(AXI_ADDR_W'(drv.win_base[WIN_BITSTREAM] + offset), beat);
      end

      regs.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      drv.enable_ctx();
    endtask

    function void corrupt(int job, int flips);
      int unsigned first;
      int unsigned span;
      first = stream.au_offset[job] + stream.au_length[job] / 3;
      span  = stream.au_length[job] / 2;
      for (int i = 0; i < flips; i++) begin
        int unsigned at;
        at = first + ($urandom % span);
        stream.data[at] ^= 8'(1 + $urandom % 255);
      end
    endfunction

    // Damage of one access unit drawn from its own seed, so a case repeats
    // on every simulator and plusarg seed. Offsets of the later units move
    // with inserted and deleted bytes.
    function automatic int unsigned draw(ref int unsigned state, input int unsigned range);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return (range == 0) ? 0 : state % range;
    endfunction

    function void damage(string kind, int job, int unsigned seed);
      int unsigned state;
      int unsigned first;
      int unsigned span;
      int unsigned at;
      int unsigned count;
      state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101) ^ 32'(job);
      void'(draw(state, 1));
      first = stream.au_offset[job] + stream.au_length[job] / 3;
      span  = stream.au_length[job] / 2;
      case (kind)
        "flip": begin
          for (int i = 0; i < 6; i++) begin
            at = first + draw(state, span);
            stream.data[at] ^= 8'(1 + draw(state, 255));
          end
        end
        "truncate": begin
          stream.au_length[job] = stream.au_length[job] / 3 + draw(state, span);
        end
        "insert": begin
          at    = first + draw(state, span);
          count = 1 + draw(state, 8);
          for (int i = 0; i < count; i++) stream.data.insert(at, 8'(draw(state, 256)));
          stream.au_length[job] += count;
          for (int u = job + 1; u < stream.au_offset.size(); u++) stream.au_offset[u] += count;
        end
        "delete": begin
          at    = first + draw(state, span);
          count = 1 + draw(state, 8);
          for (int i = 0; i < count; i++) stream.data.delete(at);
          stream.au_length[job] -= count;
          for (int u = job + 1; u < stream.au_offset.size(); u++) stream.au_offset[u] -= count;
        end
        default: tb_fail($sformatf("unknown damage %s", kind));
      endcase
      tb_note($sformatf("context %0d %s: %s damage in job %0d, seed %0d", ctx, stream.name, kind,
                        job, seed));
    endfunction

    // Slots kept by software, given back oldest first
    task automatic release_held(int count);
      for (int i = 0; i < count && held_slots.size() != 0; i++) begin
        drv.write_reg(CREG_SLOT_REL, 32'(held_slots.pop_front()));
      end
    endtask

    // ------------------------------------------------------------------------
    // Posting and collecting
    // ------------------------------------------------------------------------

    task automatic post_more();
      logic [31:0] desc_ci;
      int          posted_now;
      drv.read_reg(CREG_DESC_CI, desc_ci);
      posted_now = 0;
      while (jobs_posted < job_count && 16'(drv.desc_pi - desc_ci[15:0]) < (1 << drv.desc_log2) &&
             (post_batch == 0 || posted_now < post_batch))
      begin
        job_desc_t desc;
        desc             = '0;
        desc.addr        = AXI_ADDR_W'(drv.win_base[WIN_BITSTREAM] + stream.au_offset[jobs_posted]);
        desc.length      = stream.au_length[jobs_posted];
        desc.budget      = 32'((budgets.size() != 0) ? budgets[jobs_posted % budgets.size()] : budget);
        desc.tag         = job_tag(jobs_posted);
        desc.eos         = (jobs_posted == job_count - 1);
        desc.nv12_en     = nv12_on(jobs_posted);
        desc.nv12_addr   = AXI_ADDR_W'(nv12_addr(jobs_posted));
        desc.nv12_stride = 16'(nv12_stride);
        drv.write_desc(desc);
        jobs_posted++;
        posted_now++;
      end
      if (posted_now != 0) begin
        if (doorbell_cycle == 0) doorbell_cycle = top_cycle;
        drv.write_reg(CREG_DESC_PI, 32'(drv.desc_pi));
      end
    endtask

    task automatic run();
      int unsigned count;
      abort       = 0;
      done        = 0;
      jobs_posted = 0;
      jobs_ended  = 0;
      halt_seen   = 0;
      mismatches  = 0;
      posted_first   = drv.posted.size();
      desc_first     = drv.desc_pi;
      doorbell_cycle = 0;
      irq_covered    = drv.comp_ci;
      record_index   = drv.comp_ci;
      job_result.delete();
      output_slot.delete();
      output_poc.delete();
      output_job.delete();
      output_damaged.delete();
      record_concealed.delete();
      taken.delete();
      taken_index.delete();
      expected_pics.delete();
      foreach (stream.pic_job[pic]) begin
        if (stream.pic_job[pic] < job_count && stream.pic_frame.exists(pic)) begin
          expected_pics.push_back(pic);
        end
      end

      // Output order of the model
      for (int i = 1; i < expected_pics.size(); i++) begin
        for (int j = i; j > 0 && stream.pic_frame[expected_pics[j]] <
                                 stream.pic_frame[expected_pics[j-1]]; j--) begin
          int swap;
          swap               = expected_pics[j];
          expected_pics[j]   = expected_pics[j-1];
          expected_pics[j-1] = swap;
        end
      end
      repeat (start_delay) @(vif.cb);
      start_cycle = top_cycle;

      while (!abort && jobs_ended < job_count && halt_seen == 0) begin
        if (jobs_posted < job_count) post_more();
        drv.collect(count);
        while (drv.records.size() != 0) begin
          record_index = drv.comp_ci - 16'(drv.records.size());
          take_record(drv.records.pop_front());
        end
        if (top_cycle - start_cycle > max_cycles) begin
          tb_fail($sformatf("context %0d %s: %0d of %0d jobs ended after %0d cycles", ctx,
                            stream.name, jobs_ended, job_count, max_cycles));
          break;
        end
        repeat (poll_gap) @(vif.cb);
      end
      end_cycle = top_cycle;
      if (hold_slots && !keep_held) release_held(held_slots.size());
      if (!abort) finish();
      done = 1;
    endtask

    task automatic take_record(rec_words_t words);
      taken.push_back(words);
      taken_index.push_back(record_index);
      case (words[0][7:0])
        REC_TYPE_OUTPUT: take_output(words);
        REC_TYPE_JOB:    take_job(words);
        default:         tb_fail($sformatf("context %0d: record type %02h", ctx, words[0][7:0]));
      endcase
    endtask

    // ------------------------------------------------------------------------
    // Job records
    // ------------------------------------------------------------------------

    task automatic take_job(rec_words_t words);
      int              job;
      longint unsigned charged;
      longint unsigned job_budget;
      logic     [31:0] irq_status;
      job_status_e     status;
      job     = jobs_ended;
      status  = job_status_e'(words[0][11:8]);
      charged = {words[5][15:0], words[4]};
      job_budget = longint'(drv.posted[posted_first+job].budget);
      mbs_total += words[2] + words[3];
      decoded_total += words[2];
      concealed_total += words[3];
      if (words[0][31:16] != 0) error_jobs++;
      job_result.push_back(words[0]);
      record_concealed.push_back(int'(words[3]));
      charged_total += charged;
      drv.check_job(words, drv.posted[posted_first+job], desc_first + 16'(job), status,
                    $sformatf("%s job %0d", stream.name, job));

      tb_note($sformatf("context %0d %s job %0d: %s, %0d decoded, %0d concealed, errors %04h, %0d charged cycles",
                        ctx, stream.name, job, status.name(), words[2], words[3], words[0][31:16],
                        charged));

      case (mode)
        EXPECT_MODEL: begin
          tb_check_named(any_status || status.name() == stream.job_status[job], "job_status",
                         $sformatf("context %0d %s job %0d: status %s, model %s", ctx,
                                   stream.name, job, status.name(), stream.job_status[job]));
          tb_check_named(words[2] == stream.job_decoded[job] &&
                         words[3] == stream.job_concealed[job], "mb_counts", $sformatf(
                         "context %0d %s job %0d: %0d decoded, %0d concealed, model %0d, %0d",
                         ctx, stream.name, job, words[2], words[3], stream.job_decoded[job],
                         stream.job_concealed[job]));
          tb_check_named(words[0][31:16] == 16'(stream.job_errors[job]), "error_bits",
                         $sformatf("context %0d %s job %0d: error bits %04h, model %04h", ctx,
                                   stream.name, job, words[0][31:16], stream.job_errors[job]));
        end
        EXPECT_HALT: begin
          if (words[0][11:8] == JOB_HALTED) begin
            halt_seen = 1;
            tb_check(words[0][16+halt_bit], $sformatf(
                     "context %0d job %0d: halted without ERROR bit %0d (errors %04h)", ctx, job,
                     halt_bit, words[0][31:16]));
          end
        end
        default: begin
          // A drain or halt ends the run; the test checks why
          if (status inside {JOB_HALTED, JOB_ABORTED}) halt_seen = 1;
        end
      endcase

      // A decoded picture is covered, by decoded or concealed macroblocks
      if ((status == JOB_OK || status == JOB_CONCEALED) && words[2] + words[3] != 0) begin
        tb_check(words[2] + words[3] == stream.width_mbs * stream.height_mbs, $sformatf(
                 "context %0d %s job %0d: %0d decoded and %0d concealed of %0d macroblocks", ctx,
                 stream.name, job, words[2], words[3], stream.width_mbs * stream.height_mbs));
      end

      // Budget: charged cycles stay inside it unless the job timed out
      if (words[0][11:8] == JOB_TIMEOUT) begin
        tb_check(words[0][16+ERR_TIMEOUT], $sformatf(
                 "context %0d job %0d: timeout without ERROR bit 7", ctx, job));
        tb_check_named(charged >= job_budget && charged <= job_budget + timeout_slack, "budget_bound", $sformatf(
                 "context %0d job %0d: timed out after %0d charged cycles, budget %0d", ctx, job,
                 charged, job_budget));
      end else begin
        tb_check(charged <= job_budget, $sformatf(
                 "context %0d job %0d: %0d charged cycles over a budget of %0d", ctx, job, charged,
                 job_budget));
      end

      // Interrupt status follows the record. Later job records collected
      // together with this one had their bit merged into its clear, so only
      // the first of a collection is checked.
      if (16'(record_index - irq_covered) < 16'h8000) begin
        irq_status = '0;
        for (int i = 0; i < 8 && !irq_status[ctx]; i++) regs.read(REG_IRQ_STATUS, irq_status);
        tb_check(irq_status[ctx], $sformatf(
                 "context %0d job %0d: IRQ_STATUS bit clear after the job record", ctx, job));
        regs.write(REG_IRQ_STATUS, 32'd1 << ctx);
        irq_covered = drv.comp_ci;
      end
      jobs_ended++;
    endtask

    // ------------------------------------------------------------------------
    // Output records and pixels
    // ------------------------------------------------------------------------

    function byte unsigned read_byte(longint unsigned addr);
      logic [AXI_DATA_W-1:0] beat;
      beat = dram.read_beat(AXI_ADDR_W'(addr));
      return beat[8*addr[3:0]+:8];
    endfunction

    // Byte address of a sample in the tiled slot, before the bank pattern
    function longint unsigned tile_offset(int plane, int x, int y);
      int n;
      int mb;
      int xx;
      int yy;
      n = stream.width_mbs * stream.height_mbs;
      if (plane == 0) begin
        mb = (y / 16) * stream.width_mbs + x / 16;
        xx = x % 16;
        yy = y % 16;
        return 256 * mb + 16 * (8 * (xx / 8) + yy / 2) + 8 * (yy % 2) + xx % 8;
      end
      mb = (y / 8) * stream.width_mbs + x / 8;
      xx = x % 8;
      yy = y % 8;
      return 256 * n + 128 * mb + 8 * (8 * (xx / 4) + yy) + 2 * (xx % 4) + (plane - 1);
    endfunction

    function int compare_picture(int frame, int slot, int job, string label);
      int              errors;
      int              note_limit;
      longint unsigned slot_base;
      longint unsigned nv12_base;
      int              widths[3];
      int              heights[3];
      errors     = 0;
      if (!$value$plusargs("diff_notes=%d", note_limit)) note_limit = 4;
      slot_base  = drv.win_base[WIN_FRAME] + longint'(slot) * slot_stride;
      nv12_base  = nv12_addr(job);
      widths     = '{stream.crop_w, stream.crop_w / 2, stream.crop_w / 2};
      heights    = '{stream.crop_h, stream.crop_h / 2, stream.crop_h / 2};

      for (int plane = 0; plane < 3; plane++) begin
        for (int y = 0; y < heights[plane]; y++) begin
          for (int x = 0; x < widths[plane]; x++) begin
            byte unsigned    expected;
            byte unsigned    tiled;
            byte unsigned    linear;
            longint unsigned addr;
            int              px;
            int              py;
            expected = stream.ref_sample(frame, plane, x, y);
            px       = x + ((plane == 0) ? stream.crop_x : stream.crop_x / 2);
            py       = y + ((plane == 0) ? stream.crop_y : stream.crop_y / 2);
            addr     = swizzle(AXI_ADDR_W'(slot_base + tile_offset(plane, px, py)), SLOT_W'(slot),
                               drv.regs.model.map());
            tiled    = read_byte(addr);
            if (!nv12_on(job)) begin
              linear = expected;
            end else if (plane == 0) begin
              linear = read_byte(nv12_base + longint'(y) * nv12_stride + x);
            end else begin
              linear = read_byte(nv12_base + longint'(nv12_stride) * stream.crop_h +
                                 longint'(y) * nv12_stride + 2 * x + plane - 1);
            end
            if (tiled != expected || linear != expected) begin
              errors++;
              if (errors <= note_limit) begin
                tb_note($sformatf(
                        "context %0d %s: plane %0d (%0d,%0d) mb %0d expected %02h, slot %02h, NV12 %02h",
                        ctx, label, plane, x, y,
                        (plane == 0) ? (py / 16) * stream.width_mbs + px / 16 :
                                       (py / 8) * stream.width_mbs + px / 8,
                        expected, tiled, linear));
              end
            end
          end
        end
      end
      return errors;
    endfunction

    task automatic take_output(rec_words_t words);
      int          slot;
      int          job;
      int          pic;
      logic [31:0] held;
      string       label;
      slot = int'(words[0][12:8]);
      job  = int'(words[4][15:0]);
      outputs_seen++;
      output_slot.push_back(slot);
      output_poc.push_back(int'(words[1]));
      output_job.push_back(job);
      output_damaged.push_back(words[0][16]);
      tb_check(words[4][31:16] == job_tag(0) >> 16 && job < jobs_posted, $sformatf(
               "context %0d: output record tag %08h names no posted job", ctx, words[4]));
      tb_check(slot < slot_count, $sformatf("context %0d: output slot %0d of %0d", ctx, slot,
                                            slot_count));
      tb_check(words[5] == 0 && words[6] == 0 && words[7] == 0, $sformatf(
               "context %0d: output record words 5 to 7 not zero", ctx));

      if (mode == EXPECT_MODEL && check_pixels) begin
        if (expected_pics.size() == 0) begin
          tb_fail($sformatf("context %0d %s: output record beyond the %0d expected", ctx,
                            stream.name, outputs_seen - 1));
        end else begin
          pic   = expected_pics.pop_front();
          label = $sformatf("%s picture %0d (output %0d, slot %0d)", stream.name, pic,
                            outputs_seen - 1, slot);
          tb_check(words[1] == 32'(stream.pic_poc[pic]), $sformatf(
                   "context %0d %s: POC %0d, expected %0d", ctx, label, $signed(words[1]),
                   stream.pic_poc[pic]));
          tb_check(words[4] == job_tag(stream.pic_job[pic]), $sformatf(
                   "context %0d %s: tag %08h, expected %08h", ctx, label, words[4],
                   job_tag(stream.pic_job[pic])));
          tb_check(words[2] == {16'(stream.crop_y), 16'(stream.crop_x)} &&
                   words[3] == {16'(stream.crop_h), 16'(stream.crop_w)}, $sformatf(
                   "context %0d %s: crop %08h %08h", ctx, label, words[2], words[3]));
          // Damaged: a slice error of ERROR bits 0 to 5 or a concealed
          // macroblock, and a removed reference alone does not count
          if (!any_status) begin
            tb_check_named(words[0][16] == (((stream.job_errors[stream.pic_job[pic]] & 'h3F) != 0) ||
                                            (stream.job_concealed[stream.pic_job[pic]] != 0)),
                           "damaged_flag", $sformatf("context %0d %s: damaged flag %0d", ctx,
                                                     label, words[0][16]));
          end
          if (words[4] == job_tag(stream.pic_job[pic]) && slot < slot_count) begin
            int errors;
            errors = compare_picture(stream.pic_frame[pic], slot, stream.pic_job[pic], label);
            tb_check_named(errors == 0, "pixels", $sformatf("context %0d %s: %0d samples differ",
                                                            ctx, label, errors));
            if (errors != 0) mismatches++;
            if (errors == 0) tb_note($sformatf("context %0d %s matches", ctx, label));
          end
        end
      end

      // Slot held until released
      drv.read_reg(CREG_SLOT_HELD, held);
      tb_check(held[slot], $sformatf("context %0d: slot %0d of an output record is not held", ctx,
                                     slot));
      if (hold_slots) held_slots.push_back(slot);
      else drv.write_reg(CREG_SLOT_REL, 32'(slot));
    endtask

    // ------------------------------------------------------------------------
    // End of the run
    // ------------------------------------------------------------------------

    task automatic finish();
      logic [31:0] value;
      if (mode == EXPECT_MODEL && check_pixels) begin
        tb_check(expected_pics.size() == 0, $sformatf(
                 "context %0d %s: %0d expected pictures never output", ctx, stream.name,
                 expected_pics.size()));
      end
      if (halt_seen == 0 && jobs_ended == job_count) begin
        drv.read_reg(CREG_DESC_CI, value);
        tb_check(value[15:0] == desc_first + 16'(job_count), $sformatf(
                 "context %0d: DESC_CI %0d after %0d jobs from %0d", ctx, value[15:0], job_count,
                 desc_first));
        if (check_stat_jobs) begin
          drv.read_reg(CREG_STAT_JOBS, value);
          tb_check(value == job_count, $sformatf(
                   "context %0d: STAT_JOBS %0d after %0d jobs", ctx, value, job_count));
        end
        if (!keep_held) begin
          drv.read_reg(CREG_SLOT_HELD, value);
          tb_check(value == 0, $sformatf("context %0d: SLOT_HELD %08h after every release", ctx,
                                         value));
        end
      end
    endtask

    function void report();
      longint unsigned span;
      span = end_cycle - start_cycle;
      $display("PROFILE ctx %0d %s: %0d jobs, %0d macroblocks, %0d cycles, %0.1f cycles/MB, %0.1f charged cycles/MB",
               ctx, stream.name, jobs_ended, mbs_total, span,
               (mbs_total != 0) ? real'(span) / real'(mbs_total) : 0.0,
               (mbs_total != 0) ? real'(charged_total) / real'(mbs_total) : 0.0);
    endfunction

  endclass

endpackage
