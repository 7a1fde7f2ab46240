// ============================================================================
// hv_mvp_direct.sv : co-located motion and direct prediction
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_direct
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Picture and slice
  input logic      [AXI_ADDR_W-1:0] frame_base_i,
  input logic      [    PAGE_W-1:0] slot_stride_i,
  input logic      [  MBADDR_W-1:0] pic_mbs_i,
  input logic                       spatial_i,
  input logic                       inference_i,
  input logic      [     POC_W-1:0] cur_poc_i,
  input ref_list_t                  list0_i,
  input ref_info_t                  col_ref_i,

  // Macroblocks taken by the sequencer
  input logic                take_i,
  input logic                take_b_i,
  input logic [MBADDR_W-1:0] take_mb_i,

  // Staged B slice, read ahead from its first macroblock
  input logic                next_valid_i,
  input logic [MBADDR_W-1:0] next_mb_i,
  input logic [  SLOT_W-1:0] next_slot_i,
  input logic [     MBX_W:0] next_width_i,
  input logic [   MBY_W-1:0] next_height_i,

  // Direct prediction of the current macroblock
  input  logic                                    start_i,
  input  logic [MBADDR_W-1:0]                     mb_i,
  output logic                                    done_o,
  output logic                                    cut_o,
  output logic                                    waiting_o,
  output logic                                    setup_o,
  output logic [         1:0][ 5:0]               setup_ref_o,
  output mv_t  [         1:0][15:0]               mv_o,
  output logic [         1:0][ 3:0]               pred_o,
  output logic [         1:0][ 3:0][REFIDX_W-1:0] ref_idx_o,

  // Neighbours from the partition walk
  input logic [1:0][5:0] ref_a_i,
  input logic [1:0][5:0] ref_b_i,
  input logic [1:0][5:0] ref_c_i,
  input mv_t  [1:0]      mvp_i,

  // Co-located entries of the memory client
  output logic                        cl_load_o,
  output logic       [  MBADDR_W-1:0] cl_mb_o,
  output logic       [AXI_ADDR_W-1:0] cl_addr_o,
  output logic       [    SLOT_W-1:0] cl_slot_o,
  input  col_state_e                  cl_state_i,
  input  col_mb_t                     cl_data_i
);

  typedef enum logic [2:0] {
    DP_IDLE,
    DP_ADDR,
    DP_WAIT,
    DP_SREF,
    DP_SMV,
    DP_SDIR,
    DP_TEMP
  } phase_e;

  phase_e                         phase_q;
  logic    [AXI_ADDR_W-1:0]       col_addr_q;
  col_mb_t                        col_q;
  logic    [           1:0][ 5:0] sref_q;
  mv_t     [           1:0]       smv_q;
  logic                           szero_q;
  mv_t     [           1:0][15:0] dir_mv_q;
  logic                           temp_start_q;

  // ==========================================================================
  // Co-located motion of the next macroblocks, read ahead
  // ==========================================================================

  logic                           own_wait;
  logic                           own_load;
  logic                           pf_load;
  logic    [  MBADDR_W-1:0]       pf_mb;
  logic    [AXI_ADDR_W-1:0]       pf_addr;
  logic    [    SLOT_W-1:0]       pf_slot;

  // The lookup keeps the macroblock's own address under a stop, so that a
  // loaded entry of another macroblock is never taken for it
  assign own_wait  = (phase_q == DP_WAIT);
  assign own_load  = own_wait && !stop_i;
  assign cl_load_o = own_load || pf_load;
  assign cl_mb_o   = own_wait ? mb_i : pf_mb;
  assign cl_addr_o = own_wait ? col_addr_q : pf_addr;
  assign cl_slot_o = own_wait ? col_ref_i.slot : pf_slot;

  hv_mvp_ahead u_ahead (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_i       (stop_i),
    .take_i       (take_i),
    .b_slice_i    (take_b_i),
    .mb_i         (take_mb_i),
    .col_valid_i  (col_ref_i.valid),
    .col_slot_i   (col_ref_i.slot),
    .frame_base_i (frame_base_i),
    .slot_stride_i(slot_stride_i),
    .pic_mbs_i    (pic_mbs_i),
    .next_valid_i (next_valid_i),
    .next_mb_i    (next_mb_i),
    .next_slot_i  (next_slot_i),
    .next_width_i (next_width_i),
    .next_height_i(next_height_i),
    .busy_i       (own_wait),
    .load_o       (pf_load),
    .load_mb_o    (pf_mb),
    .load_addr_o  (pf_addr),
    .load_slot_o  (pf_slot)
  );

  // ==========================================================================
  // Spatial direct, clause 8.4.1.2.2
  // ==========================================================================

  logic [1:0][ 3:0][REFIDX_W-1:0] sdir_ref;
  logic [1:0][ 5:0]               sref_new;
  mv_t  [1:0][15:0]               sdir_mv;
  logic [1:0][ 3:0]               sdir_pf;

  hv_mvp_spatial u_spatial (
    .ref_a_i    (ref_a_i),
    .ref_b_i    (ref_b_i),
    .ref_c_i    (ref_c_i),
    .ref_o      (sref_new),
    .ref_i      (sref_q),
    .mvp_i      (smv_q),
    .zero_i     (szero_q),
    .col_i      (col_q),
    .col_long_i (col_ref_i.long_term),
    .inference_i(inference_i),
    .mv_o       (sdir_mv),
    .pred_o     (sdir_pf),
    .ref_idx_o  (sdir_ref)
  );

  // ==========================================================================
  // Temporal direct, clause 8.4.1.2.3
  // ==========================================================================

  logic                     temp_done;
  mv_t  [1:0][        15:0] temp_mv;
  logic [3:0][REFIDX_W-1:0] temp_ref0;

  hv_mvp_temporal u_temporal (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (temp_start_q),
    .col_i      (col_q),
    .list0_i    (list0_i),
    .col_poc_i  (col_ref_i.poc),
    .cur_poc_i  (cur_poc_i),
    .inference_i(inference_i),
    .done_o     (temp_done),
    .mv_o       (temp_mv),
    .ref0_o     (temp_ref0)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  // Temporal direct predicts from both lists with index 0 in list 1
  always_comb begin
    pred_o    = sdir_pf;
    ref_idx_o = sdir_ref;
    if (phase_q == DP_TEMP) begin
      pred_o       = '1;
      ref_idx_o[0] = temp_ref0;
      ref_idx_o[1] = '0;
    end
  end

  assign done_o      = (phase_q == DP_SDIR) || (phase_q == DP_TEMP && temp_done);

  // A stop ends the wait of a macroblock whose co-located entry is not
  // loaded, because the read can take far longer than the stop bound. The
  // macroblock then has no direct vectors and is concealed instead.
  assign cut_o       = (phase_q == DP_WAIT) && stop_i && (cl_state_i != CE_READY);
  assign waiting_o   = (phase_q == DP_ADDR) || (phase_q == DP_WAIT);

  // Spatial direct predicts the whole macroblock before any partition
  assign setup_o     = (phase_q == DP_SREF) || (phase_q == DP_SMV);
  assign setup_ref_o = sref_q;
  assign mv_o        = dir_mv_q;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= DP_IDLE;
      col_addr_q   <= '0;
      col_q        <= '0;
      sref_q       <= '0;
      smv_q        <= '0;
      szero_q      <= 1'b0;
      dir_mv_q     <= '0;
      temp_start_q <= 1'b0;
    end else begin
      temp_start_q <= 1'b0;

      case (phase_q)
        DP_IDLE: begin
          if (start_i) begin
            phase_q <= DP_ADDR;
          end
        end

        // Co-located macroblock of RefPicList1[0]
        DP_ADDR: begin
          col_addr_q <= frame_base_i
                      + (AXI_ADDR_W'(col_ref_i.slot) * AXI_ADDR_W'(slot_stride_i) << PAGE_SHIFT)
                      + AXI_ADDR_W'(pic_mbs_i) * 384
                      + AXI_ADDR_W'({mb_i, 7'd0});
          phase_q <= DP_WAIT;
        end

        DP_WAIT: begin
          if (cut_o) begin
            phase_q <= DP_IDLE;
          end else if (cl_state_i == CE_READY) begin
            col_q <= cl_data_i;
            if (spatial_i) begin
              phase_q <= DP_SREF;
            end else begin
              temp_start_q <= 1'b1;
              phase_q      <= DP_TEMP;
            end
          end
        end

        DP_SREF: begin
          sref_q  <= sref_new;
          phase_q <= DP_SMV;
        end

        // Both lists without a reference take index 0 and zero vectors
        DP_SMV: begin
          szero_q <= sref_q[0][5] && sref_q[1][5];
          for (int l = 0; l < 2; l++) begin
            smv_q[l] <= sref_q[l][5] ? '0 : mvp_i[l];
          end
          if (sref_q[0][5] && sref_q[1][5]) begin
            sref_q <= '0;
          end
          phase_q <= DP_SDIR;
        end

        DP_SDIR: begin
          dir_mv_q <= sdir_mv;
          phase_q  <= DP_IDLE;
        end

        DP_TEMP: begin
          if (temp_done) begin
            dir_mv_q <= temp_mv;
            phase_q  <= DP_IDLE;
          end
        end

        default: phase_q <= DP_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HV_ASSERT(a_col_ref, !own_load || col_ref_i.valid)
  `HV_ASSERT(a_cut_stopped, !cut_o || stop_i)
  `HV_ASSERT(a_start_idle, !start_i || phase_q == DP_IDLE)

endmodule
