// ============================================================================
// hv_cabad_binctl.sv : macroblock-layer binarization and context selection
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_binctl
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input elem_t elem_i,
  input ctl_t  state_i,
  input logic  bin_i,

  output bin_plan_t plan_o,
  output ctl_t      next_o
);

  logic                         intra_slice;
  logic                         p_slice;
  logic      [CACHE_SLOT_W-1:0] inc;
  logic      [CACHE_SLOT_W-1:0] mbt_base;
  logic      [CACHE_SLOT_W-1:0] mvd_base;
  logic      [             1:0] chroma;
  logic                         cond_a;
  logic                         cond_b;
  logic      [             5:0] intra_type;
  logic      [             5:0] type_base;
  logic      [             3:0] b_bits;
  bin_plan_t                    res_plan;
  ctl_t                         res_next;

  assign intra_slice = (elem_i.slice == SLICE_I);
  assign p_slice = (elem_i.slice == SLICE_P);
  assign inc = CACHE_SLOT_W'(elem_i.inc);
  assign mbt_base    = intra_slice ? CACHE_SLOT_W'(3) : p_slice ? CACHE_SLOT_W'(17) : CACHE_SLOT_W'(32);
  assign type_base = intra_slice ? 6'd0 : p_slice ? 6'd5 : 6'd23;
  assign mvd_base = (elem_i.kind == SE_MVD_Y) ? CACHE_SLOT_W'(47) : CACHE_SLOT_W'(40);
  assign chroma = state_i.hist[1] ? (state_i.hist[2] ? 2'd2 : 2'd1) : 2'd0;
  assign intra_type  = 6'd1 + {4'd0, state_i.hist[3], bin_i} + {2'd0, chroma, 2'd0}
                     + (state_i.hist[0] ? 6'd12 : 6'd0) + type_base;
  assign b_bits = {state_i.hist[3:1], bin_i};

  // Coded block pattern neighbours of the current 8x8 block
  always_comb begin
    unique case (state_i.idx[1:0])
      2'd0: begin
        cond_a = elem_i.cond[0];
        cond_b = elem_i.cond[2];
      end
      2'd1: begin
        cond_a = !state_i.hist[0];
        cond_b = elem_i.cond[3];
      end
      2'd2: begin
        cond_a = elem_i.cond[1];
        cond_b = !state_i.hist[0];
      end
      default: begin
        cond_a = !state_i.hist[2];
        cond_b = !state_i.hist[1];
      end
    endcase
  end

  hv_cabad_resctl u_resctl (
    .elem_i (elem_i),
    .state_i(state_i),
    .bin_i  (bin_i),
    .plan_o (res_plan),
    .next_o (res_next)
  );

  always_comb begin
    plan_o = '{op: OP_NONE, slot: '0};
    next_o = state_i;

    unique case (state_i.ph)
      // Single flags
      PH_SKIP: begin
        plan_o = '{
          op: OP_DEC,
          slot: (elem_i.slice == SLICE_B ? CACHE_SLOT_W'(24) : CACHE_SLOT_W'(11)) + inc
        };
        next_o.hist[0] = bin_i;
        next_o.ph = PH_DONE;
      end
      PH_T8X8: begin
        plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(SLOT_T8X8) + inc};
        next_o.hist[0] = bin_i;
        next_o.ph      = PH_DONE;
      end
      // With cond[0] a flag of zero goes on to rem_intra_pred_mode
      PH_PREV: begin
        plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(68)};
        next_o.hist[0] = bin_i;
        next_o.ph      = (elem_i.cond[0] && !bin_i) ? PH_REM : PH_DONE;
      end
      PH_EOS: begin
        plan_o         = '{op: OP_TERM, slot: '0};
        next_o.hist[0] = bin_i;
        next_o.ph      = PH_DONE;
      end

      // rem_intra_pred_mode, three bins least significant first
      PH_REM: begin
        plan_o      = '{op: OP_DEC, slot: CACHE_SLOT_W'(69)};
        next_o.hist = {state_i.hist[6:0], bin_i};
        next_o.idx  = state_i.idx + 7'd1;
        if (state_i.idx == 7'd2) begin
          next_o.ph = PH_DONE;
        end
      end

      // intra_chroma_pred_mode, truncated unary to 3
      PH_CHROMA: begin
        plan_o = '{
          op: OP_DEC,
          slot: CACHE_SLOT_W'(64) + ((state_i.idx == 7'd0) ? inc : CACHE_SLOT_W'(3))
        };
        if (bin_i) begin
          next_o.idx = state_i.idx + 7'd1;
          if (state_i.idx == 7'd2) begin
            next_o.ph = PH_DONE;
          end
        end else begin
          next_o.ph = PH_DONE;
        end
      end

      // ref_idx, unary
      PH_REF: begin
        plan_o = '{
          op: OP_DEC,
          slot:
          CACHE_SLOT_W
          '(
          54
          ) + (
          (state_i.idx == 7'd0) ? inc : (state_i.idx == 7'd1) ? CACHE_SLOT_W'(4) : CACHE_SLOT_W'(5)
          )
        };
        if (bin_i) begin
          next_o.idx = state_i.idx + 7'd1;
          if (state_i.idx == 7'(REF_IDX_LIMIT - 1)) begin
            next_o.err = 1'b1;
            next_o.ph  = PH_DONE;
          end
        end else begin
          next_o.ph = PH_DONE;
        end
      end

      // mb_qp_delta, unary of the mapped value
      PH_QP: begin
        plan_o = '{
          op: OP_DEC,
          slot:
          CACHE_SLOT_W
          '(
          60
          ) + (
          (state_i.idx == 7'd0) ? inc : (state_i.idx == 7'd1) ? CACHE_SLOT_W'(2) : CACHE_SLOT_W'(3)
          )
        };
        if (bin_i) begin
          next_o.idx = state_i.idx + 7'd1;
          if (state_i.idx == 7'(QP_DELTA_MAX)) begin
            next_o.err = 1'b1;
            next_o.ph  = PH_DONE;
          end
        end else begin
          next_o.ph = PH_DONE;
        end
      end

      // mvd prefix, truncated unary to 9
      PH_MVD: begin
        unique case (state_i.idx)
          7'd0:    plan_o = '{op: OP_DEC, slot: mvd_base + inc};
          7'd1:    plan_o = '{op: OP_DEC, slot: mvd_base + CACHE_SLOT_W'(3)};
          7'd2:    plan_o = '{op: OP_DEC, slot: mvd_base + CACHE_SLOT_W'(4)};
          7'd3:    plan_o = '{op: OP_DEC, slot: mvd_base + CACHE_SLOT_W'(5)};
          default: plan_o = '{op: OP_DEC, slot: mvd_base + CACHE_SLOT_W'(6)};
        endcase
        if (bin_i) begin
          next_o.idx = state_i.idx + 7'd1;
          if (state_i.idx == 7'd8) begin
            next_o.ph  = PH_EG_PFX;
            next_o.egk = 5'd3;
          end
        end else begin
          next_o.ph = (state_i.idx == 7'd0) ? PH_DONE : PH_SIGN;
        end
      end

      // Exp-Golomb suffix of mvd and coeff_abs_level_minus1
      PH_EG_PFX: begin
        plan_o = '{op: OP_BYP, slot: '0};
        if (bin_i) begin
          next_o.egk = state_i.egk + 5'd1;
          if (state_i.egk == 5'(EG_K_LIMIT)) begin
            next_o.err = 1'b1;
            next_o.ph  = PH_DONE;
          end
        end else if (state_i.egk == 5'd0) begin
          next_o.ph = PH_SIGN;
        end else begin
          next_o.ph  = PH_EG_SFX;
          next_o.egn = state_i.egk;
        end
      end
      PH_EG_SFX: begin
        plan_o     = '{op: OP_BYP, slot: '0};
        next_o.egn = state_i.egn - 5'd1;
        if (state_i.egn == 5'd1) begin
          next_o.ph = PH_SIGN;
        end
      end

      // Sign of mvd or of a coefficient
      PH_SIGN: begin
        plan_o         = '{op: OP_BYP, slot: '0};
        next_o.hist[0] = bin_i;
        next_o.ph      = PH_DONE;
        if (elem_i.kind == SE_RESIDUAL) begin
          next_o = res_next;
          plan_o = res_plan;
        end
      end

      // mb_type of I slices, and the intra suffix in P slices
      PH_MBT_I: begin
        unique case (state_i.idx)
          7'd0: begin
            plan_o = '{op: OP_DEC, slot: mbt_base + (intra_slice ? inc : CACHE_SLOT_W'(0))};
            if (bin_i) begin
              next_o.idx = 7'd1;
            end else begin
              next_o.val = type_base;
              next_o.ph  = PH_DONE;
            end
          end
          7'd1: begin
            plan_o = '{op: OP_TERM, slot: '0};
            if (bin_i) begin
              next_o.val = type_base + 6'd25;
              next_o.ph  = PH_DONE;
            end else begin
              next_o.idx = 7'd2;
            end
          end
          7'd2: begin
            plan_o = '{
              op: OP_DEC,
              slot: mbt_base + (intra_slice ? CACHE_SLOT_W'(3) : CACHE_SLOT_W'(1))
            };
            next_o.hist[0] = bin_i;
            next_o.idx = 7'd3;
          end
          7'd3: begin
            plan_o = '{
              op: OP_DEC,
              slot: mbt_base + (intra_slice ? CACHE_SLOT_W'(4) : CACHE_SLOT_W'(2))
            };
            next_o.hist[1] = bin_i;
            next_o.idx = bin_i ? 7'd4 : 7'd5;
          end
          7'd4: begin
            plan_o = '{
              op: OP_DEC,
              slot: mbt_base + (intra_slice ? CACHE_SLOT_W'(5) : CACHE_SLOT_W'(2))
            };
            next_o.hist[2] = bin_i;
            next_o.idx = 7'd5;
          end
          7'd5: begin
            plan_o = '{
              op: OP_DEC,
              slot: mbt_base + (intra_slice ? CACHE_SLOT_W'(6) : CACHE_SLOT_W'(3))
            };
            next_o.hist[3] = bin_i;
            next_o.idx = 7'd6;
          end
          default: begin
            plan_o = '{
              op: OP_DEC,
              slot: mbt_base + (intra_slice ? CACHE_SLOT_W'(7) : CACHE_SLOT_W'(3))
            };
            next_o.hist[4] = bin_i;
            next_o.val = intra_type;
            next_o.ph = PH_DONE;
          end
        endcase
      end

      // mb_type prefix of P slices
      PH_MBT_P: begin
        unique case (state_i.idx)
          7'd0: begin
            plan_o = '{op: OP_DEC, slot: CACHE_SLOT_W'(14)};
            if (bin_i) begin
              next_o.ph = PH_MBT_I;
            end else begin
              next_o.idx = 7'd1;
            end
          end
          7'd1: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(15)};
            next_o.hist[0] = bin_i;
            next_o.idx     = 7'd2;
          end
          default: begin
            plan_o = '{op: OP_DEC, slot: state_i.hist[0] ? CACHE_SLOT_W'(17) : CACHE_SLOT_W'(16)};
            next_o.val = state_i.hist[0] ? (bin_i ? 6'd1 : 6'd2) : (bin_i ? 6'd3 : 6'd0);
            next_o.ph = PH_DONE;
          end
        endcase
      end

      // mb_type prefix of B slices
      PH_MBT_B: begin
        unique case (state_i.idx)
          7'd0: begin
            plan_o = '{op: OP_DEC, slot: CACHE_SLOT_W'(27) + inc};
            if (bin_i) begin
              next_o.idx = 7'd1;
            end else begin
              next_o.val = 6'd0;
              next_o.ph  = PH_DONE;
            end
          end
          7'd1: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(30)};
            next_o.idx = bin_i ? 7'd3 : 7'd2;
          end
          7'd2: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(32)};
            next_o.val = bin_i ? 6'd2 : 6'd1;
            next_o.ph  = PH_DONE;
          end
          7'd3: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(31)};
            next_o.hist[3] = bin_i;
            next_o.idx     = 7'd4;
          end
          7'd4: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(32)};
            next_o.hist[2] = bin_i;
            next_o.idx     = 7'd5;
          end
          7'd5: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(32)};
            next_o.hist[1] = bin_i;
            next_o.idx     = 7'd6;
          end
          7'd6: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(32)};
            next_o.hist[0] = bin_i;
            next_o.idx     = 7'd7;
            next_o.ph      = PH_DONE;
            if (!b_bits[3]) begin
              next_o.val = 6'd3 + {2'd0, b_bits};
            end else if (b_bits == 4'd13) begin
              next_o.idx  = 7'd0;
              next_o.hist = '0;
              next_o.ph   = PH_MBT_I;
            end else if (b_bits == 4'd14) begin
              next_o.val = 6'd11;
            end else if (b_bits == 4'd15) begin
              next_o.val = 6'd22;
            end else begin
              next_o.ph = PH_MBT_B;
            end
          end
          default: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(32)};
            next_o.val = {1'b0, state_i.hist[3:0], bin_i} - 6'd4;
            next_o.ph  = PH_DONE;
          end
        endcase
      end

      // sub_mb_type of B slices
      PH_SUB_B: begin
        unique case (state_i.idx)
          7'd0: begin
            plan_o = '{op: OP_DEC, slot: CACHE_SLOT_W'(36)};
            if (bin_i) begin
              next_o.idx = 7'd1;
            end else begin
              next_o.val = 6'd0;
              next_o.ph  = PH_DONE;
            end
          end
          7'd1: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(37)};
            next_o.idx = bin_i ? 7'd3 : 7'd2;
          end
          7'd2: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(39)};
            next_o.val = bin_i ? 6'd2 : 6'd1;
            next_o.ph  = PH_DONE;
          end
          7'd3: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(38)};
            next_o.idx = bin_i ? 7'd4 : 7'd6;
          end
          7'd4: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(39)};
            next_o.hist[4] = 1'b1;
            next_o.idx     = bin_i ? 7'd5 : 7'd6;
          end
          7'd5: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(39)};
            next_o.val = bin_i ? 6'd12 : 6'd11;
            next_o.ph  = PH_DONE;
          end
          7'd6: begin
            plan_o         = '{op: OP_DEC, slot: CACHE_SLOT_W'(39)};
            next_o.hist[0] = bin_i;
            next_o.idx     = 7'd7;
          end
          default: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(39)};
            next_o.val = (state_i.hist[4] ? 6'd7 : 6'd3) + {4'd0, state_i.hist[0], bin_i};
            next_o.ph  = PH_DONE;
          end
        endcase
      end

      // sub_mb_type of P slices
      PH_SUB_P: begin
        unique case (state_i.idx)
          7'd0: begin
            plan_o = '{op: OP_DEC, slot: CACHE_SLOT_W'(21)};
            if (bin_i) begin
              next_o.val = 6'd0;
              next_o.ph  = PH_DONE;
            end else begin
              next_o.idx = 7'd1;
            end
          end
          7'd1: begin
            plan_o = '{op: OP_DEC, slot: CACHE_SLOT_W'(22)};
            if (bin_i) begin
              next_o.idx = 7'd2;
            end else begin
              next_o.val = 6'd1;
              next_o.ph  = PH_DONE;
            end
          end
          default: begin
            plan_o     = '{op: OP_DEC, slot: CACHE_SLOT_W'(23)};
            next_o.val = bin_i ? 6'd2 : 6'd3;
            next_o.ph  = PH_DONE;
          end
        endcase
      end

      // coded_block_pattern, luma prefix then chroma suffix
      PH_CBP_L: begin
        plan_o = '{op: OP_DEC, slot: CACHE_SLOT_W'(73) + CACHE_SLOT_W'({cond_b, cond_a})};
        next_o.hist[{1'b0, state_i.idx[1:0]}] = bin_i;
        next_o.idx = state_i.idx + 7'd1;
        if (state_i.idx == 7'd3) begin
          next_o.idx = 7'd0;
          next_o.ph  = PH_CBP_C;
        end
      end
      PH_CBP_C: begin
        if (state_i.idx == 7'd0) begin
          plan_o = '{
            op: OP_DEC,
            slot: CACHE_SLOT_W'(77) + CACHE_SLOT_W'({elem_i.cond[5], elem_i.cond[4]})
          };
          if (bin_i) begin
            next_o.idx = 7'd1;
          end else begin
            next_o.ph = PH_DONE;
          end
        end else begin
          plan_o = '{
            op: OP_DEC,
            slot: CACHE_SLOT_W'(81) + CACHE_SLOT_W'({elem_i.cond[7], elem_i.cond[6]})
          };
          next_o.hist[5:4] = bin_i ? 2'd2 : 2'd1;
          next_o.ph = PH_DONE;
        end
      end

      // Residual block phases
      PH_CBF, PH_SIG, PH_LAST, PH_LVL: begin
        plan_o = res_plan;
        next_o = res_next;
      end

      default: begin
      end
    endcase
  end

endmodule
