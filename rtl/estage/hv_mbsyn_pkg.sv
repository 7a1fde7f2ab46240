// ============================================================================
// hv_mbsyn_pkg.sv : neighbour records of the syntax decoder and MVP
// ============================================================================

package hv_mbsyn_pkg;
  import hv_pkg::*;

  // ==========================================================================
  // Edge records
  // An edge record holds the four 4x4 blocks along one macroblock edge: the
  // bottom row for the row below (index = block column), or the right
  // column for the next macroblock (index = block row). Chroma entries hold
  // the two 4x4 blocks of each plane along the same edge.
  // ==========================================================================

  // |mvd| saturates at 63, which keeps every ctxIdxInc class of a two-term sum
  localparam int unsigned MVD_ABS_W = 6;

  typedef struct packed {
    logic                                avail;
    logic [7:0]                          slice_id;
    mb_class_e                           mbc;
    logic                                t8x8;
    logic [5:0]                          cbp;
    logic                                cbf_dc_y;
    logic                                cbf_dc_cb;
    logic                                cbf_dc_cr;
    logic [3:0]                          cbf_y;
    logic [1:0]                          cbf_cb;
    logic [1:0]                          cbf_cr;
    logic [3:0][4:0]                     tc_y;
    logic [1:0][4:0]                     tc_cb;
    logic [1:0][4:0]                     tc_cr;
    logic [3:0][3:0]                     mode;
    logic [1:0]                          chroma_mode;
    logic                                direct16;
    logic [1:0][1:0]                     ref_gt0;
    logic [3:0][1:0][1:0][MVD_ABS_W-1:0] mvd_abs;
  } syn_edge_t;

  typedef struct packed {
    logic                     avail;
    logic [7:0]               slice_id;
    logic                     intra;
    logic                     t8x8;
    logic [3:0]               nz;
    logic [1:0]               pred;
    logic [1:0][REFIDX_W-1:0] ref_idx;
    logic [1:0][SLOT_W-1:0]   ref_slot;
    mv_t [3:0]                mv;
  } mvp_edge_t;

  typedef struct packed {
    syn_edge_t syn;
    mvp_edge_t mvp;
  } edge_t;

  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned EDGE_BITS = $bits(edge_t);
  /* verilator lint_on UNUSEDPARAM */

  // Above neighbours of one macroblock: D (above left), B (above), C (above right)
  typedef struct packed {
    logic  d_valid;
    edge_t d;
    logic  b_valid;
    edge_t b;
    logic  c_valid;
    edge_t c;
  } above_win_t;

  typedef struct packed {
    logic [MBX_W-1:0] mb_x;
    logic [MBY_W-1:0] mb_y;
    logic [MBX_W:0]   width_mbs;
  } above_start_t;

  // Codes read straight from the bit reader
  typedef enum logic [2:0] {
    CV_UE,
    CV_SE,
    CV_TE,
    CV_BIT,
    CV_MODE,
    CV_BITS
  } cv_code_e;

  // Requests of the slice-level sequencer, or the macroblock layer's own
  typedef enum logic [2:0] {
    SR_NONE,
    SR_INIT,
    SR_ALIGN,
    SR_ENGINE,
    SR_RUN,
    SR_SKIP,
    SR_EOS,
    SR_LAYER
  } slice_req_e;

  // Elements that the macroblock layer requests itself
  typedef enum logic [2:0] {
    OWN_NONE,
    OWN_TYPE,
    OWN_CBP,
    OWN_T8X8,
    OWN_QPD
  } own_elem_e;

  // Element request of one sequencer and its completion. An ahead request
  // may be sent while the element before it is still decoded, and prev marks
  // the neighbours (bit 0 left, bit 1 above) that are that element's block.
  typedef struct packed {
    logic        need;
    logic        from_reader;
    cv_code_e    code;
    logic [5:0]  nbits;
    logic [5:0]  te_max;
    se_kind_e    kind;
    logic [2:0]  inc;
    logic [15:0] aux;
    logic        ahead;
    logic [1:0]  prev;
  } elem_req_t;

  typedef struct packed {
    logic               done;
    logic signed [31:0] value;
    logic               err;
    logic               trunc;
  } elem_rsp_t;

  // nC terms of a CAVLC block whose neighbour is the block before it, which
  // the CAVLC decoder completes with that block's total_coeff
  typedef struct packed {
    logic [1:0] prev;
    logic [1:0] ok;
    logic [4:0] tc_a;
    logic [4:0] tc_b;
  } cavlc_nb_t;

  // ==========================================================================
  // Save record of the syntax decoder
  // ==========================================================================

  typedef struct packed {
    logic                in_slice;
    slice_hdr_t          hdr;
    logic [MBADDR_W-1:0] mb_addr;
    logic [MBX_W-1:0]    mb_x;
    logic [MBY_W-1:0]    mb_y;
    logic [MBADDR_W-1:0] pic_size;
    logic [MBADDR_W:0]   skip_left;
    logic                run_read;
    logic [QP_W-1:0]     qp_pred;
    logic                prev_valid;
    logic                prev_qpd_nz;
    logic [7:0]          sp_count;
    logic                pic_open;
    logic [MBADDR_W-1:0] next_expected;
    logic [SLOT_W-1:0]   pic_slot;
    logic [POC_W-1:0]    pic_poc;
    logic                end_held;
    syn_edge_t           left;
    // Errors of the open slice
    logic                err;
    logic [ERR_W-1:0]    err_bits;
    logic                slice_err;
    logic                gap_err;
  } mbsyn_save_t;

  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned SYN_SAVE_BEATS = ($bits(mbsyn_save_t) + AXI_DATA_W - 1) / AXI_DATA_W;
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // luma4x4BlkIdx from block column and row, and back
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] blk_idx(input logic [1:0] bx, input logic [1:0] by);
    return {by[1], bx[1], by[0], bx[0]};
  endfunction

  function automatic logic [1:0] blk_x(input logic [3:0] blk);
    return {blk[2], blk[0]};
  endfunction

  function automatic logic [1:0] blk_y(input logic [3:0] blk);
    return {blk[3], blk[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Partition and sub-partition geometry in 4x4 block units
  typedef struct packed {
    logic [2:0] num_parts;
    logic [2:0] num_subs;
    logic [1:0] x0;
    logic [1:0] y0;
    logic [2:0] w;
    logic [2:0] h;
  } part_geom_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic part_geom_t part_geom(input part_e part, input logic [1:0] part_idx,
                                           input sub_part_e sub, input logic [1:0] sub_idx);
    part_geom_t geom;

    geom.num_subs = 3'd1;
    unique case (part)
      PART_16X16: begin
        geom.num_parts = 3'd1;
        geom.x0        = 2'd0;
        geom.y0        = 2'd0;
        geom.w         = 3'd4;
        geom.h         = 3'd4;
      end
      PART_16X8: begin
        geom.num_parts = 3'd2;
        geom.x0        = 2'd0;
        geom.y0        = {part_idx[0], 1'b0};
        geom.w         = 3'd4;
        geom.h         = 3'd2;
      end
      PART_8X16: begin
        geom.num_parts = 3'd2;
        geom.x0        = {part_idx[0], 1'b0};
        geom.y0        = 2'd0;
        geom.w         = 3'd2;
        geom.h         = 3'd4;
      end
      default: begin
        geom.num_parts = 3'd4;
        geom.x0        = {part_idx[0], 1'b0};
        geom.y0        = {part_idx[1], 1'b0};
        geom.w         = 3'd2;
        geom.h         = 3'd2;
        unique case (sub)
          SUB_8X4: begin
            geom.num_subs = 3'd2;
            geom.y0[0]    = sub_idx[0];
            geom.h        = 3'd1;
          end
          SUB_4X8: begin
            geom.num_subs = 3'd2;
            geom.x0[0]    = sub_idx[0];
            geom.w        = 3'd1;
          end
          SUB_4X4: begin
            geom.num_subs = 3'd4;
            geom.x0[0]    = sub_idx[0];
            geom.y0[0]    = sub_idx[1];
            geom.w        = 3'd1;
            geom.h        = 3'd1;
          end
          default: begin
            geom.num_subs = 3'd1;
          end
        endcase
      end
    endcase
    return geom;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Inter mb_type of B slices, Table 7-14: partition shape and the lists
  // each partition predicts from (bit 0 list 0, bit 1 list 1)
  typedef struct packed {
    part_e           part;
    logic [1:0][1:0] lists;
  } b_type_t;

  function automatic b_type_t b_type(input logic [4:0] mb_type);
    b_type_t            info;
    logic    [3:0]      pair;
    logic    [8:0][3:0] pairs;
    pairs = {
      4'b11_11, 4'b10_11, 4'b01_11, 4'b11_10, 4'b11_01, 4'b01_10, 4'b10_01, 4'b10_10, 4'b01_01
    };
    info = '0;
    if (mb_type <= 5'd3) begin
      info.part     = PART_16X16;
      info.lists[0] = mb_type[1:0];
    end else begin
      pair          = 4'((mb_type - 5'd4) >> 1);
      info.part     = mb_type[0] ? PART_8X16 : PART_16X8;
      info.lists[0] = pairs[pair][1:0];
      info.lists[1] = pairs[pair][3:2];
    end
    return info;
  endfunction

  // sub_mb_type of B slices, Table 7-18 (type 0 is direct)
  typedef struct packed {
    sub_part_e  sub;
    logic [1:0] lists;
  } b_sub_t;

  function automatic b_sub_t b_sub_type(input logic [3:0] sub_type);
    b_sub_t info;
    unique case (sub_type)
      4'd1:    info = '{sub: SUB_8X8, lists: 2'b01};
      4'd2:    info = '{sub: SUB_8X8, lists: 2'b10};
      4'd3:    info = '{sub: SUB_8X8, lists: 2'b11};
      4'd4:    info = '{sub: SUB_8X4, lists: 2'b01};
      4'd5:    info = '{sub: SUB_4X8, lists: 2'b01};
      4'd6:    info = '{sub: SUB_8X4, lists: 2'b10};
      4'd7:    info = '{sub: SUB_4X8, lists: 2'b10};
      4'd8:    info = '{sub: SUB_8X4, lists: 2'b11};
      4'd9:    info = '{sub: SUB_4X8, lists: 2'b11};
      4'd10:   info = '{sub: SUB_4X4, lists: 2'b01};
      4'd11:   info = '{sub: SUB_4X4, lists: 2'b10};
      4'd12:   info = '{sub: SUB_4X4, lists: 2'b11};
      default: info = '{sub: SUB_8X8, lists: 2'b00};
    endcase
    return info;
  endfunction

  // Table 8-15
  function automatic logic [QP_W-1:0] chroma_qp(input logic [QP_W-1:0] qp_y,
                                                input logic signed [4:0] offset);
    logic signed [     7:0] index;
    logic        [QP_W-1:0] qpi;
    index = $signed({2'b00, qp_y}) + 8'(offset);
    if (index < 0) begin
      qpi = '0;
    end else if (index > 8'sd51) begin
      qpi = 6'd51;
    end else begin
      qpi = QP_W'(index);
    end
    case (qpi)
      6'd30:   return 6'd29;
      6'd31:   return 6'd30;
      6'd32:   return 6'd31;
      6'd33:   return 6'd32;
      6'd34:   return 6'd32;
      6'd35:   return 6'd33;
      6'd36:   return 6'd34;
      6'd37:   return 6'd34;
      6'd38:   return 6'd35;
      6'd39:   return 6'd35;
      6'd40:   return 6'd36;
      6'd41:   return 6'd36;
      6'd42:   return 6'd37;
      6'd43:   return 6'd37;
      6'd44:   return 6'd37;
      6'd45:   return 6'd38;
      6'd46:   return 6'd38;
      6'd47:   return 6'd38;
      6'd48:   return 6'd39;
      6'd49:   return 6'd39;
      6'd50:   return 6'd39;
      6'd51:   return 6'd39;
      default: return qpi;
    endcase
  endfunction

  // Table 9-4, coded_block_pattern from codeNum, 4:2:0
  function automatic logic [5:0] cbp_intra(input logic [5:0] code);
    logic [47:0][5:0] table_values;
    table_values = {
      6'd41,
      6'd38,
      6'd40,
      6'd36,
      6'd34,
      6'd33,
      6'd32,
      6'd25,
      6'd22,
      6'd9,
      6'd6,
      6'd24,
      6'd20,
      6'd18,
      6'd17,
      6'd8,
      6'd4,
      6'd2,
      6'd1,
      6'd44,
      6'd42,
      6'd37,
      6'd35,
      6'd28,
      6'd26,
      6'd21,
      6'd19,
      6'd12,
      6'd10,
      6'd5,
      6'd3,
      6'd16,
      6'd46,
      6'd45,
      6'd43,
      6'd39,
      6'd14,
      6'd13,
      6'd11,
      6'd7,
      6'd30,
      6'd29,
      6'd27,
      6'd23,
      6'd0,
      6'd15,
      6'd31,
      6'd47
    };
    return table_values[code];
  endfunction

  function automatic logic [5:0] cbp_inter(input logic [5:0] code);
    logic [47:0][5:0] table_values;
    table_values = {
      6'd41,
      6'd38,
      6'd25,
      6'd22,
      6'd30,
      6'd29,
      6'd27,
      6'd23,
      6'd28,
      6'd26,
      6'd21,
      6'd19,
      6'd24,
      6'd20,
      6'd18,
      6'd17,
      6'd46,
      6'd45,
      6'd43,
      6'd39,
      6'd40,
      6'd36,
      6'd34,
      6'd33,
      6'd44,
      6'd42,
      6'd37,
      6'd35,
      6'd31,
      6'd9,
      6'd6,
      6'd14,
      6'd13,
      6'd11,
      6'd7,
      6'd47,
      6'd15,
      6'd12,
      6'd10,
      6'd5,
      6'd3,
      6'd32,
      6'd8,
      6'd4,
      6'd2,
      6'd1,
      6'd16,
      6'd0
    };
    return table_values[code];
  endfunction

  // Intra 4x4 and 8x8 modes: which neighbours each one reads
  function automatic logic mode_needs_left(input logic [3:0] mode);
    return mode == 4'd1 || mode == 4'd4 || mode == 4'd5 || mode == 4'd6 || mode == 4'd8;
  endfunction

  function automatic logic mode_needs_top(input logic [3:0] mode);
    return mode == 4'd0 || mode == 4'd3 || mode == 4'd4 || mode == 4'd5 || mode == 4'd6
        || mode == 4'd7;
  endfunction

  function automatic logic mode_needs_corner(input logic [3:0] mode);
    return mode == 4'd4 || mode == 4'd5 || mode == 4'd6;
  endfunction

  function automatic logic is_intra(input mb_class_e mbc);
    return mbc == MBC_I4X4 || mbc == MBC_I8X8 || mbc == MBC_I16X16 || mbc == MBC_IPCM;
  endfunction

  function automatic logic is_skip(input mb_class_e mbc);
    return mbc == MBC_P_SKIP || mbc == MBC_B_SKIP;
  endfunction

endpackage
