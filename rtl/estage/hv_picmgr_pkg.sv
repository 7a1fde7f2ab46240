// ============================================================================
// hv_picmgr_pkg.sv : picture manager states and table writes
// ============================================================================

package hv_picmgr_pkg;

  import hv_pkg::*;
  import hv_bsfe_pkg::*;

  typedef enum logic [5:0] {
    M_IDLE,
    M_LOAD_REQ,
    M_LOAD_DATA,
    M_DISPATCH,
    M_ACT,
    M_DPB_SIZE,
    M_GAP,
    M_GAP_POC,
    M_GAP_SLIDE,
    M_GAP_STORE,
    M_POC,
    M_FIND_RECENT,
    M_ALLOC,
    M_LIST_START,
    M_LIST,
    M_CMD,
    M_CMD_WAIT,
    M_EMIT,
    M_RECENT,
    M_MARK,
    M_MMCO,
    M_SLIDE,
    M_OVERFLOW,
    M_FINISH,
    M_FLUSH,
    M_STORE_PREP,
    M_BUMP,
    M_INSERT,
    M_EOS,
    M_OUT,
    M_STORE_REQ,
    M_STORE_DATA,
    M_STORE_RSP,
    M_RSP
  } pm_state_e;

  // Change to the one entry named by the request
  typedef enum logic [2:0] {
    ENT_KEEP,
    ENT_UNMARK,
    ENT_DROP,
    ENT_SHOWN,
    ENT_BUMPED
  } ent_op_e;

  // DPB table write request, at most one of each kind a cycle
  typedef struct packed {
    logic               clear;
    logic               put;
    logic [ENT_W-1:0]   put_idx;
    dpb_ent_t           put_ent;
    ent_op_e            op;
    logic [ENT_W-1:0]   op_idx;
    logic [DPB_MAX-1:0] unmark;
    logic [DPB_MAX-1:0] make_long;
    logic [3:0]         long_idx;
    logic [DPB_MAX-1:0] drop;
    logic               purge;
    logic               insert;
    logic [ENT_W-1:0]   free_idx;
    logic               cur_mark;
    marking_e           cur_marking;
    logic [3:0]         cur_long_idx;
    logic               cur_short;
    logic               cur_finish;
    logic               cur_damaged;
    logic               cur_rebase;
  } tab_wr_t;

  // Effect of one marking command on the stored frames, the current picture
  // and the context state
  typedef struct packed {
    logic [DPB_MAX-1:0] unmark;
    logic [DPB_MAX-1:0] make_long;
    logic [3:0]         new_long_idx;
    logic               cur_long;
    logic [3:0]         cur_long_idx;
    logic               limit_valid;
    logic [3:0]         max_long_idx;
    logic               no_long_valid;
    logic               no_long;
    logic               clear_all;
    logic               err;
  } mm_act_t;

endpackage
