// ============================================================================
// tb_sched_pkg.sv : E-stage model settings and job bookkeeping
// ============================================================================

package tb_sched_pkg;

  import hv_pkg::*;
  import hv_tb_pkg::*;

  // ==========================================================================
  // Address plan: 16 MB per context, frame store on a 64 KB block
  // ==========================================================================

  localparam longint unsigned CTX_SPAN = 64'h0100_0000;
  localparam longint unsigned CTX_ORG = 64'h02_0000_0000;

  localparam longint unsigned WIN_OFFSET[NUM_WIN] = '{
      64'h00_0000,
      64'h10_0000,
      64'h18_0000,
      64'h40_0000,
      64'h20_0000,
      64'h30_0000
  };

  localparam longint unsigned WIN_BYTES[NUM_WIN] = '{
      64'h10_0000,
      64'h01_0000,
      64'h02_0000,
      64'h40_0000,
      64'h04_0000,
      64'h10_0000
  };

  function automatic longint unsigned win_origin(int ctx, int win);
    return CTX_ORG + CTX_SPAN * ctx + WIN_OFFSET[win];
  endfunction

  // ==========================================================================
  // E-stage model settings per context
  // ==========================================================================

  int unsigned width_mbs[NUM_CTX];
  int unsigned cycles_per_mb[NUM_CTX];
  int unsigned outputs_per_job[NUM_CTX];
  int unsigned start_cycles = 1500;
  int unsigned restore_cycles = 300;
  int unsigned save_cycles = 200;
  int unsigned saves_cut[NUM_CTX];
  int unsigned header_points = 0;
  int unsigned switch_n = 16;
  int unsigned write_tail_max = 600;
  int grant_ready_percent = 70;
  bit halt_intent[NUM_CTX];
  logic [ERR_W-1:0] drain_errors[NUM_CTX];

  // Job end: 0 result only, 1 switch point then result, 2 both at once
  int unsigned job_end_mode = 0;
  bit job_end_switched = 0;

  // Cycles for which a job end's marker waits for a place in the E-to-R
  // buffer, up to this many (0: it enters at once)
  int unsigned mark_hold_max = 0;

  // ==========================================================================
  // Observations
  // ==========================================================================

  longint unsigned now = 0;

  // Last data write answer of each job, by context and descriptor index
  longint unsigned job_data_until[int];
  longint unsigned fences_sent = 0;
  longint unsigned early_starts = 0;
  longint unsigned marks_held = 0;
  longint unsigned charged[NUM_CTX];
  longint unsigned grants[NUM_CTX];
  longint unsigned jobs_started[NUM_CTX];
  longint unsigned jobs_ended[NUM_CTX];
  longint unsigned doorbell_time[NUM_CTX] = '{default: 0};
  longint unsigned first_mb_time[NUM_CTX] = '{default: 0};
  longint unsigned first_sp_time[NUM_CTX] = '{default: 0};
  longint unsigned last_grant_time[NUM_CTX] = '{default: 0};
  longint unsigned longest_wait[NUM_CTX] = '{default: 0};
  int holder = -1;
  logic [NUM_CTX-1:0] data_pending;

  // Descriptors the E model expects, in ring order, and their indices
  job_desc_t expected_desc[NUM_CTX][$];
  logic [15:0] next_desc_index[NUM_CTX];

  // Records expected in the completion ring, in ring order
  rec_words_t expected_rec[NUM_CTX][$];
  rec_words_t expected_mask[NUM_CTX][$];
  longint unsigned expected_budget[NUM_CTX][$];
  longint unsigned job_charged[NUM_CTX] = '{default: 0};

  function automatic void reset_model();
    for (int c = 0; c < NUM_CTX; c++) begin
      expected_desc[c].delete();
      expected_rec[c].delete();
      expected_mask[c].delete();
      expected_budget[c].delete();
      next_desc_index[c] = 0;
      job_charged[c]     = 0;
      halt_intent[c]     = 0;
      drain_errors[c]    = '0;
      first_mb_time[c]   = 0;
      first_sp_time[c]   = 0;
    end
    holder = -1;
  endfunction

  function automatic void clear_counts();
    for (int c = 0; c < NUM_CTX; c++) begin
      charged[c]      = 0;
      grants[c]       = 0;
      jobs_started[c] = 0;
      jobs_ended[c]   = 0;
      longest_wait[c] = 0;
      saves_cut[c]    = 0;
    end
  endfunction

  // Descriptor length field gives the job size in macroblocks
  function automatic job_desc_t make_desc(longint unsigned stream_base, int unsigned mbs,
                                          logic [31:0] tag, logic [31:0] budget);
    job_desc_t desc;
    desc = '0;
    desc.addr   = AXI_ADDR_W'(stream_base + 64'h1000 * (tag & 32'hFF));
    desc.length = mbs;
    desc.budget = budget;
    desc.tag    = tag;
    return desc;
  endfunction

endpackage
