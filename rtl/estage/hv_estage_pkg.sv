// ============================================================================
// hv_estage_pkg.sv : entropy stage units and job counter record
// ============================================================================

package hv_estage_pkg;

  import hv_pkg::*;

  localparam int unsigned UNITS = 6;

  // Save order of the units, the job counters last
  typedef enum logic [2:0] {
    U_BSFE  = 3'd0,
    U_SPIMG = 3'd1,
    U_MBSYN = 3'd2,
    U_MVP   = 3'd3,
    U_CABAD = 3'd4,
    U_CNT   = 3'd5
  } unit_e;

  typedef struct packed {
    logic [ERR_W-1:0]  errors;
    logic [MBADDR_W:0] mbs;
    logic [MBADDR_W:0] concealed;
  } cnt_rec_t;

endpackage
