// ============================================================================
// hv_mem_pkg.sv : memory unit private types
// ============================================================================

package hv_mem_pkg;

  import hv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RD_CLI_W = $clog2(NUM_RD_CLIENTS);
  localparam int unsigned WR_CLI_W = $clog2(NUM_WR_CLIENTS);
  localparam int unsigned RD_ID_W = $clog2(MAX_RD_OUT);
  localparam int unsigned WR_ID_W = $clog2(MAX_WR_OUT);

  // Bursts never cross a 256-byte boundary, so a burst is 1 to 16 beats
  localparam int unsigned PIECE_BEATS = 16;
  localparam int unsigned BEAT_SHIFT = 4;
  localparam int unsigned BLOCK_SHIFT = 8;
  localparam int unsigned REQ_BEATS_W = AXI_LEN_W + 1;

  // Read response buffer of each client
  localparam int unsigned ROB_BEATS = 32;
  localparam int unsigned ROB_PTR_W = $clog2(ROB_BEATS);
  localparam int unsigned ROB_DESCS = 8;
  localparam int unsigned DESC_CNT_W = $clog2(ROB_DESCS + 1);

  // Read queues and merging of reference fetches
  localparam int unsigned RDQ_DEPTH = 8;
  localparam int unsigned CHK_STAGES = 2;
  localparam int unsigned REFQ_DEPTH = 8;
  localparam int unsigned REFQ_W = $clog2(REFQ_DEPTH);
  localparam int unsigned MERGE_MAX = 8;
  localparam int unsigned MERGE_W = $clog2(MERGE_MAX);
  localparam int unsigned BANK_HIT_MAX = 8;
  localparam int unsigned ROW_KEY_W = 16;

  // Write queue, data buffers and completion rings
  localparam int unsigned WRQ_DEPTH = 8;
  localparam int unsigned WDAT_DEPTH = PIECE_BEATS;
  localparam int unsigned WDAT_CNT_W = $clog2(WDAT_DEPTH + 1);
  localparam int unsigned WCOMP_DEPTH = MAX_WR_OUT;
  localparam int unsigned WCOMP_W = $clog2(WCOMP_DEPTH);
  localparam int unsigned PIECES_W = 5;
  localparam int unsigned WORD_DEPTH = 8;

  // Work-window reads that a later write of the same bytes waits for
  localparam int unsigned TRK_DEPTH = 16;
  localparam int unsigned TRK_W = $clog2(TRK_DEPTH);
  localparam int unsigned TRK_CNT_W = $clog2(TRK_DEPTH + 1);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;

  // Write bursts on the port that a later write of the same bytes waits for
  localparam int unsigned SPAN_BLOCK_W = AXI_ADDR_W - BLOCK_SHIFT;

  // Per-context count of requests inside the unit
  localparam int unsigned CTX_CNT_W = 8;

  // Bank pattern bits of an address, placed by the DRAM map
  function automatic logic [AXI_ADDR_W-1:0] swizzle(input logic [3:0] pattern,
                                                    input logic [4:0] bank_lo);
    return AXI_ADDR_W'(pattern) << bank_lo;
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  // Request after the window check. Addresses are as the client gave them,
  // and each burst gets its bank pattern when it is issued.
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [3:0]            pattern;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ADDR_W:0]   end_addr;
    logic [AXI_LEN_W-1:0]  len;
    logic                  ref_fetch;
    logic                  work;
    logic [MEM_TAG_W-1:0]  tag;
    logic                  ok;
  } chk_req_t;

  // Read queue entry; a merged reference entry keeps its sub-requests apart
  typedef struct packed {
    logic [RD_CLI_W-1:0]   client;
    logic [CTX_W-1:0]      ctx;
    logic [3:0]            pattern;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic                  ok;
    logic [MEM_TAG_W-1:0]  tag;
    logic                  tracked;
    logic [TRK_W-1:0]      trk;
  } rd_entry_t;

  typedef struct packed {
    logic [MEM_TAG_W-1:0] tag;
    logic [AXI_LEN_W-1:0] len;
  } rd_sub_t;

  // Response buffer descriptor, one per client request
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [MEM_TAG_W-1:0] tag;
    logic [AXI_LEN_W-1:0] len;
    logic                 synth;
  } rob_desc_t;

  // Beat on its way to the client
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    mem_rsp_t         rsp;
  } rob_beat_t;

  // Read ID table
  typedef struct packed {
    logic [RD_CLI_W-1:0]  client;
    logic [CTX_W-1:0]     ctx;
    logic [ROB_PTR_W-1:0] ptr;
    logic                 tracked;
    logic [TRK_W-1:0]     trk;
  } rd_id_t;

  // Bytes of a tracked read, in beats, end excluded
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [BEAT_ADDR_W-1:0] lo;
    logic [BEAT_ADDR_W:0]   hi;
  } trk_range_t;

  // Bytes of a write burst at the port: its 256-byte block and its beats in
  // the block, end excluded
  typedef struct packed {
    logic [SPAN_BLOCK_W-1:0] block;
    logic [BEAT_SHIFT-1:0]   lo;
    logic [BEAT_SHIFT:0]     hi;
  } wr_span_t;

  function automatic logic spans_overlap(input wr_span_t a, input wr_span_t b);
    return (a.block == b.block) && ({1'b0, a.lo} < b.hi) && ({1'b0, b.lo} < a.hi);
  endfunction

  // Write queue entry
  typedef struct packed {
    logic [WR_CLI_W-1:0]   client;
    logic [CTX_W-1:0]      ctx;
    logic [3:0]            pattern;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic                  ok;
    logic [WCOMP_W-1:0]    comp;
  } wr_entry_t;

  // Write data order: one entry per burst, sent or dropped
  typedef struct packed {
    logic [WR_CLI_W-1:0]   client;
    logic [WCOMP_W-1:0]    comp;
    logic [BEAT_SHIFT-1:0] beats_m1;
    logic                  drop;
  } wr_order_t;

  typedef struct packed {
    logic [WR_CLI_W-1:0] client;
    logic [CTX_W-1:0]    ctx;
    logic [WCOMP_W-1:0]  comp;
  } wr_id_t;

endpackage
