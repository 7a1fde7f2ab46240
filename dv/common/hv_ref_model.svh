// ============================================================================
// hv_ref_model.svh : reference model of registers, records and WDRR
// ============================================================================

typedef logic [7:0][31:0] rec_words_t;

// ============================================================================
// Descriptor and record formats
// ============================================================================

function automatic rec_words_t desc_words(job_desc_t desc);
  rec_words_t words;
  words    = '0;
  words[0] = desc.addr[31:0];
  words[1] = {24'd0, desc.addr[39:32]};
  words[2] = desc.length;
  words[3] = desc.budget;
  words[4] = desc.tag;
  words[5] = {30'd0, desc.nv12_en, desc.eos};
  words[6] = desc.nv12_addr[31:0];
  words[7] = {desc.nv12_stride, 8'd0, desc.nv12_addr[39:32]};
  return words;
endfunction

function automatic rec_words_t job_record_words(job_result_t result, logic [31:0] tag,
                                                logic [15:0] desc_index);
  rec_words_t words;
  words    = '0;
  words[0] = {result.errors, 4'd0, result.status, REC_TYPE_JOB};
  words[1] = tag;
  words[2] = 32'(result.mbs_decoded);
  words[3] = 32'(result.mbs_concealed);
  words[4] = result.cycles[31:0];
  words[5] = {16'd0, result.cycles[47:32]};
  words[6] = {16'd0, desc_index};
  return words;
endfunction

function automatic rec_words_t output_record_words(out_rec_t rec);
  rec_words_t words;
  words    = '0;
  words[0] = {15'd0, rec.damaged, 3'd0, rec.slot, REC_TYPE_OUTPUT};
  words[1] = rec.poc;
  words[2] = {3'd0, rec.crop_y, 3'd0, rec.crop_x};
  words[3] = {3'd0, rec.crop_h, 3'd0, rec.crop_w};
  words[4] = rec.tag;
  return words;
endfunction

// ============================================================================
// Register model
// ============================================================================

class hv_reg_model;

  // Global page
  logic       [31:0] glb_ctrl;
  logic       [31:0] switch_n;
  logic       [31:0] quantum;
  logic       [31:0] dram_map;
  logic       [31:0] irq_enable;

  // Context pages
  ctx_state_e        state         [NUM_CTX];
  bit                enabled       [NUM_CTX];
  bit                enable_unknown[NUM_CTX];
  logic       [31:0] sched         [NUM_CTX];
  logic       [31:0] rings         [NUM_CTX];
  logic       [31:0] slots         [NUM_CTX];
  logic       [31:0] stride        [NUM_CTX];
  logic       [31:0] win_base      [NUM_CTX] [NUM_WIN];
  logic       [31:0] win_size      [NUM_CTX] [NUM_WIN];
  logic       [31:0] desc_pi       [NUM_CTX];
  logic       [31:0] comp_ci       [NUM_CTX];
  logic       [31:0] error         [NUM_CTX];
  logic       [31:0] error_known   [NUM_CTX];

  function new();
    reset();
  endfunction

  function void reset();
    glb_ctrl   = 32'd0;
    switch_n   = 32'd16;
    quantum    = 32'd2048;
    dram_map   = 32'h0010_020D;
    irq_enable = 32'd0;
    for (int c = 0; c < NUM_CTX; c++) begin
      state[c]          = CTX_IDLE;
      enabled[c]        = 0;
      enable_unknown[c] = 0;
      sched[c]          = 32'h10;
      rings[c]          = 0;
      slots[c]          = 0;
      stride[c]         = 0;
      desc_pi[c]        = 0;
      comp_ci[c]        = 0;
      error[c]          = 0;
      error_known[c]    = 32'h0000_FFFF;
      for (int w = 0; w < NUM_WIN; w++) begin
        win_base[c][w] = 0;
        win_size[c][w] = 0;
      end
    end
  endfunction

  function bit all_idle();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!(state[c] inside {CTX_IDLE, CTX_HALTED})) return 0;
    end
    return 1;
  endfunction

  function bit configurable(int c);
    return state[c] inside {CTX_IDLE, CTX_HALTED};
  endfunction

  function dram_map_t map();
    return dram_map_from_reg(dram_map);
  endfunction

  // Frame-store base and slot stride in pages against the pattern block
  function bit aligned(int c);
    longint unsigned block_pages;
    block_pages = pattern_block_bytes(map()) >> PAGE_SHIFT;
    if (block_pages <= 1) return 1;
    return (longint'(win_base[c][WIN_FRAME]) % block_pages == 0) &&
           (longint'(stride[c]) % block_pages == 0);
  endfunction

  // The testbench reports drains that it has seen complete
  function void drained(int c, bit halted);
    state[c] = halted ? CTX_HALTED : CTX_IDLE;
    if (!halted) enabled[c] = 0;
  endfunction

  // Bits the design sets on its own, which the test expects
  function void expect_error(int c, int bit_index);
    error[c][bit_index] = 1'b1;
  endfunction

  function void error_unknown(int c, int bit_index);
    error_known[c][bit_index] = 1'b0;
  endfunction

  // ==========================================================================
  // Writes
  // ==========================================================================

  function void write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    if (strb != 4'hF) return;
    if (addr < CTX_PAGE_BASE) begin
      write_global(addr, data);
    end else if (addr < CTX_PAGE_BASE + NUM_CTX * 16'h100) begin
      write_context(int'((addr - CTX_PAGE_BASE) >> CTX_PAGE_SHIFT), addr[7:0], data);
    end
  endfunction

  function void write_global(logic [15:0] addr, logic [31:0] data);
    case (addr)
      REG_CTRL:       glb_ctrl = data & 32'h1;
      REG_SWITCH_N:   switch_n = data & 32'hFF;
      REG_QUANTUM:    quantum = data & 32'hF_FFFF;
      REG_DRAM_MAP:   if (all_idle() && data[4:0] >= 8) dram_map = data & 32'h001F_031F;
      REG_IRQ_ENABLE: irq_enable = data;
      default:        ;
    endcase
  endfunction

  function void write_config(int c, ref logic [31:0] target, input logic [31:0] value);
    if (configurable(c)) begin
      target = value;
    end else begin
      error[c][ERR_CONFIG] = 1'b1;
    end
  endfunction

  function void write_context(int c, logic [7:0] offset, logic [31:0] data);
    int w;
    case (offset)
      CREG_CTRL: begin
        if (data[1] && state[c] == CTX_ACTIVE) begin
          state[c] = CTX_DRAINING;
          enable_unknown[c] = 1;
        end else if (!data[0] && enabled[c]) begin
          enabled[c] = 0;
          enable_unknown[c] = 0;
          if (state[c] == CTX_ACTIVE) state[c] = CTX_DRAINING;
          else if (state[c] == CTX_HALTED) state[c] = CTX_IDLE;
        end else if (data[0] && !enabled[c] && state[c] == CTX_IDLE) begin
          if (aligned(c)) begin
            enabled[c] = 1;
            state[c]   = CTX_ACTIVE;
          end else begin
            error[c][ERR_CONFIG] = 1'b1;
          end
        end
      end
      CREG_ERROR:       error[c] = error[c] & ~data;
      CREG_SCHED:       write_config(c, sched[c], data & 32'hF1);
      CREG_DESC_PI:     desc_pi[c] = data & 32'hFFFF;
      CREG_COMP_CI:     comp_ci[c] = data & 32'hFFFF;
      CREG_RINGS:       write_config(c, rings[c], data & 32'hF0F);
      CREG_SLOTS:       write_config(c, slots[c], data & 32'h3F);
      CREG_SLOT_STRIDE: write_config(c, stride[c], data & 32'h0FFF_FFFF);
      default: begin
        if (offset >= CREG_WIN_BASE0 && offset < CREG_WIN_BASE0 + 8 * NUM_WIN) begin
          w = int'(offset - CREG_WIN_BASE0) / 8;
          if (offset[2]) write_config(c, win_size[c][w], data & 32'h0FFF_FFFF);
          else write_config(c, win_base[c][w], data & 32'h0FFF_FFFF);
        end
      end
    endcase
  endfunction

  // ==========================================================================
  // Expected reads: value, and the mask of bits the model predicts
  // ==========================================================================

  function void expect_read(logic [15:0] addr, output logic [31:0] value, output logic [31:0] mask);
    value = 0;
    mask  = 32'hFFFF_FFFF;
    if (addr < CTX_PAGE_BASE) begin
      case (addr)
        REG_ID:         value = HV_ID_VALUE;
        REG_CTRL:       value = glb_ctrl;
        REG_SWITCH_N:   value = switch_n;
        REG_QUANTUM:    value = quantum;
        REG_DRAM_MAP:   value = dram_map;
        REG_IRQ_ENABLE: value = irq_enable;
        REG_IRQ_STATUS: mask = 0;
        REG_CYCLES_LO:  mask = 0;
        REG_CYCLES_HI:  mask = 0;
        REG_CTX_IDLE: begin
          for (int c = 0; c < NUM_CTX; c++) begin
            value[c] = state[c] inside {CTX_IDLE, CTX_HALTED};
            mask[c]  = state[c] != CTX_DRAINING;
          end
        end
        default:        ;
      endcase
    end else if (addr < CTX_PAGE_BASE + NUM_CTX * 16'h100) begin
      expect_context(int'((addr - CTX_PAGE_BASE) >> CTX_PAGE_SHIFT), addr[7:0], value, mask);
    end
  endfunction

  function void expect_context(int c, logic [7:0] offset, output logic [31:0] value,
                               output logic [31:0] mask);
    int w;
    value = 0;
    mask  = 32'hFFFF_FFFF;
    case (offset)
      CREG_CTRL: begin
        value = {31'd0, enabled[c]};
        if (enable_unknown[c]) mask[0] = 1'b0;
      end
      CREG_STATUS: begin
        value = 32'(state[c]);
        mask  = (state[c] == CTX_DRAINING) ? 32'h0 : 32'h3;
      end
      CREG_ERROR: begin
        value = error[c];
        mask  = error_known[c];
      end
      CREG_SCHED: value = sched[c];
      CREG_DESC_PI: value = desc_pi[c];
      CREG_DESC_CI: mask = 0;
      CREG_COMP_PI: mask = 0;
      CREG_COMP_CI: value = comp_ci[c];
      CREG_RINGS: value = rings[c];
      CREG_SLOTS: value = slots[c];
      CREG_SLOT_STRIDE: value = stride[c];
      CREG_SLOT_REL: mask = 0;
      CREG_SLOT_HELD: mask = 0;
      CREG_STAT_JOBS, CREG_STAT_MBS, CREG_STAT_CONCEAL, CREG_STAT_CYC_LO, CREG_STAT_CYC_HI,
      CREG_STAT_ERRORS:
      mask = 0;
      default: begin
        if (offset >= CREG_WIN_BASE0 && offset < CREG_WIN_BASE0 + 8 * NUM_WIN) begin
          w = int'(offset - CREG_WIN_BASE0) / 8;
          value = offset[2] ? win_size[c][w] : win_base[c][w];
        end
      end
    endcase
  endfunction

endclass

// ============================================================================
// WDRR model: who holds E at each switch point
// ============================================================================

class hv_wdrr_model;

  int unsigned     weight          [NUM_CTX];
  bit              latency         [NUM_CTX];
  bit              backlogged      [NUM_CTX];
  bit              slot_free       [NUM_CTX];
  bit              fresh           [NUM_CTX];
  longint          deficit         [NUM_CTX];
  longint unsigned charged         [NUM_CTX];
  longint unsigned grants          [NUM_CTX];
  longint unsigned quantum                    = 2048;
  int              pointer                    = 0;
  int              latency_pointer            = 0;
  int              holder                     = -1;
  bit              holder_debt_free           = 0;
  bit              normal_owed                = 0;

  function new();
    for (int c = 0; c < NUM_CTX; c++) begin
      weight[c]     = 1;
      latency[c]    = 0;
      backlogged[c] = 0;
      slot_free[c]  = 1;
      fresh[c]      = 0;
      deficit[c]    = 0;
      charged[c]    = 0;
      grants[c]     = 0;
    end
  endfunction

  function longint credit(int c);
    return longint'(quantum) * longint'(weight[c] == 0 ? 1 : weight[c]);
  endfunction

  // Debt and credit are kept through idle. A latency context that turns
  // from idle to backlogged may preempt once whatever its deficit.
  function void set_backlogged(int c, bit value);
    if (value && !backlogged[c] && latency[c]) fresh[c] = 1;
    backlogged[c] = value;
  endfunction

  function bit eligible(int c);
    return backlogged[c] && slot_free[c];
  endfunction

  function bit normal_waiting();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (eligible(c) && !latency[c] && c != holder) return 1;
    end
    return 0;
  endfunction

  // Latency contexts that may preempt now, in round-robin order
  function int latency_choice(output bit debt_free);
    debt_free = 0;
    for (int i = 1; i <= NUM_CTX; i++) begin
      int c;
      c = (latency_pointer + i) % NUM_CTX;
      if (!eligible(c) || !latency[c] || c == holder) continue;
      if (deficit[c] > 0) begin
        latency_pointer = c;
        return c;
      end
      if (fresh[c] && !(normal_owed && normal_waiting())) begin
        latency_pointer = c;
        debt_free = 1;
        return c;
      end
    end
    return -1;
  endfunction

  // Choice at a switch point. Returns -1 when nothing is eligible.
  function int choose();
    bit any;
    bit debt_free;
    int next;
    any = 0;
    for (int c = 0; c < NUM_CTX; c++) any |= eligible(c);
    if (!any) return -1;

    // A debt-free grant lasts one interval
    if (holder >= 0 && holder_debt_free) holder_debt_free = 0;
    else if (holder >= 0 && eligible(holder) && deficit[holder] > 0) begin
      next = latency_choice(debt_free);
      if (next < 0 || latency[holder]) return holder;
      return take(next, debt_free);
    end

    next = latency_choice(debt_free);
    if (next >= 0) return take(next, debt_free);

    forever begin
      pointer = (pointer + 1) % NUM_CTX;
      if (!eligible(pointer)) continue;
      deficit[pointer] = deficit[pointer] + credit(pointer);
      if (deficit[pointer] > credit(pointer)) deficit[pointer] = credit(pointer);
      if (deficit[pointer] > 0) break;
    end
    return take(pointer, 0);
  endfunction

  function int take(int c, bit debt_free);
    if (debt_free) begin
      fresh[c] = 0;
      normal_owed = 1;
    end else if (!latency[c]) begin
      normal_owed = 0;
    end
    holder_debt_free = debt_free;
    return c;
  endfunction

  function void charge(int c, longint unsigned cycles);
    deficit[c] -= longint'(cycles);
    charged[c] += cycles;
  endfunction

  // Runs the eligible contexts for a number of cycles, switch points every
  // interval cycles, and returns the charged cycles of each
  function void run(longint unsigned cycles, int unsigned interval);
    longint unsigned now;
    now = 0;
    while (now < cycles) begin
      int next;
      next = choose();
      if (next < 0) break;
      if (next != holder) grants[next]++;
      holder = next;
      charge(holder, interval);
      now += interval;
    end
  endfunction

  function real share(int c);
    longint unsigned total;
    total = 0;
    for (int i = 0; i < NUM_CTX; i++) total += charged[i];
    if (total == 0) return 0.0;
    return real'(charged[c]) / real'(total);
  endfunction

endclass
