// ============================================================================
// hv_cabad_cache.sv : context-model cache, loaded by syntax-element group
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_cache
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Candidate reads and decode writes
  input  logic       [            11:0][CACHE_SLOT_W-1:0] rd_slot_i,
  output ctx_state_t [            11:0]                   rd_state_o,
  input  logic                                            wr_a_i,
  input  logic       [CACHE_SLOT_W-1:0]                   wr_a_slot_i,
  input  ctx_state_t                                      wr_a_state_i,
  input  logic                                            wr_b_i,
  input  logic       [CACHE_SLOT_W-1:0]                   wr_b_slot_i,
  input  ctx_state_t                                      wr_b_state_i,

  // Region control
  input  logic           load_i,
  input  logic     [1:0] load_region_i,
  input  blk_cat_e       load_cat_i,
  input  logic           flush_i,
  input  logic           invalidate_i,
  output logic           busy_o,
  output logic     [2:0] valid_o,
  output blk_cat_e       luma_cat_o,

  // Context store
  output logic       [     LANES-1:0]      st_re_o,
  output logic       [     LANES-1:0][6:0] st_raddr_o,
  input  ctx_state_t [     LANES-1:0]      st_rdata_i,
  output logic       [     LANES-1:0]      st_we_o,
  output logic       [     LANES-1:0][6:0] st_waddr_o,
  output ctx_state_t [     LANES-1:0]      st_wdata_o,
  output logic       [NUM_GROUPS-1:0]      group_set_o
);

  localparam logic [1:0] REGION_MB = 2'd0;
  localparam logic [1:0] REGION_LU = 2'd1;
  localparam logic [1:0] REGION_CH = 2'd2;

  // ==========================================================================
  // Load steps: up to 8 consecutive contexts into consecutive slots
  // ==========================================================================

  typedef struct packed {
    logic [CTXIDX_W-1:0]     ctx;
    logic [CACHE_SLOT_W-1:0] slot;
    logic [3:0]              count;
  } step_t;

  function automatic step_t region_step(input logic [1:0] region, input blk_cat_e cat,
                                        input logic [3:0] k);
    step_t       s;
    logic  [9:0] sig;
    logic  [9:0] last;
    logic  [9:0] lvl;
    logic  [3:0] sig_n;
    logic  [3:0] last_n;
    s = '0;
    unique case (cat)
      CAT_LUMA_DC: begin
        sig    = 10'd105;
        last   = 10'd166;
        lvl    = 10'd227;
        sig_n  = 4'd15;
        last_n = 4'd15;
      end
      CAT_LUMA_AC: begin
        sig    = 10'd120;
        last   = 10'd181;
        lvl    = 10'd237;
        sig_n  = 4'd14;
        last_n = 4'd14;
      end
      CAT_LUMA_8X8: begin
        sig    = 10'd402;
        last   = 10'd417;
        lvl    = 10'd426;
        sig_n  = 4'd15;
        last_n = 4'd9;
      end
      default: begin
        sig    = 10'd134;
        last   = 10'd195;
        lvl    = 10'd247;
        sig_n  = 4'd15;
        last_n = 4'd15;
      end
    endcase
    unique case (region)
      REGION_MB: begin
        if (k < 4'd11) begin
          s = '{ctx: {3'd0, k, 3'd0}, slot: {1'b0, k, 3'd0}, count: (k == 4'd10) ? 4'd5 : 4'd8};
        end else if (k == 4'd11) begin
          s = '{ctx: 10'd399, slot: CACHE_SLOT_W'(SLOT_T8X8), count: 4'd3};
        end
      end
      REGION_CH: begin
        unique case (k)
          4'd0:    s = '{ctx: 10'd97, slot: 8'd132, count: 4'd8};
          4'd1:    s = '{ctx: 10'd149, slot: 8'd140, count: 4'd8};
          4'd2:    s = '{ctx: 10'd157, slot: 8'd148, count: 4'd8};
          4'd3:    s = '{ctx: 10'd165, slot: 8'd156, count: 4'd1};
          4'd4:    s = '{ctx: 10'd210, slot: 8'd157, count: 4'd8};
          4'd5:    s = '{ctx: 10'd218, slot: 8'd165, count: 4'd8};
          4'd6:    s = '{ctx: 10'd226, slot: 8'd173, count: 4'd1};
          4'd7:    s = '{ctx: 10'd257, slot: 8'd174, count: 4'd8};
          4'd8:    s = '{ctx: 10'd265, slot: 8'd182, count: 4'd8};
          4'd9:    s = '{ctx: 10'd273, slot: 8'd190, count: 4'd3};
          default: s = '0;
        endcase
      end
      default: begin
        unique case (k)
          4'd0:
          s = '{
            ctx: 10'd85 + {6'd0, cat[1:0], 2'd0},
            slot: 8'd88,
            count: (cat == CAT_LUMA_8X8) ? 4'd0 : 4'd4
          };
          4'd1: s = '{ctx: sig, slot: 8'd92, count: 4'd8};
          4'd2: s = '{ctx: sig + 10'd8, slot: 8'd100, count: sig_n - 4'd8};
          4'd3: s = '{ctx: last, slot: 8'd107, count: 4'd8};
          4'd4: s = '{ctx: last + 10'd8, slot: 8'd115, count: last_n - 4'd8};
          4'd5: s = '{ctx: lvl, slot: 8'd122, count: 4'd8};
          4'd6: s = '{ctx: lvl + 10'd8, slot: 8'd130, count: 4'd2};
          default: s = '0;
        endcase
      end
    endcase
    return s;
  endfunction

  function automatic logic [3:0] region_steps(input logic [1:0] region);
    unique case (region)
      REGION_MB: return 4'd12;
      REGION_CH: return 4'd10;
      default:   return 4'd7;
    endcase
  endfunction

  // ==========================================================================
  // Slots
  // ==========================================================================

  ctx_state_t [CACHE_SLOTS-1:0] slots_q;
  logic       [CACHE_SLOTS-1:0] dirty_q;
  logic       [            2:0] valid_q;
  blk_cat_e                     cat_q;

  for (genvar r = 0; r < 12; r++) begin : g_read
    assign rd_state_o[r] = (rd_slot_i[r] < CACHE_SLOT_W'(CACHE_SLOTS)) ? slots_q[rd_slot_i[r]] : '0;
  end

  // ==========================================================================
  // Sequencer for loads and write-back
  // ==========================================================================

  typedef enum logic [1:0] {
    CS_IDLE  = 2'd0,
    CS_LOAD  = 2'd1,
    CS_FLUSH = 2'd2
  } cache_state_e;

  cache_state_e       state_q;
  logic         [1:0] region_q;
  blk_cat_e           new_cat_q;
  logic         [3:0] step_q;
  logic               evict_q;
  logic               capture_q;
  step_t              capture_step_q;
  step_t              load_step;
  step_t              back_step;
  logic               back_en;
  logic               step_last;

  assign busy_o     = (state_q != CS_IDLE) || capture_q;
  assign valid_o    = valid_q;
  assign luma_cat_o = cat_q;

  assign load_step  = region_step(region_q, new_cat_q, step_q);
  assign back_step  = (state_q == CS_FLUSH) ? load_step : region_step(REGION_LU, cat_q, step_q);
  assign back_en    = (state_q == CS_FLUSH) || ((state_q == CS_LOAD) && evict_q);
  assign step_last  = (step_q == region_steps(region_q) - 4'd1);

  // Bank ports of the current step. An eviction writes back the old luma
  // category in the same cycles as the new one loads. The two categories
  // share no context, so a bank never reads and writes one word together.
  always_comb begin
    st_re_o     = '0;
    st_raddr_o  = '0;
    st_we_o     = '0;
    st_waddr_o  = '0;
    st_wdata_o  = '0;
    group_set_o = '0;
    for (int j = 0; j < LANES; j++) begin
      logic [             2:0] lane;
      logic [             6:0] word;
      logic [CACHE_SLOT_W-1:0] slot;

      lane          = 3'(j) - load_step.ctx[2:0];
      word          = 7'((load_step.ctx + CTXIDX_W'(lane)) >> 3);
      st_raddr_o[j] = word;
      st_re_o[j]    = (state_q == CS_LOAD) && ({1'b0, lane} < load_step.count);

      lane          = 3'(j) - back_step.ctx[2:0];
      word          = 7'((back_step.ctx + CTXIDX_W'(lane)) >> 3);
      slot          = back_step.slot + CACHE_SLOT_W'(lane);
      st_waddr_o[j] = word;
      st_wdata_o[j] = slots_q[slot];
      st_we_o[j]    = back_en && ({1'b0, lane} < back_step.count) && dirty_q[slot];
      if (st_we_o[j]) begin
        group_set_o[word[6:2]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CS_IDLE;
      region_q       <= REGION_MB;
      new_cat_q      <= CAT_LUMA_DC;
      step_q         <= '0;
      evict_q        <= 1'b0;
      capture_q      <= 1'b0;
      capture_step_q <= '0;
      valid_q        <= '0;
      cat_q          <= CAT_LUMA_DC;
    end else begin
      capture_q      <= (state_q == CS_LOAD);
      capture_step_q <= load_step;

      unique case (state_q)
        CS_IDLE: begin
          step_q <= '0;
          if (invalidate_i) begin
            valid_q <= '0;
          end else if (load_i) begin
            state_q   <= CS_LOAD;
            region_q  <= load_region_i;
            new_cat_q <= load_cat_i;
            evict_q   <= (load_region_i == REGION_LU) && valid_q[REGION_LU];
          end else if (flush_i) begin
            state_q  <= CS_FLUSH;
            region_q <= REGION_MB;
          end
        end

        CS_LOAD: begin
          step_q <= step_q + 4'd1;
          if (step_last) begin
            state_q           <= CS_IDLE;
            valid_q[region_q] <= 1'b1;
            if (region_q == REGION_LU) begin
              cat_q <= new_cat_q;
            end
          end
        end

        default: begin
          step_q <= step_q + 4'd1;
          if (step_last || !valid_q[region_q]) begin
            step_q <= '0;
            if (region_q == REGION_MB) begin
              region_q  <= REGION_LU;
              new_cat_q <= cat_q;
            end else if (region_q == REGION_LU) begin
              region_q <= REGION_CH;
            end else begin
              state_q <= CS_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Slot contents and dirty bits
  logic [LANES-1:0][2:0] capture_lane;

  for (genvar j = 0; j < LANES; j++) begin : g_capture
    assign capture_lane[j] = 3'(j) - capture_step_q.ctx[2:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
      dirty_q <= '0;
    end else begin
      if (back_en) begin
        for (int j = 0; j < LANES; j++) begin
          if ({1'b0, 3'(j)} < back_step.count) begin
            dirty_q[back_step.slot+CACHE_SLOT_W'(j)] <= 1'b0;
          end
        end
      end
      if (capture_q) begin
        for (int j = 0; j < LANES; j++) begin
          if ({1'b0, capture_lane[j]} < capture_step_q.count) begin
            slots_q[capture_step_q.slot+CACHE_SLOT_W'(capture_lane[j])] <= st_rdata_i[j];
            dirty_q[capture_step_q.slot+CACHE_SLOT_W'(capture_lane[j])] <= 1'b0;
          end
        end
      end
      if (invalidate_i) begin
        dirty_q <= '0;
      end
      if (wr_a_i) begin
        slots_q[wr_a_slot_i] <= wr_a_state_i;
        dirty_q[wr_a_slot_i] <= 1'b1;
      end
      if (wr_b_i) begin
        slots_q[wr_b_slot_i] <= wr_b_state_i;
        dirty_q[wr_b_slot_i] <= 1'b1;
      end
    end
  end

  `HV_ASSERT(a_write_idle, !(wr_a_i || wr_b_i) || (state_q == CS_IDLE && !capture_q))
  `HV_ASSERT(a_write_slot, !wr_a_i || (int'(wr_a_slot_i) < CACHE_SLOTS))
  `HV_ASSERT(a_command_idle, !(load_i || flush_i) || (state_q == CS_IDLE && !capture_q))

endmodule
