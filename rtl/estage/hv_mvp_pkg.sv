// ============================================================================
// hv_mvp_pkg.sv : list views and co-located records of the MVP
// ============================================================================

package hv_mvp_pkg;
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;

  localparam int unsigned NUM_REFS = 32;
  localparam int unsigned DSF_W = 11;
  localparam int unsigned TX_W = 16;
  localparam int unsigned WEIGHT_W = 9;

  // One reference list entry as held for the active slice
  typedef struct packed {
    logic              valid;
    logic              long_term;
    logic [SLOT_W-1:0] slot;
    logic [POC_W-1:0]  poc;
  } ref_info_t;

  typedef ref_info_t [NUM_REFS-1:0] ref_list_t;

  // One list of the four 4x4 blocks along a macroblock edge
  typedef struct packed {
    logic [1:0]               pred;
    logic [1:0][REFIDX_W-1:0] ref_idx;
    logic [1:0][SLOT_W-1:0]   ref_slot;
    mv_t [3:0]                mv;
  } list_edge_t;

  // List 1 of the above-left, above and above-right neighbours
  typedef struct packed {
    list_edge_t d;
    list_edge_t b;
    list_edge_t c;
  } above_l1_t;

  // Co-located motion: 8-byte entry of an 8x8 block, byte 0 in the low bits
  typedef struct packed {
    logic [POC_W-1:0] poc;
    logic [7:0]       zero;
    logic [7:0]       ref_idx;
    logic [7:0]       slot;
    logic [4:0]       flags_rsvd;
    logic             from_l1;
    logic             long_term;
    logic             intra;
  } col_entry_t;

  typedef struct packed {
    logic [255:0]     zero;
    col_entry_t [3:0] entry;
    mv_t [15:0]       mv;
  } col_mb_t;

  // Above record of the macroblock above-left of the next one, kept over a
  // switch because the left macroblock's record overwrites it in DRAM
  typedef struct packed {
    logic                valid;
    logic [MBADDR_W-1:0] addr;
    list_edge_t          l1;
    edge_t               rec;
  } above_keep_t;

  // Save record of the MVP
  typedef struct packed {
    above_keep_t         keep;
    mvp_edge_t           left;
    list_edge_t          left_l1;
    ref_list_t [1:0]     refs;
    logic                recent;
    logic [SLOT_W-1:0]   recent_slot;
    logic                fresh;
    logic                source;
    logic [SLOT_W-1:0]   source_slot;
    logic [SP_TAG_W-1:0] tag;
    logic [MBADDR_W-1:0] next_addr;
  } mvp_save_t;

  // Co-located entry of the MVP's memory client
  typedef enum logic [1:0] {
    CE_NONE,
    CE_NEED,
    CE_FLIGHT,
    CE_READY
  } col_state_e;

  // Corner 4x4 block of an 8x8 block under direct_8x8_inference_flag
  function automatic logic [3:0] corner_blk(input logic [1:0] b8);
    return {b8, b8};
  endfunction

endpackage
