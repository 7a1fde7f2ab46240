// ============================================================================
// hv_cabad_pkg.sv : CABAD private types and tables
// ============================================================================

package hv_cabad_pkg;

  import hv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NUM_CONTEXTS = 1024;
  localparam int unsigned STATE_W = 7;
  localparam int unsigned LANES = 8;
  localparam int unsigned STORE_WORDS = NUM_CONTEXTS / LANES;
  localparam int unsigned NUM_GROUPS = 32;
  localparam int unsigned CTXIDX_W = 10;

  // Cache slots: macroblock region, luma residual region, chroma region
  localparam int unsigned CACHE_SLOT_W = 8;
  localparam int unsigned CACHE_SLOTS = 193;
  localparam int unsigned SLOT_T8X8 = 85;
  localparam int unsigned SLOT_LU = 88;
  localparam int unsigned SLOT_LU_SIG = 92;
  localparam int unsigned SLOT_LU_LAST = 107;
  localparam int unsigned SLOT_LU_ABS = 122;
  localparam int unsigned SLOT_CH = 132;
  localparam int unsigned SLOT_CH_SIG = 140;
  localparam int unsigned SLOT_CH_LAST = 157;
  localparam int unsigned SLOT_CH_ABS = 174;

  // Save record offsets inside WK_SAVE_E
  localparam logic [23:0] SAVE_ENGINE_OFS = 24'h00_0800;
  localparam logic [23:0] SAVE_CONTEXT_OFS = 24'h00_1000;

  // Longest unary runs before an element is declared out of range
  localparam int unsigned REF_IDX_LIMIT = 32;
  localparam int unsigned QP_DELTA_MAX = 52;
  localparam int unsigned EG_K_LIMIT = 15;

  // ==========================================================================
  // Context variable and bin operations
  // ==========================================================================

  typedef struct packed {
    logic       mps;
    logic [5:0] pstate;
  } ctx_state_t;

  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_DEC  = 2'd1,
    OP_BYP  = 2'd2,
    OP_TERM = 2'd3
  } bin_op_e;

  typedef struct packed {
    bin_op_e                 op;
    logic [CACHE_SLOT_W-1:0] slot;
  } bin_plan_t;

  // ==========================================================================
  // Binarization control state
  // ==========================================================================

  typedef enum logic [4:0] {
    PH_IDLE   = 5'd0,
    PH_SKIP   = 5'd1,
    PH_T8X8   = 5'd2,
    PH_PREV   = 5'd3,
    PH_REM    = 5'd4,
    PH_CHROMA = 5'd5,
    PH_REF    = 5'd6,
    PH_QP     = 5'd7,
    PH_MVD    = 5'd8,
    PH_EG_PFX = 5'd9,
    PH_EG_SFX = 5'd10,
    PH_SIGN   = 5'd11,
    PH_MBT_I  = 5'd12,
    PH_MBT_P  = 5'd13,
    PH_SUB_P  = 5'd14,
    PH_CBP_L  = 5'd15,
    PH_CBP_C  = 5'd16,
    PH_EOS    = 5'd17,
    PH_CBF    = 5'd18,
    PH_SIG    = 5'd19,
    PH_LAST   = 5'd20,
    PH_LVL    = 5'd21,
    PH_DONE   = 5'd22,
    PH_MBT_B  = 5'd23,
    PH_SUB_B  = 5'd24
  } phase_e;

  // Everything the next bin's context depends on. Values that only feed
  // the response or the coefficient writes live outside this record.
  typedef struct packed {
    phase_e     ph;
    logic [6:0] idx;
    logic [6:0] nsig;
    logic [6:0] left;
    logic [2:0] eq1;
    logic [2:0] gt1;
    logic       big;
    logic [4:0] egk;
    logic [4:0] egn;
    logic [7:0] hist;
    logic [5:0] val;
    logic       err;
  } ctl_t;

  // Request fields that stay fixed for one element
  typedef struct packed {
    se_kind_e    kind;
    logic [2:0]  inc;
    logic [7:0]  cond;
    slice_type_e slice;
    logic        list;
    blk_cat_e    cat;
    logic [6:0]  max;
  } elem_t;

  // ==========================================================================
  // Arithmetic decoding tables (clause 9.3.3.2.1, Tables 9-44 and 9-45)
  // ==========================================================================

  function automatic logic [31:0] range_lps_row(input logic [5:0] pstate);
    logic [31:0] row;
    unique case (pstate)
      6'd0:    row = {8'd240, 8'd208, 8'd176, 8'd128};
      6'd1:    row = {8'd227, 8'd197, 8'd167, 8'd128};
      6'd2:    row = {8'd216, 8'd187, 8'd158, 8'd128};
      6'd3:    row = {8'd205, 8'd178, 8'd150, 8'd123};
      6'd4:    row = {8'd195, 8'd169, 8'd142, 8'd116};
      6'd5:    row = {8'd185, 8'd160, 8'd135, 8'd111};
      6'd6:    row = {8'd175, 8'd152, 8'd128, 8'd105};
      6'd7:    row = {8'd166, 8'd144, 8'd122, 8'd100};
      6'd8:    row = {8'd158, 8'd137, 8'd116, 8'd95};
      6'd9:    row = {8'd150, 8'd130, 8'd110, 8'd90};
      6'd10:   row = {8'd142, 8'd123, 8'd104, 8'd85};
      6'd11:   row = {8'd135, 8'd117, 8'd99, 8'd81};
      6'd12:   row = {8'd128, 8'd111, 8'd94, 8'd77};
      6'd13:   row = {8'd122, 8'd105, 8'd89, 8'd73};
      6'd14:   row = {8'd116, 8'd100, 8'd85, 8'd69};
      6'd15:   row = {8'd110, 8'd95, 8'd80, 8'd66};
      6'd16:   row = {8'd104, 8'd90, 8'd76, 8'd62};
      6'd17:   row = {8'd99, 8'd86, 8'd72, 8'd59};
      6'd18:   row = {8'd94, 8'd81, 8'd69, 8'd56};
      6'd19:   row = {8'd89, 8'd77, 8'd65, 8'd53};
      6'd20:   row = {8'd85, 8'd73, 8'd62, 8'd51};
      6'd21:   row = {8'd80, 8'd69, 8'd59, 8'd48};
      6'd22:   row = {8'd76, 8'd66, 8'd56, 8'd46};
      6'd23:   row = {8'd72, 8'd63, 8'd53, 8'd43};
      6'd24:   row = {8'd69, 8'd59, 8'd50, 8'd41};
      6'd25:   row = {8'd65, 8'd56, 8'd48, 8'd39};
      6'd26:   row = {8'd62, 8'd54, 8'd45, 8'd37};
      6'd27:   row = {8'd59, 8'd51, 8'd43, 8'd35};
      6'd28:   row = {8'd56, 8'd48, 8'd41, 8'd33};
      6'd29:   row = {8'd53, 8'd46, 8'd39, 8'd32};
      6'd30:   row = {8'd50, 8'd43, 8'd37, 8'd30};
      6'd31:   row = {8'd48, 8'd41, 8'd35, 8'd29};
      6'd32:   row = {8'd45, 8'd39, 8'd33, 8'd27};
      6'd33:   row = {8'd43, 8'd37, 8'd31, 8'd26};
      6'd34:   row = {8'd41, 8'd35, 8'd30, 8'd24};
      6'd35:   row = {8'd39, 8'd33, 8'd28, 8'd23};
      6'd36:   row = {8'd37, 8'd32, 8'd27, 8'd22};
      6'd37:   row = {8'd35, 8'd30, 8'd26, 8'd21};
      6'd38:   row = {8'd33, 8'd29, 8'd24, 8'd20};
      6'd39:   row = {8'd31, 8'd27, 8'd23, 8'd19};
      6'd40:   row = {8'd30, 8'd26, 8'd22, 8'd18};
      6'd41:   row = {8'd28, 8'd25, 8'd21, 8'd17};
      6'd42:   row = {8'd27, 8'd23, 8'd20, 8'd16};
      6'd43:   row = {8'd25, 8'd22, 8'd19, 8'd15};
      6'd44:   row = {8'd24, 8'd21, 8'd18, 8'd14};
      6'd45:   row = {8'd23, 8'd20, 8'd17, 8'd14};
      6'd46:   row = {8'd22, 8'd19, 8'd16, 8'd13};
      6'd47:   row = {8'd21, 8'd18, 8'd15, 8'd12};
      6'd48:   row = {8'd20, 8'd17, 8'd14, 8'd12};
      6'd49:   row = {8'd19, 8'd16, 8'd14, 8'd11};
      6'd50:   row = {8'd18, 8'd15, 8'd13, 8'd11};
      6'd51:   row = {8'd17, 8'd15, 8'd12, 8'd10};
      6'd52:   row = {8'd16, 8'd14, 8'd12, 8'd10};
      6'd53:   row = {8'd15, 8'd13, 8'd11, 8'd9};
      6'd54:   row = {8'd14, 8'd12, 8'd11, 8'd9};
      6'd55:   row = {8'd14, 8'd12, 8'd10, 8'd8};
      6'd56:   row = {8'd13, 8'd11, 8'd9, 8'd8};
      6'd57:   row = {8'd12, 8'd11, 8'd9, 8'd7};
      6'd58:   row = {8'd12, 8'd10, 8'd9, 8'd7};
      6'd59:   row = {8'd11, 8'd10, 8'd8, 8'd7};
      6'd60:   row = {8'd11, 8'd9, 8'd8, 8'd6};
      6'd61:   row = {8'd10, 8'd9, 8'd7, 8'd6};
      6'd62:   row = {8'd9, 8'd8, 8'd7, 8'd6};
      default: row = {8'd2, 8'd2, 8'd2, 8'd2};
    endcase
    return row;
  endfunction

  function automatic logic [5:0] trans_lps(input logic [5:0] pstate);
    logic [5:0] next;
    unique case (pstate)
      6'd0, 6'd1:          next = 6'd0;
      6'd2:                next = 6'd1;
      6'd3, 6'd4:          next = 6'd2;
      6'd5, 6'd6:          next = 6'd4;
      6'd7:                next = 6'd5;
      6'd8:                next = 6'd6;
      6'd9:                next = 6'd7;
      6'd10:               next = 6'd8;
      6'd11, 6'd12:        next = 6'd9;
      6'd13, 6'd14:        next = 6'd11;
      6'd15:               next = 6'd12;
      6'd16, 6'd17:        next = 6'd13;
      6'd18, 6'd19:        next = 6'd15;
      6'd20, 6'd21:        next = 6'd16;
      6'd22, 6'd23:        next = 6'd18;
      6'd24, 6'd25:        next = 6'd19;
      6'd26, 6'd27:        next = 6'd21;
      6'd28, 6'd29:        next = 6'd22;
      6'd30:               next = 6'd23;
      6'd31, 6'd32:        next = 6'd24;
      6'd33:               next = 6'd25;
      6'd34, 6'd35:        next = 6'd26;
      6'd36, 6'd37:        next = 6'd27;
      6'd38:               next = 6'd28;
      6'd39, 6'd40:        next = 6'd29;
      6'd41, 6'd42, 6'd43: next = 6'd30;
      6'd44:               next = 6'd31;
      6'd45, 6'd46:        next = 6'd32;
      6'd47, 6'd48, 6'd49: next = 6'd33;
      6'd50, 6'd51:        next = 6'd34;
      6'd52, 6'd53, 6'd54: next = 6'd35;
      6'd55, 6'd56, 6'd57: next = 6'd36;
      6'd58, 6'd59, 6'd60: next = 6'd37;
      6'd61, 6'd62:        next = 6'd38;
      default:             next = 6'd63;
    endcase
    return next;
  endfunction

  function automatic logic [5:0] trans_mps(input logic [5:0] pstate);
    return (pstate >= 6'd62) ? pstate : pstate + 6'd1;
  endfunction

  // Renormalization shift of an LPS subrange (6 to 240, or 2 in state 63)
  function automatic logic [2:0] lps_shift(input logic [7:2] rlps);
    logic [2:0] shift;
    if (rlps[7]) begin
      shift = 3'd1;
    end else if (rlps[6]) begin
      shift = 3'd2;
    end else if (rlps[5]) begin
      shift = 3'd3;
    end else if (rlps[4]) begin
      shift = 3'd4;
    end else if (rlps[3]) begin
      shift = 3'd5;
    end else if (rlps[2]) begin
      shift = 3'd6;
    end else begin
      shift = 3'd7;
    end
    return shift;
  endfunction

  // ==========================================================================
  // Coefficient scans (clause 8.5.6, frame macroblocks)
  // ==========================================================================

  function automatic logic [3:0] zigzag4(input logic [3:0] pos);
    logic [3:0] raster;
    unique case (pos)
      4'd0:    raster = 4'd0;
      4'd1:    raster = 4'd1;
      4'd2:    raster = 4'd4;
      4'd3:    raster = 4'd8;
      4'd4:    raster = 4'd5;
      4'd5:    raster = 4'd2;
      4'd6:    raster = 4'd3;
      4'd7:    raster = 4'd6;
      4'd8:    raster = 4'd9;
      4'd9:    raster = 4'd12;
      4'd10:   raster = 4'd13;
      4'd11:   raster = 4'd10;
      4'd12:   raster = 4'd7;
      4'd13:   raster = 4'd11;
      4'd14:   raster = 4'd14;
      default: raster = 4'd15;
    endcase
    return raster;
  endfunction

  function automatic logic [5:0] zigzag8(input logic [5:0] pos);
    logic [5:0] raster;
    unique case (pos)
      6'd0:    raster = 6'd0;
      6'd1:    raster = 6'd1;
      6'd2:    raster = 6'd8;
      6'd3:    raster = 6'd16;
      6'd4:    raster = 6'd9;
      6'd5:    raster = 6'd2;
      6'd6:    raster = 6'd3;
      6'd7:    raster = 6'd10;
      6'd8:    raster = 6'd17;
      6'd9:    raster = 6'd24;
      6'd10:   raster = 6'd32;
      6'd11:   raster = 6'd25;
      6'd12:   raster = 6'd18;
      6'd13:   raster = 6'd11;
      6'd14:   raster = 6'd4;
      6'd15:   raster = 6'd5;
      6'd16:   raster = 6'd12;
      6'd17:   raster = 6'd19;
      6'd18:   raster = 6'd26;
      6'd19:   raster = 6'd33;
      6'd20:   raster = 6'd40;
      6'd21:   raster = 6'd48;
      6'd22:   raster = 6'd41;
      6'd23:   raster = 6'd34;
      6'd24:   raster = 6'd27;
      6'd25:   raster = 6'd20;
      6'd26:   raster = 6'd13;
      6'd27:   raster = 6'd6;
      6'd28:   raster = 6'd7;
      6'd29:   raster = 6'd14;
      6'd30:   raster = 6'd21;
      6'd31:   raster = 6'd28;
      6'd32:   raster = 6'd35;
      6'd33:   raster = 6'd42;
      6'd34:   raster = 6'd49;
      6'd35:   raster = 6'd56;
      6'd36:   raster = 6'd57;
      6'd37:   raster = 6'd50;
      6'd38:   raster = 6'd43;
      6'd39:   raster = 6'd36;
      6'd40:   raster = 6'd29;
      6'd41:   raster = 6'd22;
      6'd42:   raster = 6'd15;
      6'd43:   raster = 6'd23;
      6'd44:   raster = 6'd30;
      6'd45:   raster = 6'd37;
      6'd46:   raster = 6'd44;
      6'd47:   raster = 6'd51;
      6'd48:   raster = 6'd58;
      6'd49:   raster = 6'd59;
      6'd50:   raster = 6'd52;
      6'd51:   raster = 6'd45;
      6'd52:   raster = 6'd38;
      6'd53:   raster = 6'd31;
      6'd54:   raster = 6'd39;
      6'd55:   raster = 6'd46;
      6'd56:   raster = 6'd53;
      6'd57:   raster = 6'd60;
      6'd58:   raster = 6'd61;
      6'd59:   raster = 6'd54;
      6'd60:   raster = 6'd47;
      6'd61:   raster = 6'd55;
      6'd62:   raster = 6'd62;
      default: raster = 6'd63;
    endcase
    return raster;
  endfunction

  // luma4x4BlkIdx of the 4x4 block at block column x, block row y
  function automatic logic [3:0] blk_index(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // ==========================================================================
  // 8x8 frame-coded context maps (Table 9-43)
  // ==========================================================================

  function automatic logic [3:0] sig8_inc(input logic [5:0] pos);
    logic [3:0] inc;
    unique case (pos)
      6'd0:                                     inc = 4'd0;
      6'd1:                                     inc = 4'd1;
      6'd2:                                     inc = 4'd2;
      6'd3:                                     inc = 4'd3;
      6'd4:                                     inc = 4'd4;
      6'd5, 6'd6:                               inc = 4'd5;
      6'd7, 6'd8:                               inc = 4'd4;
      6'd9, 6'd10:                              inc = 4'd3;
      6'd11, 6'd12, 6'd13:                      inc = 4'd4;
      6'd14, 6'd15:                             inc = 4'd5;
      6'd16, 6'd17, 6'd18, 6'd19:               inc = 4'd4;
      6'd20, 6'd21:                             inc = 4'd3;
      6'd22, 6'd33, 6'd38, 6'd46, 6'd51:        inc = 4'd6;
      6'd23, 6'd24, 6'd25, 6'd31, 6'd32, 6'd39: inc = 4'd7;
      6'd26, 6'd30, 6'd40, 6'd45:               inc = 4'd8;
      6'd27, 6'd29, 6'd41, 6'd44, 6'd52, 6'd55: inc = 4'd9;
      6'd28, 6'd43, 6'd54, 6'd61:               inc = 4'd10;
      6'd34, 6'd37, 6'd47, 6'd50, 6'd56, 6'd59: inc = 4'd11;
      6'd35, 6'd48, 6'd57, 6'd62:               inc = 4'd12;
      6'd36, 6'd49, 6'd58:                      inc = 4'd13;
      default:                                  inc = 4'd14;
    endcase
    return inc;
  endfunction

  function automatic logic [3:0] last8_inc(input logic [5:0] pos);
    logic [3:0] inc;
    if (pos == 6'd0) begin
      inc = 4'd0;
    end else if (pos < 6'd16) begin
      inc = 4'd1;
    end else if (pos < 6'd32) begin
      inc = 4'd2;
    end else if (pos < 6'd40) begin
      inc = 4'd3;
    end else if (pos < 6'd48) begin
      inc = 4'd4;
    end else begin
      inc = 4'd5 + 4'(pos[3:2]);
    end
    return inc;
  endfunction

endpackage
