// ============================================================================
// hv_iqit.sv : inverse quantization and inverse transforms
// ============================================================================

`include "hv_assert.svh"

module hv_iqit
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Macroblock job for the head coefficient slot
  input  logic    job_valid_i,
  output logic    job_ready_o,
  input  iq_job_t job_i,
  output logic    done_o,

  // Drops the cached scaling lists
  input logic sp_flush_i,

  // Slice parameter table
  output logic          sp_rd_valid_o,
  input  logic          sp_rd_ready_i,
  output sp_rd_t        sp_rd_o,
  input  logic          sp_rdata_valid_i,
  input  logic   [31:0] sp_rdata_i,

  // Coefficient buffer
  input  logic                                          coef_rd_avail_i,
  output logic                                          coef_rd_en_o,
  output logic        [COEF_RD_ADDR_W-1:0]              coef_rd_addr_o,
  input  logic signed [ COEF_RD_LANES-1:0][LEVEL_W-1:0] coef_rd_data_i,
  output logic                                          coef_release_o,

  // Residual columns and the store bank of their macroblock
  output logic     [1:0] res_valid_o,
  output res_col_t [1:0] res_o,
  output logic           res_bank_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int unsigned LIST_WORDS = 56;
  localparam int unsigned LIST_W = 6;
  localparam int unsigned STEPS = 48;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned PROD_W = LEVEL_W + LS_W + 1;
  localparam int unsigned ROW_W = 8 * DEQ_W;
  localparam int unsigned BANK_ROWS = 2 * STEPS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned LAG_W = 6;
  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned DQ_CNT_W = 3;

  // The transform pass of a macroblock starts this many cycles after its
  // first coefficient read: its rows are written 4 cycles after their read,
  // the chroma DC values are scaled by cycle 52 and read from cycle 53 of
  // the transform pass, and the luma DC values of Intra 16x16 are scaled by
  // cycle 24, their rows being read first
  localparam int unsigned LAG_PCM = 4;
  localparam int unsigned LAG_CHROMA = 21;
  localparam int unsigned LAG_I16 = 24;

  // Residuals leave 14 cycles after their transform read, done one later
  localparam int unsigned TX4_DELAY = 8;
  localparam int unsigned DONE_LAG = 15;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_RUN,
    ST_RELEASE
  } state_e;

  typedef enum logic {
    IT_AC4,
    IT_AC8
  } item_kind_e;

  typedef struct packed {
    item_kind_e       kind;
    logic [BLK_W-1:0] blk;
    logic [2:0]       row;
    logic [1:0]       plane;
    logic             dc_sub;
    logic             dc_capture;
    logic             dc_last;
    logic             bypass;
  } item_t;

  typedef struct packed {
    logic luma8;
    logic i16;
    logic pcm;
  } mb_mode_t;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [5:0] shift_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Job and list load
  state_e                                               state_q;
  logic        [   SP_TAG_W-1:0]                        job_tag_q;
  logic                                                 intra_q;
  mb_mode_t                                             mode_q;
  logic        [            2:0][        3:0]           qdiv_q;
  logic        [            2:0][        2:0]           qmod_q;
  logic                                                 lists_valid_q;
  logic        [   SP_TAG_W-1:0]                        lists_tag_q;
  logic        [ LIST_WORDS-1:0][       31:0]           lists_q;
  logic        [     LIST_W-1:0]                        load_issue_q;
  logic        [     LIST_W-1:0]                        load_recv_q;
  logic                                                 load_flushed_q;
  logic                                                 job_take;
  logic                                                 lists_hit;

  // Coefficient pass
  logic        [     STEP_W-1:0]                        step_q;
  logic        [     STEP_W-1:0]                        issue_addr;
  logic                                                 a_bank_q;
  item_t                                                issue_item;
  logic                                                 issue_ok;
  logic                                                 issue_last;
  logic        [            7:0][        7:0]           issue_weight;
  logic        [            7:0][        5:0]           issue_norm;
  shift_t                                               issue_shift;
  logic                                                 s1_valid_q;
  item_t                                                s1_item_q;
  logic                                                 s1_bank_q;
  logic        [     STEP_W-1:0]                        s1_addr_q;
  shift_t                                               s1_shift_q;
  logic        [            7:0][        7:0]           s1_weight_q;
  logic        [            7:0][        5:0]           s1_norm_q;
  logic                                                 s2_valid_q;
  logic                                                 s2_bank_q;
  logic                                                 s2_bypass_q;
  logic        [     STEP_W-1:0]                        s2_addr_q;
  shift_t                                               s2_shift_q;
  logic signed [            7:0][LEVEL_W-1:0]           s2_level_q;
  logic        [            7:0][   LS_W-1:0]           s2_ls_q;
  logic                                                 s3_valid_q;
  logic                                                 s3_bank_q;
  logic                                                 s3_bypass_q;
  logic        [     STEP_W-1:0]                        s3_addr_q;
  shift_t                                               s3_shift_q;
  prod_t       [            7:0]                        s3_prod_q;
  deq_t        [            7:0]                        s3_deq;

  // Banks between the two passes
  logic        [            1:0]                        bank_busy_q;
  logic        [            1:0][  LAG_W-1:0]           bank_age_q;
  logic        [            1:0][  LAG_W-1:0]           bank_lag_q;
  logic        [      LAG_W-1:0]                        lag;
  mb_mode_t    [            1:0]                        bank_mode_q;
  logic        [            1:0][        2:0][     3:0] bank_qdiv_q;
  logic        [            1:0][        2:0][LS_W-1:0] bank_dc_ls_q;
  logic        [            2:0][   LS_W-1:0]           dc_ls;
  logic                                                 ram_we;
  logic        [BANK_ADDR_W-1:0]                        ram_waddr;
  logic        [      ROW_W-1:0]                        ram_wdata;
  logic                                                 ram_re;
  logic        [BANK_ADDR_W-1:0]                        ram_raddr;
  logic        [      ROW_W-1:0]                        ram_rdata;

  // Transform pass
  logic                                                 b_active_q;
  logic                                                 b_bank_q;
  logic        [     STEP_W-1:0]                        b_step_q;
  logic                                                 b_start;
  logic                                                 b_last_step;
  logic                                                 b_next;
  item_t                                                b_item;
  logic                                                 b1_valid_q;
  item_t                                                b1_item_q;
  logic                                                 b1_bank_q;
  logic                                                 b2_valid_q;
  item_t                                                b2_item_q;
  deq_t        [            7:0]                        b2_deq_q;
  logic        [   DONE_LAG-1:0]                        b_last_q;
  logic                                                 res_bank_q;

  // DC transforms
  deq_t        [           15:0]                        dc_luma;
  logic                                                 dc_luma_ok;
  logic                                                 dc_luma_bank;
  deq_t        [            1:0][        3:0]           dc_chroma;
  logic                                                 dc_chroma_ok;
  logic                                                 dc_chroma_bank;

  // Completion order
  logic        [   DQ_DEPTH-1:0]                        dq_noop_q;
  logic        [   DQ_CNT_W-1:0]                        dq_count_q;
  logic                                                 dq_push;
  logic                                                 dq_push_noop;
  logic                                                 dq_pop;

  // Transforms
  logic                                                 tx4_idle;
  logic                                                 tx8_idle;
  logic        [            1:0]                        tx4_res_valid;
  logic        [            1:0]                        tx8_res_valid;
  res_col_t    [            1:0]                        tx4_res;
  res_col_t    [            1:0]                        tx8_res;

  // ==========================================================================
  // Scaling list lookups
  // ==========================================================================

  // Lists are cached in word order: six 4x4 lists of four words, then two
  // 8x8 lists of sixteen words, raster position p in byte p % 4.
  function automatic logic [7:0] weight4(input logic [2:0] list, input logic [3:0] pos);
    logic [LIST_W-1:0] word;
    word = LIST_W'(4 * list) + LIST_W'(pos[3:2]);
    return lists_q[word][8*pos[1:0]+:8];
  endfunction

  function automatic logic [7:0] weight8(input logic list, input logic [5:0] pos);
    logic [LIST_W-1:0] word;
    word = LIST_W'(24) + LIST_W'(16 * list) + LIST_W'(pos[5:2]);
    return lists_q[word][8*pos[1:0]+:8];
  endfunction

  function automatic logic [2:0] list4_of(input logic [1:0] plane, input logic intra);
    return 3'(plane) + (intra ? 3'd0 : 3'd3);
  endfunction

  // ==========================================================================
  // Coefficient rows
  // ==========================================================================

  // Both passes walk the slot in address order: the luma blocks, then Cb and
  // Cr. Lane 0 of the first row of a DC-coded block holds its DC level.
  function automatic item_t item_of(input logic [STEP_W-1:0] addr, input mb_mode_t mode);
    item_t item;
    item        = '0;
    item.bypass = mode.pcm;
    if (addr < STEP_W'(32)) begin
      if (mode.luma8) begin
        item.kind = IT_AC8;
        item.blk  = BLK_W'(addr[4:3]);
        item.row  = addr[2:0];
      end else begin
        item.kind       = IT_AC4;
        item.blk        = BLK_W'(addr[4:1]);
        item.row        = {2'b00, addr[0]};
        item.dc_sub     = mode.i16;
        item.dc_capture = mode.i16 && !addr[0];
        item.dc_last    = mode.i16 && (addr == STEP_W'(30));
      end
    end else begin
      item.kind       = IT_AC4;
      item.plane      = addr[3] ? 2'd2 : 2'd1;
      item.blk        = BLK_W'(16 + addr[3:1]);
      item.row        = {2'b00, addr[0]};
      item.dc_sub     = !mode.pcm;
      item.dc_capture = !mode.pcm && !addr[0];
      item.dc_last    = !mode.pcm && (addr == STEP_W'(46));
    end
    return item;
  endfunction

  // ==========================================================================
  // Job control and list load
  // ==========================================================================

  // Intra 16x16 reads the luma rows that hold DC levels first
  always_comb begin
    issue_addr = step_q;
    if (mode_q.i16 && step_q < STEP_W'(32)) begin
      issue_addr = {1'b0, step_q[3:0], step_q[4]};
    end
  end

  assign issue_item = item_of(issue_addr, mode_q);
  assign issue_ok   = (state_q == ST_RUN) && coef_rd_avail_i
                   && ((step_q != '0) || !bank_busy_q[a_bank_q]);
  assign issue_last = issue_ok && (step_q == STEP_W'(STEPS - 1));

  // A job is taken while the last row of the previous one is read, so the
  // next slot is read in the following cycle
  assign job_ready_o = ((state_q == ST_IDLE) || issue_last)
                    && (dq_count_q <= DQ_CNT_W'(DQ_DEPTH - 2));
  assign job_take = job_valid_i && job_ready_o;
  assign lists_hit = lists_valid_q && (lists_tag_q == job_i.sp_tag) && !sp_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      job_tag_q      <= '0;
      intra_q        <= 1'b0;
      mode_q         <= '0;
      qdiv_q         <= '0;
      qmod_q         <= '0;
      step_q         <= '0;
      a_bank_q       <= 1'b0;
      load_issue_q   <= '0;
      load_recv_q    <= '0;
      lists_valid_q  <= 1'b0;
      lists_tag_q    <= '0;
      load_flushed_q <= 1'b0;
    end else begin
      if (issue_ok) begin
        step_q <= step_q + 1'b1;
      end
      if (issue_last) begin
        step_q   <= '0;
        a_bank_q <= !a_bank_q;
        state_q  <= ST_IDLE;
      end
      unique case (state_q)
        ST_LOAD: begin
          if (sp_flush_i) begin
            load_flushed_q <= 1'b1;
          end
          if (sp_rd_valid_o && sp_rd_ready_i) begin
            load_issue_q <= load_issue_q + 1'b1;
          end
          if (sp_rdata_valid_i) begin
            load_recv_q <= load_recv_q + 1'b1;
            if (load_recv_q == LIST_W'(LIST_WORDS - 1)) begin
              lists_valid_q <= !load_flushed_q && !sp_flush_i;
              lists_tag_q   <= job_tag_q;
              state_q       <= ST_RUN;
            end
          end
        end
        ST_RELEASE: begin
          if (coef_rd_avail_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
        end
      endcase
      if (sp_flush_i && state_q != ST_LOAD) begin
        lists_valid_q <= 1'b0;
      end
      if (job_take) begin
        job_tag_q    <= job_i.sp_tag;
        intra_q      <= is_intra(job_i.mbc);
        mode_q.i16   <= (job_i.mbc == MBC_I16X16);
        mode_q.pcm   <= (job_i.mbc == MBC_IPCM);
        mode_q.luma8 <= job_i.t8x8 && (job_i.mbc != MBC_I16X16) && (job_i.mbc != MBC_IPCM);
        qdiv_q[0]    <= qp_div6(job_i.qp_y);
        qdiv_q[1]    <= qp_div6(job_i.qp_cb);
        qdiv_q[2]    <= qp_div6(job_i.qp_cr);
        qmod_q[0]    <= qp_mod6(job_i.qp_y);
        qmod_q[1]    <= qp_mod6(job_i.qp_cb);
        qmod_q[2]    <= qp_mod6(job_i.qp_cr);
        step_q       <= '0;
        if (job_i.noop) begin
          state_q <= ST_RELEASE;
        end else if (lists_hit) begin
          state_q <= ST_RUN;
        end else begin
          lists_valid_q  <= 1'b0;
          load_issue_q   <= '0;
          load_recv_q    <= '0;
          load_flushed_q <= 1'b0;
          state_q        <= ST_LOAD;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sp_rdata_valid_i && state_q == ST_LOAD) begin
      lists_q[load_recv_q] <= sp_rdata_i;
    end
  end

  assign sp_rd_valid_o  = (state_q == ST_LOAD) && (load_issue_q != LIST_W'(LIST_WORDS));
  assign sp_rd_o.entry  = job_tag_q;
  assign sp_rd_o.word   = SPW_SCALE4 + SP_WORD_W'(load_issue_q);

  // The slot is released with its last read, whose data is already taken
  assign coef_rd_en_o   = issue_ok;
  assign coef_rd_addr_o = COEF_RD_ADDR_W'(issue_addr);
  assign coef_release_o = issue_last || ((state_q == ST_RELEASE) && coef_rd_avail_i);

  // ==========================================================================
  // Coefficient pass: weights, levels, products, dequantized rows
  // ==========================================================================

  // Weight and normalization of each lane of the issued row
  always_comb begin
    logic [3:0] qdiv;
    for (int lane = 0; lane < 8; lane++) begin
      logic [3:0] pos4;
      logic [5:0] pos8;
      logic [1:0] plane;
      plane              = issue_item.plane;
      pos4               = 4'(8 * issue_item.row[0] + lane);
      pos8               = 6'(8 * issue_item.row + lane);
      issue_weight[lane] = weight4(list4_of(plane, intra_q), pos4);
      issue_norm[lane]   = norm4(qmod_q[plane], pos4[2], pos4[0]);
      if (issue_item.kind == IT_AC8) begin
        issue_weight[lane] = weight8(!intra_q, pos8);
        issue_norm[lane]   = norm8(qmod_q[0], pos8[4:3], pos8[1:0]);
      end
      if (issue_item.bypass) begin
        issue_weight[lane] = 8'd1;
        issue_norm[lane]   = 6'd1;
      end
    end
    qdiv        = qdiv_q[issue_item.plane];
    issue_shift = shift_t'($signed({2'b00, qdiv})) - ((issue_item.kind == IT_AC8) ? 6'sd6 : 6'sd4);
    if (issue_item.bypass) begin
      issue_shift = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_ok;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_ok) begin
      s1_item_q   <= issue_item;
      s1_bank_q   <= a_bank_q;
      s1_addr_q   <= issue_addr;
      s1_shift_q  <= issue_shift;
      s1_weight_q <= issue_weight;
      s1_norm_q   <= issue_norm;
    end
    if (s1_valid_q) begin
      s2_bank_q   <= s1_bank_q;
      s2_bypass_q <= s1_item_q.bypass;
      s2_addr_q   <= s1_addr_q;
      s2_shift_q  <= s1_shift_q;
      s2_level_q  <= coef_rd_data_i;
      for (int lane = 0; lane < 8; lane++) begin
        s2_ls_q[lane] <= LS_W'(s1_weight_q[lane]) * LS_W'(s1_norm_q[lane]);
      end
    end
    if (s2_valid_q) begin
      s3_bank_q   <= s2_bank_q;
      s3_bypass_q <= s2_bypass_q;
      s3_addr_q   <= s2_addr_q;
      s3_shift_q  <= s2_shift_q;
      for (int lane = 0; lane < 8; lane++) begin
        s3_prod_q[lane] <= PROD_W'($signed(s2_level_q[lane])) * $signed({1'b0, s2_ls_q[lane]});
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      if (s3_bypass_q || s3_shift_q >= 0) begin
        s3_deq[lane] = DEQ_W'(s3_prod_q[lane] <<< s3_shift_q);
      end else begin
        s3_deq[lane] = DEQ_W'((s3_prod_q[lane] + (prod_t'(1) <<< (-s3_shift_q - 1))) >>> (-s3_shift_q));
      end
    end
  end

  assign ram_we    = s3_valid_q;
  assign ram_waddr = s3_bank_q ? BANK_ADDR_W'(STEPS + s3_addr_q) : BANK_ADDR_W'(s3_addr_q);
  assign ram_wdata = s3_deq;

  hv_ram_1r1w #(
    .WIDTH(ROW_W),
    .DEPTH(BANK_ROWS)
  ) u_rows (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================

  // DC level scales are taken with the first read, because the lists may be
  // reloaded for the next job before the DC transforms run
  assign lag = mode_q.pcm ? LAG_W'(LAG_PCM) : (mode_q.i16 ? LAG_W'(LAG_I16) : LAG_W'(LAG_CHROMA));

  always_comb begin
    dc_ls[0] = LS_W'(weight4(3'd0, 4'd0)) * LS_W'(norm4(qmod_q[0], 1'b0, 1'b0));
    dc_ls[1] = LS_W'(weight4(list4_of(2'd1, intra_q), 4'd0)) * LS_W'(norm4(qmod_q[1], 1'b0, 1'b0));
    dc_ls[2] = LS_W'(weight4(list4_of(2'd2, intra_q), 4'd0)) * LS_W'(norm4(qmod_q[2], 1'b0, 1'b0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q <= '0;
      bank_age_q  <= '0;
      bank_lag_q  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_busy_q[b] && bank_age_q[b] != bank_lag_q[b]) begin
          bank_age_q[b] <= bank_age_q[b] + 1'b1;
        end
      end
      if (b_last_step) begin
        bank_busy_q[b_bank_q] <= 1'b0;
      end
      if (issue_ok && step_q == '0) begin
        bank_busy_q[a_bank_q] <= 1'b1;
        bank_age_q[a_bank_q]  <= LAG_W'(1);
        bank_lag_q[a_bank_q]  <= lag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_ok && step_q == '0) begin
      bank_mode_q[a_bank_q]  <= mode_q;
      bank_qdiv_q[a_bank_q]  <= qdiv_q;
      bank_dc_ls_q[a_bank_q] <= dc_ls;
    end
  end

  // ==========================================================================
  // DC transforms
  // ==========================================================================

  hv_iqit_dc u_dc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cap_valid_i  (s1_valid_q && s1_item_q.dc_capture),
    .cap_plane_i  (s1_item_q.plane),
    .cap_blk_i    (s1_item_q.blk[3:0]),
    .cap_last_i   (s1_item_q.dc_last),
    .cap_bank_i   (s1_bank_q),
    .cap_level_i  (coef_rd_data_i[0]),
    .ls_i         (bank_dc_ls_q),
    .qdiv_i       (bank_qdiv_q),
    .luma_o       (dc_luma),
    .luma_ok_o    (dc_luma_ok),
    .luma_bank_o  (dc_luma_bank),
    .chroma_o     (dc_chroma),
    .chroma_ok_o  (dc_chroma_ok),
    .chroma_bank_o(dc_chroma_bank)
  );

  // ==========================================================================
  // Transform pass: rows back from the bank, DC substitution
  // ==========================================================================

  // The next pass starts in the cycle after the last read of the one before,
  // so the passes keep the 48-cycle interval of the reads and the DC values of
  // a macroblock are not replaced before its own pass has read them
  assign b_last_step = b_active_q && (b_step_q == STEP_W'(STEPS - 1));
  assign b_next = b_active_q ? !b_bank_q : b_bank_q;
  assign b_start     = (!b_active_q || b_last_step) && bank_busy_q[b_next] &&
                       (bank_age_q[b_next] == bank_lag_q[b_next]);
  assign ram_re = b_active_q;
  assign ram_raddr = b_bank_q ? BANK_ADDR_W'(STEPS + b_step_q) : BANK_ADDR_W'(b_step_q);
  assign b_item = item_of(b_step_q, bank_mode_q[b_bank_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_active_q <= 1'b0;
      b_bank_q   <= 1'b0;
      b_step_q   <= '0;
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      b_last_q   <= '0;
    end else begin
      if (b_start) begin
        b_active_q <= 1'b1;
        b_step_q   <= '0;
        b_bank_q   <= b_next;
      end else if (b_active_q) begin
        b_step_q <= b_step_q + 1'b1;
        if (b_last_step) begin
          b_active_q <= 1'b0;
          b_bank_q   <= !b_bank_q;
        end
      end
      b1_valid_q  <= b_active_q;
      b2_valid_q  <= b1_valid_q;
      b_last_q[0] <= b_last_step;
      for (int s = 1; s < int'(DONE_LAG); s++) begin
        b_last_q[s] <= b_last_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_active_q) begin
      b1_item_q <= b_item;
      b1_bank_q <= b_bank_q;
    end
    if (b1_valid_q) begin
      b2_item_q <= b1_item_q;
      b2_deq_q  <= ram_rdata;
      if (b1_item_q.dc_sub && b1_item_q.row[0] == 1'b0) begin
        if (b1_item_q.plane == 2'd0) begin
          b2_deq_q[0] <= dc_luma[b1_item_q.blk[3:0]];
        end else begin
          b2_deq_q[0] <= dc_chroma[b1_item_q.plane==2'd2][b1_item_q.blk[1:0]];
        end
      end
    end
  end

  // ==========================================================================
  // Inverse transforms
  // ==========================================================================

  hv_iqit_tx4 #(
    .OUT_DELAY(TX4_DELAY)
  ) u_tx4 (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (b2_valid_q && b2_item_q.kind == IT_AC4),
    .in_half_i  (b2_item_q.row[0]),
    .in_blk_i   (b2_item_q.blk),
    .in_bypass_i(b2_item_q.bypass),
    .in_data_i  (b2_deq_q),
    .idle_o     (tx4_idle),
    .res_valid_o(tx4_res_valid),
    .res_o      (tx4_res)
  );

  hv_iqit_tx8 u_tx8 (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (b2_valid_q && b2_item_q.kind == IT_AC8),
    .in_blk8_i  (b2_item_q.blk[1:0]),
    .in_row_i   (b2_item_q.row),
    .in_data_i  (b2_deq_q),
    .idle_o     (tx8_idle),
    .res_valid_o(tx8_res_valid),
    .res_o      (tx8_res)
  );

  assign res_valid_o = tx4_res_valid | tx8_res_valid;
  assign res_o       = (tx8_res_valid != '0) ? tx8_res : tx4_res;

  // Macroblocks that produce residuals alternate between the two banks of the
  // residual store. The bank turns after the last column of each one, because
  // the next one's first column can come in the following cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_bank_q <= 1'b0;
    end else if (b_last_q[DONE_LAG-2]) begin
      res_bank_q <= !res_bank_q;
    end
  end

  assign res_bank_o   = res_bank_q;

  // ==========================================================================
  // Completion in job order
  // ==========================================================================

  // A no-op job completes when it releases its slot, a macroblock when its
  // last residual column is out; both wait for the jobs before them
  assign dq_push      = coef_release_o;
  assign dq_push_noop = (state_q == ST_RELEASE);
  assign dq_pop       = (dq_count_q != '0) && (dq_noop_q[0] || b_last_q[DONE_LAG-1]);
  assign done_o       = dq_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_noop_q  <= '0;
      dq_count_q <= '0;
    end else begin
      logic [DQ_DEPTH-1:0] noop;
      logic [DQ_CNT_W-1:0] count;
      noop  = dq_noop_q;
      count = dq_count_q;
      if (dq_pop) begin
        noop  = noop >> 1;
        count = count - 1'b1;
      end
      if (dq_push) begin
        noop[count[1:0]] = dq_push_noop;
        count            = count + 1'b1;
      end
      dq_noop_q  <= noop;
      dq_count_q <= count;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic unused_fields;
  assign unused_fields = ^{s1_item_q.kind, s1_item_q.row[2:1], s1_item_q.blk[4], s1_item_q.dc_sub,
                           b2_item_q.plane, b2_item_q.dc_sub, b2_item_q.dc_capture, b2_item_q.dc_last};

  logic idle_all;
  assign idle_all = (dq_count_q == '0) && (bank_busy_q == '0) && !b1_valid_q && !b2_valid_q;

  `HV_ASSERT(a_res_ports_exclusive, (tx4_res_valid == '0) || (tx8_res_valid == '0))
  `HV_ASSERT(a_release_avail, !coef_release_o || coef_rd_avail_i)
  `HV_ASSERT(a_issue_in_run, !coef_rd_en_o || state_q == ST_RUN)
  `HV_ASSERT(a_list_load_order, load_recv_q <= load_issue_q)
  `HV_ASSERT(a_done_queue_room, !dq_push || (dq_count_q != DQ_CNT_W'(DQ_DEPTH)) || dq_pop)
  `HV_ASSERT(a_done_in_order, !b_last_q[DONE_LAG-1] || ((dq_count_q != '0) && !dq_noop_q[0]))
  `HV_ASSERT(
    a_luma_dc_ready,
    !(b1_valid_q && b1_item_q.dc_sub && b1_item_q.plane == 2'd0 && !b1_item_q.row[0]) || (dc_luma_ok && dc_luma_bank == b1_bank_q))
  `HV_ASSERT(
    a_chroma_dc_ready,
    !(b1_valid_q && b1_item_q.dc_sub && b1_item_q.plane != 2'd0 && !b1_item_q.row[0]) || (dc_chroma_ok && dc_chroma_bank == b1_bank_q))
  `HV_ASSERT(a_idle_transforms, !idle_all || (tx4_idle && tx8_idle))
  `HV_ASSERT(a_last_column, !b_last_q[DONE_LAG-2] || (res_valid_o != '0))
  `HV_ASSERT_KNOWN(a_done_known, done_o)

endmodule
