// ============================================================================
// hv_mbsyn_res.sv : residual block sequencing of one macroblock
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_res
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Macroblock control
  input  logic            clear_i,
  input  logic            drop_i,
  input  logic            active_i,
  input  logic            pcm_fill_i,
  input  logic            cabac_i,
  input  mb_class_e       mbc_i,
  input  logic      [5:0] cbp_i,
  input  logic            t8x8_i,
  output logic            done_o,
  output logic            fail_o,

  // Neighbour terms of the block of interest
  output logic [3:0] nb_blk_o,
  output logic [1:0] nb_cblk_o,
  output logic       nb_plane_o,
  input  logic [4:0] nc_luma_i,
  input  logic [4:0] nc_chroma_i,
  input  logic [1:0] nc_ok_luma_i,
  input  logic [1:0] nc_ok_chroma_i,
  input  logic [4:0] tc_a_luma_i,
  input  logic [4:0] tc_b_luma_i,
  input  logic [4:0] tc_a_chroma_i,
  input  logic [4:0] tc_b_chroma_i,
  input  logic [1:0] cbf_inc_luma_i,
  input  logic [1:0] cbf_inc_chroma_i,
  input  logic [1:0] cbf_inc_dc_y_i,
  input  logic [1:0] cbf_inc_dc_c_i,

  // CABAC residual blocks
  output elem_req_t                  req_o,
  output blk_cat_e                   cat_o,
  output logic      [COEF_IDX_W-1:0] base_o,
  output logic      [           6:0] max_o,
  input  logic                       se_taken_i,
  input  logic                       se_done_i,
  input  se_rsp_t                    se_rsp_i,

  // CAVLC residual blocks
  output logic       res_req_valid_o,
  input  logic       res_req_ready_i,
  output cavlc_req_t res_req_o,
  output cavlc_nb_t  res_nb_o,
  input  logic       res_rsp_valid_i,
  input  cavlc_rsp_t res_rsp_i,

  // Coefficient counts and flags
  output logic [15:0][4:0]      tc_y_o,
  output logic [15:0]           cbf_y_o,
  output logic [15:0]           nz_y_o,
  output logic [ 1:0][3:0][4:0] tc_c_o,
  output logic [ 1:0][3:0]      cbf_c_o,
  output logic [ 2:0]           cbf_dc_o
);

  typedef enum logic [2:0] {
    RP_LUMA_DC,
    RP_LUMA,
    RP_CHROMA_DC,
    RP_CHROMA_AC,
    RP_DONE
  } res_phase_e;

  // Block that an answer belongs to
  typedef struct packed {
    res_phase_e phase;
    logic [3:0] blk;
    logic [2:0] idx;
  } res_blk_t;

  res_phase_e                            phase_q;
  logic       [           3:0]           blk_q;
  logic       [           2:0]           idx_q;
  logic       [           1:0]           open_q;
  res_blk_t   [           1:0]           open_blk_q;
  logic                                  last_valid_q;
  res_blk_t                              last_q;
  logic       [          15:0][4:0]      tc_y_q;
  logic       [          15:0]           cbf_y_q;
  logic       [          15:0]           nz_y_q;
  logic       [           1:0][3:0][4:0] tc_c_q;
  logic       [           1:0][3:0]      cbf_c_q;
  logic       [           2:0]           cbf_dc_q;

  logic                                  plane;
  logic       [           1:0]           cblk;
  logic                                  skip;
  logic                                  active;
  logic                                  issue;
  logic                                  res_done;
  res_blk_t                              head;
  logic       [           1:0]           prev;
  logic       [           1:0]           bx;
  logic       [           1:0]           by;
  logic                                  a_prev;
  logic                                  b_prev;
  logic       [           6:0]           count;
  logic                                  res_err;
  blk_cat_e                              cat;
  logic       [COEF_IDX_W-1:0]           base;
  logic       [           6:0]           max_coeff;
  logic       [           6:0]           start;
  logic       [           4:0]           nc;
  logic                                  nc_dc;
  logic       [           1:0]           inc;

  assign plane = idx_q[2];
  assign cblk  = idx_q[1:0];

  // ==========================================================================
  // Blocks to code
  // ==========================================================================

  always_comb begin
    skip = 1'b0;
    unique case (phase_q)
      RP_LUMA_DC:   skip = (mbc_i != MBC_I16X16);
      RP_LUMA: begin
        if (mbc_i == MBC_I16X16) begin
          skip = (cbp_i[3:0] == 4'd0);
        end else begin
          skip = !cbp_i[{1'b0, blk_q[3:2]}] || (cabac_i && t8x8_i && blk_q[1:0] != 2'd0);
        end
      end
      RP_CHROMA_DC: skip = (cbp_i[5:4] == 2'd0);
      RP_CHROMA_AC: skip = (cbp_i[5:4] != 2'd2);
      default:      skip = 1'b1;
    endcase
  end

  always_comb begin
    nb_blk_o   = blk_q;
    nb_cblk_o  = cblk;
    nb_plane_o = plane;
    if (phase_q == RP_CHROMA_DC) begin
      nb_plane_o = idx_q[0];
    end
    if (phase_q == RP_LUMA_DC) begin
      nb_blk_o = 4'd0;
    end
  end

  // ==========================================================================
  // Block requests
  // ==========================================================================

  always_comb begin
    cat       = CAT_LUMA_4X4;
    base      = COEF_IDX_W'({blk_q, 4'd0});
    max_coeff = 7'd16;
    start     = 7'd0;
    nc        = nc_luma_i;
    nc_dc     = 1'b0;
    inc       = cbf_inc_luma_i;
    unique case (phase_q)
      RP_LUMA_DC: begin
        cat  = CAT_LUMA_DC;
        base = '0;
        inc  = cbf_inc_dc_y_i;
      end
      RP_LUMA: begin
        if (mbc_i == MBC_I16X16) begin
          cat       = CAT_LUMA_AC;
          max_coeff = 7'd15;
          start     = 7'd1;
        end else if (t8x8_i) begin
          cat       = CAT_LUMA_8X8;
          base      = COEF_IDX_W'({blk_q[3:2], 6'd0});
          inc       = 2'd0;
          max_coeff = cabac_i ? 7'd64 : 7'd16;
        end
      end
      RP_CHROMA_DC: begin
        cat       = CAT_CHROMA_DC;
        base      = idx_q[0] ? COEF_IDX_W'(COEF_CR_BASE) : COEF_IDX_W'(COEF_CB_BASE);
        max_coeff = 7'd4;
        nc        = '0;
        nc_dc     = 1'b1;
        inc       = cbf_inc_dc_c_i;
      end
      default: begin
        cat = CAT_CHROMA_AC;
        base      = (plane ? COEF_IDX_W'(COEF_CR_BASE) : COEF_IDX_W'(COEF_CB_BASE))
                  + COEF_IDX_W'({cblk, 4'd0});
        max_coeff = 7'd15;
        start = 7'd1;
        nc = nc_chroma_i;
        inc = cbf_inc_chroma_i;
      end
    endcase
  end

  assign active = active_i && !skip && !stop_i;

  // ==========================================================================
  // Blocks in flight
  // ==========================================================================

  // A block is requested while the block before it is decoded. When that
  // block is its left or upper neighbour, the CABAD puts in its
  // coded_block_flag and the CAVLC decoder its total_coeff, so the request
  // does not change when the answer comes in.
  assign head   = open_blk_q[0];
  assign bx     = blk_x(blk_q);
  assign by     = blk_y(blk_q);

  always_comb begin
    a_prev = 1'b0;
    b_prev = 1'b0;
    unique case (phase_q)
      // Blocks of 8x8 CABAC have no coded_block_flag
      RP_LUMA: begin
        if (!(cabac_i && t8x8_i)) begin
          a_prev = (bx != 2'd0) && (blk_idx(bx - 2'd1, by) == last_q.blk);
          b_prev = (by != 2'd0) && (blk_idx(bx, by - 2'd1) == last_q.blk);
        end
      end
      RP_CHROMA_AC: begin
        a_prev = cblk[0] && (last_q.idx == {plane, cblk - 2'd1});
        b_prev = cblk[1] && (last_q.idx == {plane, cblk - 2'd2});
      end
      default: ;
    endcase
  end

  always_comb begin
    prev = '0;
    if (last_valid_q && last_q.phase == phase_q) begin
      prev = {b_prev, a_prev};
    end
  end

  // The CAVLC decoder forms nC itself when a neighbour is the block before
  always_comb begin
    res_nb_o      = '0;
    res_nb_o.prev = prev;
    if (phase_q == RP_CHROMA_AC) begin
      res_nb_o.ok   = nc_ok_chroma_i;
      res_nb_o.tc_a = prev[0] ? '0 : tc_a_chroma_i;
      res_nb_o.tc_b = prev[1] ? '0 : tc_b_chroma_i;
    end else begin
      res_nb_o.ok   = nc_ok_luma_i;
      res_nb_o.tc_a = prev[0] ? '0 : tc_a_luma_i;
      res_nb_o.tc_b = prev[1] ? '0 : tc_b_luma_i;
    end
  end

  always_comb begin
    req_o             = '0;
    req_o.need        = active_i && cabac_i && !skip;
    req_o.from_reader = 1'b0;
    req_o.code        = CV_UE;
    req_o.nbits       = 6'd1;
    req_o.kind        = SE_RESIDUAL;
    req_o.inc         = {1'b0, inc & ~prev};
    req_o.ahead       = 1'b1;
    req_o.prev        = prev;
  end

  assign cat_o = cat;
  assign base_o = base;
  assign max_o = max_coeff;

  // A CAVLC block may be requested in the cycle that the oldest open block
  // answers, with that answer already in the counts that its nC reads
  assign res_req_valid_o = active && !cabac_i && ((open_q != 2'd2) || (res_done && !res_err));
  assign res_req_o.cat = cat;
  assign res_req_o.nc = (prev != '0) ? '0 : nc;
  assign res_req_o.nc_chroma_dc = nc_dc;
  assign res_req_o.coef_base = base;
  assign res_req_o.start_idx = start;
  assign res_req_o.max_coeff = max_coeff;
  assign res_req_o.interleave = (cat == CAT_LUMA_8X8) ? blk_q[1:0] : 2'd0;

  always_comb begin
    if (cabac_i) begin
      res_done = active_i && (open_q != '0) && se_done_i;
      count    = se_rsp_i.value[0] ? se_rsp_i.num_coeff : 7'd0;
      res_err  = se_rsp_i.err;
    end else begin
      res_done = active_i && (open_q != '0) && res_rsp_valid_i;
      count    = 7'(res_rsp_i.total_coeff);
      res_err  = res_rsp_i.err || res_rsp_i.trunc;
    end
  end

  assign issue  = active && (cabac_i ? se_taken_i : (res_req_valid_o && res_req_ready_i));
  assign done_o = active_i && (phase_q == RP_DONE) && (open_q == '0);
  assign fail_o = res_done && res_err;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // A failed macroblock drops the block still open behind the one that
  // failed, because the decoders drop it as well and never answer it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= RP_LUMA_DC;
      blk_q        <= '0;
      idx_q        <= '0;
      open_q       <= '0;
      open_blk_q   <= '0;
      last_valid_q <= 1'b0;
      last_q       <= '0;
      tc_y_q       <= '0;
      cbf_y_q      <= '0;
      nz_y_q       <= '0;
      tc_c_q       <= '0;
      cbf_c_q      <= '0;
      cbf_dc_q     <= '0;
    end else if (clear_i || stop_i || drop_i) begin
      phase_q      <= RP_LUMA_DC;
      blk_q        <= '0;
      idx_q        <= '0;
      open_q       <= '0;
      last_valid_q <= 1'b0;
      if (clear_i) begin
        tc_y_q   <= '0;
        cbf_y_q  <= '0;
        nz_y_q   <= '0;
        tc_c_q   <= '0;
        cbf_c_q  <= '0;
        cbf_dc_q <= '0;
      end
    end else if (pcm_fill_i) begin
      tc_y_q   <= {16{5'd16}};
      cbf_y_q  <= '1;
      nz_y_q   <= '1;
      tc_c_q   <= {8{5'd16}};
      cbf_c_q  <= '1;
      cbf_dc_q <= '1;
    end else begin
      // Issue side
      if (active_i && (skip || issue)) begin
        unique case (phase_q)
          RP_LUMA_DC: phase_q <= RP_LUMA;
          RP_LUMA: begin
            if (skip && mbc_i == MBC_I16X16) begin
              blk_q   <= '0;
              phase_q <= RP_CHROMA_DC;
            end else if ((skip && !cbp_i[{1'b0, blk_q[3:2]}]) || (cabac_i && t8x8_i)) begin
              blk_q <= {blk_q[3:2] + 2'd1, 2'd0};
              if (blk_q[3:2] == 2'd3) begin
                phase_q <= RP_CHROMA_DC;
              end
            end else begin
              blk_q <= blk_q + 1'b1;
              if (blk_q == 4'd15) begin
                phase_q <= RP_CHROMA_DC;
              end
            end
          end
          RP_CHROMA_DC: begin
            idx_q <= idx_q + 1'b1;
            if (skip || idx_q[0]) begin
              idx_q   <= '0;
              phase_q <= RP_CHROMA_AC;
            end
          end
          RP_CHROMA_AC: begin
            idx_q <= idx_q + 1'b1;
            if (skip || idx_q == 3'd7) begin
              phase_q <= RP_DONE;
            end
          end
          default:    ;
        endcase
      end

      // Blocks in flight, oldest first
      if (issue) begin
        last_valid_q <= 1'b1;
        last_q       <= '{phase: phase_q, blk: blk_q, idx: idx_q};
      end

      unique case ({
        issue, res_done
      })
        2'b10: begin
          open_q                <= open_q + 2'd1;
          open_blk_q[open_q[0]] <= '{phase: phase_q, blk: blk_q, idx: idx_q};
        end
        2'b01: begin
          open_q        <= open_q - 2'd1;
          open_blk_q[0] <= open_blk_q[1];
        end
        2'b11: begin
          if (open_q == 2'd1) begin
            open_blk_q[0] <= '{phase: phase_q, blk: blk_q, idx: idx_q};
          end else begin
            open_blk_q[0] <= open_blk_q[1];
            open_blk_q[1] <= '{phase: phase_q, blk: blk_q, idx: idx_q};
          end
        end
        default: ;
      endcase

      // Answer side
      if (res_done && !res_err) begin
        unique case (head.phase)
          RP_LUMA_DC:   cbf_dc_q[0] <= (count != '0);
          RP_LUMA: begin
            if (cabac_i && t8x8_i) begin
              for (int b = 0; b < 4; b++) begin
                tc_y_q[{head.blk[3:2], 2'(b)}]  <= (count > 7'd16) ? 5'd16 : 5'(count);
                cbf_y_q[{head.blk[3:2], 2'(b)}] <= 1'b1;
                nz_y_q[{head.blk[3:2], 2'(b)}]  <= (count != '0);
              end
            end else begin
              tc_y_q[head.blk]  <= 5'(count);
              cbf_y_q[head.blk] <= (count != '0) || t8x8_i;
              if (t8x8_i) begin
                if (count != '0) begin
                  for (int b = 0; b < 4; b++) begin
                    nz_y_q[{head.blk[3:2], 2'(b)}] <= 1'b1;
                  end
                end
              end else begin
                nz_y_q[head.blk] <= (count != '0);
              end
            end
          end
          RP_CHROMA_DC: cbf_dc_q[1+int'(head.idx[0])] <= (count != '0);
          default: begin
            tc_c_q[head.idx[2]][head.idx[1:0]]  <= 5'(count);
            cbf_c_q[head.idx[2]][head.idx[1:0]] <= (count != '0);
          end
        endcase
      end
    end
  end

  // Counts with the answer of this cycle, which the record reads only after
  // the last answer is in the registers
  always_comb begin
    tc_y_o = tc_y_q;
    tc_c_o = tc_c_q;
    if (res_done && !res_err && !cabac_i) begin
      if (head.phase == RP_LUMA) begin
        tc_y_o[head.blk] = 5'(count);
      end
      if (head.phase == RP_CHROMA_AC) begin
        tc_c_o[head.idx[2]][head.idx[1:0]] = 5'(count);
      end
    end
  end

  assign cbf_y_o  = cbf_y_q;
  assign nz_y_o   = nz_y_q;
  assign cbf_c_o  = cbf_c_q;
  assign cbf_dc_o = cbf_dc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A stop or a failed macroblock withdraws the waiting request
  `HV_ASSERT_HANDSHAKE_ABORT(a_res_req, res_req_valid_o, res_req_ready_i, res_req_o,
                             stop_i || drop_i)
  `HV_ASSERT_HANDSHAKE_ABORT(a_res_nb, res_req_valid_o, res_req_ready_i, res_nb_o, stop_i || drop_i)
  `HV_ASSERT(a_res_clear_idle, !(clear_i && open_q != '0 && !res_done) || stop_i)
  `HV_ASSERT(a_res_open_range, open_q != 2'd3)
  `HV_ASSERT(a_res_answer_open, !res_done || open_q != '0)
  `HV_ASSERT_KNOWN(a_phase_known, phase_q)

endmodule
