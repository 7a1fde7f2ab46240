// ============================================================================
// hv_bsfe_parse_ps.sv : SPS, VUI and PPS syntax
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_parse_ps
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                  go_i,
  input  logic                  abort_i,
  input  nal_type_e             nal_type_i,
  output logic                  active_o,
  output logic                  done_o,
  output logic      [ERR_W-1:0] err_o,

  // Element request and result
  output el_kind_e           el_kind_o,
  output logic        [ 5:0] el_bits_o,
  input  logic               el_done_i,
  input  logic        [31:0] el_u_i,
  input  logic signed [31:0] el_s_i,
  input  logic               el_trunc_i,
  input  logic               el_bad_i,
  input  logic               view_valid_i,
  input  logic               more_data_i,

  output sps_rec_t       sps_o,
  output logic     [4:0] sps_id_o,
  output pps_rec_t       pps_o,
  output logic     [7:0] pps_id_o,

  // Scaling list bytes in scan order
  output logic       sl_we_o,
  output logic [7:0] sl_waddr_o,
  output logic [7:0] sl_wdata_o,

  // POC cycle table words
  output logic        cycle_we_o,
  output logic [ 7:0] cycle_idx_o,
  output logic [31:0] cycle_wdata_o
);

  // ==========================================================================
  // States
  // ==========================================================================

  // State codes carry the element they read: bits 8:7 its kind and bits 6:5
  // the width of a u(n), coded 0, 1, 2 and 8 bits. The request is then a
  // slice of the state register and needs no decode.
  typedef enum logic [8:0] {
    S_IDLE           = 9'b00_00_00000,
    // Sequence parameter set
    S_SPS_PROFILE    = 9'b01_11_00000,
    S_SPS_CONSTR     = 9'b01_11_00001,
    S_SPS_LEVEL      = 9'b01_11_00010,
    S_SPS_ID         = 9'b10_00_00000,
    S_SPS_CHROMA     = 9'b10_00_00001,
    S_SPS_DEPTH_Y    = 9'b10_00_00010,
    S_SPS_DEPTH_C    = 9'b10_00_00011,
    S_SPS_BYPASS     = 9'b01_01_00000,
    S_SPS_SCALING    = 9'b01_01_00001,
    S_SPS_FRAME_NUM  = 9'b10_00_00100,
    S_SPS_POC_TYPE   = 9'b10_00_00101,
    S_SPS_POC_LSB    = 9'b10_00_00110,
    S_SPS_POC_ZERO   = 9'b01_01_00010,
    S_SPS_NON_REF    = 9'b11_00_00000,
    S_SPS_TOP_BOTTOM = 9'b11_00_00001,
    S_SPS_CYCLE      = 9'b10_00_00111,
    S_SPS_CYCLE_WAIT = 9'b00_00_00001,
    S_SPS_NUM_REF    = 9'b10_00_01000,
    S_SPS_GAPS       = 9'b01_01_00011,
    S_SPS_WIDTH      = 9'b10_00_01001,
    S_SPS_HEIGHT     = 9'b10_00_01010,
    S_SPS_FRAME_ONLY = 9'b01_01_00100,
    S_SPS_D8X8       = 9'b01_01_00110,
    S_SPS_CROP       = 9'b01_01_00111,
    S_SPS_CROP_L     = 9'b10_00_01011,
    S_SPS_CROP_R     = 9'b10_00_01100,
    S_SPS_CROP_T     = 9'b10_00_01101,
    S_SPS_CROP_B     = 9'b10_00_01110,
    S_SPS_VUI        = 9'b01_01_01000,
    S_SPS_VUI_WAIT   = 9'b00_00_00011,
    // Picture parameter set
    S_PPS_ID         = 9'b10_00_01111,
    S_PPS_SPS        = 9'b10_00_10000,
    S_PPS_CABAC      = 9'b01_01_01001,
    S_PPS_BOTTOM     = 9'b01_01_01010,
    S_PPS_GROUPS     = 9'b10_00_10001,
    S_PPS_REF_L0     = 9'b10_00_10010,
    S_PPS_REF_L1     = 9'b10_00_10011,
    S_PPS_WP         = 9'b01_01_01011,
    S_PPS_WBP        = 9'b01_10_00000,
    S_PPS_QP         = 9'b11_00_00011,
    S_PPS_QS         = 9'b11_00_00100,
    S_PPS_CQO        = 9'b11_00_00101,
    S_PPS_DBF        = 9'b01_01_01100,
    S_PPS_CIP        = 9'b01_01_01101,
    S_PPS_RPC        = 9'b01_01_01110,
    S_PPS_MORE       = 9'b00_00_00100,
    S_PPS_T8X8       = 9'b01_01_01111,
    S_PPS_SCALING    = 9'b01_01_10000,
    S_PPS_CQO2       = 9'b11_00_00110,
    // Scaling lists
    S_SL_WAIT        = 9'b00_00_00101,
    S_DONE           = 9'b00_00_00110
  } state_e;

  state_e                  state_q;
  state_e                  sl_return_q;
  logic        [ERR_W-1:0] err_q;
  logic                    done_q;
  nal_type_e               nal_type_q;
  sps_rec_t                sps_q;
  logic        [      4:0] sps_id_q;
  pps_rec_t                pps_q;
  logic        [      7:0] pps_id_q;
  logic        [      7:0] profile_q;

  // Loop counters
  logic                    vui_start_q;

  // Video usability information
  logic                    vui_active;
  logic                    vui_done;
  logic                    vui_err;
  el_kind_e                vui_kind;
  logic        [      5:0] vui_bits;
  logic                    vui_restriction;
  logic        [      4:0] vui_max_num_reorder;
  logic        [      4:0] vui_max_dec_buffering;
  logic                    vui_oversize;

  // Scaling lists and POC cycle table
  logic                    sl_start_q;
  logic        [      2:0] sl_lists_q;
  logic                    cycle_start_q;
  logic        [      7:0] cycle_len_q;
  logic                    cycle_table_q;
  logic                    tab_active;
  logic                    tab_done;
  logic                    tab_err;
  el_kind_e                tab_kind;
  logic        [      5:0] tab_bits;
  logic                    list_valid;
  logic        [      2:0] list;
  sl_state_e               list_state;
  logic signed [     31:0] cycle_sum;

  el_kind_e                state_kind;
  logic        [      5:0] state_bits;
  logic                    active_q;
  logic                    el_done;
  logic        [     31:0] el_u;
  logic signed [     31:0] el_s;
  logic                    el_flag;
  logic                    el_trunc;
  logic                    el_bad;

  assign el_done    = el_done_i;
  assign el_u       = el_u_i;
  assign el_s       = el_s_i;
  assign el_flag    = el_u_i[0];
  assign el_trunc   = el_trunc_i && active_q;
  assign el_bad     = el_bad_i && active_q;

  // ==========================================================================
  // Element of each state
  // ==========================================================================

  assign state_kind = el_kind_e'(state_q[8:7]);

  always_comb begin
    unique case (state_q[6:5])
      2'b01:   state_bits = 6'd1;
      2'b10:   state_bits = 6'd2;
      2'b11:   state_bits = 6'd8;
      default: state_bits = 6'd0;
    endcase
  end

  assign el_kind_o = vui_active ? vui_kind : tab_active ? tab_kind : state_kind;
  assign el_bits_o = vui_active ? vui_bits : tab_active ? tab_bits : state_bits;

  // ==========================================================================
  // Video usability information
  // ==========================================================================

  hv_bsfe_parse_vui u_vui (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .go_i               (vui_start_q),
    .abort_i            (abort_i || el_trunc || el_bad),
    .active_o           (vui_active),
    .done_o             (vui_done),
    .err_o              (vui_err),
    .el_kind_o          (vui_kind),
    .el_bits_o          (vui_bits),
    .el_done_i          (el_done),
    .el_u_i             (el_u),
    .restriction_o      (vui_restriction),
    .max_num_reorder_o  (vui_max_num_reorder),
    .max_dec_buffering_o(vui_max_dec_buffering),
    .oversize_o         (vui_oversize)
  );

  // ==========================================================================
  // Scaling lists and POC cycle table
  // ==========================================================================

  hv_bsfe_parse_tab u_tab (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sl_go_i      (sl_start_q),
    .last_list_i  (sl_lists_q),
    .cycle_go_i   (cycle_start_q),
    .cycle_len_i  (cycle_len_q),
    .cycle_table_i(cycle_table_q),
    .abort_i      (abort_i || el_trunc || el_bad),
    .active_o     (tab_active),
    .done_o       (tab_done),
    .err_o        (tab_err),
    .el_kind_o    (tab_kind),
    .el_bits_o    (tab_bits),
    .el_done_i    (el_done),
    .el_flag_i    (el_flag),
    .el_s_i       (el_s),
    .list_valid_o (list_valid),
    .list_o       (list),
    .list_state_o (list_state),
    .cycle_sum_o  (cycle_sum),
    .we_o         (sl_we_o),
    .waddr_o      (sl_waddr_o),
    .wdata_o      (sl_wdata_o),
    .cycle_we_o   (cycle_we_o),
    .cycle_idx_o  (cycle_idx_o),
    .cycle_wdata_o(cycle_wdata_o)
  );

  // ==========================================================================
  // Syntax
  // ==========================================================================

  function automatic logic high_profile(input logic [7:0] profile);
    return profile inside {8'd100, 8'd110, 8'd122, 8'd244, 8'd44, 8'd83,
                           8'd86, 8'd118, 8'd128, 8'd138, 8'd139, 8'd134, 8'd135};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= S_IDLE;
      sl_return_q   <= S_IDLE;
      err_q         <= '0;
      done_q        <= 1'b0;
      nal_type_q    <= NAL_SPS;
      sps_q         <= '0;
      sps_id_q      <= '0;
      pps_q         <= '0;
      pps_id_q      <= '0;
      profile_q     <= '0;
      vui_start_q   <= 1'b0;
      cycle_start_q <= 1'b0;
      cycle_len_q   <= '0;
      cycle_table_q <= 1'b0;
      sl_start_q    <= 1'b0;
      sl_lists_q    <= '0;
      active_q      <= 1'b0;
    end else begin
      state_e state_d;
      state_d = state_q;

      done_q        <= 1'b0;
      vui_start_q   <= 1'b0;
      sl_start_q    <= 1'b0;
      cycle_start_q <= 1'b0;

      if (list_valid) begin
        if (nal_type_q == NAL_SPS) begin
          sps_q.scaling[list] <= list_state;
        end else begin
          pps_q.scaling[list] <= list_state;
        end
      end

      if (abort_i) begin
        state_d = S_IDLE;
      end else if (go_i) begin
        err_q      <= '0;
        nal_type_q <= nal_type_i;
        if (nal_type_i == NAL_SPS) begin
          sps_q       <= '0;
          sps_q.valid <= 1'b1;
          state_d = S_SPS_PROFILE;
        end else begin
          pps_q       <= '0;
          pps_q.valid <= 1'b1;
          state_d = S_PPS_ID;
        end
      end else if (el_trunc) begin
        // ERROR bit 0 names a unit that ended inside a slice, so a cut
        // parameter set is dropped with the header bit alone
        err_q[ERR_HEADER] <= 1'b1;
        state_d = S_DONE;
      end else if (el_bad) begin
        err_q[ERR_SYNTAX] <= 1'b1;
        err_q[ERR_HEADER] <= 1'b1;
        state_d = S_DONE;
      end else if (el_done || state_kind == EL_NONE) begin
        unique case (state_q)
          S_IDLE: begin
            state_d = S_IDLE;
          end
          S_DONE: begin
            if (!done_q) begin
              done_q <= 1'b1;
              state_d = S_IDLE;
            end
          end

          // ==================================================================
          // Sequence parameter set
          // ==================================================================

          S_SPS_PROFILE: begin
            profile_q         <= el_u[7:0];
            sps_q.profile_idc <= el_u[7:0];
            state_d = S_SPS_CONSTR;
          end
          S_SPS_CONSTR: begin
            sps_q.constraint3 <= el_u[4];
            state_d = S_SPS_LEVEL;
          end
          S_SPS_LEVEL: begin
            sps_q.level_idc <= el_u[7:0];
            state_d = S_SPS_ID;
          end
          S_SPS_ID: begin
            sps_id_q <= el_u[4:0];
            if (el_u > 32'd31) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = high_profile(profile_q) ? S_SPS_CHROMA : S_SPS_FRAME_NUM;
            end
          end
          S_SPS_CHROMA, S_SPS_DEPTH_Y, S_SPS_DEPTH_C, S_SPS_BYPASS: begin
            // Only 8-bit 4:2:0 without transform bypass is decoded
            if ((state_q == S_SPS_CHROMA) ? (el_u != 32'd1) : (el_u != 32'd0)) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              unique case (state_q)
                S_SPS_CHROMA:  state_d = S_SPS_DEPTH_Y;
                S_SPS_DEPTH_Y: state_d = S_SPS_DEPTH_C;
                S_SPS_DEPTH_C: state_d = S_SPS_BYPASS;
                default:       state_d = S_SPS_SCALING;
              endcase
            end
          end
          S_SPS_SCALING: begin
            sps_q.scaling_present <= el_flag;
            sl_start_q            <= el_flag;
            sl_lists_q            <= 3'd7;
            sl_return_q           <= S_SPS_FRAME_NUM;
            state_d = el_flag ? S_SL_WAIT : S_SPS_FRAME_NUM;
          end
          S_SPS_FRAME_NUM: begin
            sps_q.log2_max_frame_num <= 5'(el_u + 32'd4);
            if (el_u > 32'd12) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_SPS_POC_TYPE;
            end
          end
          S_SPS_POC_TYPE: begin
            sps_q.poc_type <= el_u[1:0];
            if (el_u > 32'd2) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else if (el_u == 32'd0) begin
              state_d = S_SPS_POC_LSB;
            end else if (el_u == 32'd1) begin
              state_d = S_SPS_POC_ZERO;
            end else begin
              state_d = S_SPS_NUM_REF;
            end
          end
          S_SPS_POC_LSB: begin
            sps_q.log2_max_poc_lsb <= 5'(el_u + 32'd4);
            if (el_u > 32'd12) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_SPS_NUM_REF;
            end
          end
          S_SPS_POC_ZERO: begin
            sps_q.delta_poc_zero <= el_flag;
            state_d = S_SPS_NON_REF;
          end
          S_SPS_NON_REF: begin
            sps_q.offset_non_ref <= el_s;
            state_d = S_SPS_TOP_BOTTOM;
          end
          S_SPS_TOP_BOTTOM: begin
            sps_q.offset_top_bottom <= el_s;
            state_d = S_SPS_CYCLE;
          end
          S_SPS_CYCLE: begin
            sps_q.poc_cycle_len <= el_u[7:0];
            sps_q.cycle_sum     <= '0;
            cycle_len_q         <= el_u[7:0];
            cycle_start_q       <= (el_u != 32'd0) && (el_u <= 32'd255);
            if (el_u > 32'd255) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              // One entry needs no table, its running sum is the cycle sum
              cycle_table_q <= (el_u > 32'd1);
              state_d = (el_u == 32'd0) ? S_SPS_NUM_REF : S_SPS_CYCLE_WAIT;
            end
          end
          S_SPS_CYCLE_WAIT: begin
            if (tab_done) begin
              sps_q.cycle_sum <= cycle_sum;
              state_d = S_SPS_NUM_REF;
            end
          end
          S_SPS_NUM_REF: begin
            sps_q.max_num_ref_frames <= el_u[4:0];
            if (el_u > 32'd16) begin
              sps_q.oversize           <= 1'b1;
              sps_q.max_num_ref_frames <= 5'd16;
            end
            state_d = S_SPS_GAPS;
          end
          S_SPS_GAPS: begin
            sps_q.gaps_allowed <= el_flag;
            state_d = S_SPS_WIDTH;
          end
          S_SPS_WIDTH, S_SPS_HEIGHT: begin
            if (el_u > 32'd255) begin
              sps_q.oversize <= 1'b1;
            end
            if (state_q == S_SPS_WIDTH) begin
              sps_q.width_mbs_m1 <= el_u[7:0];
              state_d = S_SPS_HEIGHT;
            end else begin
              sps_q.height_mbs_m1 <= el_u[7:0];
              state_d = S_SPS_FRAME_ONLY;
            end
          end
          S_SPS_FRAME_ONLY: begin
            // Only frame coding is decoded
            sps_q.frame_mbs_only <= el_flag;
            if (!el_flag) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_SPS_D8X8;
            end
          end
          S_SPS_D8X8: begin
            sps_q.direct_8x8_inference <= el_flag;
            state_d = S_SPS_CROP;
          end
          S_SPS_CROP: begin
            sps_q.crop <= el_flag;
            state_d = el_flag ? S_SPS_CROP_L : S_SPS_VUI;
          end
          S_SPS_CROP_L, S_SPS_CROP_R, S_SPS_CROP_T, S_SPS_CROP_B: begin
            if (el_u > 32'd2047) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              unique case (state_q)
                S_SPS_CROP_L: begin
                  sps_q.crop_left <= el_u[10:0];
                  state_d = S_SPS_CROP_R;
                end
                S_SPS_CROP_R: begin
                  sps_q.crop_right <= el_u[10:0];
                  state_d = S_SPS_CROP_T;
                end
                S_SPS_CROP_T: begin
                  sps_q.crop_top <= el_u[10:0];
                  state_d = S_SPS_CROP_B;
                end
                default: begin
                  sps_q.crop_bottom <= el_u[10:0];
                  state_d = S_SPS_VUI;
                end
              endcase
            end
          end
          S_SPS_VUI: begin
            vui_start_q <= el_flag;
            state_d = el_flag ? S_SPS_VUI_WAIT : S_DONE;
          end
          S_SPS_VUI_WAIT: begin
            if (vui_done) begin
              sps_q.restriction       <= vui_restriction;
              sps_q.max_num_reorder   <= vui_max_num_reorder;
              sps_q.max_dec_buffering <= vui_max_dec_buffering;
              sps_q.oversize          <= sps_q.oversize || vui_oversize;
              if (vui_err) begin
                err_q[ERR_HEADER] <= 1'b1;
              end
              state_d = S_DONE;
            end
          end

          // ==================================================================
          // Picture parameter set
          // ==================================================================

          S_PPS_ID: begin
            pps_id_q <= el_u[7:0];
            if (el_u > 32'd255) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_PPS_SPS;
            end
          end
          S_PPS_SPS: begin
            pps_q.sps_id <= el_u[4:0];
            if (el_u > 32'd31) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_PPS_CABAC;
            end
          end
          S_PPS_CABAC: begin
            pps_q.cabac <= el_flag;
            state_d = S_PPS_BOTTOM;
          end
          S_PPS_BOTTOM: begin
            pps_q.bottom_poc_present <= el_flag;
            state_d = S_PPS_GROUPS;
          end
          S_PPS_GROUPS: begin
            // Slice groups are outside High Profile
            if (el_u != 32'd0) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_PPS_REF_L0;
            end
          end
          S_PPS_REF_L0, S_PPS_REF_L1: begin
            if (el_u > 32'd31) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else if (state_q == S_PPS_REF_L0) begin
              pps_q.num_ref_l0_m1 <= el_u[4:0];
              state_d = S_PPS_REF_L1;
            end else begin
              pps_q.num_ref_l1_m1 <= el_u[4:0];
              state_d = S_PPS_WP;
            end
          end
          S_PPS_WP: begin
            pps_q.weighted_pred <= el_flag;
            state_d = S_PPS_WBP;
          end
          S_PPS_WBP: begin
            pps_q.weighted_bipred <= el_u[1:0];
            if (el_u[1:0] == 2'd3) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_PPS_QP;
            end
          end
          S_PPS_QP: begin
            pps_q.init_qp_m26 <= el_s[5:0];
            if (el_s < -32'sd26 || el_s > 32'sd25) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else begin
              state_d = S_PPS_QS;
            end
          end
          S_PPS_QS: begin
            state_d = S_PPS_CQO;
          end
          S_PPS_CQO, S_PPS_CQO2: begin
            if (el_s < -32'sd12 || el_s > 32'sd12) begin
              err_q[ERR_HEADER] <= 1'b1;
              state_d = S_DONE;
            end else if (state_q == S_PPS_CQO) begin
              pps_q.chroma_qp_ofs  <= el_s[4:0];
              pps_q.chroma_qp_ofs2 <= el_s[4:0];
              state_d = S_PPS_DBF;
            end else begin
              pps_q.chroma_qp_ofs2 <= el_s[4:0];
              state_d = S_DONE;
            end
          end
          S_PPS_DBF: begin
            pps_q.dbf_control <= el_flag;
            state_d = S_PPS_CIP;
          end
          S_PPS_CIP: begin
            pps_q.constrained_intra <= el_flag;
            state_d = S_PPS_RPC;
          end
          S_PPS_RPC: begin
            pps_q.redundant_pic_cnt <= el_flag;
            state_d = S_PPS_MORE;
          end
          S_PPS_MORE: begin
            if (view_valid_i) begin
              state_d = more_data_i ? S_PPS_T8X8 : S_DONE;
            end
          end
          S_PPS_T8X8: begin
            pps_q.t8x8_mode <= el_flag;
            state_d = S_PPS_SCALING;
          end
          S_PPS_SCALING: begin
            pps_q.scaling_present <= el_flag;
            sl_start_q            <= el_flag;
            sl_lists_q            <= pps_q.t8x8_mode ? 3'd7 : 3'd5;
            sl_return_q           <= S_PPS_CQO2;
            state_d = el_flag ? S_SL_WAIT : S_PPS_CQO2;
          end

          // ==================================================================
          // Scaling lists
          // ==================================================================

          S_SL_WAIT: begin
            if (tab_done) begin
              if (tab_err) begin
                err_q[ERR_HEADER] <= 1'b1;
                state_d = S_DONE;
              end else begin
                state_d = sl_return_q;
              end
            end
          end

          default: begin
            state_d = S_DONE;
          end
        endcase
      end

      state_q  <= state_d;
      active_q <= (state_d != S_IDLE);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign active_o = active_q;
  assign done_o   = done_q;
  assign err_o    = err_q;
  assign sps_o    = sps_q;
  assign sps_id_o = sps_id_q;
  assign pps_o    = pps_q;
  assign pps_id_o = pps_id_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_go_idle, !go_i || state_q == S_IDLE)
  `HV_ASSERT(a_go_kind, !go_i || nal_type_i == NAL_SPS || nal_type_i == NAL_PPS)
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
