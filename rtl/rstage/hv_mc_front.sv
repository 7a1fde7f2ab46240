// ============================================================================
// hv_mc_front.sv : record intake, slice parameters, window generation
// ============================================================================

`include "hv_assert.svh"

module hv_mc_front
  import hv_pkg::*;
  import hv_mc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic [NUM_CTX-1:0] drain_i,
  output logic [NUM_CTX-1:0] busy_o,

  // Records
  input  logic    req_valid_i,
  output logic    req_ready_o,
  input  mb_rec_t req_i,

  // Slice parameter table
  output logic          sp_rd_valid_o,
  input  logic          sp_rd_ready_i,
  output sp_rd_t        sp_rd_o,
  input  logic          sp_rdata_valid_i,
  input  logic   [31:0] sp_rdata_i,

  // Windows to the cache
  output logic    win_valid_o,
  input  logic    win_ready_i,
  output mc_win_t win_o
);

  // ==========================================================================
  // Types and declarations
  // ==========================================================================

  typedef enum logic [2:0] {
    FS_IDLE,
    FS_HEADER,
    FS_WEIGHTS,
    FS_INVALIDATE,
    FS_WINDOWS,
    FS_NOOP
  } front_state_e;

  localparam int unsigned HDR_WORDS = 4;
  localparam int unsigned WGT_WORDS = 16;
  localparam int unsigned SQ_W = 18;

  front_state_e                        state_q;
  mb_rec_t                             rec_q;
  logic                                copy_q;
  logic                                beats_q;
  logic         [           4:0]       issue_q;
  logic         [           4:0]       resp_q;
  logic         [           4:0]       step_q;
  sp_geom_t                            geom_q;
  sp_wp_t                              wp_q;
  logic         [    PAGE_W-1:0]       slot_base_q;
  logic         [    PAGE_W-1:0]       stride_q;
  logic         [ WGT_WORDS-1:0][31:0] weight_q;
  logic         [AXI_ADDR_W-1:0]       plane_q;

  logic                                accept;
  logic                                needs_beats;
  logic                                explicit_mode;
  logic         [          31:0]       used;
  logic                                step_used;
  logic                                step_last;
  logic                                header_done;
  logic                                weights_done;
  logic         [ SP_WORD_W-1:0]       read_word;
  logic                                issue_end;
  logic         [           3:0]       weight_index;

  // ==========================================================================
  // Record intake
  // ==========================================================================

  assign needs_beats = (req_i.hdr.kind == REC_MB) && mc_predicted(req_i.mbc, req_i.conceal_fill);
  assign req_ready_o = (state_q == FS_IDLE);
  assign accept      = req_valid_i && req_ready_o;

  // Blocks and lists that form windows, bit 2*blk + list
  always_comb begin
    used = '0;
    for (int blk = 0; blk < 16; blk++) begin
      for (int list = 0; list < 2; list++) begin
        if (copy_q) begin
          used[2*blk+list] = (list == 0);
        end else begin
          used[2*blk+list] = rec_q.pred_flag[list][blk/4];
        end
      end
    end
  end

  assign step_used     = used[step_q];
  assign step_last     = ((used >> step_q) >> 1) == '0;

  // ==========================================================================
  // Slice parameter reads
  // ==========================================================================

  assign explicit_mode = (wp_q.mode == WP_EXPLICIT);
  assign header_done   = (state_q == FS_HEADER) && (resp_q == 5'(HDR_WORDS));
  assign weights_done  = (state_q == FS_WEIGHTS) && (resp_q == 5'(HDR_WORDS + WGT_WORDS));

  always_comb begin
    logic [3:0] index;
    logic       list;
    logic [1:0] part;
    index     = 4'(issue_q - 5'(HDR_WORDS));
    list      = index[3];
    part      = index[2:1];
    read_word = '0;
    if (state_q == FS_HEADER) begin
      unique case (issue_q[1:0])
        2'd0:    read_word = SPW_GEOM;
        2'd1:    read_word = SPW_SLOT_BASE;
        2'd2:    read_word = SPW_STRIDE;
        default: read_word = SPW_WP;
      endcase
    end else begin
      read_word = (list ? SPW_WEIGHT_L1 : SPW_WEIGHT_L0) +
                  SP_WORD_W'({rec_q.ref_idx[list][part], index[0]});
    end
  end

  assign weight_index = 4'(resp_q - 5'(HDR_WORDS));
  assign issue_end = (state_q == FS_HEADER) ? (issue_q == 5'(HDR_WORDS)) :
                                              (issue_q == 5'(HDR_WORDS + WGT_WORDS));
  assign sp_rd_valid_o = ((state_q == FS_HEADER) || (state_q == FS_WEIGHTS)) && !issue_end;
  assign sp_rd_o.entry = rec_q.hdr.sp_tag;
  assign sp_rd_o.word = read_word;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FS_IDLE;
      copy_q      <= 1'b0;
      beats_q     <= 1'b0;
      issue_q     <= '0;
      resp_q      <= '0;
      step_q      <= '0;
      geom_q      <= '0;
      wp_q        <= '0;
      slot_base_q <= '0;
      stride_q    <= '0;
      weight_q    <= '0;
      plane_q     <= '0;
    end else begin
      if (sp_rd_valid_o && sp_rd_ready_i) begin
        issue_q <= issue_q + 5'd1;
      end

      if (sp_rdata_valid_i) begin
        resp_q <= resp_q + 5'd1;
        if (state_q == FS_HEADER) begin
          unique case (resp_q[1:0])
            2'd0:    geom_q <= sp_geom_t'(sp_rdata_i);
            2'd1:    slot_base_q <= sp_rdata_i[PAGE_W-1:0];
            2'd2:    stride_q <= sp_rdata_i[PAGE_W-1:0];
            default: wp_q <= sp_wp_t'(sp_rdata_i);
          endcase
        end else begin
          weight_q[weight_index] <= sp_rdata_i;
        end
      end

      unique case (state_q)
        FS_IDLE: begin
          if (accept) begin
            copy_q  <= (req_i.mbc == MBC_CONCEAL);
            beats_q <= needs_beats;
            issue_q <= '0;
            resp_q  <= '0;
            step_q  <= '0;
            if (drain_i[req_i.hdr.ctx]) begin
              state_q <= needs_beats ? FS_NOOP : FS_IDLE;
            end else if (needs_beats || req_i.hdr.first_in_pic) begin
              state_q <= FS_HEADER;
            end
          end
        end

        FS_HEADER: begin
          if (header_done) begin
            plane_q <= (AXI_ADDR_W'(geom_q.width_mbs) * AXI_ADDR_W'(geom_q.height_mbs)) << 8;
            if (beats_q && explicit_mode) begin
              state_q <= FS_WEIGHTS;
            end else begin
              state_q <= rec_q.hdr.first_in_pic ? FS_INVALIDATE : beats_q ? FS_WINDOWS : FS_IDLE;
            end
          end
        end

        FS_WEIGHTS: begin
          if (weights_done) begin
            state_q <= rec_q.hdr.first_in_pic ? FS_INVALIDATE : FS_WINDOWS;
          end
        end

        FS_INVALIDATE: begin
          if (win_ready_i) begin
            state_q <= beats_q ? FS_WINDOWS : FS_IDLE;
          end
        end

        FS_WINDOWS: begin
          if (!step_used || win_ready_i) begin
            step_q <= step_q + 5'd1;
            if (step_used && step_last) begin
              state_q <= FS_IDLE;
            end
          end
        end

        FS_NOOP: begin
          if (win_ready_i) begin
            state_q <= FS_IDLE;
          end
        end

        default: state_q <= FS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rec_q <= req_i;
    end
  end

  // ==========================================================================
  // Window of the current block and list
  // ==========================================================================

  function automatic logic signed [COORD_W-1:0] clamp(input logic signed [COORD_W-1:0] value,
                                                      input logic signed [COORD_W-1:0] high);
    if (value < 0) begin
      return '0;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  always_comb begin
    logic         [           3:0] blk;
    logic                          list;
    logic         [           1:0] part;
    mv_t                           mv;
    logic         [    SLOT_W-1:0] ref_slot;
    logic signed  [      SQ_W-1:0] bx;
    logic signed  [      SQ_W-1:0] by;
    logic signed  [      SQ_W-1:0] xq;
    logic signed  [      SQ_W-1:0] yq;
    logic signed  [   COORD_W-1:0] wx;
    logic signed  [   COORD_W-1:0] wy;
    logic signed  [   COORD_W-1:0] lc_base;
    logic signed  [   COORD_W-1:0] lr_base;
    logic signed  [   COORD_W-1:0] xc0;
    logic signed  [   COORD_W-1:0] yc0;
    logic signed  [   COORD_W-1:0] pos;
    logic signed  [   COORD_W-1:0] clamped;
    logic signed  [   COORD_W-1:0] rel;
    logic signed  [   COORD_W-1:0] max_x;
    logic signed  [   COORD_W-1:0] max_y;
    logic signed  [   COORD_W-1:0] max_cx;
    logic signed  [   COORD_W-1:0] max_lc;
    logic signed  [   COORD_W-1:0] max_lr;
    logic         [AXI_ADDR_W-1:0] luma_base;
    logic                          both;
    sp_weight_a_t                  weight_a;
    sp_weight_b_t                  weight_b;

    blk               = step_q[4:1];
    list              = step_q[0];
    part              = blk[3:2];

    mv                = copy_q ? '0 : rec_q.mv[list][blk];
    ref_slot          = copy_q ? rec_q.ref_slot[0][0] : rec_q.ref_slot[list][part];
    both              = !copy_q && rec_q.pred_flag[0][part] && rec_q.pred_flag[1][part];

    // Block origin in quarter samples
    bx                = SQ_W'({rec_q.hdr.mb_x, 4'd0}) + SQ_W'({blk[2], blk[0], 2'd0});
    by                = SQ_W'({rec_q.hdr.mb_y, 4'd0}) + SQ_W'({blk[3], blk[1], 2'd0});
    xq                = (bx <<< 2) + SQ_W'(mv.x);
    yq                = (by <<< 2) + SQ_W'(mv.y);

    max_x             = COORD_W'({geom_q.width_mbs, 4'd0}) - 1;
    max_y             = COORD_W'({geom_q.height_mbs, 4'd0}) - 1;
    max_cx            = COORD_W'({geom_q.width_mbs, 3'd0}) - 1;
    max_lc            = COORD_W'({geom_q.width_mbs, 1'b0}) - 1;
    max_lr            = COORD_W'({geom_q.height_mbs, 3'd0}) - 1;

    wx                = COORD_W'(xq >>> 2) - 2;
    wy                = COORD_W'(yq >>> 2) - 2;
    lc_base           = wx >>> 3;
    lr_base           = wy >>> 1;
    xc0               = COORD_W'(xq >>> 3);
    yc0               = COORD_W'(yq >>> 3);

    win_o             = '0;
    win_o.ctx         = rec_q.hdr.ctx;
    win_o.slot        = ref_slot;
    win_o.width_mbs   = geom_q.width_mbs;
    win_o.frac_x      = xq[1:0];
    win_o.frac_y      = yq[1:0];
    win_o.cfrac_x     = xq[2:0];
    win_o.cfrac_y     = yq[2:0];
    win_o.blk         = blk;
    win_o.bi_first    = both && !list;
    win_o.bi_second   = both && list;
    win_o.last        = step_last;

    luma_base         = AXI_ADDR_W'(slot_base_q) + AXI_ADDR_W'(ref_slot) * AXI_ADDR_W'(stride_q);
    win_o.luma_base   = luma_base << PAGE_SHIFT;
    win_o.chroma_base = (luma_base << PAGE_SHIFT) + plane_q;

    // Line coordinates, clamped at the picture edge
    for (int c = 0; c < WIN_COLS; c++) begin
      win_o.lcol[c] = LCOL_W'(clamp(lc_base + COORD_W'(c), max_lc));
    end
    win_o.col_new[0] = 1'b1;
    win_o.col_new[1] = (win_o.lcol[1] != win_o.lcol[0]);
    for (int r = 0; r < WIN_ROWS; r++) begin
      win_o.lrow[r]    = LROW_W'(clamp(lr_base + COORD_W'(r), max_lr));
      win_o.row_new[r] = (r == 0) || (win_o.lrow[r] != win_o.lrow[(r==0)?0 : r-1]);
    end

    // Sample positions inside the lines
    for (int k = 0; k < WIN_LUMA; k++) begin
      pos               = wx + COORD_W'(k);
      clamped           = clamp(pos, max_x);
      rel               = (pos >>> 3) - lc_base;
      win_o.luma_ci[k]  = rel[0];
      win_o.luma_off[k] = clamped[2:0];

      pos               = wy + COORD_W'(k);
      clamped           = clamp(pos, max_y);
      rel               = (pos >>> 1) - lr_base;
      win_o.luma_ri[k]  = rel[2:0];
      win_o.luma_sub[k] = clamped[0];
    end
    for (int k = 0; k < WIN_CHROMA; k++) begin
      pos                 = xc0 + COORD_W'(k);
      clamped             = clamp(pos, max_cx);
      rel                 = (pos >>> 2) - lc_base;
      win_o.chroma_ci[k]  = rel[0];
      win_o.chroma_off[k] = clamped[1:0];

      pos                 = yc0 + COORD_W'(k);
      rel                 = pos - lr_base;
      win_o.chroma_ri[k]  = rel[2:0];
    end

    // Weights
    weight_a            = sp_weight_a_t'(weight_q[{list, part, 1'b0}]);
    weight_b            = sp_weight_b_t'(weight_q[{list, part, 1'b1}]);
    win_o.wp.mode       = copy_q ? WP_DEFAULT : wp_q.mode;
    win_o.wp.luma_den   = wp_q.luma_log2_denom;
    win_o.wp.chroma_den = wp_q.chroma_log2_denom;
    if (wp_q.mode == WP_IMPLICIT) begin
      win_o.wp.luma_den   = 3'd5;
      win_o.wp.chroma_den = 3'd5;
      for (int p = 0; p < 3; p++) begin
        win_o.wp.wgt[p].w = list ? rec_q.impl_w1[part] : 9'sd64 - rec_q.impl_w1[part];
        win_o.wp.wgt[p].o = '0;
      end
      if (!both) begin
        win_o.wp.mode = WP_DEFAULT;
      end
    end else begin
      // Offsets are sign-extended by hand, because a member select of a
      // packed struct is not signed in every tool
      win_o.wp.wgt[0].w = weight_a.luma_w;
      win_o.wp.wgt[0].o = {weight_a.luma_o[7], weight_a.luma_o};
      win_o.wp.wgt[1].w = weight_b.cb_w;
      win_o.wp.wgt[1].o = {weight_a.cb_o[7], weight_a.cb_o};
      win_o.wp.wgt[2].w = weight_b.cr_w;
      win_o.wp.wgt[2].o = {weight_b.cr_o[7], weight_b.cr_o};
    end

    // Kind
    unique case (state_q)
      FS_INVALIDATE: begin
        win_o.kind = WK_INVALIDATE;
        win_o.slot = geom_q.cur_slot;
        win_o.last = 1'b0;
      end
      FS_NOOP: begin
        win_o.kind = WK_NOOP;
        win_o.last = 1'b1;
      end
      default: win_o.kind = WK_WINDOW;
    endcase
  end

  assign win_valid_o = (state_q == FS_INVALIDATE) || (state_q == FS_NOOP) ||
                       ((state_q == FS_WINDOWS) && step_used);

  // ==========================================================================
  // Busy
  // ==========================================================================

  always_comb begin
    busy_o = '0;
    if (state_q != FS_IDLE) begin
      busy_o[rec_q.hdr.ctx] = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_win, win_valid_o, win_ready_i, win_o)
  `HV_ASSERT_HANDSHAKE(a_sp_rd, sp_rd_valid_o, sp_rd_ready_i, sp_rd_o)
  `HV_ASSERT(a_rdata_expected, !sp_rdata_valid_i || (resp_q < issue_q))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
