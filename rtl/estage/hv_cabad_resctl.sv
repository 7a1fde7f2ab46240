// ============================================================================
// hv_cabad_resctl.sv : residual block binarization and context selection
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_resctl
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input elem_t elem_i,
  input ctl_t  state_i,
  input logic  bin_i,

  output bin_plan_t plan_o,
  output ctl_t      next_o
);

  logic                    chroma;
  logic                    chroma_ac;
  logic                    chroma_dc;
  logic [CACHE_SLOT_W-1:0] cbf_slot;
  logic [CACHE_SLOT_W-1:0] sig_base;
  logic [CACHE_SLOT_W-1:0] last_base;
  logic [CACHE_SLOT_W-1:0] abs_base;
  logic [             3:0] sig_inc;
  logic [             3:0] last_inc;
  logic [             3:0] abs_inc;
  logic [             2:0] gt1_cap;
  logic                    inferred;
  logic [             6:0] nsig_next;

  assign chroma_dc = (elem_i.cat == CAT_CHROMA_DC);
  assign chroma_ac = (elem_i.cat == CAT_CHROMA_AC);
  assign chroma = chroma_dc || chroma_ac;

  // Slots of the block category in its cache region
  assign cbf_slot  = chroma ? CACHE_SLOT_W'(SLOT_CH) + (chroma_ac ? CACHE_SLOT_W'(4) : CACHE_SLOT_W'(0)) + CACHE_SLOT_W'(elem_i.inc)
                            : CACHE_SLOT_W'(SLOT_LU) + CACHE_SLOT_W'(elem_i.inc);
  assign sig_base  = chroma ? CACHE_SLOT_W'(SLOT_CH_SIG) + (chroma_ac ? CACHE_SLOT_W'(3) : CACHE_SLOT_W'(0))
                            : CACHE_SLOT_W'(SLOT_LU_SIG);
  assign last_base = chroma ? CACHE_SLOT_W'(SLOT_CH_LAST) + (chroma_ac ? CACHE_SLOT_W'(3) : CACHE_SLOT_W'(0))
                            : CACHE_SLOT_W'(SLOT_LU_LAST);
  assign abs_base  = chroma ? CACHE_SLOT_W'(SLOT_CH_ABS) + (chroma_ac ? CACHE_SLOT_W'(9) : CACHE_SLOT_W'(0))
                            : CACHE_SLOT_W'(SLOT_LU_ABS);

  // ctxIdxInc by scan position
  always_comb begin
    if (chroma_dc) begin
      sig_inc  = (state_i.idx > 7'd2) ? 4'd2 : state_i.idx[3:0];
      last_inc = sig_inc;
    end else if (elem_i.cat == CAT_LUMA_8X8) begin
      sig_inc  = sig8_inc(state_i.idx[5:0]);
      last_inc = last8_inc(state_i.idx[5:0]);
    end else begin
      sig_inc  = state_i.idx[3:0];
      last_inc = state_i.idx[3:0];
    end
  end

  assign gt1_cap = chroma_dc ? 3'd3 : 3'd4;

  always_comb begin
    if (state_i.idx == 7'd0) begin
      if (state_i.gt1 != 3'd0) begin
        abs_inc = 4'd0;
      end else begin
        abs_inc = (state_i.eq1 >= 3'd3) ? 4'd4 : 4'd1 + {1'b0, state_i.eq1};
      end
    end else begin
      abs_inc = 4'd5 + {1'b0, ((state_i.gt1 > gt1_cap) ? gt1_cap : state_i.gt1)};
    end
  end

  // The last scan position is significant when the map reaches it
  assign inferred  = (state_i.idx + 7'd2 == elem_i.max);
  assign nsig_next = state_i.nsig + 7'd1;

  logic unused_elem;

  assign unused_elem = ^{elem_i.kind, elem_i.cond, elem_i.slice, elem_i.list};

  always_comb begin
    plan_o = '{op: OP_NONE, slot: '0};
    next_o = state_i;

    unique case (state_i.ph)
      PH_CBF: begin
        plan_o         = '{op: OP_DEC, slot: cbf_slot};
        next_o.hist[0] = bin_i;
        next_o.idx     = 7'd0;
        next_o.nsig    = 7'd0;
        next_o.ph      = bin_i ? PH_SIG : PH_DONE;
      end

      PH_SIG: begin
        plan_o = '{op: OP_DEC, slot: sig_base + CACHE_SLOT_W'(sig_inc)};
        if (bin_i) begin
          next_o.nsig = nsig_next;
          next_o.ph   = PH_LAST;
        end else if (inferred) begin
          next_o.nsig = nsig_next;
          next_o.left = nsig_next;
          next_o.idx  = 7'd0;
          next_o.eq1  = 3'd0;
          next_o.gt1  = 3'd0;
          next_o.ph   = PH_LVL;
        end else begin
          next_o.idx = state_i.idx + 7'd1;
        end
      end

      PH_LAST: begin
        plan_o = '{op: OP_DEC, slot: last_base + CACHE_SLOT_W'(last_inc)};
        if (bin_i || inferred) begin
          next_o.nsig = bin_i ? state_i.nsig : nsig_next;
          next_o.left = bin_i ? state_i.nsig : nsig_next;
          next_o.idx  = 7'd0;
          next_o.eq1  = 3'd0;
          next_o.gt1  = 3'd0;
          next_o.ph   = PH_LVL;
        end else begin
          next_o.idx = state_i.idx + 7'd1;
          next_o.ph  = PH_SIG;
        end
      end

      // coeff_abs_level_minus1 prefix, truncated unary to 14
      PH_LVL: begin
        plan_o = '{op: OP_DEC, slot: abs_base + CACHE_SLOT_W'(abs_inc)};
        if (bin_i) begin
          next_o.idx = state_i.idx + 7'd1;
          if (state_i.idx == 7'd13) begin
            next_o.big = 1'b1;
            next_o.egk = 5'd0;
            next_o.ph  = PH_EG_PFX;
          end
        end else begin
          next_o.big = (state_i.idx != 7'd0);
          next_o.ph  = PH_SIGN;
        end
      end

      // coeff_sign_flag, then the next level or the end of the block
      PH_SIGN: begin
        plan_o = '{op: OP_BYP, slot: '0};
        if (state_i.big) begin
          next_o.gt1 = (state_i.gt1 == 3'd7) ? 3'd7 : state_i.gt1 + 3'd1;
        end else begin
          next_o.eq1 = (state_i.eq1 == 3'd7) ? 3'd7 : state_i.eq1 + 3'd1;
        end
        next_o.idx  = 7'd0;
        next_o.left = state_i.left - 7'd1;
        next_o.ph   = (state_i.left == 7'd1) ? PH_DONE : PH_LVL;
      end

      default: begin
      end
    endcase
  end

endmodule
