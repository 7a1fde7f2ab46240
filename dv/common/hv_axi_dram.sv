// ============================================================================
// hv_axi_dram.sv : AXI4 slave DRAM model with random timing
// ============================================================================

module hv_axi_dram
  import hv_pkg::*;
  import hv_tb_pkg::*;
#(
    parameter int unsigned MAX_READS  = MAX_RD_OUT,
    parameter int unsigned MAX_WRITES = MAX_WR_OUT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [ AXI_LEN_W-1:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,

    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,

    output logic [AXI_ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,

    input  logic [  AXI_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [ AXI_LEN_W-1:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,

    output logic [  AXI_ID_W-1:0] rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Settings, changed by the testbench at run time
  // ==========================================================================

  hv_dram_store                     store = new();
  int unsigned                      mean_latency = 150;
  int                               ready_percent = 70;
  int                               gap_percent = 20;
  int unsigned                      write_delay = 0;

  // With latency_span set, every burst waits latency_low to
  // latency_low + latency_span cycles instead
  int unsigned                      latency_low = 0;
  int unsigned                      latency_span = 0;

  // With write_high set, every write response waits write_low to
  // write_high cycles after its last data beat instead, drawn log-uniformly
  // so that short and long waits are both common
  int unsigned                      write_low = 0;
  int unsigned                      write_high = 0;

  // Long tail: this share of bursts, in parts per thousand, waits up to
  // tail_latency more cycles
  int unsigned                      tail_permille = 0;
  int unsigned                      tail_latency = 0;

  // Responses of writes inside this range are held back while hold_writes is set
  bit                               hold_writes = 0;
  longint unsigned                  hold_base = 0;
  longint unsigned                  hold_bytes = 0;
  bit                               check_o1 = 1;

  // Port ordering checks, set by the testbench: a write over bytes of a
  // read still returning data, and the record and reference order of each
  // context (Interface Specification, sections 4.4, 4.5 and 8.1)
  bit                               check_war = 0;
  bit                               check_order = 0;
  int unsigned                      report_limit = 20;

  // A write over bytes of an unanswered write of another AXI ID, which
  // AXI4 may land in either order (Interface Specification, section 8.1)
  bit                               check_waw = 0;

  // Count the writes over beats last written under another ID, and the
  // reads whose data differs from what the writes would have left had
  // they landed in issue order
  bit                               write_stats = 0;
  longint unsigned                  rewrite_count = 0;
  longint unsigned                  stale_reads = 0;

  // Fixed latency of mean_latency cycles for every burst, the oldest ready
  // burst served first, and the ready share of the read address channel
  // (ready_percent when negative)
  bit                               fixed_latency = 0;
  bit                               oldest_first = 0;
  int                               read_ready_percent = -1;

  // Extra latency of the reads and of the write responses inside each range
  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    int unsigned     delay;
  } slow_range_t;

  slow_range_t                      slow_reads         [$];
  slow_range_t                      slow_writes        [$];

  // Extra latency of the response of the write armed in the store to fail
  int unsigned                      error_write_delay = 0;

  // Record writes of the completion windows, and error responses given
  bit                               record_log = 0;
  dram_record_t                     records            [$];
  longint unsigned                  error_responses = 0;

  // ==========================================================================
  // State
  // ==========================================================================

  longint unsigned                  cycle = 0;
  int unsigned                      reads_out;
  int unsigned                      writes_out;
  int unsigned                      max_reads_seen = 0;
  int unsigned                      max_writes_seen = 0;
  int unsigned                      war_reports = 0;
  int unsigned                      order_reports = 0;
  int unsigned                      waw_reports = 0;
  longint unsigned                  war_count = 0;
  longint unsigned                  order_count = 0;
  longint unsigned                  waw_count = 0;
  logic            [  AXI_ID_W-1:0] last_write_id      [bit [AXI_ADDR_W-5:0]];
  logic            [AXI_DATA_W-1:0] issue_image        [bit [AXI_ADDR_W-5:0]];
  longint unsigned                  last_issue[NUM_CTX];
  // Issue cycle of the last job record of each context
  longint unsigned                  job_record_issue[NUM_CTX];

  // Last job start of each context in E, given by the testbench
  longint unsigned                  job_start[NUM_CTX];

  // Picture held by each frame slot, from its first write to its output
  // record: the first job start of the context after that write, and the
  // first read of the slot from then on
  bit                               slot_open          [NUM_CTX][32];
  longint unsigned                  slot_fence         [NUM_CTX][32];
  longint unsigned                  slot_read_at       [NUM_CTX][32];
  logic            [AXI_ADDR_W-1:0] slot_read_addr     [NUM_CTX][32];

  hv_dram_burst                     read_list          [$];
  hv_dram_burst                     read_cur;
  hv_dram_burst                     write_list         [$];
  hv_dram_burst                     resp_list          [$];
  logic            [AXI_DATA_W-1:0] early_data         [$];
  logic            [AXI_STRB_W-1:0] early_strb         [$];
  logic                             early_last         [$];

  function automatic longint unsigned pick_latency(bit write = 0);
    longint unsigned due;
    if (write && write_high != 0) begin
      real spread;
      spread = $ln(real'(write_high) / real'((write_low == 0) ? 1 : write_low));
      due = cycle + longint'(real'((write_low == 0) ? 1 : write_low) *
                             $exp(spread * real'($urandom) / 4294967296.0));
      return due;
    end
    if (fixed_latency) return cycle + mean_latency;
    if (latency_span != 0) due = cycle + latency_low + ($urandom % (latency_span + 1));
    else due = cycle + mean_latency / 2 + ($urandom % (mean_latency + 1));
    if (tail_permille != 0 && ($urandom % 1000) < tail_permille) begin
      due += $urandom % (tail_latency + 1);
    end
    return due;
  endfunction

  // ==========================================================================
  // Burst rules
  // ==========================================================================

  function automatic void check_burst(string kind, logic [AXI_ADDR_W-1:0] addr,
                                      logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    longint unsigned end_offset;
    end_offset = longint'(addr[11:0]) + 16 * (longint'(len) + 1);
    if (size != 3'd4) tb_fail($sformatf("DRAM: %s size %0d, not 16 bytes", kind, size));
    if (burst != 2'b01) tb_fail($sformatf("DRAM: %s burst type %0d, not INCR", kind, burst));
    if (addr[3:0] != 4'd0)
      tb_fail($sformatf("DRAM: %s address 0x%010h not 16-byte aligned", kind, addr));
    if (end_offset > 4096) begin
      tb_fail($sformatf("DRAM: %s at 0x%010h, %0d beats, crosses 4 KB", kind, addr, len + 1));
    end
  endfunction

  function automatic bit overlaps(hv_dram_burst burst, logic [AXI_ADDR_W-1:0] addr,
                                  int unsigned beat_count);
    longint unsigned first;
    longint unsigned last;
    first = longint'(burst.addr);
    last  = first + 16 * (burst.len + 1);
    return longint'(addr) < last && longint'(addr) + 16 * beat_count > first;
  endfunction

  function automatic int unsigned slow_extra(bit write, logic [AXI_ADDR_W-1:0] addr);
    slow_range_t ranges[$];
    ranges = write ? slow_writes : slow_reads;
    foreach (ranges[i]) begin
      if (longint'(addr) >= ranges[i].base && longint'(addr) < ranges[i].base + ranges[i].bytes) begin
        return ranges[i].delay;
      end
    end
    return 0;
  endfunction

  function automatic void add_slow_reads(longint unsigned base, longint unsigned bytes,
                                         int unsigned delay);
    slow_reads.push_back('{base: base, bytes: bytes, delay: delay});
  endfunction

  function automatic void add_slow_writes(longint unsigned base, longint unsigned bytes,
                                          int unsigned delay);
    slow_writes.push_back('{base: base, bytes: bytes, delay: delay});
  endfunction

  function automatic void clear_slow_ranges();
    slow_reads.delete();
    slow_writes.delete();
  endfunction

  // Oldest burst of its ID, ready, picked at random among those
  function automatic int pick_ready(ref hv_dram_burst list[$]);
    int candidates[$];
    bit id_seen[bit [AXI_ID_W-1:0]];
    foreach (list[i]) begin
      if (id_seen.exists(list[i].id)) continue;
      id_seen[list[i].id] = 1;
      if (list[i].ready_at <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (oldest_first) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  // Contexts that own a write burst still waiting for its response
  function automatic logic [NUM_CTX-1:0] writes_owned();
    logic [NUM_CTX-1:0] owned;
    owned = '0;
    foreach (write_list[i]) if (write_list[i].owner >= 0) owned[write_list[i].owner] = 1'b1;
    foreach (resp_list[i]) if (resp_list[i].owner >= 0) owned[resp_list[i].owner] = 1'b1;
    return owned;
  endfunction

  // ==========================================================================
  // Port ordering checks
  // ==========================================================================

  function automatic void order_fail(string what);
    order_count++;
    order_reports++;
    // Past the limit a failure is only counted, as the run has failed already
    if (order_reports <= report_limit) tb_fail(what);
  endfunction

  function automatic void waw_fail(string what);
    waw_count++;
    waw_reports++;
    // Past the limit a failure is only counted, as the run has failed already
    if (waw_reports <= report_limit) tb_fail(what);
  endfunction

  function automatic void war_fail(string what);
    war_count++;
    war_reports++;
    // Past the limit a failure is only counted, as the run has failed already
    if (war_reports <= report_limit) tb_fail(what);
  endfunction

  function automatic void port_owner(hv_dram_burst burst, bit write);
    int win;
    burst.port_ctx = store.find_owner(burst.addr, 16 * (burst.len + 1), write, win);
    burst.port_win = win;
    burst.slot     = (win == WIN_FRAME) ? store.slot_of(burst.port_ctx, burst.addr) : -1;
    burst.issued   = cycle;
    if (burst.port_ctx >= 0) last_issue[burst.port_ctx] = cycle;
  endfunction

  function automatic bit data_window(int win);
    return win inside {WIN_FRAME, WIN_WORK, WIN_OUTPUT};
  endfunction

  // A write is issued only once every earlier read of its bytes has
  // returned all its data, or the read may return the new data
  function automatic void check_write_after_read(hv_dram_burst write);
    hv_dram_burst pending[$];
    pending = read_list;
    if (read_cur != null) pending.push_back(read_cur);
    foreach (pending[i]) begin
      if (overlaps(pending[i], write.addr, write.len + 1)) begin
        war_fail($sformatf(
                 "[war] DRAM: write at 0x%010h, %0d beats, issued at cycle %0d while the read at 0x%010h, %0d beats, issued at cycle %0d has returned %0d beats",
                 write.addr, write.len + 1, cycle, pending[i].addr, pending[i].len + 1,
                 pending[i].issued, pending[i].beat));
        return;
      end
    end
  endfunction

  // Writes of other IDs over the addresses of a new write, still unanswered
  // at its address handshake. Their data is complete before its own, as
  // write data follows the address order.
  function automatic void note_earlier_writes(hv_dram_burst write);
    hv_dram_burst pending[$];
    pending = write_list;
    foreach (resp_list[i]) pending.push_back(resp_list[i]);
    foreach (pending[i]) begin
      if (pending[i].id != write.id && overlaps(pending[i], write.addr, write.len + 1)) begin
        write.earlier.push_back(pending[i]);
      end
    end
  endfunction

  // A write must not share a byte with an earlier unanswered write of
  // another ID, because the memory may land the two in either order. Bytes
  // are shared when both strobes are set. One report per write.
  function automatic void check_write_after_write(hv_dram_burst write);
    foreach (write.earlier[k]) begin
      hv_dram_burst    first;
      longint unsigned shared;
      longint unsigned differs;
      byte unsigned    old_byte;
      byte unsigned    new_byte;
      bit              found_shared;
      bit              found_differs;
      first         = write.earlier[k];
      found_shared  = 0;
      found_differs = 0;
      for (int unsigned i = 0; i <= write.len && !found_differs; i++) begin
        longint unsigned addr;
        longint unsigned beat;
        addr = longint'(write.addr) + 16 * i;
        if (addr < longint'(first.addr)) continue;
        beat = (addr - longint'(first.addr)) / 16;
        if (beat > first.len || beat >= first.data.size()) continue;
        for (int b = 0; b < AXI_STRB_W && !found_differs; b++) begin
          if (!write.strb[i][b] || !first.strb[beat][b]) continue;
          if (!found_shared) shared = addr + b;
          found_shared = 1;
          if (write.data[i][8*b+:8] != first.data[beat][8*b+:8]) begin
            found_differs = 1;
            differs       = addr + b;
            old_byte      = first.data[beat][8*b+:8];
            new_byte      = write.data[i][8*b+:8];
          end
        end
      end
      if (!found_shared) continue;
      waw_fail($sformatf(
               "[write_order] DRAM: cycle %0d, write at 0x%010h, %0d beats, ID %0d, issued at cycle %0d over bytes of the write at 0x%010h, %0d beats, ID %0d, issued at cycle %0d and %s; %s",
               cycle, write.addr, write.len + 1, write.id, write.issued, first.addr,
               first.len + 1, first.id, first.issued,
               (first.answered == 0) ? "still unanswered" :
                                       $sformatf("answered at cycle %0d", first.answered),
               found_differs ? $sformatf("first differing byte at 0x%010h, %02h then %02h",
                                         differs, old_byte, new_byte) :
                               $sformatf("no shared byte differs, the first at 0x%010h",
                                         shared)));
      return;
    end
  endfunction

  function automatic void count_rewrite(hv_dram_burst write);
    bit counted;
    counted = 0;
    for (int unsigned i = 0; i <= write.len; i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = write.addr + AXI_ADDR_W'(16 * i);
      if (!counted && last_write_id.exists(addr[AXI_ADDR_W-1:4]) &&
          last_write_id[addr[AXI_ADDR_W-1:4]] != write.id) begin
        rewrite_count++;
        counted = 1;
      end
      last_write_id[addr[AXI_ADDR_W-1:4]] = write.id;
    end
  endfunction

  function automatic void note_issue_image(hv_dram_burst write);
    for (int unsigned i = 0; i <= write.len; i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_DATA_W-1:0] merged;
      addr   = write.addr + AXI_ADDR_W'(16 * i);
      merged = issue_image.exists(addr[AXI_ADDR_W-1:4]) ? issue_image[addr[AXI_ADDR_W-1:4]] :
                                                           store.read_beat(addr);
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (write.strb[i][b]) merged[8*b+:8] = write.data[i][8*b+:8];
      end
      issue_image[addr[AXI_ADDR_W-1:4]] = merged;
    end
  endfunction

  function automatic void count_stale(hv_dram_burst read);
    for (int unsigned i = 0; i <= read.len; i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = read.addr + AXI_ADDR_W'(16 * i);
      if (issue_image.exists(addr[AXI_ADDR_W-1:4]) &&
          issue_image[addr[AXI_ADDR_W-1:4]] != read.data[i]) begin
        stale_reads++;
        if (stale_reads <= report_limit) begin
          tb_note($sformatf("DRAM: cycle %0d, read at 0x%010h, %0d beats, returns at 0x%010h the data of a write issued before the last one there",
                            cycle, read.addr, read.len + 1, addr));
        end
        return;
      end
    end
  endfunction

  // Record write: every data write of the context issued before the job
  // record of the job before has its response. A job starts at the earliest
  // while the record of the job before it is pending, so each write issued
  // before that record belongs to this job or an earlier one. Whether the
  // job's later writes are answered is checked by the pixels that its records
  // find final. Frame-slot write: the slot is not named by an output record
  // that software still holds.
  function automatic void check_write_order(hv_dram_burst write);
    hv_dram_burst pending[$];
    int           ctx;
    ctx = write.port_ctx;
    if (ctx < 0) return;
    if (write.port_win == WIN_COMP) begin
      pending = write_list;
      foreach (resp_list[i]) pending.push_back(resp_list[i]);
      foreach (pending[i]) begin
        if (pending[i].port_ctx == ctx && data_window(pending[i].port_win) &&
            pending[i].issued < job_record_issue[ctx]) begin
          order_fail($sformatf(
                     "[record_order] DRAM: record write of context %0d at 0x%010h issued at cycle %0d while its data write at 0x%010h (window %0d, issued at cycle %0d) has no response",
                     ctx, write.addr, cycle, pending[i].addr, pending[i].port_win,
                     pending[i].issued));
          return;
        end
      end
      check_record_job(write, pending);
    end
    if (write.slot >= 0 && write.slot < 32 && store.slot_final[ctx][write.slot]) begin
      order_fail($sformatf(
                 "[slot_final] DRAM: write of context %0d at 0x%010h issued at cycle %0d into frame slot %0d, whose output record was written at cycle %0d and which is not released",
                 ctx, write.addr, cycle, write.slot, store.slot_final_time[ctx][write.slot]));
    end
  endfunction

  // ==========================================================================
  // Job attribution
  // ==========================================================================

  // A job writes nothing before its start in E, and the job after the next
  // one starts only once the records of this job are written. So at any
  // record write of a context, each data write issued before the context's
  // last job start belongs to the job of that record or an earlier one.
  function automatic void note_job_start(int ctx);
    job_start[ctx] = cycle;
    for (int s = 0; s < 32; s++) begin
      if (slot_open[ctx][s] && slot_fence[ctx][s] == 0) slot_fence[ctx][s] = cycle;
    end
  endfunction

  // Slot pictures are forgotten when the context is enabled again, because
  // its DPB starts empty and a drained picture is never output
  function automatic void forget_slots(int ctx);
    for (int s = 0; s < 32; s++) slot_open[ctx][s] = 0;
  endfunction

  function automatic void check_record_job(hv_dram_burst write, ref hv_dram_burst pending[$]);
    int ctx;
    ctx = write.port_ctx;
    foreach (pending[i]) begin
      if (pending[i].port_ctx == ctx && data_window(pending[i].port_win) &&
          pending[i].issued < job_start[ctx]) begin
        order_fail($sformatf(
                   "[record_job] DRAM: record write of context %0d at 0x%010h issued at cycle %0d while the data write at 0x%010h (window %0d, issued at cycle %0d, before the job start at cycle %0d) has no response",
                   ctx, write.addr, cycle, pending[i].addr, pending[i].port_win,
                   pending[i].issued, job_start[ctx]));
        return;
      end
    end
  endfunction

  // The writes of a slot's picture belong to the job that decodes it, and
  // every read of the slot from the next job start of the context on comes
  // from a later job (a job never reads its own slot, and the records of
  // the job before the writer are written by then). Such a read is a
  // reference read, so the picture's writes must all have their responses
  // (Interface Specification, section 8.1, rule O2).
  function automatic void note_slot_write(hv_dram_burst write);
    int ctx;
    int s;
    ctx = write.port_ctx;
    s   = write.slot;
    if (ctx < 0 || s < 0 || s >= 32) return;
    if (!slot_open[ctx][s]) begin
      slot_open[ctx][s]    = 1;
      slot_fence[ctx][s]   = 0;
      slot_read_at[ctx][s] = 0;
      return;
    end
    if (slot_read_at[ctx][s] != 0) begin
      order_fail($sformatf(
                 "[reference_order] DRAM: write of context %0d at 0x%010h issued at cycle %0d into frame slot %0d, which the context read at 0x%010h at cycle %0d, after its job start at cycle %0d",
                 ctx, write.addr, cycle, s, slot_read_addr[ctx][s], slot_read_at[ctx][s],
                 slot_fence[ctx][s]));
      // One report per picture
      slot_read_at[ctx][s] = 0;
      slot_fence[ctx][s]   = 64'hFFFF_FFFF_FFFF_FFFF;
    end
  endfunction

  function automatic void note_slot_read(hv_dram_burst read);
    int ctx;
    int s;
    ctx = read.port_ctx;
    s   = read.slot;
    if (ctx < 0 || s < 0 || s >= 32 || !slot_open[ctx][s]) return;
    if (slot_fence[ctx][s] != 0 && cycle >= slot_fence[ctx][s] && slot_read_at[ctx][s] == 0) begin
      slot_read_at[ctx][s]   = cycle;
      slot_read_addr[ctx][s] = read.addr;
    end
  endfunction

  // Reference read: no write of the same frame slot of the context is
  // without its response, because a job never reads the slot it decodes
  function automatic void check_read_order(hv_dram_burst read);
    hv_dram_burst pending[$];
    if (read.port_ctx < 0 || read.slot < 0) return;
    pending = write_list;
    foreach (resp_list[i]) pending.push_back(resp_list[i]);
    foreach (pending[i]) begin
      if (pending[i].port_ctx == read.port_ctx && pending[i].slot == read.slot) begin
        order_fail($sformatf(
                   "[slot_order] DRAM: reference read of context %0d at 0x%010h issued at cycle %0d from frame slot %0d while the write of that slot at 0x%010h (issued at cycle %0d) has no response",
                   read.port_ctx, read.addr, cycle, read.slot, pending[i].addr,
                   pending[i].issued));
        return;
      end
    end
  endfunction

  // Record words of a completed completion-window burst. An output record
  // makes its slot final until software releases it.
  function automatic void note_records(hv_dram_burst write);
    for (int unsigned i = 0; i <= write.len; i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      dram_record_t          entry;
      addr = write.addr + AXI_ADDR_W'(16 * i);
      if (addr[4:0] != 5'd0 || write.strb[i][3:0] != 4'hF) continue;
      entry.ctx       = write.port_ctx;
      entry.addr      = addr;
      entry.word0     = write.data[i][31:0];
      entry.aw_time   = write.issued;
      entry.done_time = 0;
      entry.resp      = write.resp;
      if (record_log) records.push_back(entry);
      if (entry.word0[7:0] == REC_TYPE_JOB && write.port_ctx >= 0) begin
        job_record_issue[write.port_ctx] = write.issued;
      end
      if (entry.word0[7:0] == REC_TYPE_OUTPUT && write.port_ctx >= 0) begin
        slot_open[write.port_ctx][entry.word0[12:8]]             = 0;
        store.slot_final[write.port_ctx][entry.word0[12:8]]      = 1;
        store.slot_final_time[write.port_ctx][entry.word0[12:8]] = write.issued;
      end
    end
  endfunction

  function automatic void note_record_done(hv_dram_burst write);
    foreach (records[i]) begin
      if (records[i].done_time == 0 && records[i].addr >= write.addr &&
          records[i].addr < write.addr + 16 * (write.len + 1)) begin
        records[i].done_time = cycle;
      end
    end
  endfunction

  // Transactions of a context at the port: reads not fully returned and
  // writes without their response
  function automatic int unsigned outstanding(int ctx);
    int unsigned count;
    count = 0;
    foreach (read_list[i]) if (read_list[i].port_ctx == ctx) count++;
    if (read_cur != null && read_cur.port_ctx == ctx) count++;
    foreach (write_list[i]) if (write_list[i].port_ctx == ctx) count++;
    foreach (resp_list[i]) if (resp_list[i].port_ctx == ctx) count++;
    return count;
  endfunction

  final begin
    if (war_reports > report_limit || order_reports > report_limit ||
        waw_reports > report_limit) begin
      $display("NOTE: DRAM ordering checks failed %0d times (write over a read), %0d times (record or reference order) and %0d times (write over an unanswered write), the first %0d of each shown",
               war_count, order_count, waw_count, report_limit);
    end
  end

  // ==========================================================================
  // Channel process
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_list.delete();
      write_list.delete();
      resp_list.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      last_write_id.delete();
      issue_image.delete();
      read_cur   = null;
      reads_out  = 0;
      writes_out = 0;
      for (int c = 0; c < NUM_CTX; c++) last_issue[c] = 0;
      for (int c = 0; c < NUM_CTX; c++) job_record_issue[c] = 0;
      for (int c = 0; c < NUM_CTX; c++) job_start[c] = 0;
      for (int c = 0; c < NUM_CTX; c++) forget_slots(c);
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
    end else begin
      cycle++;

      // Read address
      if (arvalid_i && arready_o) begin
        hv_dram_burst burst;
        check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i);
        reads_out++;
        if (reads_out > max_reads_seen) max_reads_seen = reads_out;
        if (reads_out > MAX_READS) begin
          tb_fail($sformatf("DRAM: %0d reads outstanding, limit %0d", reads_out, MAX_READS));
        end
        if (check_o1) begin
          foreach (write_list[i]) begin
            if (overlaps(write_list[i], araddr_i, arlen_i + 1)) begin
              tb_fail($sformatf("DRAM: read at 0x%010h overlaps a write without response", araddr_i
                      ));
            end
          end
          foreach (resp_list[i]) begin
            if (overlaps(resp_list[i], araddr_i, arlen_i + 1)) begin
              tb_fail($sformatf("DRAM: read at 0x%010h overlaps a write without response", araddr_i
                      ));
            end
          end
        end
        burst          = new();
        burst.owner    = store.note_burst(araddr_i, arlen_i + 1, 1'b0, cycle);
        burst.id       = arid_i;
        burst.addr     = araddr_i;
        burst.len      = arlen_i;
        burst.beat     = 0;
        burst.ready_at = pick_latency() + slow_extra(1'b0, araddr_i);
        burst.resp     = store.is_error_page(araddr_i, arlen_i + 1) ? RESP_SLVERR : RESP_OKAY;
        port_owner(burst, 1'b0);
        if (check_order) check_read_order(burst);
        if (check_order) note_slot_read(burst);
        if (burst.resp != RESP_OKAY) error_responses++;
        for (int unsigned i = 0; i <= arlen_i; i++) begin
          burst.data.push_back(store.read_beat(araddr_i + 16 * i));
        end
        if (write_stats) count_stale(burst);
        read_list.push_back(burst);
      end

      // Read data: bursts are not interleaved
      if (rvalid_o && rready_i) begin
        read_cur.beat++;
        if (read_cur.beat > read_cur.len) begin
          read_cur = null;
          reads_out--;
        end
      end
      if (!rvalid_o || rready_i) begin
        if (read_cur == null) begin
          int index;
          index = pick_ready(read_list);
          if (index >= 0) begin
            read_cur = read_list[index];
            read_list.delete(index);
          end
        end
        if (read_cur != null && !chance(gap_percent)) begin
          rvalid_o <= 1'b1;
          rid_o    <= read_cur.id;
          rdata_o  <= read_cur.data[read_cur.beat];
          rresp_o  <= read_cur.resp;
          rlast_o  <= (read_cur.beat == read_cur.len);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end

      // Write address
      if (awvalid_i && awready_o) begin
        hv_dram_burst burst;
        check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i);
        writes_out++;
        if (writes_out > max_writes_seen) max_writes_seen = writes_out;
        if (writes_out > MAX_WRITES) begin
          tb_fail($sformatf("DRAM: %0d writes outstanding, limit %0d", writes_out, MAX_WRITES));
        end
        burst          = new();
        burst.owner    = store.note_burst(awaddr_i, awlen_i + 1, 1'b1, cycle);
        burst.id       = awid_i;
        burst.addr     = awaddr_i;
        burst.len      = awlen_i;
        burst.beat     = 0;
        burst.ready_at = 0;
        burst.resp     = RESP_OKAY;
        if (store.is_error_page(awaddr_i, awlen_i + 1)) begin
          burst.resp = RESP_SLVERR;
        end else if (store.take_write_error(awaddr_i, awlen_i + 1, cycle)) begin
          burst.resp  = RESP_SLVERR;
          burst.extra = error_write_delay;
        end
        port_owner(burst, 1'b1);
        if (check_war) check_write_after_read(burst);
        if (check_order) check_write_order(burst);
        if (check_order) note_slot_write(burst);
        if (check_waw) note_earlier_writes(burst);
        if (write_stats) count_rewrite(burst);
        write_list.push_back(burst);
      end

      // Write data, which may arrive ahead of its address
      if (wvalid_i && wready_o) begin
        early_data.push_back(wdata_i);
        early_strb.push_back(wstrb_i);
        early_last.push_back(wlast_i);
      end
      while (write_list.size() != 0 && early_data.size() != 0) begin
        hv_dram_burst burst;
        bit           last;
        burst = write_list[0];
        burst.data.push_back(early_data.pop_front());
        burst.strb.push_back(early_strb.pop_front());
        last = early_last.pop_front();
        if (last != (burst.data.size() == burst.len + 1)) begin
          tb_fail($sformatf(
                  "DRAM: WLAST %0d on beat %0d of a %0d-beat write at 0x%010h",
                  last,
                  burst.data.size() - 1,
                  burst.len + 1,
                  burst.addr
                  ));
        end
        if (burst.data.size() == burst.len + 1) begin
          if (check_waw) check_write_after_write(burst);
          if (write_stats) note_issue_image(burst);
          burst.earlier.delete();
          burst.ready_at = pick_latency(1'b1) + write_delay + burst.extra + slow_extra(1'b1, burst.addr);
          if (burst.port_win == WIN_COMP) note_records(burst);
          resp_list.push_back(burst);
          void'(write_list.pop_front());
        end
      end

      // Write response. The data of a burst is held until its response is
      // given and lands in DRAM only then, as a memory that answers IDs out
      // of order may do.
      if (bvalid_o && bready_i) begin
        int index;
        index = -1;
        foreach (resp_list[i]) begin
          if (index < 0 && resp_list[i].id == bid_o) index = i;
        end
        if (resp_list[index].resp == RESP_OKAY) begin
          for (int unsigned i = 0; i <= resp_list[index].len; i++) begin
            store.write_beat(resp_list[index].addr + 16 * i, resp_list[index].data[i],
                             resp_list[index].strb[i]);
          end
        end
        resp_list[index].answered = cycle;
        store.note_write_done(resp_list[index].addr, cycle);
        if (resp_list[index].resp != RESP_OKAY) error_responses++;
        if (resp_list[index].port_win == WIN_COMP) note_record_done(resp_list[index]);
        resp_list.delete(index);
        writes_out--;
      end
      if (!bvalid_o || bready_i) begin
        int index;
        index = pick_ready(resp_list);
        if (index >= 0 && hold_writes && resp_list[index].addr >= hold_base &&
            resp_list[index].addr < hold_base + hold_bytes) begin
          index = -1;
        end
        if (index >= 0 && !chance(gap_percent)) begin
          bvalid_o <= 1'b1;
          bid_o    <= resp_list[index].id;
          bresp_o  <= resp_list[index].resp;
          // Move it to the front of its ID so the handshake finds it
          if (index != 0) begin
            hv_dram_burst chosen;
            chosen = resp_list[index];
            resp_list.delete(index);
            resp_list.push_front(chosen);
          end
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      awready_o <= chance(ready_percent);
      wready_o  <= chance(ready_percent);
      arready_o <= chance((read_ready_percent < 0) ? ready_percent : read_ready_percent);
    end
  end

endmodule
