// ============================================================================
// hv_intra.sv : intra prediction and macroblock reconstruction
// ============================================================================

`include "hv_assert.svh"

module hv_intra
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Residual columns from hv_iqit, into one of two store banks
  input logic     [1:0] res_valid_i,
  input res_col_t [1:0] res_i,
  input logic           res_bank_i,

  // Macroblock job
  input  logic       job_valid_i,
  output logic       job_ready_o,
  input  intra_job_t job_i,
  output logic       done_o,

  // Output copy free, so a finished macroblock can leave the pixel store
  input logic out_ready_i,

  // Inter prediction, 24 beats in the pixel beat order
  input  logic                  inter_valid_i,
  output logic                  inter_ready_o,
  input  logic [AXI_DATA_W-1:0] inter_pix_i,

  // Bottom row for the above-row store, left state for save and restore
  output logic  [1:0][AXI_DATA_W-1:0] bottom_o,
  output left_t                       left_o,
  input  logic                        left_load_i,
  input  left_t                       left_i,

  // Reconstructed pixels, a beat in the cycle after its read
  input  logic                  pix_rd_i,
  input  logic [PIX_BEAT_W-1:0] pix_beat_i,
  output logic [AXI_DATA_W-1:0] pix_data_o
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_BLK_GATHER,
    ST_BLK_FILTER,
    ST_BLK_PRED,
    ST_BLK_WRITE,
    ST_LUMA_SETUP,
    ST_LUMA_PARAM,
    ST_LUMA_ROWS,
    ST_CHROMA_SETUP,
    ST_CHROMA_PARAM,
    ST_CHROMA_ROWS,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    SRC_INTRA,
    SRC_ZERO,
    SRC_FILL,
    SRC_INTER
  } source_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  state_e                                                          state_q;
  intra_job_t                                                      job_q;
  source_e                                                         source;
  logic                                                            n8_q;
  logic       [         3:0]                                       blk_q;
  logic       [         3:0]                                       row_q;

  logic                                                            res_re;
  logic       [RES_RAMS-1:0][RES_ADDR_W-1:0]                       res_raddr;
  res_word_t  [RES_RAMS-1:0]                                       res_rdata;
  logic                                                            gather_q;

  logic       [        15:0][          15:0][PIX_W-1:0]            pix_y_q;
  logic       [         1:0][           7:0][      7:0][PIX_W-1:0] pix_c_q;
  logic                                                            finish;

  logic       [         3:0]                                       copy_set;
  logic                                                            copy_pending;
  logic                                                            luma_band;
  logic                                                            chroma_band;
  left_t                                                           left_q;

  logic       [         1:0]                                       blk_row;
  logic       [         1:0]                                       blk_col;
  logic       [        27:0][     PIX_W-1:0]                       above_line;
  logic       [        15:0][     PIX_W-1:0]                       left_line;
  logic       [        15:0][     PIX_W-1:0]                       gather_top;
  logic       [         7:0][     PIX_W-1:0]                       gather_left;
  logic       [   PIX_W-1:0]                                       gather_corner;
  logic                                                            gather_avail_top;
  logic                                                            gather_avail_left;
  logic                                                            gather_avail_corner;
  logic                                                            gather_avail_right;

  logic       [        15:0][     PIX_W-1:0]                       ref_top_q;
  logic       [         7:0][     PIX_W-1:0]                       ref_left_q;
  logic       [   PIX_W-1:0]                                       ref_corner_q;
  logic                                                            ref_avail_top_q;
  logic                                                            ref_avail_left_q;
  logic                                                            ref_avail_corner_q;
  logic       [        15:0][     PIX_W-1:0]                       filt_top;
  logic       [         7:0][     PIX_W-1:0]                       filt_left;
  logic       [   PIX_W-1:0]                                       filt_corner;
  logic       [        15:0][     PIX_W-1:0]                       filt_top_q;
  logic       [         7:0][     PIX_W-1:0]                       filt_left_q;
  logic       [   PIX_W-1:0]                                       filt_corner_q;
  logic       [         3:0]                                       blk_mode;
  logic       [         3:0][           3:0][PIX_W-1:0]            pred4;
  logic       [         7:0][           7:0][PIX_W-1:0]            pred8;
  logic       [         7:0][           7:0][PIX_W-1:0]            pred_q;
  res_t       [         7:0][           7:0]                       res_blk;
  res_t       [         7:0][           7:0]                       res_blk_q;
  logic       [         7:0][           7:0][PIX_W-1:0]            recon_blk;
  logic       [        15:0][     PIX_W-1:0]                       luma_pred_row;
  logic       [        15:0][     PIX_W-1:0]                       luma_recon_row;
  res_t       [        15:0]                                       luma_res_row;
  res_t       [         1:0][           7:0]                       chroma_res_row;
  logic       [         1:0][           7:0][PIX_W-1:0]            chroma_pred_row;
  logic       [         1:0][           7:0][PIX_W-1:0]            chroma_recon_row;

  plane_t                                                          luma_base;
  plane_t     [        15:0]                                       luma_bx;
  logic       [   PIX_W-1:0]                                       luma_dc;
  plane_t     [         1:0]                                       chroma_base;
  plane_t     [         1:0][           7:0]                       chroma_bx;
  logic       [         1:0][           3:0][PIX_W-1:0]            chroma_dc;

  logic                                                            row_advance;

  // ==========================================================================
  // Residual store
  // ==========================================================================

  // Reads are issued a cycle ahead: the band of the next row, or the block
  // being gathered. Each RAM reads the block row of its own half.
  always_comb begin
    logic                  bank;
    logic [           1:0] next_band;
    logic [RES_ADDR_W-1:0] addr;
    bank      = (state_q == ST_IDLE) ? job_i.res_bank : job_q.res_bank;
    next_band = 2'((row_q + 4'(row_advance)) >> 2);
    addr      = {bank, 1'b0, 2'd0};
    res_re    = 1'b1;
    case (state_q)
      ST_IDLE:                          res_re = job_valid_i;
      ST_LUMA_ROWS:                     addr = {bank, 1'b0, next_band};
      ST_CHROMA_SETUP, ST_CHROMA_PARAM: addr = {bank, 1'b1, 2'd0};
      ST_CHROMA_ROWS:                   addr = {bank, 1'b1, 1'b0, next_band[0]};
      ST_LUMA_SETUP, ST_LUMA_PARAM, ST_BLK_GATHER: begin
      end
      default:                          res_re = 1'b0;
    endcase
    for (int r = 0; r < int'(RES_RAMS); r++) begin
      res_raddr[r] = addr;
      if (state_q == ST_BLK_GATHER) begin
        res_raddr[r] = {bank, 1'b0, blk_row[1], 1'(r) ^ blk_col[1]};
      end
    end
  end

  hv_intra_res u_res (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .res_valid_i(res_valid_i),
    .res_i      (res_i),
    .res_bank_i (res_bank_i),
    .re_i       (res_re),
    .raddr_i    (res_raddr),
    .rdata_o    (res_rdata)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  assign job_ready_o = (state_q == ST_IDLE);
  assign finish      = (state_q == ST_FINISH) && out_ready_i;
  assign done_o      = finish;

  // Prediction source of the row loops
  always_comb begin
    case (job_q.mbc)
      MBC_I4X4, MBC_I8X8, MBC_I16X16: source = SRC_INTRA;
      MBC_IPCM:                       source = SRC_ZERO;
      MBC_CONCEAL:                    source = job_q.conceal_fill ? SRC_FILL : SRC_INTER;
      default:                        source = SRC_INTER;
    endcase
  end

  assign row_advance = (source != SRC_INTER) || inter_valid_i;
  assign inter_ready_o = (source == SRC_INTER) &&
                         ((state_q == ST_LUMA_ROWS) || (state_q == ST_CHROMA_ROWS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      job_q   <= '0;
      n8_q    <= 1'b0;
      blk_q   <= '0;
      row_q   <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_valid_i) begin
            job_q <= job_i;
            blk_q <= '0;
            row_q <= '0;
            n8_q  <= (job_i.mbc == MBC_I8X8);
            case (job_i.mbc)
              MBC_I4X4, MBC_I8X8: state_q <= ST_BLK_GATHER;
              MBC_I16X16:         state_q <= ST_LUMA_SETUP;
              default:            state_q <= ST_LUMA_ROWS;
            endcase
          end
        end
        ST_BLK_GATHER:   state_q <= n8_q ? ST_BLK_FILTER : ST_BLK_PRED;
        ST_BLK_FILTER:   state_q <= ST_BLK_PRED;
        ST_BLK_PRED:     state_q <= ST_BLK_WRITE;
        ST_BLK_WRITE: begin
          blk_q <= blk_q + 1'b1;
          if (blk_q == (n8_q ? 4'd3 : 4'd15)) begin
            state_q <= ST_CHROMA_SETUP;
          end else begin
            state_q <= ST_BLK_GATHER;
          end
        end
        ST_LUMA_SETUP:   state_q <= ST_LUMA_PARAM;
        ST_LUMA_PARAM:   state_q <= ST_LUMA_ROWS;
        ST_LUMA_ROWS: begin
          if (row_advance) begin
            row_q <= row_q + 1'b1;
            if (row_q == 4'd15) begin
              row_q   <= '0;
              state_q <= ST_CHROMA_SETUP;
            end
          end
        end
        ST_CHROMA_SETUP: state_q <= ST_CHROMA_PARAM;
        ST_CHROMA_PARAM: state_q <= ST_CHROMA_ROWS;
        ST_CHROMA_ROWS: begin
          if (row_advance) begin
            row_q <= row_q + 1'b1;
            if (row_q == 4'd7) begin
              row_q   <= '0;
              state_q <= ST_FINISH;
            end
          end
        end
        ST_FINISH: begin
          if (out_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default:         state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Block neighbours
  // ==========================================================================

  always_comb begin
    logic [3:0] pos;
    pos = blk_pos(blk_q);
    if (n8_q) begin
      blk_row = {blk_q[1], 1'b0};
      blk_col = {blk_q[0], 1'b0};
    end else begin
      blk_row = pos[3:2];
      blk_col = pos[1:0];
    end
  end

  // Line above and column left of the block, in 4-sample steps
  always_comb begin
    above_line = '0;
    case (blk_row)
      2'd0:    above_line[23:0] = {job_q.above.luma_right, job_q.above.luma};
      2'd1:    above_line[15:0] = pix_y_q[3];
      2'd2:    above_line[15:0] = pix_y_q[7];
      default: above_line[15:0] = pix_y_q[11];
    endcase
    for (int y = 0; y < 16; y++) begin
      case (blk_col)
        2'd0:    left_line[y] = left_q.luma[y];
        2'd1:    left_line[y] = pix_y_q[y][3];
        2'd2:    left_line[y] = pix_y_q[y][7];
        default: left_line[y] = pix_y_q[y][11];
      endcase
    end
  end

  always_comb begin
    case (blk_col)
      2'd0:    gather_top = above_line[15:0];
      2'd1:    gather_top = above_line[19:4];
      2'd2:    gather_top = above_line[23:8];
      default: gather_top = above_line[27:12];
    endcase

    // Rows past the bottom wrap, as only the 4x4 blocks reach there
    case (blk_row)
      2'd0:    gather_left = left_line[7:0];
      2'd1:    gather_left = left_line[11:4];
      2'd2:    gather_left = left_line[15:8];
      default: gather_left = {left_line[3:0], left_line[15:12]};
    endcase

    if (blk_col != 2'd0) begin
      case (blk_col)
        2'd1:    gather_corner = above_line[3];
        2'd2:    gather_corner = above_line[7];
        default: gather_corner = above_line[11];
      endcase
    end else begin
      case (blk_row)
        2'd0:    gather_corner = left_q.corner_luma;
        2'd1:    gather_corner = left_line[3];
        2'd2:    gather_corner = left_line[7];
        default: gather_corner = left_line[11];
      endcase
    end
  end

  assign gather_avail_top = (blk_row == '0) ? job_q.nb_avail.b : 1'b1;
  assign gather_avail_left = (blk_col == '0) ? job_q.nb_avail.a : 1'b1;
  assign gather_avail_corner = (blk_col == '0 && blk_row == '0) ? job_q.nb_avail.d :
                               (blk_col == '0) ? job_q.nb_avail.a :
                               (blk_row == '0) ? job_q.nb_avail.b : 1'b1;

  // Above-right: from the macroblock above for the top blocks, from blocks
  // already built inside the macroblock, and never for the right column
  always_comb begin
    if (n8_q) begin
      case (blk_q[1:0])
        2'd0:    gather_avail_right = job_q.nb_avail.b;
        2'd1:    gather_avail_right = job_q.nb_avail.c;
        2'd2:    gather_avail_right = 1'b1;
        default: gather_avail_right = 1'b0;
      endcase
    end else begin
      case (blk_q)
        4'd0, 4'd1, 4'd4:                gather_avail_right = job_q.nb_avail.b;
        4'd5:                            gather_avail_right = job_q.nb_avail.c;
        4'd3, 4'd7, 4'd11, 4'd13, 4'd15: gather_avail_right = 1'b0;
        default:                         gather_avail_right = 1'b1;
      endcase
    end
  end

  // Missing above-right samples repeat the last above sample
  always_ff @(posedge clk_i) begin
    if (state_q == ST_BLK_GATHER) begin
      for (int i = 0; i < 16; i++) begin
        if (!gather_avail_right && n8_q && i >= 8) begin
          ref_top_q[i] <= gather_top[7];
        end else if (!gather_avail_right && !n8_q && i >= 4) begin
          ref_top_q[i] <= gather_top[3];
        end else begin
          ref_top_q[i] <= gather_top[i];
        end
      end
      ref_left_q         <= gather_left;
      ref_corner_q       <= gather_corner;
      ref_avail_top_q    <= gather_avail_top;
      ref_avail_left_q   <= gather_avail_left;
      ref_avail_corner_q <= gather_avail_corner;
    end
  end

  // Residual block, taken in the cycle after the gather read. An 8x8 block
  // has its upper half in one RAM and its lower half in the other.
  always_comb begin
    for (int y = 0; y < 8; y++) begin
      logic ram;
      ram = blk_col[1] ^ blk_row[0] ^ 1'(y / 4);
      for (int x = 0; x < 8; x++) begin
        if (n8_q) begin
          res_blk[y][x] = res_rdata[ram][y%4][x];
        end else begin
          res_blk[y][x] = res_rdata[ram][y%4][4*blk_col[0]+x%4];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= 1'b0;
    end else begin
      gather_q <= (state_q == ST_BLK_GATHER);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_q) begin
      res_blk_q <= res_blk;
    end
  end

  // ==========================================================================
  // Intra 4x4 and 8x8 prediction
  // ==========================================================================

  hv_intra_filter8 u_filter8 (
    .top_i         (ref_top_q),
    .left_i        (ref_left_q),
    .corner_i      (ref_corner_q),
    .avail_top_i   (ref_avail_top_q),
    .avail_left_i  (ref_avail_left_q),
    .avail_corner_i(ref_avail_corner_q),
    .top_o         (filt_top),
    .left_o        (filt_left),
    .corner_o      (filt_corner)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == ST_BLK_FILTER) begin
      filt_top_q    <= filt_top;
      filt_left_q   <= filt_left;
      filt_corner_q <= filt_corner;
    end
  end

  assign blk_mode = n8_q ? job_q.intra_mode[{blk_q[1:0], 2'b00}] : job_q.intra_mode[blk_q];

  hv_intra_pred_nxn #(
    .N(4)
  ) u_pred4 (
    .top_i       (ref_top_q[7:0]),
    .left_i      (ref_left_q[3:0]),
    .corner_i    (ref_corner_q),
    .avail_top_i (ref_avail_top_q),
    .avail_left_i(ref_avail_left_q),
    .mode_i      (blk_mode),
    .pred_o      (pred4)
  );

  hv_intra_pred_nxn #(
    .N(8)
  ) u_pred8 (
    .top_i       (filt_top_q),
    .left_i      (filt_left_q),
    .corner_i    (filt_corner_q),
    .avail_top_i (ref_avail_top_q),
    .avail_left_i(ref_avail_left_q),
    .mode_i      (blk_mode),
    .pred_o      (pred8)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == ST_BLK_PRED) begin
      pred_q <= pred8;
      if (!n8_q) begin
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            pred_q[y][x] <= pred4[y][x];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Intra 16x16 and chroma parameters
  // ==========================================================================

  hv_intra_plane u_plane (
    .clk_i         (clk_i),
    .luma_setup_i  (state_q == ST_LUMA_SETUP),
    .luma_param_i  (state_q == ST_LUMA_PARAM),
    .luma_step_i   ((state_q == ST_LUMA_ROWS) && row_advance),
    .chroma_setup_i(state_q == ST_CHROMA_SETUP),
    .chroma_param_i(state_q == ST_CHROMA_PARAM),
    .chroma_step_i ((state_q == ST_CHROMA_ROWS) && row_advance),
    .left_avail_i  (job_q.nb_avail.a),
    .top_avail_i   (job_q.nb_avail.b),
    .top_luma_i    (job_q.above.luma),
    .top_cb_i      (job_q.above.cb),
    .top_cr_i      (job_q.above.cr),
    .left_i        (left_q),
    .luma_base_o   (luma_base),
    .luma_bx_o     (luma_bx),
    .luma_dc_o     (luma_dc),
    .chroma_base_o (chroma_base),
    .chroma_bx_o   (chroma_bx),
    .chroma_dc_o   (chroma_dc)
  );

  // ==========================================================================
  // Reconstruction into the pixel store
  // ==========================================================================

  function automatic logic [PIX_W-1:0] plane_pixel(input plane_t base, input plane_t bx);
    plane_t value;
    value = (base + bx) >>> 5;
    if (value < 0) begin
      return '0;
    end
    if (value > PLANE_W'(255)) begin
      return 8'd255;
    end
    return value[PIX_W-1:0];
  endfunction

  function automatic logic [PIX_W-1:0] add_clip(input logic [PIX_W-1:0] pred, input res_t res);
    return clip_pixel(18'($signed({10'b0, pred})) + 18'(res));
  endfunction

  // Prediction of the current luma and chroma rows
  always_comb begin
    for (int x = 0; x < 16; x++) begin
      case (source)
        SRC_ZERO:  luma_pred_row[x] = '0;
        SRC_FILL:  luma_pred_row[x] = 8'd128;
        SRC_INTER: luma_pred_row[x] = inter_pix_i[8*x+:8];
        default: begin
          case (job_q.i16_mode)
            2'd0:    luma_pred_row[x] = job_q.above.luma[x];
            2'd1:    luma_pred_row[x] = left_q.luma[row_q];
            2'd2:    luma_pred_row[x] = luma_dc;
            default: luma_pred_row[x] = plane_pixel(luma_base, luma_bx[x]);
          endcase
        end
      endcase
    end
    for (int p = 0; p < 2; p++) begin
      for (int x = 0; x < 8; x++) begin
        case (source)
          SRC_ZERO:  chroma_pred_row[p][x] = '0;
          SRC_FILL:  chroma_pred_row[p][x] = 8'd128;
          SRC_INTER: chroma_pred_row[p][x] = inter_pix_i[64*p+8*x+:8];
          default: begin
            case (job_q.chroma_mode)
              2'd0: chroma_pred_row[p][x] = chroma_dc[p][{row_q[2], x[2]}];
              2'd1:
              chroma_pred_row[p][x] = (p == 1) ? left_q.cr[row_q[2:0]] : left_q.cb[row_q[2:0]];
              2'd2: chroma_pred_row[p][x] = (p == 1) ? job_q.above.cr[x] : job_q.above.cb[x];
              default: chroma_pred_row[p][x] = plane_pixel(chroma_base[p], chroma_bx[p][x]);
            endcase
          end
        endcase
      end
    end
  end

  // Residual rows from the band read a cycle before
  always_comb begin
    for (int x = 0; x < 16; x++) begin
      luma_res_row[x] = res_rdata[1'(x/8)^row_q[2]][row_q[1:0]][x%8];
    end
    for (int p = 0; p < 2; p++) begin
      for (int x = 0; x < 8; x++) begin
        chroma_res_row[p][x] = res_rdata[1'(p)^row_q[2]][row_q[1:0]][x];
      end
    end
  end

  // Sums with the residual, which a concealed macroblock drops
  always_comb begin
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        recon_blk[y][x] = add_clip(pred_q[y][x], res_blk_q[y][x]);
      end
    end
    for (int x = 0; x < 16; x++) begin
      luma_recon_row[x] =
        add_clip(luma_pred_row[x], (job_q.mbc == MBC_CONCEAL) ? '0 : luma_res_row[x]);
    end
    for (int p = 0; p < 2; p++) begin
      for (int x = 0; x < 8; x++) begin
        chroma_recon_row[p][x] =
          add_clip(chroma_pred_row[p][x], (job_q.mbc == MBC_CONCEAL) ? '0 : chroma_res_row[p][x]);
      end
    end
  end

  // Pixel store writes, each sample decoded against the block and the row
  always_ff @(posedge clk_i) begin
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        logic in_blk4;
        logic in_blk8;
        in_blk4 = (blk_row == 2'(y / 4)) && (blk_col == 2'(x / 4));
        in_blk8 = (blk_row[1] == 1'(y / 8)) && (blk_col[1] == 1'(x / 8));
        if (state_q == ST_BLK_WRITE && n8_q && in_blk8) begin
          pix_y_q[y][x] <= recon_blk[y%8][x%8];
        end else if (state_q == ST_BLK_WRITE && !n8_q && in_blk4) begin
          pix_y_q[y][x] <= recon_blk[y%4][x%4];
        end else if (state_q == ST_LUMA_ROWS && row_advance && row_q == 4'(y)) begin
          pix_y_q[y][x] <= luma_recon_row[x];
        end
      end
    end

    for (int p = 0; p < 2; p++) begin
      for (int y = 0; y < 8; y++) begin
        if (state_q == ST_CHROMA_ROWS && row_advance && row_q[2:0] == 3'(y)) begin
          pix_c_q[p][y] <= chroma_recon_row[p];
        end
      end
    end
  end

  // ==========================================================================
  // Left state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (left_load_i) begin
      left_q <= left_i;
    end else if (finish) begin
      for (int y = 0; y < 16; y++) begin
        left_q.luma[y] <= pix_y_q[y][15];
      end
      for (int y = 0; y < 8; y++) begin
        left_q.cb[y] <= pix_c_q[0][y][7];
        left_q.cr[y] <= pix_c_q[1][y][7];
      end
      left_q.corner_luma <= job_q.above.luma[15];
      left_q.corner_cb   <= job_q.above.cb[7];
      left_q.corner_cr   <= job_q.above.cr[7];
    end
  end

  assign left_o = left_q;

  // ==========================================================================
  // Output copy and pixel beats
  // ==========================================================================

  // Row loops write a band as its fourth row is built. Block loops queue the
  // luma bands that a block completes, and these are copied from the pixel
  // store before the chroma rows start.
  always_comb begin
    copy_set = '0;
    if (state_q == ST_BLK_WRITE) begin
      if (n8_q && blk_q[0]) begin
        copy_set[{blk_q[1], 1'b0}] = 1'b1;
        copy_set[{blk_q[1], 1'b1}] = 1'b1;
      end else if (!n8_q && blk_col == 2'd3) begin
        copy_set[blk_row] = 1'b1;
      end
    end
  end

  assign luma_band   = (state_q == ST_LUMA_ROWS) && row_advance && (row_q[1:0] == 2'd3);
  assign chroma_band = (state_q == ST_CHROMA_ROWS) && row_advance && (row_q[1:0] == 2'd3);

  hv_intra_out u_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pix_y_i       (pix_y_q),
    .pix_c_i       (pix_c_q),
    .luma_row_i    (luma_recon_row),
    .chroma_row_i  (chroma_recon_row),
    .band_i        (row_q[3:2]),
    .luma_band_i   (luma_band),
    .chroma_band_i (chroma_band),
    .copy_set_i    (copy_set),
    .finish_i      (finish),
    .copy_pending_o(copy_pending),
    .pix_rd_i      (pix_rd_i),
    .pix_beat_i    (pix_beat_i),
    .pix_data_o    (pix_data_o),
    .bottom_o      (bottom_o)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_load_idle, !left_load_i || state_q == ST_IDLE)
  `HV_ASSERT(a_res_bank_idle,
             (res_valid_i == '0) || state_q == ST_IDLE || res_bank_i != job_q.res_bank)
  `HV_ASSERT(a_res_bank_take,
             (res_valid_i == '0) || !(job_valid_i && job_ready_o) || res_bank_i != job_i.res_bank)
  `HV_ASSERT(a_copy_done, !(state_q == ST_CHROMA_ROWS) || !copy_pending)
  `HV_ASSERT(a_blk_mode_range, !(state_q == ST_BLK_PRED) || blk_mode <= 4'd8)

endmodule
