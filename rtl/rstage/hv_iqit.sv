// ============================================================================
// hv_iqit.sv : inverse quantization and inverse transforms
// ============================================================================

`include "hv_assert.svh"

module hv_iqit
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,

  // Macroblock job for the head coefficient slot
  input  logic                                         job_valid_i,
  output logic                                         job_ready_o,
  input  iq_job_t                                      job_i,
  output logic                                         done_o,

  // Drops the cached scaling lists
  input  logic                                         sp_flush_i,

  // Slice parameter table
  output logic                                         sp_rd_valid_o,
  input  logic                                         sp_rd_ready_i,
  output sp_rd_t                                       sp_rd_o,
  input  logic                                         sp_rdata_valid_i,
  input  logic [31:0]                                  sp_rdata_i,

  // Coefficient buffer
  input  logic                                         coef_rd_avail_i,
  output logic                                         coef_rd_en_o,
  output logic [COEF_RD_ADDR_W-1:0]                    coef_rd_addr_o,
  input  logic signed [COEF_RD_LANES-1:0][LEVEL_W-1:0] coef_rd_data_i,
  output logic                                         coef_release_o,

  // Residual columns
  output logic [1:0]                                   res_valid_o,
  output res_col_t [1:0]                               res_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int unsigned LIST_WORDS  = 56;
  localparam int unsigned LIST_W      = 6;
  localparam int unsigned STEP_W      = 7;
  localparam int unsigned PROD_W      = LEVEL_W + LS_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_RUN,
    ST_DRAIN,
    ST_RELEASE
  } state_e;

  typedef enum logic [1:0] {
    IT_DC_LUMA,
    IT_DC_CHROMA,
    IT_AC4,
    IT_AC8
  } item_kind_e;

  typedef struct packed {
    item_kind_e        kind;
    logic [BLK_W-1:0]  blk;
    logic [2:0]        row;
    logic [1:0]        plane;
    logic              dc_sub;
    logic              bypass;
  } item_t;

  typedef enum logic [3:0] {
    DC_IDLE,
    DC_LUMA_HADAMARD,
    DC_LUMA_ROW0,
    DC_LUMA_ROW1,
    DC_LUMA_ROW2,
    DC_LUMA_ROW3,
    DC_WAIT_CHROMA,
    DC_CHROMA_HADAMARD,
    DC_CB,
    DC_CR,
    DC_DONE
  } dc_state_e;

  typedef logic signed [PROD_W-1:0] prod_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  state_e                       state_q;
  logic [SP_TAG_W-1:0]          job_tag_q;
  logic                         intra_q;
  logic                         luma8_q;
  logic                         i16_q;
  logic                         pcm_q;
  logic [STEP_W-1:0]            step_q;
  logic [STEP_W-1:0]            step_total;
  logic [2:0][3:0]              qdiv_q;
  logic [2:0][2:0]              qmod_q;

  logic                         lists_valid_q;
  logic [SP_TAG_W-1:0]          lists_tag_q;
  logic [LIST_WORDS-1:0][31:0]  lists_q;
  logic [LIST_W-1:0]            load_issue_q;
  logic [LIST_W-1:0]            load_recv_q;
  logic                         load_flushed_q;

  item_t                        issue_item;
  logic [COEF_RD_ADDR_W-1:0]    issue_addr;
  logic                         issue_ok;
  logic                         issue_fire;
  logic [7:0][LS_W-1:0]         issue_ls;

  logic                         s1_valid_q;
  item_t                        s1_item_q;
  logic [7:0][LS_W-1:0]         s1_ls_q;
  logic                         s2_valid_q;
  item_t                        s2_item_q;
  prod_t [7:0]                  s2_prod_q;
  logic                         s3_valid_q;
  item_kind_e                   s3_kind_q;
  logic [BLK_W-1:0]             s3_blk_q;
  logic [2:0]                   s3_row_q;
  logic                         s3_bypass_q;
  deq_t [7:0]                   s3_deq_q;

  dc_state_e                    dc_state_q;
  logic [15:0][LEVEL_W-1:0]     dc_luma_in_q;
  logic [1:0][3:0][LEVEL_W-1:0] dc_chroma_in_q;
  logic [4:0]                   dc_luma_count_q;
  logic [3:0]                   dc_chroma_count_q;
  deq_t [3:0][3:0]              dc_luma_f_q;
  deq_t [1:0][3:0]              dc_chroma_f_q;
  deq_t [15:0]                  dc_luma_q;
  deq_t [1:0][3:0]              dc_chroma_q;
  logic                         dc_luma_ready;
  logic                         dc_chroma_ready;

  logic                         tx4_idle;
  logic                         tx8_idle;
  logic [1:0]                   tx4_res_valid;
  logic [1:0]                   tx8_res_valid;
  res_col_t [1:0]               tx4_res;
  res_col_t [1:0]               tx8_res;
  logic                         pipe_empty;

  // ==========================================================================
  // Scaling list lookups
  // ==========================================================================

  // Lists are cached in word order: six 4x4 lists of four words, then two
  // 8x8 lists of sixteen words, raster position p in byte p % 4.
  function automatic logic [7:0] weight4(input logic [2:0] list, input logic [3:0] pos);
    logic [LIST_W-1:0] word;
    word = LIST_W'(4 * list) + LIST_W'(pos[3:2]);
    return lists_q[word][8*pos[1:0] +: 8];
  endfunction

  function automatic logic [7:0] weight8(input logic list, input logic [5:0] pos);
    logic [LIST_W-1:0] word;
    word = LIST_W'(24) + LIST_W'(16 * list) + LIST_W'(pos[5:2]);
    return lists_q[word][8*pos[1:0] +: 8];
  endfunction

  function automatic logic [2:0] list4_of(input logic [1:0] plane, input logic intra);
    return 3'(plane) + (intra ? 3'd0 : 3'd3);
  endfunction

  // ==========================================================================
  // Step sequence
  // ==========================================================================

  // Intra 16x16 reads the 16 luma DC values first, every macroblock reads the
  // 8 chroma DC values, then 48 reads cover the whole slot in address order.
  always_comb begin
    logic [STEP_W-1:0] main;
    logic [5:0]        addr;
    addr       = '0;
    issue_item = '0;
    issue_addr = '0;
    main       = '0;
    if (i16_q && step_q < STEP_W'(16)) begin
      issue_item.kind = IT_DC_LUMA;
      issue_item.blk  = BLK_W'(step_q);
      issue_addr      = COEF_RD_ADDR_W'(2 * step_q);
    end else if (!pcm_q && (step_q - (i16_q ? STEP_W'(16) : STEP_W'(0))) < STEP_W'(8)) begin
      main             = step_q - (i16_q ? STEP_W'(16) : STEP_W'(0));
      issue_item.kind  = IT_DC_CHROMA;
      issue_item.plane = main[2] ? 2'd2 : 2'd1;
      issue_item.blk   = BLK_W'(main[1:0]);
      issue_addr       = COEF_RD_ADDR_W'(32 + 2 * main);
    end else begin
      main              = step_q - (pcm_q ? STEP_W'(0) : (i16_q ? STEP_W'(24) : STEP_W'(8)));
      addr              = main[5:0];
      issue_addr        = addr;
      issue_item.bypass = pcm_q;
      if (addr < 6'd32) begin
        issue_item.plane = 2'd0;
        if (luma8_q) begin
          issue_item.kind = IT_AC8;
          issue_item.blk  = BLK_W'(addr[4:3]);
          issue_item.row  = addr[2:0];
        end else begin
          issue_item.kind   = IT_AC4;
          issue_item.blk    = BLK_W'(addr[4:1]);
          issue_item.row    = {2'b00, addr[0]};
          issue_item.dc_sub = i16_q;
        end
      end else begin
        issue_item.kind   = IT_AC4;
        issue_item.plane  = addr[3] ? 2'd2 : 2'd1;
        issue_item.blk    = BLK_W'(16 + addr[3:1]);
        issue_item.row    = {2'b00, addr[0]};
        issue_item.dc_sub = !pcm_q;
      end
    end
  end

  assign step_total = pcm_q ? STEP_W'(48) : (i16_q ? STEP_W'(72) : STEP_W'(56));

  // A 4x4 item waits for the 8x8 engine to empty so the two never share the
  // residual ports, and a DC-substituted item waits for its DC values.
  always_comb begin
    issue_ok = (state_q == ST_RUN) && coef_rd_avail_i && (step_q != step_total);
    case (issue_item.kind)
      IT_AC4: begin
        if (!tx8_idle || (s1_valid_q && s1_item_q.kind == IT_AC8) ||
            (s2_valid_q && s2_item_q.kind == IT_AC8) ||
            (s3_valid_q && s3_kind_q == IT_AC8)) begin
          issue_ok = 1'b0;
        end
        if (issue_item.dc_sub && issue_item.plane == 2'd0 && !dc_luma_ready) begin
          issue_ok = 1'b0;
        end
        if (issue_item.dc_sub && issue_item.plane != 2'd0 && !dc_chroma_ready) begin
          issue_ok = 1'b0;
        end
      end
      default: ;
    endcase
  end

  assign issue_fire     = issue_ok;
  assign coef_rd_en_o   = issue_fire;
  assign coef_rd_addr_o = issue_addr;

  // Per-lane LevelScale of the issued item
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      logic [3:0]  pos4;
      logic [5:0]  pos8;
      logic [7:0]  weight;
      logic [5:0]  norm;
      logic [1:0]  plane;
      plane       = issue_item.plane;
      pos4        = 4'(8 * issue_item.row[0] + lane);
      pos8        = 6'(8 * issue_item.row + lane);
      weight      = weight4(list4_of(plane, intra_q), pos4);
      norm        = norm4(qmod_q[plane], pos4[2], pos4[0]);
      if (issue_item.kind == IT_AC8) begin
        weight = weight8(!intra_q, pos8);
        norm   = norm8(qmod_q[0], pos8[4:3], pos8[1:0]);
      end
      issue_ls[lane] = LS_W'(weight) * LS_W'(norm);
      if (issue_item.bypass) begin
        issue_ls[lane] = LS_W'(1);
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  assign job_ready_o = (state_q == ST_IDLE);
  assign pipe_empty  = !s1_valid_q && !s2_valid_q && !s3_valid_q && tx4_idle && tx8_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      job_tag_q     <= '0;
      intra_q       <= 1'b0;
      luma8_q       <= 1'b0;
      i16_q         <= 1'b0;
      pcm_q         <= 1'b0;
      step_q        <= '0;
      qdiv_q        <= '0;
      qmod_q        <= '0;
      load_issue_q  <= '0;
      load_recv_q   <= '0;
      lists_valid_q <= 1'b0;
      lists_tag_q   <= '0;
      load_flushed_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_valid_i) begin
            job_tag_q <= job_i.sp_tag;
            intra_q   <= is_intra(job_i.mbc);
            i16_q     <= (job_i.mbc == MBC_I16X16);
            pcm_q     <= (job_i.mbc == MBC_IPCM);
            luma8_q   <= job_i.t8x8 && (job_i.mbc != MBC_I16X16) && (job_i.mbc != MBC_IPCM);
            qdiv_q[0] <= qp_div6(job_i.qp_y);
            qdiv_q[1] <= qp_div6(job_i.qp_cb);
            qdiv_q[2] <= qp_div6(job_i.qp_cr);
            qmod_q[0] <= qp_mod6(job_i.qp_y);
            qmod_q[1] <= qp_mod6(job_i.qp_cb);
            qmod_q[2] <= qp_mod6(job_i.qp_cr);
            step_q    <= '0;
            if (job_i.noop) begin
              state_q <= ST_RELEASE;
            end else if (lists_valid_q && lists_tag_q == job_i.sp_tag && !sp_flush_i) begin
              state_q <= ST_RUN;
            end else begin
              lists_valid_q <= 1'b0;
              load_issue_q  <= '0;
              load_recv_q   <= '0;
              load_flushed_q <= 1'b0;
              state_q       <= ST_LOAD;
            end
          end
        end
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
        ST_RUN: begin
          if (issue_fire) begin
            step_q <= step_q + 1'b1;
            if (step_q == step_total - 1'b1) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (pipe_empty) begin
            state_q <= ST_RELEASE;
          end
        end
        default: begin
          if (coef_rd_avail_i) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
      if (sp_flush_i && state_q != ST_LOAD) begin
        lists_valid_q <= 1'b0;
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
  assign coef_release_o = (state_q == ST_RELEASE) && coef_rd_avail_i;
  assign done_o         = coef_release_o;

  // ==========================================================================
  // Stage 1: coefficients arrive, DC capture, scale multiply
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_fire;
      s2_valid_q <= s1_valid_q && (s1_item_q.kind == IT_AC4 || s1_item_q.kind == IT_AC8);
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      s1_item_q <= issue_item;
      s1_ls_q   <= issue_ls;
    end
    if (s1_valid_q) begin
      s2_item_q <= s1_item_q;
      for (int lane = 0; lane < 8; lane++) begin
        s2_prod_q[lane] <= PROD_W'($signed(coef_rd_data_i[lane])) * $signed({1'b0, s1_ls_q[lane]});
      end
    end
  end

  // ==========================================================================
  // Stage 2: shift and round, DC substitution
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      logic [3:0] qdiv;
      int         shift;
      qdiv      = qdiv_q[s2_item_q.plane];
      shift     = int'(qdiv) - ((s2_item_q.kind == IT_AC8) ? 6 : 4);
      s3_kind_q   <= s2_item_q.kind;
      s3_blk_q    <= s2_item_q.blk;
      s3_row_q    <= s2_item_q.row;
      s3_bypass_q <= s2_item_q.bypass;
      for (int lane = 0; lane < 8; lane++) begin
        if (s2_item_q.bypass) begin
          s3_deq_q[lane] <= DEQ_W'(s2_prod_q[lane]);
        end else if (shift >= 0) begin
          s3_deq_q[lane] <= DEQ_W'(s2_prod_q[lane] <<< shift);
        end else begin
          s3_deq_q[lane] <= DEQ_W'((s2_prod_q[lane] + (prod_t'(1) <<< (-shift - 1))) >>> (-shift));
        end
      end
      if (s2_item_q.dc_sub && s2_item_q.row[0] == 1'b0) begin
        if (s2_item_q.plane == 2'd0) begin
          s3_deq_q[0] <= dc_luma_q[s2_item_q.blk[3:0]];
        end else begin
          s3_deq_q[0] <= dc_chroma_q[s2_item_q.plane == 2'd2][s2_item_q.blk[1:0]];
        end
      end
    end
  end

  // ==========================================================================
  // DC transforms and their scaling
  // ==========================================================================

  function automatic deq_t scale_luma_dc(input deq_t f, input logic [LS_W-1:0] ls,
                                         input logic [3:0] qdiv);
    prod_t product;
    product = PROD_W'(f) * $signed({1'b0, ls});
    if (qdiv >= 4'd6) begin
      return DEQ_W'(product <<< (qdiv - 4'd6));
    end
    return DEQ_W'((product + (prod_t'(1) <<< (4'd5 - qdiv))) >>> (4'd6 - qdiv));
  endfunction

  function automatic deq_t scale_chroma_dc(input deq_t f, input logic [LS_W-1:0] ls,
                                           input logic [3:0] qdiv);
    prod_t product;
    product = PROD_W'(f) * $signed({1'b0, ls});
    if (qdiv >= 4'd5) begin
      return DEQ_W'(product <<< (qdiv - 4'd5));
    end
    return DEQ_W'(product >>> (4'd5 - qdiv));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_luma_count_q   <= '0;
      dc_chroma_count_q <= '0;
    end else if (state_q == ST_IDLE) begin
      dc_luma_count_q   <= '0;
      dc_chroma_count_q <= '0;
    end else if (s1_valid_q) begin
      if (s1_item_q.kind == IT_DC_LUMA) begin
        dc_luma_count_q <= dc_luma_count_q + 1'b1;
      end
      if (s1_item_q.kind == IT_DC_CHROMA) begin
        dc_chroma_count_q <= dc_chroma_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_item_q.kind == IT_DC_LUMA) begin
      dc_luma_in_q[s1_item_q.blk[3:0]] <= coef_rd_data_i[0];
    end
    if (s1_valid_q && s1_item_q.kind == IT_DC_CHROMA) begin
      dc_chroma_in_q[s1_item_q.plane == 2'd2][s1_item_q.blk[1:0]] <= coef_rd_data_i[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_state_q <= DC_IDLE;
    end else if (state_q == ST_IDLE) begin
      dc_state_q <= DC_IDLE;
    end else begin
      case (dc_state_q)
        DC_IDLE: begin
          if (pcm_q || state_q != ST_RUN) begin
            dc_state_q <= DC_IDLE;
          end else if (!i16_q) begin
            dc_state_q <= DC_WAIT_CHROMA;
          end else if (dc_luma_count_q == 5'd16) begin
            dc_state_q <= DC_LUMA_HADAMARD;
          end
        end
        DC_LUMA_HADAMARD: dc_state_q <= DC_LUMA_ROW0;
        DC_LUMA_ROW0:     dc_state_q <= DC_LUMA_ROW1;
        DC_LUMA_ROW1:     dc_state_q <= DC_LUMA_ROW2;
        DC_LUMA_ROW2:     dc_state_q <= DC_LUMA_ROW3;
        DC_LUMA_ROW3:     dc_state_q <= DC_WAIT_CHROMA;
        DC_WAIT_CHROMA: begin
          if (dc_chroma_count_q == 4'd8) begin
            dc_state_q <= DC_CHROMA_HADAMARD;
          end
        end
        DC_CHROMA_HADAMARD: dc_state_q <= DC_CB;
        DC_CB:              dc_state_q <= DC_CR;
        DC_CR:              dc_state_q <= DC_DONE;
        default:            dc_state_q <= dc_state_q;
      endcase
    end
  end

  assign dc_luma_ready   = (dc_state_q == DC_WAIT_CHROMA) || (dc_state_q == DC_CHROMA_HADAMARD) ||
                           (dc_state_q == DC_CB) || (dc_state_q == DC_CR) || (dc_state_q == DC_DONE);
  assign dc_chroma_ready = (dc_state_q == DC_DONE);

  // Hadamard of the 4x4 luma DC matrix, rows then columns
  always_ff @(posedge clk_i) begin
    if (dc_state_q == DC_LUMA_HADAMARD) begin
      deq_t [3:0][3:0] c;
      deq_t [3:0][3:0] t;
      for (int r = 0; r < 4; r++) begin
        for (int col = 0; col < 4; col++) begin
          c[r][col] = DEQ_W'($signed(dc_luma_in_q[8*(r/2) + 4*(col/2) + 2*(r%2) + (col%2)]));
        end
      end
      for (int r = 0; r < 4; r++) begin
        t[r][0] = c[r][0] + c[r][1] + c[r][2] + c[r][3];
        t[r][1] = c[r][0] + c[r][1] - c[r][2] - c[r][3];
        t[r][2] = c[r][0] - c[r][1] - c[r][2] + c[r][3];
        t[r][3] = c[r][0] - c[r][1] + c[r][2] - c[r][3];
      end
      for (int col = 0; col < 4; col++) begin
        dc_luma_f_q[0][col] <= t[0][col] + t[1][col] + t[2][col] + t[3][col];
        dc_luma_f_q[1][col] <= t[0][col] + t[1][col] - t[2][col] - t[3][col];
        dc_luma_f_q[2][col] <= t[0][col] - t[1][col] - t[2][col] + t[3][col];
        dc_luma_f_q[3][col] <= t[0][col] - t[1][col] + t[2][col] - t[3][col];
      end
    end
    if (dc_state_q == DC_CHROMA_HADAMARD) begin
      for (int p = 0; p < 2; p++) begin
        deq_t [3:0] c;
        for (int i = 0; i < 4; i++) begin
          c[i] = DEQ_W'($signed(dc_chroma_in_q[p][i]));
        end
        dc_chroma_f_q[p][0] <= c[0] + c[1] + c[2] + c[3];
        dc_chroma_f_q[p][1] <= c[0] - c[1] + c[2] - c[3];
        dc_chroma_f_q[p][2] <= c[0] + c[1] - c[2] - c[3];
        dc_chroma_f_q[p][3] <= c[0] - c[1] - c[2] + c[3];
      end
    end
  end

  // Four scalers, one luma row or one chroma plane a cycle
  always_ff @(posedge clk_i) begin
    logic [LS_W-1:0] ls;
    case (dc_state_q)
      DC_LUMA_ROW0, DC_LUMA_ROW1, DC_LUMA_ROW2, DC_LUMA_ROW3: begin
        int r;
        r  = int'(dc_state_q) - int'(DC_LUMA_ROW0);
        ls = LS_W'(weight4(3'd0, 4'd0)) * LS_W'(norm4(qmod_q[0], 1'b0, 1'b0));
        for (int col = 0; col < 4; col++) begin
          dc_luma_q[8*(r/2) + 4*(col/2) + 2*(r%2) + (col%2)] <=
              scale_luma_dc(dc_luma_f_q[r][col], ls, qdiv_q[0]);
        end
      end
      DC_CB, DC_CR: begin
        int p;
        p  = (dc_state_q == DC_CR) ? 1 : 0;
        ls = LS_W'(weight4(list4_of(2'(p + 1), intra_q), 4'd0)) *
             LS_W'(norm4(qmod_q[p+1], 1'b0, 1'b0));
        for (int i = 0; i < 4; i++) begin
          dc_chroma_q[p][i] <= scale_chroma_dc(dc_chroma_f_q[p][i], ls, qdiv_q[p+1]);
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Stage 3: inverse transforms
  // ==========================================================================

  hv_iqit_tx4 u_tx4 (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (s3_valid_q && s3_kind_q == IT_AC4),
    .in_half_i   (s3_row_q[0]),
    .in_blk_i    (s3_blk_q),
    .in_bypass_i (s3_bypass_q),
    .in_data_i   (s3_deq_q),
    .idle_o      (tx4_idle),
    .res_valid_o (tx4_res_valid),
    .res_o       (tx4_res)
  );

  hv_iqit_tx8 u_tx8 (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (s3_valid_q && s3_kind_q == IT_AC8),
    .in_blk8_i   (s3_blk_q[1:0]),
    .in_row_i    (s3_row_q),
    .in_data_i   (s3_deq_q),
    .idle_o      (tx8_idle),
    .res_valid_o (tx8_res_valid),
    .res_o       (tx8_res)
  );

  assign res_valid_o = tx4_res_valid | tx8_res_valid;
  assign res_o       = (tx8_res_valid != '0) ? tx8_res : tx4_res;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_res_ports_exclusive, (tx4_res_valid == '0) || (tx8_res_valid == '0))
  `HV_ASSERT(a_release_avail, !coef_release_o || coef_rd_avail_i)
  `HV_ASSERT(a_issue_in_run, !coef_rd_en_o || state_q == ST_RUN)
  `HV_ASSERT(a_list_load_order, load_recv_q <= load_issue_q)
  `HV_ASSERT_KNOWN(a_done_known, done_o)

endmodule
