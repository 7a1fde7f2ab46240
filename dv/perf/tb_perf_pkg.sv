// ============================================================================
// tb_perf_pkg.sv : stream plans and decode runner for the perf bench
// ============================================================================

package tb_perf_pkg;

  import hv_pkg::*;
  import hv_tb_pkg::*;

  // Clock count, and the last cycle a macroblock record left E
  longint unsigned perf_cycle    = 0;
  longint unsigned perf_activity = 0;

  // ==========================================================================
  // Stream plan, written by run_perf.py from the model's SPS parser
  // ==========================================================================

  class hv_perf_stream;

    string        name;
    string        path;
    byte unsigned data      [$];
    int unsigned  au_offset [$];
    int unsigned  au_length [$];
    int           width_mbs;
    int           height_mbs;
    int           dpb_size;
    int           crop_x;
    int           crop_y;
    int           crop_w;
    int           crop_h;
    int           frames;

    function int mbs_per_picture();
      return width_mbs * height_mbs;
    endfunction

    function bit read_bytes();
      int handle;
      int value;
      handle = $fopen(path, "rb");
      if (handle == 0) begin
        tb_fail($sformatf("cannot open %s", path));
        return 0;
      end
      data.delete();
      value = $fgetc(handle);
      while (value >= 0) begin
        data.push_back(byte'(value));
        value = $fgetc(handle);
      end
      $fclose(handle);
      return 1;
    endfunction

    // Lines: name, stream, geometry, frames, then one au line per job
    function bit load(string plan);
      int    handle;
      string line;
      string keyword;
      string word;
      int    field[8];
      handle = $fopen(plan, "r");
      if (handle == 0) begin
        tb_fail($sformatf("cannot open plan %s", plan));
        return 0;
      end
      while ($fgets(line, handle) != 0) begin
        if (line.len() < 2) continue;
        void'($sscanf(line, "%s", keyword));
        case (keyword)
          "name":   void'($sscanf(line, "name %s", name));
          "stream": void'($sscanf(line, "stream %s", path));
          "frames": void'($sscanf(line, "frames %d", frames));
          "geometry": begin
            void'($sscanf(line, "geometry %d %d %d %d %d %d %d", width_mbs, height_mbs,
                          dpb_size, crop_x, crop_y, crop_w, crop_h));
          end
          "au": begin
            void'($sscanf(line, "au %d %d", field[0], field[1]));
            au_offset.push_back(field[0]);
            au_length.push_back(field[1]);
          end
          default: begin
            word = line;
            tb_fail($sformatf("plan %s: unparsed line %s", plan, word));
          end
        endcase
      end
      $fclose(handle);
      if (width_mbs == 0 || au_offset.size() == 0) begin
        tb_fail($sformatf("plan %s: no geometry or no access unit", plan));
        return 0;
      end
      return read_bytes();
    endfunction

  endclass

  // ==========================================================================
  // Runner: one context decoding one stream, pictures dumped for the MD5 step
  // ==========================================================================

  class hv_perf_run;

    int                 ctx;
    hv_perf_stream      stream;
    hv_ctx_driver       drv;
    hv_reg_agent        regs;
    hv_dram_store       dram;
    virtual hv_axil_if  vif;

    // Set before setup()
    longint unsigned    region;
    int                 job_count;
    int unsigned        weight       = 1;
    bit                 latency      = 0;
    longint unsigned    budget       = 64'd4_000_000_000;
    bit                 repeat_jobs  = 0;
    int unsigned        display_slots = 0;
    string              out_path     = "";
    int unsigned        poll_gap     = 64;
    longint unsigned    stall_limit  = 64'd1_000_000;

    // Layout
    int                 slot_count;
    longint unsigned    slot_stride;
    int unsigned        nv12_stride;
    longint unsigned    nv12_bytes;
    int                 nv12_jobs;

    // Progress and results
    bit                 stop;
    bit                 done;
    bit                 stalled;
    int                 jobs_posted;
    int                 jobs_ended;
    int                 outputs_seen;
    int                 bad_jobs;
    int                 nv12_errors;
    longint unsigned    doorbell_cycle;
    longint unsigned    start_cycle;
    longint unsigned    end_cycle;
    longint unsigned    last_output_cycle;
    longint unsigned    mbs_total;
    longint unsigned    charged_total;
    int                 out_handle;

    function new(int ctx, hv_perf_stream stream, hv_ctx_driver drv, hv_reg_agent regs,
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
      return {8'(ctx), 8'h5E, 16'(job)};
    endfunction

    // NV12 copies rotate over a few buffers, each read before it is reused
    function longint unsigned nv12_addr(int job);
      return drv.win_base[WIN_OUTPUT] + longint'(job % nv12_jobs) * nv12_bytes;
    endfunction

    // ------------------------------------------------------------------------
    // Layout and configuration
    // ------------------------------------------------------------------------

    task automatic setup(dram_map_t map);
      longint unsigned block;
      longint unsigned slot_bytes;
      longint unsigned stream_bytes;
      block        = pattern_block_bytes(map);
      slot_bytes   = 512 * longint'(stream.mbs_per_picture());
      slot_stride  = ((slot_bytes + block - 1) / block) * block;
      slot_count   = stream.dpb_size + 1 + display_slots;
      nv12_stride  = ((stream.crop_w + 63) / 64) * 64;
      nv12_bytes   = ((longint'(nv12_stride) * stream.crop_h * 3 / 2 + 4095) / 4096) * 4096;
      nv12_jobs    = 2 * slot_count + 2;
      stream_bytes = ((stream.data.size() + 4095) / 4096) * 4096;

      drv.set_window(WIN_BITSTREAM, region + 64'h0000_0000, stream_bytes);
      drv.set_window(WIN_DESC, region + 64'h0400_0000, 64'h0000_1000);
      drv.set_window(WIN_COMP, region + 64'h0401_0000, 64'h0000_1000);
      drv.set_window(WIN_WORK, region + 64'h0402_0000, 64'h0004_0000);
      drv.set_window(WIN_OUTPUT, region + 64'h0800_0000, longint'(nv12_jobs) * nv12_bytes);
      drv.set_window(WIN_FRAME, region + 64'h4000_0000, longint'(slot_count) * slot_stride);
      drv.configure(4, 6, slot_count, slot_stride, latency, weight);

      for (int unsigned offset = 0; offset < stream.data.size(); offset += 16) begin
        logic [AXI_DATA_W-1:0] beat;
        beat = '0;
        for (int b = 0; b < 16; b++) begin
          if (offset + b < stream.data.size()) beat[8*b+:8] = stream.data[offset+b];
        end
        dram.write_beat(AXI_ADDR_W'(drv.win_base[WIN_BITSTREAM] + offset), beat);
      end
      drv.enable_ctx();
    endtask

    // ------------------------------------------------------------------------
    // Posting and collecting
    // ------------------------------------------------------------------------

    function job_desc_t make_desc(int job);
      job_desc_t desc;
      int        unit;
      unit             = job % stream.au_offset.size();
      desc             = '0;
      desc.addr        = AXI_ADDR_W'(drv.win_base[WIN_BITSTREAM] + stream.au_offset[unit]);
      desc.length      = stream.au_length[unit];
      desc.budget      = 32'(budget);
      desc.tag         = job_tag(job);
      desc.eos         = !repeat_jobs && (job == job_count - 1);
      desc.nv12_en     = 1'b1;
      desc.nv12_addr   = AXI_ADDR_W'(nv12_addr(job));
      desc.nv12_stride = 16'(nv12_stride);
      return desc;
    endfunction

    // Keeps at most a few jobs ahead of the records, so NV12 buffers are not
    // overrun. Repeated jobs are not dumped, so they keep the ring full.
    task automatic post_more();
      logic [31:0] desc_ci;
      int          posted_now;
      int          ahead;
      ahead = repeat_jobs ? (1 << drv.desc_log2) : slot_count;
      drv.read_reg(CREG_DESC_CI, desc_ci);
      posted_now = 0;
      while ((repeat_jobs || jobs_posted < job_count) &&
             jobs_posted - jobs_ended < ahead &&
             16'(drv.desc_pi - desc_ci[15:0]) < (1 << drv.desc_log2)) begin
        drv.write_desc(make_desc(jobs_posted));
        jobs_posted++;
        posted_now++;
      end
      if (posted_now != 0) begin
        drv.write_reg(CREG_DESC_PI, 32'(drv.desc_pi));
        if (jobs_posted == posted_now) doorbell_cycle = perf_cycle;
      end
    endtask

    task automatic run();
      int unsigned     count;
      longint unsigned last_progress;
      stop        = 0;
      done        = 0;
      stalled     = 0;
      jobs_posted = 0;
      jobs_ended  = 0;
      mbs_total   = 0;
      if (out_path != "") begin
        out_handle = $fopen(out_path, "wb");
        if (out_handle == 0) tb_fail($sformatf("cannot write %s", out_path));
      end
      start_cycle   = perf_cycle;
      last_progress = perf_cycle;

      while (!stop && (repeat_jobs || jobs_ended < job_count)) begin
        post_more();
        drv.collect(count);
        if (count != 0 || perf_activity > last_progress) last_progress = perf_cycle;
        while (drv.records.size() != 0) take_record(drv.records.pop_front());
        if (perf_cycle - last_progress > stall_limit) begin
          tb_fail($sformatf("context %0d %s: no record and no macroblock for %0d cycles, %0d of %0d jobs ended",
                            ctx, stream.name, stall_limit, jobs_ended, job_count));
          stalled = 1;
          break;
        end
        repeat (poll_gap) @(vif.cb);
      end
      end_cycle = perf_cycle;
      if (out_handle != 0) $fclose(out_handle);
      done = 1;
    endtask

    task automatic take_record(rec_words_t words);
      case (words[0][7:0])
        REC_TYPE_OUTPUT: take_output(words);
        REC_TYPE_JOB:    take_job(words);
        default:         tb_fail($sformatf("context %0d: record type %02h", ctx, words[0][7:0]));
      endcase
    endtask

    task automatic take_job(rec_words_t words);
      longint unsigned charged;
      logic     [31:0] irq_status;
      charged = {words[5][15:0], words[4]};
      mbs_total     += words[2] + words[3];
      charged_total += charged;
      tb_check(words[1] == job_tag(jobs_ended), $sformatf(
               "context %0d %s job %0d: tag %08h", ctx, stream.name, jobs_ended, words[1]));
      if (words[0][11:8] != JOB_OK || words[0][31:16] != 0 || words[3] != 0 ||
          words[2] != stream.mbs_per_picture()) begin
        bad_jobs++;
        tb_fail($sformatf(
                "context %0d %s job %0d: status %0d, errors %04h, %0d decoded, %0d concealed, expected status 0 and %0d decoded",
                ctx, stream.name, jobs_ended, words[0][11:8], words[0][31:16], words[2], words[3],
                stream.mbs_per_picture()));
      end else begin
        tb_pass();
      end
      tb_note($sformatf("context %0d %s job %0d: status %0d, %0d decoded, %0d charged cycles", ctx,
                        stream.name, jobs_ended, words[0][11:8], words[2], charged));
      regs.read(REG_IRQ_STATUS, irq_status);
      regs.write(REG_IRQ_STATUS, 32'd1 << ctx);
      jobs_ended++;
    endtask

    // ------------------------------------------------------------------------
    // Output pictures
    // ------------------------------------------------------------------------

    function byte unsigned read_byte(longint unsigned addr);
      logic [AXI_DATA_W-1:0] beat;
      beat = dram.read_beat(AXI_ADDR_W'(addr));
      return beat[8*addr[3:0]+:8];
    endfunction

    // Byte offset of a sample in the tiled slot, before the bank pattern
    function longint unsigned tile_offset(int plane, int x, int y);
      longint unsigned n;
      longint unsigned mb;
      int              xx;
      int              yy;
      n = stream.mbs_per_picture();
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

    // Cropped I420 from the slot, with the NV12 copy checked against it
    function void dump_picture(int slot, int job);
      longint unsigned slot_base;
      longint unsigned nv12_base;
      int              widths [3];
      int              heights[3];
      dram_map_t       map;
      slot_base = drv.win_base[WIN_FRAME] + longint'(slot) * slot_stride;
      nv12_base = nv12_addr(job);
      widths    = '{stream.crop_w, stream.crop_w / 2, stream.crop_w / 2};
      heights   = '{stream.crop_h, stream.crop_h / 2, stream.crop_h / 2};
      map       = regs.model.map();
      for (int plane = 0; plane < 3; plane++) begin
        for (int y = 0; y < heights[plane]; y++) begin
          for (int x = 0; x < widths[plane]; x++) begin
            byte unsigned tiled;
            byte unsigned linear;
            int           px;
            int           py;
            px    = x + ((plane == 0) ? stream.crop_x : stream.crop_x / 2);
            py    = y + ((plane == 0) ? stream.crop_y : stream.crop_y / 2);
            tiled = read_byte(swizzle(AXI_ADDR_W'(slot_base + tile_offset(plane, px, py)),
                                      SLOT_W'(slot), map));
            if (plane == 0) begin
              linear = read_byte(nv12_base + longint'(y) * nv12_stride + x);
            end else begin
              linear = read_byte(nv12_base + longint'(nv12_stride) * stream.crop_h +
                                 longint'(y) * nv12_stride + 2 * x + plane - 1);
            end
            if (linear != tiled) nv12_errors++;
            if (out_handle != 0) $fwrite(out_handle, "%c", tiled);
          end
        end
      end
    endfunction

    task automatic take_output(rec_words_t words);
      int          slot;
      int          job;
      logic [31:0] held;
      slot = int'(words[0][12:8]);
      job  = int'(words[4][15:0]);
      outputs_seen++;
      last_output_cycle = perf_cycle;
      tb_check(slot < slot_count && words[4] == job_tag(job) && job < jobs_posted, $sformatf(
               "context %0d %s: output record slot %0d tag %08h", ctx, stream.name, slot,
               words[4]));
      if (slot < slot_count && !repeat_jobs) dump_picture(slot, job);
      drv.read_reg(CREG_SLOT_HELD, held);
      tb_check(held[slot], $sformatf("context %0d: slot %0d of an output record is not held", ctx,
                                     slot));
      drv.write_reg(CREG_SLOT_REL, 32'(slot));
    endtask

  endclass

endpackage
