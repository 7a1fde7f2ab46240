// ============================================================================
// hv_rstage_pkg.sv : reconstruction stage private types
// ============================================================================

package hv_rstage_pkg;

  import hv_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned RES_W = 16;
  localparam int unsigned DEQ_W = 20;
  localparam int unsigned TX_W = 22;
  localparam int unsigned LS_W = 15;
  localparam int unsigned PIX_W = 8;
  localparam int unsigned NUM_BLK = 24;
  localparam int unsigned BLK_W = 5;

  typedef logic signed [RES_W-1:0] res_t;
  typedef logic signed [DEQ_W-1:0] deq_t;
  typedef logic signed [TX_W-1:0] tx_t;

  // Record queue between the E-to-R buffer and reconstruction
  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_IDX_W = 3;

  // Record queue entry of R
  typedef struct packed {
    rec_hdr_t         hdr;
    mb_class_e        mbc;
    logic [15:0][3:0] intra_mode;
    logic [1:0]       i16_mode;
    logic [1:0]       chroma_mode;
    nb_avail_t        nb_avail;
    logic             t8x8;
    logic [QP_W-1:0]  qp_y;
    logic [QP_W-1:0]  qp_cb;
    logic [QP_W-1:0]  qp_cr;
    dbf_ctl_t         dbf;
    logic             conceal_fill;
    logic             noop;
    logic             mc_beats;
  } rq_entry_t;

  // Outstanding writes tracked for read-after-write ordering
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_IDX_W = 2;

  // ==========================================================================
  // Above-row and save records in the work window
  // ==========================================================================

  // Each macroblock column holds the bottom luma row in beat 0 and the bottom
  // Cb and Cr rows in beat 1 (Cb in the low 64 bits).
  localparam int unsigned ABOVE_BEATS = 2;
  localparam int unsigned ABOVE_READ_BEATS = 5;
  localparam int unsigned SAVE_BEATS = 3;

  localparam logic [MEM_TAG_W-1:0] RESTORE_TAG = 8'h80;
  localparam logic [MEM_TAG_W-1:0] AHEAD_TAG = 8'h40;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Intra 16x16 and chroma plane arithmetic
  localparam int unsigned PLANE_W = 20;
  localparam int unsigned HSUM_W = 16;

  typedef logic signed [PLANE_W-1:0] plane_t;
  typedef logic signed [HSUM_W-1:0] hsum_t;

  // Fields of a queued record that the above-row reads look at
  typedef struct packed {
    logic             mb;
    logic             noop;
    logic [CTX_W-1:0] ctx;
    logic [MBX_W-1:0] mb_x;
    logic [MBY_W-1:0] mb_y;
    logic             above_right;
  } rd_entry_t;

  // Write in flight, kept until its response for read-after-write order
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic             save;
    logic [MBX_W-1:0] col;
  } pending_t;

  typedef struct packed {
    logic                noop;
    mb_class_e           mbc;
    logic                t8x8;
    logic [QP_W-1:0]     qp_y;
    logic [QP_W-1:0]     qp_cb;
    logic [QP_W-1:0]     qp_cr;
    logic [SP_TAG_W-1:0] sp_tag;
  } iq_job_t;

  // Walk of a coefficient slot by both passes of hv_iqit
  localparam int unsigned IQ_STEPS = 48;
  localparam int unsigned IQ_STEP_W = 6;
  localparam int unsigned IQ_BANK_ADDR_W = $clog2(2 * IQ_STEPS);

  typedef enum logic {
    IT_AC4,
    IT_AC8
  } iq_kind_e;

  typedef struct packed {
    iq_kind_e         kind;
    logic [BLK_W-1:0] blk;
    logic [2:0]       row;
    logic [1:0]       plane;
    logic             dc_sub;
    logic             dc_capture;
    logic             dc_last;
    logic             bypass;
  } iq_item_t;

  typedef struct packed {
    logic luma8;
    logic i16;
    logic pcm;
  } iq_mode_t;

  // Residual store of hv_intra: two RAMs whose word holds two 4x4 blocks
  // side by side
  localparam int unsigned RES_RAMS = 2;
  localparam int unsigned RES_ROWS = 4;
  localparam int unsigned RES_COLS = 8;
  localparam int unsigned RES_DEPTH = 16;
  localparam int unsigned RES_ADDR_W = $clog2(RES_DEPTH);
  localparam int unsigned RES_WORD_W = RES_ROWS * RES_COLS * RES_W;

  typedef res_t [RES_ROWS-1:0][RES_COLS-1:0] res_word_t;

  // One column of four residuals of a 4x4 block (blocks 16 to 23 are chroma)
  typedef struct packed {
    logic [BLK_W-1:0] blk;
    logic [1:0]       col;
    res_t [3:0]       data;
  } res_col_t;

  // Neighbour samples of the macroblock above and above right
  typedef struct packed {
    logic [7:0][PIX_W-1:0]  luma_right;
    logic [7:0][PIX_W-1:0]  cr;
    logic [7:0][PIX_W-1:0]  cb;
    logic [15:0][PIX_W-1:0] luma;
  } above_t;

  // Right column of the previous macroblock and its above-left corners
  typedef struct packed {
    logic [PIX_W-1:0]       corner_cr;
    logic [PIX_W-1:0]       corner_cb;
    logic [PIX_W-1:0]       corner_luma;
    logic [7:0][PIX_W-1:0]  cr;
    logic [7:0][PIX_W-1:0]  cb;
    logic [15:0][PIX_W-1:0] luma;
  } left_t;

  typedef struct packed {
    mb_class_e        mbc;
    logic [15:0][3:0] intra_mode;
    logic [1:0]       i16_mode;
    logic [1:0]       chroma_mode;
    nb_avail_t        nb_avail;
    logic             conceal_fill;
    logic             res_bank;
    above_t           above;
  } intra_job_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // qP / 6 without a divider, exact for qP 0 to 63
  function automatic logic [3:0] qp_div6(input logic [QP_W-1:0] qp);
    logic [11:0] product;
    product = 12'(qp) * 12'd43;
    return 4'(product >> 8);
  endfunction

  function automatic logic [2:0] qp_mod6(input logic [QP_W-1:0] qp);
    logic [QP_W-1:0] base;
    base = QP_W'(qp_div6(qp)) * QP_W'(6);
    return 3'(qp - base);
  endfunction

  // normAdjust4x4 by qP % 6, for a position with odd row and column flags
  function automatic logic [5:0] norm4(input logic [2:0] m, input logic row_odd,
                                       input logic col_odd);
    logic [2:0][5:0] v;
    case (m)
      3'd0:    v = {6'd13, 6'd16, 6'd10};
      3'd1:    v = {6'd14, 6'd18, 6'd11};
      3'd2:    v = {6'd16, 6'd20, 6'd13};
      3'd3:    v = {6'd18, 6'd23, 6'd14};
      3'd4:    v = {6'd20, 6'd25, 6'd16};
      default: v = {6'd23, 6'd29, 6'd18};
    endcase
    if (!row_odd && !col_odd) begin
      return v[0];
    end
    if (row_odd && col_odd) begin
      return v[1];
    end
    return v[2];
  endfunction

  // normAdjust8x8 by qP % 6, for a position given by row and column mod 4
  function automatic logic [5:0] norm8(input logic [2:0] m, input logic [1:0] row,
                                       input logic [1:0] col);
    logic [5:0][5:0] v;
    case (m)
      3'd0:    v = {6'd24, 6'd25, 6'd19, 6'd32, 6'd18, 6'd20};
      3'd1:    v = {6'd26, 6'd28, 6'd21, 6'd35, 6'd19, 6'd22};
      3'd2:    v = {6'd31, 6'd33, 6'd24, 6'd42, 6'd23, 6'd26};
      3'd3:    v = {6'd33, 6'd35, 6'd26, 6'd45, 6'd25, 6'd28};
      3'd4:    v = {6'd38, 6'd40, 6'd30, 6'd51, 6'd28, 6'd32};
      default: v = {6'd43, 6'd46, 6'd34, 6'd58, 6'd32, 6'd36};
    endcase
    if (row == 2'd0 && col == 2'd0) begin
      return v[0];
    end
    if (row[0] && col[0]) begin
      return v[1];
    end
    if (row == 2'd2 && col == 2'd2) begin
      return v[2];
    end
    if ((row == 2'd0 && col[0]) || (row[0] && col == 2'd0)) begin
      return v[3];
    end
    if ((row == 2'd0 && col == 2'd2) || (row == 2'd2 && col == 2'd0)) begin
      return v[4];
    end
    return v[5];
  endfunction

  // luma4x4BlkIdx to {block row, block column}
  function automatic logic [3:0] blk_pos(input logic [3:0] blk);
    return {blk[3], blk[1], blk[2], blk[0]};
  endfunction

  function automatic logic [PIX_W-1:0] clip_pixel(input logic signed [RES_W+1:0] value);
    if (value < 0) begin
      return '0;
    end
    if (value > 255) begin
      return 8'd255;
    end
    return PIX_W'(value);
  endfunction

  function automatic logic is_intra(input mb_class_e mbc);
    return (mbc == MBC_I4X4) || (mbc == MBC_I8X8) || (mbc == MBC_I16X16) || (mbc == MBC_IPCM);
  endfunction

  // Both passes walk the slot in address order: the luma blocks, then Cb and
  // Cr. Lane 0 of the first row of a DC-coded block holds its DC level.
  function automatic iq_item_t iq_item_of(input logic [IQ_STEP_W-1:0] addr, input iq_mode_t mode);
    iq_item_t item;
    item        = '0;
    item.bypass = mode.pcm;
    if (addr < IQ_STEP_W'(32)) begin
      if (mode.luma8) begin
        item.kind = IT_AC8;
        item.blk  = BLK_W'(addr[4:3]);
        item.row  = addr[2:0];
      end else begin
        item.kind       = IT_AC4;
        item.blk        = BLK_W'(addr[4:1]);
        item.row        = {2'b00, addr[0]};
        item.dc_sub     = mode.i16;
        item.dc_capture = mode.i16 && !addr[0];
        item.dc_last    = mode.i16 && (addr == IQ_STEP_W'(30));
      end
    end else begin
      item.kind       = IT_AC4;
      item.plane      = addr[3] ? 2'd2 : 2'd1;
      item.blk        = BLK_W'(16 + addr[3:1]);
      item.row        = {2'b00, addr[0]};
      item.dc_sub     = !mode.pcm;
      item.dc_capture = !mode.pcm && !addr[0];
      item.dc_last    = !mode.pcm && (addr == IQ_STEP_W'(46));
    end
    return item;
  endfunction

endpackage
