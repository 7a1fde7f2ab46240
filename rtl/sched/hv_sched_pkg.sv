// ============================================================================
// hv_sched_pkg.sv : scheduler private types
// ============================================================================

package hv_sched_pkg;

  import hv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned IDX_W = 16;
  localparam int unsigned DEF_W = 32;
  localparam int unsigned CYC_W = 48;
  localparam int unsigned WQ_W = 24;
  localparam int unsigned OUT_CNT_W = 5;
  localparam int unsigned OUT_DEPTH = NUM_CTX * MAX_OUT_PER_JOB;
  localparam int unsigned OUT_ADDR_W = $clog2(OUT_DEPTH);
  localparam int unsigned MAX_FETCH = 4;

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [2:0] {
    CS_IDLE   = 3'd0,
    CS_ACTIVE = 3'd1,
    CS_DRAIN  = 3'd2,
    CS_FINISH = 3'd3,
    CS_HALTED = 3'd4
  } ctx_fsm_e;

  typedef enum logic [2:0] {
    ES_FREE  = 3'd0,
    ES_LOAD  = 3'd1,
    ES_GRANT = 3'd2,
    ES_RUN   = 3'd3,
    ES_SAVE  = 3'd4,
    ES_END   = 3'd5
  } e_fsm_e;

  typedef enum logic [1:0] {
    DEC_IDLE     = 2'd0,
    DEC_WAIT     = 2'd1,
    DEC_CONTINUE = 2'd2,
    DEC_GRANT    = 2'd3
  } sched_dec_e;

  typedef enum logic [1:0] {
    WS_IDLE = 2'd0,
    WS_READ = 2'd1,
    WS_SEND = 2'd2,
    WS_WAIT = 2'd3
  } wr_fsm_e;

  // ==========================================================================
  // Priority pick
  // ==========================================================================

  // Lowest request, found with a prefix OR so the depth grows with log2 N
  function automatic logic [CTX_W:0] lowest_set(input logic [NUM_CTX-1:0] req);
    logic [NUM_CTX-1:0] below;
    logic [NUM_CTX-1:0] first;
    logic [  CTX_W-1:0] index;
    below = req;
    for (int step = 1; step < NUM_CTX; step = step * 2) begin
      below = below | (below << step);
    end
    first = req & ~(below << 1);
    index = '0;
    for (int bit_pos = 0; bit_pos < CTX_W; bit_pos++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (((c >> bit_pos) & 1) == 1) begin
          index[bit_pos] = index[bit_pos] | first[c];
        end
      end
    end
    return {(req != '0), index};
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  // Kept per job entry from the job end until the job record is written
  typedef struct packed {
    job_status_e       status;
    logic [ERR_W-1:0]  errors;
    logic [MBADDR_W:0] mbs_decoded;
    logic [MBADDR_W:0] mbs_concealed;
    logic [CYC_W-1:0]  cycles;
    logic              tag_kept;
    logic [31:0]       tag;
  } job_sum_t;

  // Completion of a job's records, reported to the context table
  typedef struct packed {
    logic [OUT_CNT_W:0] records;
    logic [ERR_W-1:0]   errors;
    logic [MBADDR_W:0]  mbs_decoded;
    logic [MBADDR_W:0]  mbs_concealed;
    logic [CYC_W-1:0]   cycles;
  } comp_done_t;

  function automatic job_desc_t unpack_desc(input logic [255:0] raw);
    logic      [7:0][31:0] word;
    job_desc_t             desc;
    word             = raw;
    desc.addr        = {word[1][7:0], word[0]};
    desc.length      = word[2];
    desc.budget      = word[3];
    desc.tag         = word[4];
    desc.eos         = word[5][0];
    desc.nv12_en     = word[5][1];
    desc.nv12_addr   = {word[7][7:0], word[6]};
    desc.nv12_stride = word[7][31:16];
    return desc;
  endfunction

  function automatic logic [255:0] pack_out_rec(input out_rec_t rec);
    logic [7:0][31:0] word;
    word    = '0;
    word[0] = {15'd0, rec.damaged, 3'd0, rec.slot, REC_TYPE_OUTPUT};
    word[1] = rec.poc;
    word[2] = {3'd0, rec.crop_y, 3'd0, rec.crop_x};
    word[3] = {3'd0, rec.crop_h, 3'd0, rec.crop_w};
    word[4] = rec.tag;
    return word;
  endfunction

  function automatic logic [255:0] pack_job_rec(input job_sum_t sum, input logic [31:0] tag,
                                                input logic [IDX_W-1:0] desc_idx);
    logic [7:0][31:0] word;
    word    = '0;
    word[0] = {sum.errors, 4'd0, sum.status, REC_TYPE_JOB};
    word[1] = sum.tag_kept ? sum.tag : tag;
    word[2] = 32'(sum.mbs_decoded);
    word[3] = 32'(sum.mbs_concealed);
    word[4] = sum.cycles[31:0];
    word[5] = {16'd0, sum.cycles[47:32]};
    word[6] = {16'd0, desc_idx};
    return word;
  endfunction

endpackage
