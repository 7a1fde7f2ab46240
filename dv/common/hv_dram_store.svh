// ============================================================================
// hv_dram_store.svh : sparse DRAM contents, windows and bank model
// ============================================================================

typedef struct {
  bit                    write;
  logic [AXI_ADDR_W-1:0] addr;
  int unsigned           beats;
  longint unsigned       issue_time;
  longint unsigned       done_time;
  int                    owner;
} dram_access_t;

// Contexts and windows of the client requests that claim one beat, oldest first
class hv_beat_claims;
  int ctx[$];
  int win[$];
endclass

class hv_dram_store;

  // ==========================================================================
  // Contents
  // ==========================================================================

  logic            [AXI_DATA_W-1:0] beats[bit                   [AXI_ADDR_W-5:0]];

  // Windows registered by the test, per context
  bit                               win_valid        [NUM_CTX]                    [NUM_WIN];
  longint unsigned                  win_base         [NUM_CTX]                    [NUM_WIN];
  longint unsigned                  win_size         [NUM_CTX]                    [NUM_WIN];
  bit                               check_access_type                                        = 1;
  bit                               check_windows                                            = 1;

  // Slot stride per context, and frame slots named by an output record
  // and not yet released through SLOT_REL
  longint unsigned                  slot_stride      [NUM_CTX];
  bit                               slot_final       [NUM_CTX]                    [32];
  longint unsigned                  slot_final_time  [NUM_CTX]                    [32];

  // Pages that answer SLVERR
  bit                               error_pages[bit             [    PAGE_W-1:0]];

  // One write burst inside a range that answers SLVERR, once armed
  bit                               error_write_armed                                        = 0;
  longint unsigned                  error_write_base;
  longint unsigned                  error_write_size;
  longint unsigned                  error_write_addr;
  longint unsigned                  error_write_time                                         = 0;

  // Bank and row model
  dram_map_t                        map;
  int                               open_row[int];
  longint unsigned                  activations;

  // Traffic counters
  longint unsigned                  read_bursts;
  longint unsigned                  write_bursts;
  longint unsigned                  read_beats;
  longint unsigned                  write_beats;
  longint unsigned                  violations;

  // Issuer check, for a bench that reports every client request of the
  // memory unit through note_request. Each burst beat must then match a
  // request of one context that lies inside the window the request names.
  bit                               check_issuer                                             = 0;
  bit                               report_only                                              = 0;
  hv_beat_claims                    rd_claims[bit               [AXI_ADDR_W-5:0]];
  hv_beat_claims                    wr_claims[bit               [AXI_ADDR_W-5:0]];
  hv_beat_claims                    rd_strays[bit               [AXI_ADDR_W-5:0]];
  hv_beat_claims                    wr_strays[bit               [AXI_ADDR_W-5:0]];
  longint unsigned                  requests                 [NUM_CTX];
  longint unsigned                  requests_outside         [NUM_CTX];
  longint unsigned                  violations_ctx           [NUM_CTX];
  longint unsigned                  unclaimed;

  // Optional access log, for ordering checks
  bit                               log_enable                                               = 0;
  dram_access_t                     log              [      $];

  function new();
    map.bank_lo   = 5'd13;
    map.bank_w_m1 = 2'd2;
    map.row_lo    = 5'd16;
    clear_counters();
  endfunction

  function void clear_counters();
    activations  = 0;
    read_bursts  = 0;
    write_bursts = 0;
    read_beats   = 0;
    write_beats  = 0;
    violations   = 0;
    unclaimed    = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      requests[c]         = 0;
      requests_outside[c] = 0;
      violations_ctx[c]   = 0;
    end
  endfunction

  // Unwritten beats read as a function of their address, so a misrouted
  // or misaddressed response differs from the expected one.
  function logic [AXI_DATA_W-1:0] fill_value(logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] index;
    index = addr[35:4];
    return {index ^ 32'hA5C3_0F5A, ~index, index * 32'd2654435761, index};
  endfunction

  // ==========================================================================
  // Beat and word access
  // ==========================================================================

  function logic [AXI_DATA_W-1:0] read_beat(logic [AXI_ADDR_W-1:0] addr);
    bit [AXI_ADDR_W-5:0] index;
    index = addr[AXI_ADDR_W-1:4];
    if (beats.exists(index)) return beats[index];
    return fill_value(addr);
  endfunction

  function void write_beat(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data,
                           logic [AXI_STRB_W-1:0] strb = '1);
    logic [AXI_DATA_W-1:0] merged;
    merged = read_beat(addr);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    end
    beats[addr[AXI_ADDR_W-1:4]] = merged;
  endfunction

  function logic [31:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] beat;
    beat = read_beat(addr);
    return beat[32*addr[3:2]+:32];
  endfunction

  function void write_word(logic [AXI_ADDR_W-1:0] addr, logic [31:0] data);
    logic [AXI_DATA_W-1:0] beat;
    logic [AXI_STRB_W-1:0] strb;
    beat = '0;
    beat[32*addr[3:2]+:32] = data;
    strb = AXI_STRB_W'(4'hF) << (4 * addr[3:2]);
    write_beat(addr, beat, strb);
  endfunction

  function void fill_zero(logic [AXI_ADDR_W-1:0] addr, int unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 16) begin
      write_beat(addr + offset, '0);
    end
  endfunction

  // ==========================================================================
  // Windows
  // ==========================================================================

  function void set_window(int ctx, int win, longint unsigned base, longint unsigned size);
    win_valid[ctx][win] = (size != 0);
    win_base[ctx][win]  = base;
    win_size[ctx][win]  = size;
  endfunction

  function void clear_windows(int ctx);
    for (int w = 0; w < NUM_WIN; w++) win_valid[ctx][w] = 0;
    for (int s = 0; s < 32; s++) slot_final[ctx][s] = 0;
  endfunction

  function void set_slot_stride(int ctx, longint unsigned stride);
    slot_stride[ctx] = stride;
    for (int s = 0; s < 32; s++) slot_final[ctx][s] = 0;
  endfunction

  function void release_slot(int ctx, int slot);
    if (slot >= 0 && slot < 32) slot_final[ctx][slot] = 0;
  endfunction

  // Frame slot of an address in the frame-store window, -1 outside. The
  // bank pattern never moves an address into another slot.
  function int slot_of(int ctx, logic [AXI_ADDR_W-1:0] addr);
    longint unsigned offset;
    if (ctx < 0 || !win_valid[ctx][WIN_FRAME] || slot_stride[ctx] == 0) return -1;
    if (longint'(addr) < win_base[ctx][WIN_FRAME]) return -1;
    offset = longint'(addr) - win_base[ctx][WIN_FRAME];
    if (offset >= win_size[ctx][WIN_FRAME]) return -1;
    return int'(offset / slot_stride[ctx]);
  endfunction

  static function bit win_readable(int win);
    return win inside {WIN_BITSTREAM, WIN_DESC, WIN_FRAME, WIN_WORK};
  endfunction

  static function bit win_writable(int win);
    return win inside {WIN_COMP, WIN_FRAME, WIN_WORK, WIN_OUTPUT};
  endfunction

  // Returns the owning context, or -1 when no registered window of the
  // right access type holds the whole burst.
  function int find_owner(logic [AXI_ADDR_W-1:0] addr, int unsigned bytes, bit write,
                          output int win_found);
    longint unsigned first;
    longint unsigned last;
    first = longint'(addr);
    last = first + bytes - 1;
    win_found = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        if (!win_valid[c][w]) continue;
        if (first < win_base[c][w] || last >= win_base[c][w] + win_size[c][w]) continue;
        if (check_access_type && write && !win_writable(w)) continue;
        if (check_access_type && !write && !win_readable(w)) continue;
        win_found = w;
        return c;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Issuer check
  // ==========================================================================

  function bit inside_window(int ctx, int win, longint unsigned first, longint unsigned bytes);
    if (ctx < 0 || ctx >= NUM_CTX || win < 0 || win >= NUM_WIN) return 0;
    if (!win_valid[ctx][win]) return 0;
    return first >= win_base[ctx][win] && first + bytes <= win_base[ctx][win] + win_size[ctx][win];
  endfunction

  function void clear_claims();
    rd_claims.delete();
    wr_claims.delete();
    rd_strays.delete();
    wr_strays.delete();
  endfunction

  function void push_claim(bit write, bit stray, bit [AXI_ADDR_W-5:0] index, int ctx, int win);
    hv_beat_claims entry;
    case ({write, stray})
      2'b00: begin
        if (!rd_claims.exists(index)) rd_claims[index] = new();
        entry = rd_claims[index];
      end
      2'b10: begin
        if (!wr_claims.exists(index)) wr_claims[index] = new();
        entry = wr_claims[index];
      end
      2'b01: begin
        if (!rd_strays.exists(index)) rd_strays[index] = new();
        entry = rd_strays[index];
      end
      default: begin
        if (!wr_strays.exists(index)) wr_strays[index] = new();
        entry = wr_strays[index];
      end
    endcase
    entry.ctx.push_back(ctx);
    entry.win.push_back(win);
  endfunction

  // A client request as the memory unit accepts it. Every beat gets its
  // final address, after the bank pattern of its slot, and is claimed for
  // the context when it lies inside the named window and that window allows
  // the access. Other beats are kept apart to name the context if they are
  // ever issued.
  function void note_request(int ctx, int win, bit write, logic [AXI_ADDR_W-1:0] addr,
                             int unsigned beat_count, bit swz, int slot, dram_map_t req_map);
    bit outside;
    bit kind_ok;
    outside = 0;
    kind_ok = write ? win_writable(win) : win_readable(win);
    requests[ctx]++;
    for (int unsigned i = 0; i < beat_count; i++) begin
      logic [AXI_ADDR_W-1:0] beat_addr;
      beat_addr = addr + AXI_ADDR_W'(16 * i);
      if (swz) beat_addr = swizzle(beat_addr, SLOT_W'(slot), req_map);
      if (kind_ok && inside_window(ctx, win, longint'(beat_addr), 16)) begin
        push_claim(write, 1'b0, beat_addr[AXI_ADDR_W-1:4], ctx, win);
      end else begin
        outside = 1;
        push_claim(write, 1'b1, beat_addr[AXI_ADDR_W-1:4], ctx, win);
      end
    end
    if (outside) begin
      requests_outside[ctx]++;
      if (requests_outside[ctx] <= 8) begin
        tb_note($sformatf("context %0d %s request at 0x%010h, %0d beats, window %0d, slot %0d swz %0d: outside its window",
                          ctx, write ? "write" : "read", addr, beat_count, win, slot, swz));
      end
    end
  endfunction

  function void report_issuer(string what);
    if (report_only) tb_note(what);
    else tb_fail(what);
  endfunction

  // Issuing context of a burst, or -1 after a failure
  function int claim_burst(logic [AXI_ADDR_W-1:0] addr, int unsigned beat_count, bit write);
    int owner;
    owner = -2;
    for (int unsigned i = 0; i < beat_count; i++) begin
      logic [AXI_ADDR_W-1:0] beat_addr;
      bit [AXI_ADDR_W-5:0]   index;
      int                    ctx;
      int                    win;
      beat_addr = addr + AXI_ADDR_W'(16 * i);
      index     = beat_addr[AXI_ADDR_W-1:4];
      ctx       = -1;
      if (write && wr_claims.exists(index) && wr_claims[index].ctx.size() != 0) begin
        ctx = wr_claims[index].ctx.pop_front();
        win = wr_claims[index].win.pop_front();
        if (wr_claims[index].ctx.size() == 0) wr_claims.delete(index);
      end else if (!write && rd_claims.exists(index) && rd_claims[index].ctx.size() != 0) begin
        ctx = rd_claims[index].ctx.pop_front();
        win = rd_claims[index].win.pop_front();
        if (rd_claims[index].ctx.size() == 0) rd_claims.delete(index);
      end
      if (ctx < 0) begin
        hv_beat_claims stray;
        stray = null;
        if (write && wr_strays.exists(index)) stray = wr_strays[index];
        if (!write && rd_strays.exists(index)) stray = rd_strays[index];
        violations++;
        if (stray != null) begin
          violations_ctx[stray.ctx[0]]++;
          report_issuer($sformatf(
                  "DRAM: %s beat at 0x%010h issued for a request of context %0d outside its window %0d",
                  write ? "write" : "read", beat_addr, stray.ctx[0], stray.win[0]));
        end else begin
          unclaimed++;
          report_issuer($sformatf("DRAM: %s beat at 0x%010h (burst 0x%010h, %0d beats) matches no client request",
                            write ? "write" : "read", beat_addr, addr, beat_count));
        end
        return -1;
      end
      if (owner == -2) begin
        owner = ctx;
      end else if (owner != ctx) begin
        violations++;
        violations_ctx[ctx]++;
        report_issuer($sformatf("DRAM: %s burst at 0x%010h holds beats of contexts %0d and %0d",
                          write ? "write" : "read", addr, owner, ctx));
        return -1;
      end
    end
    return owner;
  endfunction

  // ==========================================================================
  // Burst accounting: windows, banks, counters
  // ==========================================================================

  function int note_burst(logic [AXI_ADDR_W-1:0] addr, int unsigned beat_count, bit write,
                          longint unsigned now);
    int owner;
    int win;
    int bank;
    int row;
    int bank_bits;
    dram_access_t entry;

    if (write) begin
      write_bursts++;
      write_beats += beat_count;
    end else begin
      read_bursts++;
      read_beats += beat_count;
    end

    // One activation per burst that opens a new row in its bank
    bank_bits = int'(map.bank_w_m1) + 1;
    bank = int'((addr >> map.bank_lo) & ((1 << bank_bits) - 1));
    row = int'(addr >> map.row_lo);
    if (!open_row.exists(bank) || open_row[bank] != row) begin
      activations++;
      open_row[bank] = row;
    end

    if (check_issuer) begin
      owner = claim_burst(addr, beat_count, write);
    end else begin
      owner = find_owner(addr, beat_count * 16, write, win);
    end
    if (!check_issuer && check_windows && owner < 0) begin
      violations++;
      tb_fail($sformatf(
              "DRAM: %s burst at 0x%010h, %0d beats, outside every registered window",
              write ? "write" : "read",
              addr,
              beat_count
              ));
    end

    if (log_enable) begin
      entry.write      = write;
      entry.addr       = addr;
      entry.beats      = beat_count;
      entry.issue_time = now;
      entry.done_time  = 0;
      entry.owner      = owner;
      log.push_back(entry);
    end
    return owner;
  endfunction

  function void note_write_done(logic [AXI_ADDR_W-1:0] addr, longint unsigned now);
    if (!log_enable) return;
    foreach (log[i]) begin
      if (log[i].write && log[i].addr == addr && log[i].done_time == 0) begin
        log[i].done_time = now;
        return;
      end
    end
  endfunction

  function void arm_write_error(longint unsigned base, longint unsigned size);
    error_write_base  = base;
    error_write_size  = size;
    error_write_armed = 1;
  endfunction

  function bit take_write_error(logic [AXI_ADDR_W-1:0] addr, int unsigned beat_count,
                                longint unsigned now);
    if (!error_write_armed) return 0;
    if (longint'(addr) < error_write_base ||
        longint'(addr) + 16 * beat_count > error_write_base + error_write_size) begin
      return 0;
    end
    error_write_armed = 0;
    error_write_addr  = longint'(addr);
    error_write_time  = now;
    return 1;
  endfunction

  function bit is_error_page(logic [AXI_ADDR_W-1:0] addr, int unsigned beat_count);
    for (int unsigned i = 0; i < beat_count; i++) begin
      logic [AXI_ADDR_W-1:0] beat_addr;
      beat_addr = addr + 16 * i;
      if (error_pages.exists(beat_addr[AXI_ADDR_W-1:PAGE_SHIFT])) return 1;
    end
    return 0;
  endfunction

endclass

// One AXI burst inside the DRAM model
class hv_dram_burst;
  logic            [  AXI_ID_W-1:0] id;
  logic            [AXI_ADDR_W-1:0] addr;
  int unsigned                      len;
  longint unsigned                  ready_at;
  logic            [           1:0] resp;
  int                               owner;
  logic            [AXI_DATA_W-1:0] data     [$];
  logic            [AXI_STRB_W-1:0] strb     [$];
  int unsigned                      beat;

  // Context, window and frame slot named by the registered windows
  int                               port_ctx = -1;
  int                               port_win = -1;
  int                               slot     = -1;
  longint unsigned                  issued;
  int unsigned                      extra;

  // Write only: cycle of its response, and the unanswered writes of other
  // IDs over its addresses when it was issued
  longint unsigned                  answered;
  hv_dram_burst                     earlier  [$];
endclass

// One record write of the completion window
typedef struct {
  int                    ctx;
  logic [AXI_ADDR_W-1:0] addr;
  logic [31:0]           word0;
  longint unsigned       aw_time;
  longint unsigned       done_time;
  logic [1:0]            resp;
} dram_record_t;
