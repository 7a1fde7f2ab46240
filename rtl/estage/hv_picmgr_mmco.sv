// ============================================================================
// hv_picmgr_mmco.sv : effect of one memory management command
// ============================================================================

module hv_picmgr_mmco
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input ref_cmd_t               mm_i,
  input logic     [DPB_MAX-1:0] short_hit_i,
  input logic     [DPB_MAX-1:0] is_long_i,
  input logic     [        3:0] long_idx_i [DPB_MAX],

  // Stored frames
  output logic [DPB_MAX-1:0] unmark_o,
  output logic [DPB_MAX-1:0] make_long_o,
  output logic [        3:0] new_long_idx_o,

  // Current picture and context state
  output logic       cur_long_o,
  output logic       limit_valid_o,
  output logic [3:0] max_long_idx_o,
  output logic       no_long_valid_o,
  output logic       no_long_o,
  output logic       clear_all_o,
  output logic       err_o
);

  always_comb begin
    unmark_o        = '0;
    make_long_o     = '0;
    new_long_idx_o  = mm_i.arg2[3:0];
    cur_long_o      = 1'b0;
    limit_valid_o   = 1'b0;
    max_long_idx_o  = 4'(mm_i.arg1 - 17'd1);
    no_long_valid_o = 1'b0;
    no_long_o       = 1'b0;
    clear_all_o     = 1'b0;
    err_o           = 1'b0;
    unique case (mm_i.op)
      // Short-term frame to unused
      3'd1: begin
        err_o    = (short_hit_i == '0);
        unmark_o = short_hit_i;
      end

      // Long-term frame to unused
      3'd2: begin
        for (int e = 0; e < DPB_MAX; e++) begin
          unmark_o[e] = is_long_i[e] && {13'b0, long_idx_i[e]} == mm_i.arg1;
        end
      end

      // Short-term frame to long-term, replacing the holder of its index
      3'd3: begin
        err_o       = (short_hit_i == '0);
        make_long_o = short_hit_i;
        for (int e = 0; e < DPB_MAX; e++) begin
          unmark_o[e] = !short_hit_i[e] && is_long_i[e] && long_idx_i[e] == mm_i.arg2[3:0];
        end
      end

      // Maximum long-term index
      3'd4: begin
        limit_valid_o   = 1'b1;
        no_long_valid_o = 1'b1;
        no_long_o       = (mm_i.arg1 == '0);
        for (int e = 0; e < DPB_MAX; e++) begin
          unmark_o[e] = is_long_i[e] && (mm_i.arg1 == '0 || 17'(long_idx_i[e]) > mm_i.arg1 - 17'd1);
        end
      end

      // Every reference to unused
      3'd5: begin
        unmark_o        = '1;
        no_long_valid_o = 1'b1;
        no_long_o       = 1'b1;
        clear_all_o     = 1'b1;
      end

      // Current picture to long-term
      3'd6: begin
        cur_long_o = 1'b1;
        for (int e = 0; e < DPB_MAX; e++) begin
          unmark_o[e] = is_long_i[e] && long_idx_i[e] == mm_i.arg1[3:0];
        end
      end

      default: begin
        err_o = 1'b1;
      end
    endcase
  end

  logic unused_mmco;
  assign unused_mmco = ^{mm_i.kind, mm_i.arg2[16:4]};

endmodule
