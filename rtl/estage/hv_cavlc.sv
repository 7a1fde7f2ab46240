// ============================================================================
// hv_cavlc.sv : CAVLC residual block decoder
// ============================================================================

`include "hv_assert.svh"

module hv_cavlc
  import hv_pkg::*;
  import hv_cavlc_tab_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic abort_i,

  // Block requests from the syntax decoder
  input  logic             res_req_valid_i,
  output logic             res_req_ready_o,
  input  cavlc_req_t       res_req_i,
  input  logic       [1:0] res_req_prev_i,
  input  logic       [1:0] res_req_ok_i,
  input  logic       [4:0] res_req_tc_a_i,
  input  logic       [4:0] res_req_tc_b_i,
  output logic             res_rsp_valid_o,
  output cavlc_rsp_t       res_rsp_o,

  // Bit reader
  input  logic           br_valid_i,
  input  br_view_t       br_view_i,
  output logic           br_take_o,
  output logic     [5:0] br_count_o,

  // Coefficient buffer
  output logic     coef_wr_valid_o,
  input  logic     coef_wr_ready_i,
  output coef_wr_t coef_wr_o,

  output logic busy_o
);

  localparam int unsigned MAX_LEVELS = 16;
  localparam int unsigned MAX_PREFIX = 17;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_TOKEN,
    ST_LEVEL,
    ST_ZEROS,
    ST_RUN,
    ST_DONE
  } state_e;

  state_e                                   state_q;
  cavlc_req_t                               req_q;
  logic       [           4:0]              total_q;
  logic       [           1:0]              ones_q;
  logic       [           4:0]              level_index_q;
  logic       [           2:0]              suffix_len_q;
  logic       [MAX_LEVELS-1:0][LEVEL_W-1:0] levels_q;
  logic       [           3:0]              zeros_left_q;
  logic       [MAX_LEVELS-1:0][        3:0] runs_q;
  logic       [           6:0]              first_pos_q;
  logic                                     err_q;
  logic                                     trunc_q;

  // Block handed to the writer
  logic                                     wr_active_q;
  logic       [MAX_LEVELS-1:0][LEVEL_W-1:0] wr_levels_q;
  logic       [MAX_LEVELS-1:0][        3:0] wr_runs_q;
  logic       [           4:0]              wr_last_q;
  logic       [           4:0]              wr_index_q;
  logic       [           6:0]              scan_pos_q;
  blk_cat_e                                 wr_cat_q;
  logic       [COEF_IDX_W-1:0]              wr_base_q;
  logic       [           1:0]              wr_interleave_q;

  // Block that waits for the one in decode
  logic                                     next_valid_q;
  cavlc_req_t                               next_req_q;
  logic       [           1:0]              next_prev_q;
  logic       [           1:0]              next_ok_q;
  logic       [           4:0]              next_tc_a_q;
  logic       [           4:0]              next_tc_b_q;
  cavlc_req_t                               next_req;
  cavlc_req_t                               now_req;

  // Block that ended in the last cycle while the next one started
  logic                                     fin_q;
  blk_cat_e                                 fin_cat_q;
  logic       [COEF_IDX_W-1:0]              fin_base_q;
  logic       [           1:0]              fin_interleave_q;

  logic                                     out_valid_q;
  coef_wr_t                                 out_q;
  logic                                     out_free;

  logic       [          31:0]              bits;

  assign bits = br_view_i.bits;

  // Block syntax has no alignment checks of its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_view;
  assign unused_view = ^{br_view_i.bit_ofs, br_view_i.more_data, br_view_i.bits_left};
  /* verilator lint_on UNUSEDSIGNAL */
  assign out_free    = !out_valid_q || coef_wr_ready_i;

  // ==========================================================================
  // coeff_token and trailing ones
  // ==========================================================================

  token_t       token;
  logic   [2:0] token_sel;
  logic   [2:0] sign_bits;
  logic         token_err;

  always_comb begin
    if (req_q.nc_chroma_dc) begin
      token_sel = 3'd4;
    end else if (req_q.nc < 5'd2) begin
      token_sel = 3'd0;
    end else if (req_q.nc < 5'd4) begin
      token_sel = 3'd1;
    end else if (req_q.nc < 5'd8) begin
      token_sel = 3'd2;
    end else begin
      token_sel = 3'd3;
    end

    case (token_sel)
      3'd0:    token = token_vlc0(bits[31:16]);
      3'd1:    token = token_vlc1(bits[31:16]);
      3'd2:    token = token_vlc2(bits[31:16]);
      3'd3:    token = token_flc(bits[31:16]);
      default: token = token_chroma_dc(bits[31:16]);
    endcase
  end

  assign sign_bits = 3'((bits << token.len) >> 29);
  assign token_err = !token.valid || (7'(token.total) > req_q.max_coeff);

  // ==========================================================================
  // Level prefix and suffix
  // ==========================================================================

  logic        [        5:0] prefix;
  logic        [        4:0] suffix_size;
  logic        [       31:0] after_prefix;
  logic        [       13:0] suffix;
  logic        [       16:0] level_code;
  logic signed [LEVEL_W-1:0] level_val;
  logic        [       15:0] level_abs;
  logic        [        2:0] suffix_len_next;
  logic                      level_err;
  logic        [        5:0] level_bits;

  always_comb begin
    prefix = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (bits[i]) begin
        prefix = 6'(31 - i);
      end
    end
  end

  always_comb begin
    if (prefix >= 6'd15) begin
      suffix_size = 5'(prefix - 6'd3);
    end else if (prefix == 6'd14 && suffix_len_q == 3'd0) begin
      suffix_size = 5'd4;
    end else begin
      suffix_size = 5'(suffix_len_q);
    end

    after_prefix = bits << (prefix + 6'd1);
    suffix       = (suffix_size == 5'd0) ? '0 : 14'(after_prefix >> (6'd32 - 6'(suffix_size)));
    level_bits   = prefix + 6'd1 + 6'(suffix_size);
    level_err    = (prefix > 6'(MAX_PREFIX));

    level_code   = (17'(prefix > 6'd15 ? 6'd15 : prefix) << suffix_len_q) + 17'(suffix);
    if (prefix >= 6'd15 && suffix_len_q == 3'd0) begin
      level_code = level_code + 17'd15;
    end
    if (prefix >= 6'd16) begin
      level_code = level_code + (17'd1 << (prefix - 6'd3)) - 17'd4096;
    end
    if (level_index_q == 5'(ones_q) && ones_q != 2'd3) begin
      level_code = level_code + 17'd2;
    end

    if (level_code[0]) begin
      level_abs = 16'((level_code + 17'd1) >> 1);
      level_val = -LEVEL_W'(level_abs);
    end else begin
      level_abs = 16'((level_code + 17'd2) >> 1);
      level_val = LEVEL_W'(level_abs);
    end

    suffix_len_next = (suffix_len_q == 3'd0) ? 3'd1 : suffix_len_q;
    if (suffix_len_next < 3'd6 && level_abs > (16'd3 << (suffix_len_next - 3'd1))) begin
      suffix_len_next = suffix_len_next + 3'd1;
    end
  end

  // ==========================================================================
  // total_zeros and run_before
  // ==========================================================================

  small_t        zeros_code;
  logic          zeros_err;
  small_t        run_code;
  logic   [ 2:0] run_sel;
  logic          run_err;
  logic   [ 3:0] zeros_after;
  logic          runs_end;
  logic   [10:0] bits_next;
  small_t        run_code_next;
  logic   [ 2:0] run_sel_next;
  logic   [ 3:0] zeros_after_next;
  logic          run_pair;
  logic          runs_end_pair;

  always_comb begin
    if (req_q.nc_chroma_dc) begin
      zeros_code = total_zeros_chroma_dc(total_q[1:0], bits[31:29]);
    end else begin
      zeros_code = total_zeros_4x4(total_q[3:0], bits[31:23]);
    end
    zeros_err        = !zeros_code.valid || (7'(total_q) + 7'(zeros_code.value) > req_q.max_coeff);

    run_sel          = (zeros_left_q > 4'd6) ? 3'd7 : zeros_left_q[2:0];
    run_code         = run_before(run_sel, bits[31:21]);
    run_err          = !run_code.valid || (run_code.value > zeros_left_q);

    // Once no zeros are left, every later run is zero and is not coded
    zeros_after      = zeros_left_q - run_code.value;
    runs_end         = (zeros_after == '0) || (level_index_q + 5'd2 == total_q);

    // A second run_before in the same cycle. A bad second code is left for
    // the next cycle, which reports it as the first.
    bits_next        = 11'((bits << run_code.len) >> 21);
    run_sel_next     = (zeros_after > 4'd6) ? 3'd7 : zeros_after[2:0];
    run_code_next    = run_before(run_sel_next, bits_next);
    zeros_after_next = zeros_after - run_code_next.value;
    run_pair         = !runs_end && run_code_next.valid && (run_code_next.value <= zeros_after);
    runs_end_pair    = (zeros_after_next == '0) || (level_index_q + 5'd3 == total_q);
  end

  // ==========================================================================
  // Scan position to buffer index
  // ==========================================================================

  logic [COEF_IDX_W-1:0] coef_idx;
  logic [           3:0] raster4;
  logic [           5:0] raster8;
  logic [           3:0] dc_block;

  always_comb begin
    raster4  = zigzag4(scan_pos_q[3:0]);
    raster8  = zigzag8({scan_pos_q[3:0], wr_interleave_q});
    dc_block = {raster4[3], raster4[1], raster4[2], raster4[0]};

    case (wr_cat_q)
      CAT_LUMA_DC:   coef_idx = COEF_IDX_W'({dc_block, 4'd0});
      CAT_CHROMA_DC: coef_idx = wr_base_q + COEF_IDX_W'({scan_pos_q[1:0], 4'd0});
      CAT_LUMA_8X8:  coef_idx = {wr_base_q[8:6], raster8};
      default:       coef_idx = wr_base_q + COEF_IDX_W'(raster4);
    endcase
  end

  // ==========================================================================
  // nC of a block whose neighbour is the block before it, clause 9.2.1
  // ==========================================================================

  function automatic logic [4:0] nc_of(input logic [1:0] prev, input logic [1:0] ok,
                                       input logic [4:0] tc_a, input logic [4:0] tc_b,
                                       input logic [4:0] earlier);
    logic [4:0] a;
    logic [4:0] b;
    a = prev[0] ? earlier : tc_a;
    b = prev[1] ? earlier : tc_b;
    unique case (ok)
      2'b11:   return 5'((6'(a) + 6'(b) + 6'd1) >> 1);
      2'b01:   return a;
      2'b10:   return b;
      default: return '0;
    endcase
  endfunction

  // total_q still holds the block before until the next coeff_token. A
  // block that ends on its coeff_token has no coefficients, and its total is
  // not yet in total_q when the waiting block starts.
  logic [4:0] earlier;

  assign earlier = (state_q == ST_TOKEN) ? 5'd0 : total_q;

  always_comb begin
    now_req  = res_req_i;
    next_req = next_req_q;
    if (res_req_prev_i != '0) begin
      now_req.nc = nc_of(res_req_prev_i, res_req_ok_i, res_req_tc_a_i, res_req_tc_b_i, total_q);
    end
    if (next_prev_q != '0) begin
      next_req.nc = nc_of(next_prev_q, next_ok_q, next_tc_a_q, next_tc_b_q, earlier);
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic       take;
  logic [5:0] take_count;
  logic       emit;
  logic       hand_off;
  logic       wr_free;
  logic       wr_free_next;
  logic       cut;
  logic       fin_cut;
  logic       ends;
  logic       chain;

  // A block that took bits past the end of a cut unit, or failed on a code
  // that starts after its last one bit, was decoded from zero bits. It is
  // answered as a truncation and its coefficients are dropped.
  assign cut = (state_q == ST_DONE) && (br_view_i.overrun || (err_q && br_view_i.at_end));
  assign fin_cut = fin_q && br_view_i.overrun;

  // A block is taken while another one is decoded, except in the last cycle
  // of a block that fails, because the syntax decoder then drops the rest
  assign res_req_ready_o = !next_valid_q && !abort_i && !((state_q == ST_DONE) && (err_q || cut))
                        && !fin_cut;

  // Last code of a block without an error
  always_comb begin
    ends = 1'b0;
    unique case (state_q)
      ST_TOKEN: ends = br_valid_i && !token_err && (token.total == '0);
      ST_ZEROS: begin
        ends = (7'(total_q) == req_q.max_coeff)
            || (br_valid_i && !zeros_err && (zeros_code.value == '0 || total_q == 5'd1));
      end
      ST_RUN:   ends = br_valid_i && !run_err && (run_pair ? runs_end_pair : runs_end);
      default:  ends = 1'b0;
    endcase
  end

  // A waiting block starts its coeff_token in the next cycle, and this
  // block answers and goes to the writer in that cycle from its registers.
  // The writer must then be free, unless the block has no coefficients.
  assign wr_free_next = !hand_off && (!wr_active_q || (emit && wr_index_q == wr_last_q));
  assign chain = ends && next_valid_q && !fin_cut && !abort_i
              && ((state_q == ST_TOKEN) || wr_free_next);

  always_comb begin
    take       = 1'b0;
    take_count = 6'd1;
    case (state_q)
      ST_TOKEN: begin
        if (br_valid_i && !token_err) begin
          take       = 1'b1;
          take_count = 6'(token.len) + 6'(token.ones);
        end
      end
      ST_LEVEL: begin
        if (br_valid_i && !level_err) begin
          take       = 1'b1;
          take_count = level_bits;
        end
      end
      ST_ZEROS: begin
        if (7'(total_q) != req_q.max_coeff && br_valid_i && !zeros_err) begin
          take       = 1'b1;
          take_count = 6'(zeros_code.len);
        end
      end
      ST_RUN: begin
        if (br_valid_i && !run_err) begin
          take       = 1'b1;
          take_count = run_pair ? 6'(run_code.len) + 6'(run_code_next.len) : 6'(run_code.len);
        end
      end
      default: ;
    endcase
  end

  // Bits past a cut unit end the block before and drop this one
  assign br_take_o = take && !abort_i && !fin_cut;
  assign br_count_o = take_count;

  // The parser answers once the writer can take the block, so that it moves
  // on to the next block while the writer still drains this one
  assign wr_free = !wr_active_q;
  assign hand_off   = (((state_q == ST_DONE) && wr_free && !err_q && !cut) || (fin_q && !fin_cut))
                   && (total_q != '0) && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      req_q         <= '0;
      total_q       <= '0;
      ones_q        <= '0;
      level_index_q <= '0;
      suffix_len_q  <= '0;
      levels_q      <= '0;
      zeros_left_q  <= '0;
      runs_q        <= '0;
      first_pos_q   <= '0;
      err_q         <= 1'b0;
      trunc_q       <= 1'b0;
    end else if (abort_i || fin_cut) begin
      state_q <= ST_IDLE;
      err_q   <= 1'b0;
      trunc_q <= 1'b0;
    end else if (chain) begin
      req_q   <= next_req;
      state_q <= ST_TOKEN;
      if (state_q == ST_TOKEN) begin
        total_q <= '0;
      end else if (state_q == ST_ZEROS) begin
        level_index_q <= '0;
        if (7'(total_q) == req_q.max_coeff) begin
          zeros_left_q <= '0;
          first_pos_q  <= req_q.start_idx + 7'(total_q) - 7'd1;
        end else begin
          zeros_left_q <= zeros_code.value;
          first_pos_q  <= req_q.start_idx + 7'(total_q) + 7'(zeros_code.value) - 7'd1;
        end
      end else if (run_pair) begin
        runs_q[level_index_q[3:0]]      <= run_code.value;
        runs_q[level_index_q[3:0]+4'd1] <= run_code_next.value;
      end else begin
        runs_q[level_index_q[3:0]] <= run_code.value;
      end
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (next_valid_q || res_req_valid_i) begin
            req_q   <= next_valid_q ? next_req : now_req;
            err_q   <= 1'b0;
            trunc_q <= 1'b0;
            state_q <= ST_TOKEN;
          end
        end

        // Runs are cleared here rather than at the start, because a block
        // that ended in the last cycle hands its runs to the writer now
        ST_TOKEN: begin
          if (br_valid_i) begin
            runs_q        <= '0;
            total_q       <= token.total;
            ones_q        <= token.ones;
            level_index_q <= 5'(token.ones);
            suffix_len_q  <= (token.total > 5'd10 && token.ones != 2'd3) ? 3'd1 : 3'd0;
            for (int i = 0; i < 3; i++) begin
              levels_q[i] <= sign_bits[2-i] ? -LEVEL_W'(1) : LEVEL_W'(1);
            end
            if (token_err) begin
              err_q   <= 1'b1;
              state_q <= ST_DONE;
            end else if (token.total == '0) begin
              state_q <= ST_DONE;
            end else if (token.total > 5'(token.ones)) begin
              state_q <= ST_LEVEL;
            end else begin
              state_q <= ST_ZEROS;
            end
          end
        end

        ST_LEVEL: begin
          if (br_valid_i) begin
            if (level_err) begin
              err_q   <= 1'b1;
              state_q <= ST_DONE;
            end else begin
              levels_q[level_index_q[3:0]] <= level_val;
              suffix_len_q                 <= suffix_len_next;
              level_index_q                <= level_index_q + 5'd1;
              if (level_index_q == total_q - 5'd1) begin
                state_q <= ST_ZEROS;
              end
            end
          end
        end

        ST_ZEROS: begin
          level_index_q <= '0;
          if (7'(total_q) == req_q.max_coeff) begin
            zeros_left_q <= '0;
            first_pos_q  <= req_q.start_idx + 7'(total_q) - 7'd1;
            state_q      <= ST_DONE;
          end else if (br_valid_i) begin
            if (zeros_err) begin
              err_q   <= 1'b1;
              state_q <= ST_DONE;
            end else begin
              zeros_left_q <= zeros_code.value;
              first_pos_q  <= req_q.start_idx + 7'(total_q) + 7'(zeros_code.value) - 7'd1;
              state_q      <= (zeros_code.value == '0 || total_q == 5'd1) ? ST_DONE : ST_RUN;
            end
          end
        end

        ST_RUN: begin
          if (br_valid_i) begin
            if (run_err) begin
              err_q   <= 1'b1;
              state_q <= ST_DONE;
            end else if (run_pair) begin
              runs_q[level_index_q[3:0]]      <= run_code.value;
              runs_q[level_index_q[3:0]+4'd1] <= run_code_next.value;
              zeros_left_q                    <= zeros_after_next;
              level_index_q                   <= level_index_q + 5'd2;
              if (runs_end_pair) begin
                state_q <= ST_DONE;
              end
            end else begin
              runs_q[level_index_q[3:0]] <= run_code.value;
              zeros_left_q               <= zeros_after;
              level_index_q              <= level_index_q + 5'd1;
              if (runs_end) begin
                state_q <= ST_DONE;
              end
            end
          end
        end

        // A block that waits starts at once unless this one failed
        ST_DONE: begin
          if (wr_free || err_q || cut || total_q == '0) begin
            if (next_valid_q && !err_q && !cut) begin
              req_q   <= next_req;
              err_q   <= 1'b0;
              trunc_q <= 1'b0;
              state_q <= ST_TOKEN;
            end else begin
              err_q   <= err_q || cut;
              trunc_q <= cut;
              state_q <= ST_IDLE;
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Waiting block
  // ==========================================================================

  logic next_in;
  logic next_out;
  logic done_exit;

  assign next_in   = res_req_valid_i && res_req_ready_o && (state_q != ST_IDLE);
  assign done_exit = (state_q == ST_DONE) && (wr_free || err_q || cut || total_q == '0);
  assign next_out  = ((state_q == ST_IDLE) || done_exit || chain) && next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_req_q   <= '0;
      next_prev_q  <= '0;
      next_ok_q    <= '0;
      next_tc_a_q  <= '0;
      next_tc_b_q  <= '0;
    end else if (abort_i) begin
      next_valid_q <= 1'b0;
    end else if (next_in) begin
      next_valid_q <= 1'b1;
      next_req_q   <= res_req_i;
      next_prev_q  <= res_req_prev_i;
      next_ok_q    <= res_req_ok_i;
      next_tc_a_q  <= res_req_tc_a_i;
      next_tc_b_q  <= res_req_tc_b_i;
    end else if (next_out) begin
      next_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Block that ended while the next one started
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_q            <= 1'b0;
      fin_cat_q        <= CAT_LUMA_4X4;
      fin_base_q       <= '0;
      fin_interleave_q <= '0;
    end else begin
      fin_q <= chain;
      if (chain) begin
        fin_cat_q        <= req_q.cat;
        fin_base_q       <= req_q.coef_base;
        fin_interleave_q <= req_q.interleave;
      end
    end
  end

  // ==========================================================================
  // Coefficient writer
  // ==========================================================================

  assign emit = wr_active_q && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q     <= 1'b0;
      wr_levels_q     <= '0;
      wr_runs_q       <= '0;
      wr_last_q       <= '0;
      wr_index_q      <= '0;
      scan_pos_q      <= '0;
      wr_cat_q        <= CAT_LUMA_4X4;
      wr_base_q       <= '0;
      wr_interleave_q <= '0;
    end else if (abort_i) begin
      wr_active_q <= 1'b0;
    end else if (hand_off) begin
      wr_active_q     <= 1'b1;
      wr_levels_q     <= levels_q;
      wr_runs_q       <= runs_q;
      wr_last_q       <= total_q - 5'd1;
      wr_index_q      <= '0;
      scan_pos_q      <= first_pos_q;
      wr_cat_q        <= fin_q ? fin_cat_q : req_q.cat;
      wr_base_q       <= fin_q ? fin_base_q : req_q.coef_base;
      wr_interleave_q <= fin_q ? fin_interleave_q : req_q.interleave;
    end else if (emit) begin
      wr_index_q <= wr_index_q + 5'd1;
      scan_pos_q <= scan_pos_q - 7'(wr_runs_q[wr_index_q[3:0]]) - 7'd1;
      if (wr_index_q == wr_last_q) begin
        wr_active_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Coefficient output register and response
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (abort_i) begin
      out_valid_q <= 1'b0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
      out_q.idx   <= coef_idx;
      out_q.level <= wr_levels_q[wr_index_q[3:0]];
    end else if (coef_wr_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign coef_wr_valid_o = out_valid_q;
  assign coef_wr_o = out_q;

  assign res_rsp_valid_o = (((state_q == ST_DONE) && (wr_free || err_q || cut || total_q == '0))
                         || fin_q) && !abort_i;
  assign res_rsp_o.total_coeff = total_q;
  assign res_rsp_o.err = err_q || cut || fin_cut;
  assign res_rsp_o.trunc = trunc_q || cut || fin_cut;

  assign busy_o = (state_q != ST_IDLE) || next_valid_q || fin_q || wr_active_q || out_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A stop withdraws a waiting write, because the buffer discards the macroblock
  `HV_ASSERT_HANDSHAKE_ABORT(a_coef_wr, coef_wr_valid_o, coef_wr_ready_i, coef_wr_o, abort_i)
  `HV_ASSERT(a_take_valid, !br_take_o || br_valid_i)
  `HV_ASSERT(a_take_count, !br_take_o || (br_count_o != '0 && br_count_o <= 6'd32))
  `HV_ASSERT(a_next_one, !(next_in && next_valid_q))
  `HV_ASSERT(a_next_in_order, !(next_out && next_in))
  `HV_COVER(c_next_chain, done_exit && next_valid_q && !err_q && !cut)
  `HV_COVER(c_code_chain, chain && (state_q != ST_TOKEN))
  `HV_ASSERT(a_fin_not_done, !fin_q || (state_q == ST_TOKEN))
  `HV_ASSERT(a_pos_range, !emit || scan_pos_q < 7'd16)
  `HV_ASSERT(a_hand_off_free, !hand_off || !wr_active_q)
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
