// ============================================================================
// hv_mbsyn_pcm.sv : I_PCM samples into the coefficient buffer
// ============================================================================

`include "hv_assert.svh"

module hv_mbsyn_pcm
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic stop_i,

  // Macroblock control
  input  logic cabac_i,
  input  logic start_i,
  output logic done_o,
  output logic fail_o,
  output logic fill_o,
  output logic busy_o,

  // Elements
  input  logic      [2:0] bit_ofs_i,
  output elem_req_t       req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  elem_rsp_t       rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Sample writes
  output logic     pcm_wr_valid_o,
  input  logic     pcm_wr_ready_i,
  output coef_wr_t pcm_wr_o
);

  typedef enum logic [2:0] {
    PM_IDLE,
    PM_ALIGN,
    PM_BYTES,
    PM_INIT,
    PM_DONE
  } pcm_state_e;

  pcm_state_e                  state_q;
  logic       [           8:0] idx_q;
  logic                        valid_q;
  coef_wr_t                    wr_q;
  logic       [COEF_IDX_W-1:0] pos;

  // ==========================================================================
  // Element requests
  // ==========================================================================

  always_comb begin
    req_o             = '0;
    req_o.from_reader = 1'b1;
    req_o.code        = CV_BITS;
    req_o.nbits       = 6'd8;
    req_o.te_max      = 6'd1;
    req_o.kind        = SE_ENGINE_INIT;
    unique case (state_q)
      PM_ALIGN: begin
        req_o.need  = (bit_ofs_i != 3'd0);
        req_o.nbits = 6'(4'd8 - {1'b0, bit_ofs_i});
      end
      PM_BYTES: begin
        req_o.need = pcm_wr_ready_i || !valid_q;
      end
      PM_INIT: begin
        req_o.need        = 1'b1;
        req_o.from_reader = 1'b0;
      end
      default: ;
    endcase
  end

  assign done_o = (state_q == PM_DONE);
  assign fail_o = rsp_i.done && rsp_i.err && (state_q == PM_ALIGN || state_q == PM_BYTES);
  assign fill_o = (state_q == PM_BYTES) && rsp_i.done && !rsp_i.err && (idx_q == 9'd383);
  assign busy_o = valid_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PM_IDLE;
      idx_q   <= '0;
    end else if (stop_i) begin
      state_q <= PM_IDLE;
    end else begin
      unique case (state_q)
        PM_IDLE: begin
          idx_q <= '0;
          if (start_i) begin
            state_q <= PM_ALIGN;
          end
        end

        PM_ALIGN: begin
          if (fail_o) begin
            state_q <= PM_IDLE;
          end else if (!req_o.need || rsp_i.done) begin
            state_q <= PM_BYTES;
          end
        end

        PM_BYTES: begin
          if (fail_o) begin
            state_q <= PM_IDLE;
          end else if (rsp_i.done) begin
            idx_q <= idx_q + 1'b1;
            if (idx_q == 9'd383) begin
              state_q <= cabac_i ? PM_INIT : PM_DONE;
            end
          end
        end

        PM_INIT: begin
          if (rsp_i.done) begin
            state_q <= PM_DONE;
          end
        end

        default: state_q <= PM_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Sample positions
  // ==========================================================================

  // Luma sample (y, x) of the raster scan goes to block b at 4*(y%4) + x%4
  always_comb begin
    logic [3:0] y;
    logic [3:0] x;
    logic [2:0] cy;
    logic [2:0] cx;
    y  = idx_q[7:4];
    x  = idx_q[3:0];
    cy = idx_q[5:3];
    cx = idx_q[2:0];
    if (idx_q < 9'd256) begin
      pos = COEF_IDX_W'({blk_idx(x[3:2], y[3:2]), y[1:0], x[1:0]});
    end else if (idx_q < 9'd320) begin
      pos = COEF_IDX_W'(COEF_CB_BASE) + COEF_IDX_W'({cy[2], cx[2], cy[1:0], cx[1:0]});
    end else begin
      pos = COEF_IDX_W'(COEF_CR_BASE) + COEF_IDX_W'({cy[2], cx[2], cy[1:0], cx[1:0]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      wr_q    <= '0;
    end else if (stop_i) begin
      valid_q <= 1'b0;
    end else if (state_q == PM_BYTES && rsp_i.done) begin
      valid_q    <= 1'b1;
      wr_q.idx   <= pos;
      wr_q.level <= LEVEL_W'(rsp_i.value[7:0]);
    end else if (pcm_wr_ready_i) begin
      valid_q <= 1'b0;
    end
  end

  assign pcm_wr_valid_o = valid_q;
  assign pcm_wr_o       = wr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A stop withdraws the waiting sample, in any cycle
  `HV_ASSERT_HANDSHAKE_ABORT(a_pcm_wr, pcm_wr_valid_o, pcm_wr_ready_i, pcm_wr_o, stop_i)
  `HV_ASSERT(a_pcm_start_idle, !start_i || state_q == PM_IDLE)
  `HV_ASSERT_KNOWN(a_pcm_state_known, state_q)

endmodule
