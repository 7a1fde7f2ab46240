// ============================================================================
// hv_mc_pkg.sv : motion compensation types and sizes
// ============================================================================

package hv_mc_pkg;

  import hv_pkg::*;

  // ==========================================================================
  // Cache geometry
  // ==========================================================================

  localparam int unsigned MC_BANKS = 64;
  localparam int unsigned MC_BANK_W = 6;
  localparam int unsigned MC_WAYS = 2;
  localparam int unsigned MC_SETS = 16;
  localparam int unsigned MC_LOCK_W = 7;

  // Line coordinates: a line is 8 luma pixels wide and 2 luma rows high
  localparam int unsigned LCOL_W = MBX_W + 1;
  localparam int unsigned LROW_W = MBY_W + 3;
  localparam int unsigned TCOL_W = LCOL_W - 3;
  localparam int unsigned TROW_W = LROW_W - 3;

  // Interpolation window: 4x4 luma block, 9x9 luma and 3x3 chroma samples,
  // two line columns by five line rows
  localparam int unsigned WIN_COLS = 2;
  localparam int unsigned WIN_ROWS = 5;
  localparam int unsigned WIN_LUMA = 9;
  localparam int unsigned WIN_CHROMA = 3;

  localparam int unsigned WQ_DEPTH = 64;
  localparam int unsigned FILL_ENTRIES = 16;
  localparam int unsigned FILL_IDX_W = 4;

  // Signed pixel coordinates wide enough for any vector
  localparam int unsigned COORD_W = 16;

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [SLOT_W-1:0] slot;
    logic [TCOL_W-1:0] col;
    logic [TROW_W-1:0] row;
  } mc_tag_t;

  typedef struct packed {
    logic signed [8:0] w;
    logic signed [8:0] o;
  } mc_wgt_t;

  // Weights of one window: luma, Cb, Cr and the log2 denominators
  typedef struct packed {
    wp_mode_e      mode;
    logic [2:0]    luma_den;
    logic [2:0]    chroma_den;
    mc_wgt_t [2:0] wgt;
  } mc_wp_t;

  typedef enum logic [1:0] {
    WK_WINDOW     = 2'd0,
    WK_INVALIDATE = 2'd1,
    WK_NOOP       = 2'd2
  } mc_win_kind_e;

  // One window after clamping, as looked up and interpolated
  typedef struct packed {
    mc_win_kind_e                    kind;
    logic [CTX_W-1:0]                ctx;
    logic [SLOT_W-1:0]               slot;
    logic [AXI_ADDR_W-1:0]           luma_base;
    logic [AXI_ADDR_W-1:0]           chroma_base;
    logic [MBX_W:0]                  width_mbs;
    logic [WIN_COLS-1:0][LCOL_W-1:0] lcol;
    logic [WIN_ROWS-1:0][LROW_W-1:0] lrow;
    logic [WIN_COLS-1:0]             col_new;
    logic [WIN_ROWS-1:0]             row_new;
    logic [WIN_LUMA-1:0]             luma_ci;
    logic [WIN_LUMA-1:0][2:0]        luma_off;
    logic [WIN_LUMA-1:0][2:0]        luma_ri;
    logic [WIN_LUMA-1:0]             luma_sub;
    logic [WIN_CHROMA-1:0]           chroma_ci;
    logic [WIN_CHROMA-1:0][1:0]      chroma_off;
    logic [WIN_CHROMA-1:0][2:0]      chroma_ri;
    logic [1:0]                      frac_x;
    logic [1:0]                      frac_y;
    logic [2:0]                      cfrac_x;
    logic [2:0]                      cfrac_y;
    logic [3:0]                      blk;
    logic                            bi_first;
    logic                            bi_second;
    logic                            last;
    mc_wp_t                          wp;
  } mc_win_t;

  // Sideband that travels with a window through interpolation
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             noop;
    logic [3:0]       blk;
    logic             bi_first;
    logic             bi_second;
    logic             last;
    mc_wp_t           wp;
  } mc_side_t;

  // Weighted prediction of one 4x4 block
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             noop;
    logic [3:0]       blk;
    logic             last;
    logic [15:0][7:0] luma;
    logic [3:0][7:0]  cb;
    logic [3:0][7:0]  cr;
  } mc_blk_t;

  // Misses of one window, for the fill issuer
  typedef struct packed {
    logic [CTX_W-1:0]                  ctx;
    logic [SLOT_W-1:0]                 slot;
    logic [AXI_ADDR_W-1:0]             luma_base;
    logic [AXI_ADDR_W-1:0]             chroma_base;
    logic [MBX_W:0]                    width_mbs;
    logic [WIN_COLS-1:0][LCOL_W-1:0]   lcol;
    logic [WIN_ROWS-1:0][LROW_W-1:0]   lrow;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0] miss;
    logic [WIN_COLS-1:0][WIN_ROWS-1:0] way;
  } mc_miss_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [SLOT_W-1:0] slot;
    logic              chroma;
    logic [LCOL_W-1:0] lcol;
    logic [LROW_W-1:0] row0;
    logic [7:0]        mask;
    logic [7:0]        way;
  } mc_fill_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [MC_BANK_W-1:0] bank_of(input logic [LCOL_W-1:0] col,
                                                   input logic [LROW_W-1:0] row);
    return {row[2:0], col[2:0]};
  endfunction

  function automatic logic [7:0] clip8(input logic signed [23:0] value);
    if (value < 0) begin
      return 8'd0;
    end
    if (value > 255) begin
      return 8'd255;
    end
    return value[7:0];
  endfunction

endpackage
