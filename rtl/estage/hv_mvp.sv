// ============================================================================
// hv_mvp.sv : motion vectors, boundary strengths and macroblock records
// ============================================================================

`include "hv_assert.svh"

module hv_mvp
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Context and windows
  input  logic [CTX_W-1:0]      ctx_i,
  input  logic [AXI_ADDR_W-1:0] work_base_i,
  input  logic [AXI_ADDR_W-1:0] frame_base_i,
  input  logic [PAGE_W-1:0]     slot_stride_i,

  // Records from the syntax decoder
  input  logic                  syn_valid_i,
  output logic                  syn_ready_o,
  input  mb_syn_t               syn_i,
  input  above_win_t            syn_above_i,
  input  syn_edge_t             syn_edge_i,
  input  slice_hdr_t            syn_hdr_i,
  input  logic                  pic_start_i,

  // Reference list 0 entries of the next slice
  input  logic                  ref_valid_i,
  input  ref_entry_t            ref_i,

  // Above neighbours for the syntax decoder
  input  logic                  above_start_valid_i,
  input  above_start_t          above_start_i,
  output logic                  above_valid_o,
  input  logic                  above_ready_i,
  output above_win_t            above_o,

  // Macroblock records to R
  output logic                  mb_valid_o,
  input  logic                  mb_ready_i,
  output mb_rec_t               mb_o,

  // Save and restore
  input  logic                  save_req_i,
  output logic                  save_done_o,
  input  logic                  restore_req_i,
  output logic                  restore_done_o,
  input  logic                  resume_tag_valid_i,
  input  logic [SP_TAG_W-1:0]   resume_tag_i,

  output logic                  sv_req_valid_o,
  input  logic                  sv_req_ready_i,
  output mem_req_t              sv_req_o,
  input  logic                  sv_rsp_valid_i,
  output logic                  sv_rsp_ready_o,
  input  mem_rsp_t              sv_rsp_i,
  output logic                  sv_wreq_valid_o,
  input  logic                  sv_wreq_ready_i,
  output mem_req_t              sv_wreq_o,
  output logic                  sv_wdat_valid_o,
  input  logic                  sv_wdat_ready_i,
  output mem_wdat_t             sv_wdat_o,
  input  logic                  sv_wrsp_valid_i,
  output logic                  sv_wrsp_ready_o,
  input  mem_wrsp_t             sv_wrsp_i,

  // Above-row and co-located motion traffic
  output logic                  mv_req_valid_o,
  input  logic                  mv_req_ready_i,
  output mem_req_t              mv_req_o,
  input  logic                  mv_rsp_valid_i,
  output logic                  mv_rsp_ready_o,
  input  mem_rsp_t              mv_rsp_i,
  output logic                  mv_wreq_valid_o,
  input  logic                  mv_wreq_ready_i,
  output mem_req_t              mv_wreq_o,
  output logic                  mv_wdat_valid_o,
  input  logic                  mv_wdat_ready_i,
  output mem_wdat_t             mv_wdat_o,
  input  logic                  mv_wrsp_valid_i,
  output logic                  mv_wrsp_ready_o,
  input  mem_wrsp_t             mv_wrsp_i,

  output logic                  busy_o
);

  localparam int unsigned NUM_REFS = 32;

  typedef struct packed {
    logic              valid;
    logic              long_term;
    logic [SLOT_W-1:0] slot;
    logic [POC_W-1:0]  poc;
  } ref_info_t;

  typedef enum logic [2:0] {
    MS_IDLE,
    MS_PART,
    MS_BS,
    MS_OUT,
    MS_SAVE,
    MS_RESTORE
  } state_e;

  // ==========================================================================
  // Reference lists: staged for the next slice, active for the current one
  // ==========================================================================

  ref_info_t [NUM_REFS-1:0] stage_q;
  ref_info_t [NUM_REFS-1:0] active_q;
  logic [SP_TAG_W-1:0]      active_tag_q;
  logic                     active_set_q;

  // ==========================================================================
  // State
  // ==========================================================================

  // Records and headers carry fields for other units
  /* verilator lint_off UNUSEDSIGNAL */
  mb_syn_t                  syn_q;
  slice_hdr_t               hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */

  state_e                   state_q;
  above_win_t               win_q;
  syn_edge_t                sedge_q;
  mvp_edge_t                left_q;
  mv_t [15:0]               mv_q;
  logic [15:0]              done_q;
  logic [1:0]               part_idx_q;
  logic [1:0]               sub_idx_q;
  bs_edges_t                bs_v_q;
  bs_edges_t                bs_h_q;
  logic [MBADDR_W-1:0]      next_addr_q;
  logic [MBADDR_W-1:0]      mb_addr_q;
  logic [AXI_ADDR_W-1:0]    col_base_q;

  logic                     out_valid_q;
  mb_rec_t                  out_q;

  logic                     is_mb;
  logic                     inter;
  logic                     conceal;

  assign is_mb   = (syn_q.hdr.kind == REC_MB);
  assign inter   = (syn_q.mbc == MBC_P) || (syn_q.mbc == MBC_P_SKIP);
  assign conceal = (syn_q.mbc == MBC_CONCEAL);

  // ==========================================================================
  // Neighbour macroblocks
  // ==========================================================================

  logic left_ok;
  logic above_ok;
  logic above_right_ok;
  logic above_left_ok;

  assign left_ok        = (syn_q.hdr.mb_x != '0) && left_q.avail
                       && (left_q.slice_id == syn_q.slice_id);
  assign above_ok       = win_q.b_valid && win_q.b.mvp.avail
                       && (win_q.b.mvp.slice_id == syn_q.slice_id);
  assign above_right_ok = win_q.c_valid && win_q.c.mvp.avail
                       && (win_q.c.mvp.slice_id == syn_q.slice_id);
  assign above_left_ok  = win_q.d_valid && win_q.d.mvp.avail
                       && (win_q.d.mvp.slice_id == syn_q.slice_id);

  // ==========================================================================
  // Partition walk
  // ==========================================================================

  logic [1:0] part_x0;
  logic [1:0] part_y0;
  logic [2:0] part_w;
  logic [2:0] part_h;
  logic [2:0] num_parts;
  logic [2:0] num_subs;
  logic       skip;
  logic [3:0] refs_pred;

  assign skip      = (syn_q.mbc == MBC_P_SKIP);
  assign refs_pred = syn_q.pred_flag[0];

  always_comb begin
    case (syn_q.sub_part[part_idx_q])
      SUB_8X4: num_subs = 3'd2;
      SUB_4X8: num_subs = 3'd2;
      SUB_4X4: num_subs = 3'd4;
      default: num_subs = 3'd1;
    endcase

    case (skip ? PART_16X16 : syn_q.part)
      PART_16X16: begin
        num_parts = 3'd1;
        part_x0   = 2'd0;
        part_y0   = 2'd0;
        part_w    = 3'd4;
        part_h    = 3'd4;
      end
      PART_16X8: begin
        num_parts = 3'd2;
        part_x0   = 2'd0;
        part_y0   = {part_idx_q[0], 1'b0};
        part_w    = 3'd4;
        part_h    = 3'd2;
      end
      PART_8X16: begin
        num_parts = 3'd2;
        part_x0   = {part_idx_q[0], 1'b0};
        part_y0   = 2'd0;
        part_w    = 3'd2;
        part_h    = 3'd4;
      end
      default: begin
        num_parts = 3'd4;
        part_x0   = {part_idx_q[0], 1'b0};
        part_y0   = {part_idx_q[1], 1'b0};
        part_w    = 3'd2;
        part_h    = 3'd2;
        case (syn_q.sub_part[part_idx_q])
          SUB_8X4: begin
            part_y0 = part_y0 + 2'(sub_idx_q[0]);
            part_h  = 3'd1;
          end
          SUB_4X8: begin
            part_x0 = part_x0 + 2'(sub_idx_q[0]);
            part_w  = 3'd1;
          end
          SUB_4X4: begin
            part_x0 = part_x0 + 2'(sub_idx_q[0]);
            part_y0 = part_y0 + 2'(sub_idx_q[1]);
            part_w  = 3'd1;
            part_h  = 3'd1;
          end
          default: ;
        endcase
      end
    endcase
  end

  logic [15:0]       part_mask;
  logic [3:0]        part_blk;
  logic signed [5:0] part_ref;
  mv_t               mvp;
  mv_t               mv_new;

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      logic [1:0] x;
      logic [1:0] y;
      x = blk_x(4'(b));
      y = blk_y(4'(b));
      part_mask[b] = ({1'b0, x} >= {1'b0, part_x0}) && ({1'b0, x} < {1'b0, part_x0} + part_w)
                  && ({1'b0, y} >= {1'b0, part_y0}) && ({1'b0, y} < {1'b0, part_y0} + part_h);
    end
  end

  assign part_blk = blk_idx(part_x0, part_y0);
  assign part_ref = 6'(syn_q.ref_idx[0][part_blk[3:2]]);

  hv_mvp_pred u_pred (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .x0_i             (part_x0),
    .y0_i             (part_y0),
    .w_i              (part_w),
    .part_i           (skip ? PART_16X16 : syn_q.part),
    .part_second_i    (part_idx_q[0]),
    .skip_i           (skip),
    .ref_i            (part_ref),
    .cur_mv_i         (mv_q),
    .cur_ref_i        (syn_q.ref_idx[0]),
    .cur_pred_i       (refs_pred),
    .done_i           (done_q),
    .left_ok_i        (left_ok),
    .left_i           (left_q),
    .above_ok_i       (above_ok),
    .above_right_ok_i (above_right_ok),
    .above_left_ok_i  (above_left_ok),
    .above_i          (win_q),
    .mvp_o            (mvp)
  );

  assign mv_new.x = mvp.x + syn_q.mvd[0][part_blk].x;
  assign mv_new.y = mvp.y + syn_q.mvd[0][part_blk].y;

  // ==========================================================================
  // Boundary strengths
  // ==========================================================================

  logic                    filter_left;
  logic                    filter_top;
  logic                    filter_inner;
  logic [3:0][SLOT_W-1:0]  cur_slots;
  logic [3:0]              cur_pred;
  bs_edges_t               bs_v;
  bs_edges_t               bs_h;

  always_comb begin
    // Concealed macroblocks keep their filter flags and get strength 0 on every edge
    filter_inner = (hdr_q.dbf_idc != 2'd1);
    filter_left  = filter_inner && (syn_q.hdr.mb_x != '0)
                && !(hdr_q.dbf_idc == 2'd2 && left_q.slice_id != syn_q.slice_id);
    filter_top   = filter_inner && (syn_q.hdr.mb_y != '0)
                && !(hdr_q.dbf_idc == 2'd2
                     && (!win_q.b_valid || win_q.b.mvp.slice_id != syn_q.slice_id));
    for (int k = 0; k < 4; k++) begin
      cur_slots[k] = active_q[syn_q.ref_idx[0][k]].slot;
      cur_pred[k]  = inter && refs_pred[k];
    end
  end

  hv_mvp_bs u_bs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .intra_i       (is_intra(syn_q.mbc)),
    .t8x8_i        (syn_q.t8x8),
    .nz_i          (syn_q.nz_luma),
    .mv_i          (mv_q),
    .slot_i        (cur_slots),
    .pred_i        (cur_pred),
    .left_exists_i (filter_left),
    .left_i        (left_q),
    .top_exists_i  (filter_top),
    .top_i         (win_q.b.mvp),
    .bs_v_o        (bs_v),
    .bs_h_o        (bs_h)
  );

  // ==========================================================================
  // Records, edges and co-located motion
  // ==========================================================================

  mb_rec_t                 rec;
  mvp_edge_t               bottom;
  mvp_edge_t               right;
  edge_t                   above_rec;
  logic [8*AXI_DATA_W-1:0] col_data;

  always_comb begin
    rec              = '0;
    rec.hdr          = syn_q.hdr;
    rec.mbc          = syn_q.mbc;
    if (is_mb) begin
      rec.part         = syn_q.part;
      rec.sub_part     = syn_q.sub_part;
      rec.intra_mode   = syn_q.intra_mode;
      rec.i16_mode     = syn_q.i16_mode;
      rec.chroma_mode  = syn_q.chroma_mode;
      rec.nb_avail     = syn_q.nb_avail;
      rec.t8x8         = syn_q.t8x8;
      rec.qp_y         = syn_q.qp_y;
      rec.qp_cb        = syn_q.qp_cb;
      rec.qp_cr        = syn_q.qp_cr;
      rec.cbf          = syn_q.cbf;
      rec.conceal_fill = conceal && !active_q[0].valid;
      if (inter) begin
        rec.pred_flag[0] = 4'hF;
        rec.ref_idx[0]   = syn_q.ref_idx[0];
        rec.ref_slot[0]  = cur_slots;
        rec.mv[0]        = mv_q;
      end
      if (conceal) begin
        rec.ref_slot[0] = {4{active_q[0].slot}};
      end
      rec.dbf.filter_left  = filter_left;
      rec.dbf.filter_top   = filter_top;
      rec.dbf.filter_inner = filter_inner;
      rec.dbf.alpha_off    = hdr_q.alpha_off;
      rec.dbf.beta_off     = hdr_q.beta_off;
      rec.dbf.bs_v         = bs_v_q;
      rec.dbf.bs_h         = bs_h_q;
    end
  end

  always_comb begin
    bottom          = '0;
    bottom.avail    = !conceal;
    bottom.slice_id = syn_q.slice_id;
    bottom.intra    = is_intra(syn_q.mbc);
    bottom.t8x8     = syn_q.t8x8;
    right           = bottom;
    for (int i = 0; i < 4; i++) begin
      bottom.nz[i] = syn_q.nz_luma[blk_idx(2'(i), 2'd3)];
      bottom.mv[i] = inter ? mv_q[blk_idx(2'(i), 2'd3)] : '0;
      right.nz[i]  = syn_q.nz_luma[blk_idx(2'd3, 2'(i))];
      right.mv[i]  = inter ? mv_q[blk_idx(2'd3, 2'(i))] : '0;
    end
    for (int i = 0; i < 2; i++) begin
      bottom.pred[i]     = inter;
      bottom.ref_idx[i]  = syn_q.ref_idx[0][2 + i];
      bottom.ref_slot[i] = cur_slots[2 + i];
      right.pred[i]      = inter;
      right.ref_idx[i]   = syn_q.ref_idx[0][2 * i + 1];
      right.ref_slot[i]  = cur_slots[2 * i + 1];
    end
    above_rec.syn = sedge_q;
    above_rec.mvp = bottom;
  end

  // Co-located layout: 16 vectors, then one 8-byte entry per 8x8 block
  always_comb begin
    col_data = '0;
    for (int b = 0; b < 16; b++) begin
      col_data[32*b +: 16]      = inter ? mv_q[b].x : '0;
      col_data[32*b + 16 +: 16] = inter ? mv_q[b].y : '0;
    end
    for (int k = 0; k < 4; k++) begin
      logic [REFIDX_W-1:0] index;
      index = syn_q.ref_idx[0][k];
      col_data[512 + 64*k]          = !inter;
      col_data[512 + 64*k + 1]      = inter && active_q[index].long_term;
      col_data[512 + 64*k + 8 +: 8] = inter ? 8'(active_q[index].slot) : 8'd0;
      col_data[512 + 64*k + 16 +: 8] = inter ? 8'(index) : 8'd0;
      col_data[512 + 64*k + 32 +: 32] = inter ? active_q[index].poc : '0;
    end
  end

  // ==========================================================================
  // Memory traffic
  // ==========================================================================

  logic                  aw_valid;
  logic                  aw_ready;
  logic                  cw_valid;
  logic                  cw_ready;
  logic                  writes_idle;
  logic                  mem_idle;
  logic                  set_issued;
  logic [MBADDR_W-1:0]   set_issued_addr;
  logic [AXI_ADDR_W-1:0] col_addr;

  assign col_addr = col_base_q + AXI_ADDR_W'({mb_addr_q, 7'd0});
  assign aw_valid = (state_q == MS_OUT) && is_mb && !(out_valid_q && !mb_ready_i) && cw_ready;
  assign cw_valid = (state_q == MS_OUT) && is_mb && !(out_valid_q && !mb_ready_i) && aw_ready;

  hv_mvp_mem u_mem (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctx_i             (ctx_i),
    .work_base_i       (work_base_i),
    .pic_start_i       (pic_start_i),
    .start_valid_i     (above_start_valid_i),
    .start_i           (above_start_i),
    .win_valid_o       (above_valid_o),
    .win_ready_i       (above_ready_i),
    .win_o             (above_o),
    .aw_valid_i        (aw_valid),
    .aw_ready_o        (aw_ready),
    .aw_addr_i         (mb_addr_q),
    .aw_x_i            (syn_q.hdr.mb_x),
    .aw_data_i         (above_rec),
    .cw_valid_i        (cw_valid),
    .cw_ready_o        (cw_ready),
    .cw_addr_i         (col_addr),
    .cw_slot_i         (hdr_q.cur_slot),
    .cw_data_i         (col_data),
    .set_issued_i      (set_issued),
    .set_issued_addr_i (set_issued_addr),
    .mv_req_valid_o    (mv_req_valid_o),
    .mv_req_ready_i    (mv_req_ready_i),
    .mv_req_o          (mv_req_o),
    .mv_rsp_valid_i    (mv_rsp_valid_i),
    .mv_rsp_ready_o    (mv_rsp_ready_o),
    .mv_rsp_i          (mv_rsp_i),
    .mv_wreq_valid_o   (mv_wreq_valid_o),
    .mv_wreq_ready_i   (mv_wreq_ready_i),
    .mv_wreq_o         (mv_wreq_o),
    .mv_wdat_valid_o   (mv_wdat_valid_o),
    .mv_wdat_ready_i   (mv_wdat_ready_i),
    .mv_wdat_o         (mv_wdat_o),
    .mv_wrsp_valid_i   (mv_wrsp_valid_i),
    .mv_wrsp_ready_o   (mv_wrsp_ready_o),
    .mv_wrsp_i         (mv_wrsp_i),
    .writes_idle_o     (writes_idle),
    .idle_o            (mem_idle)
  );

  // ==========================================================================
  // Save record
  // ==========================================================================

  typedef struct packed {
    mvp_edge_t                left;
    ref_info_t [NUM_REFS-1:0] refs;
    logic [SP_TAG_W-1:0]      tag;
    logic [MBADDR_W-1:0]      next_addr;
  } mvp_save_t;

  localparam int unsigned MVP_SAVE_BEATS = ($bits(mvp_save_t) + AXI_DATA_W - 1) / AXI_DATA_W;
  localparam int unsigned SAVE_W     = MVP_SAVE_BEATS * AXI_DATA_W;
  localparam logic [23:0] SAVE_OFS   = WK_SAVE_E + 24'h200;

  typedef enum logic [2:0] {
    SV_IDLE,
    SV_WREQ,
    SV_WDAT,
    SV_WRSP,
    SV_RREQ,
    SV_RDAT
  } sv_state_e;

  sv_state_e          sv_state_q;
  logic [3:0]         sv_beat_q;
  logic [SAVE_W-1:0]  sv_data_q;
  mvp_save_t          save_now;
  mvp_save_t          save_back;
  logic               save_go;
  logic               restore_go;
  logic               sv_last_rd;

  assign save_now.left      = left_q;
  assign save_now.refs      = active_q;
  assign save_now.next_addr = next_addr_q;
  assign save_now.tag       = active_tag_q;
  assign save_back          = mvp_save_t'(sv_data_q[$bits(mvp_save_t)-1:0]);

  assign save_go    = (state_q == MS_IDLE) && save_req_i && writes_idle && !out_valid_q
                   && (sv_state_q == SV_IDLE) && !syn_valid_i;
  assign restore_go = (state_q == MS_IDLE) && restore_req_i && (sv_state_q == SV_IDLE);
  assign sv_last_rd = (sv_state_q == SV_RDAT) && sv_rsp_valid_i
                   && (sv_beat_q == 4'(MVP_SAVE_BEATS - 1));

  always_comb begin
    sv_req_valid_o  = (sv_state_q == SV_RREQ);
    sv_req_o        = '0;
    sv_req_o.ctx    = ctx_i;
    sv_req_o.win    = WIN_WORK;
    sv_req_o.addr   = work_base_i + AXI_ADDR_W'(SAVE_OFS);
    sv_req_o.len    = AXI_LEN_W'(MVP_SAVE_BEATS - 1);
    sv_wreq_valid_o = (sv_state_q == SV_WREQ);
    sv_wreq_o       = sv_req_o;
    sv_wdat_valid_o = (sv_state_q == SV_WDAT);
    sv_wdat_o.data  = sv_data_q[sv_beat_q*AXI_DATA_W +: AXI_DATA_W];
    sv_wdat_o.strb  = '1;
    sv_wdat_o.last  = (sv_beat_q == 4'(MVP_SAVE_BEATS - 1));
  end

  assign sv_rsp_ready_o  = (sv_state_q == SV_RDAT);
  assign sv_wrsp_ready_o = (sv_state_q == SV_WRSP);
  assign save_done_o     = (state_q == MS_SAVE) && (sv_state_q == SV_WRSP) && sv_wrsp_valid_i;
  assign restore_done_o  = (state_q == MS_RESTORE) && sv_last_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sv_state_q <= SV_IDLE;
      sv_beat_q  <= '0;
    end else begin
      case (sv_state_q)
        SV_IDLE: begin
          sv_beat_q <= '0;
          if (save_go) begin
            sv_state_q <= SV_WREQ;
          end else if (restore_go) begin
            sv_state_q <= SV_RREQ;
          end
        end
        SV_WREQ: if (sv_wreq_ready_i) sv_state_q <= SV_WDAT;
        SV_WDAT: begin
          if (sv_wdat_ready_i) begin
            sv_beat_q <= sv_beat_q + 1'b1;
            if (sv_wdat_o.last) begin
              sv_state_q <= SV_WRSP;
            end
          end
        end
        SV_WRSP: if (sv_wrsp_valid_i) sv_state_q <= SV_IDLE;
        SV_RREQ: if (sv_req_ready_i) sv_state_q <= SV_RDAT;
        SV_RDAT: begin
          if (sv_rsp_valid_i) begin
            sv_beat_q <= sv_beat_q + 1'b1;
            if (sv_last_rd) begin
              sv_state_q <= SV_IDLE;
            end
          end
        end
        default: sv_state_q <= SV_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (save_go) begin
      sv_data_q <= SAVE_W'(save_now);
    end else if (sv_state_q == SV_RDAT && sv_rsp_valid_i) begin
      sv_data_q[sv_beat_q*AXI_DATA_W +: AXI_DATA_W] <= sv_rsp_i.data;
    end
  end

  assign set_issued      = restore_done_o;
  assign set_issued_addr = save_back.next_addr;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  assign syn_ready_o = (state_q == MS_IDLE) && !save_go && !restore_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= MS_IDLE;
      syn_q        <= '0;
      win_q        <= '0;
      sedge_q      <= '0;
      hdr_q        <= '0;
      left_q       <= '0;
      mv_q         <= '0;
      done_q       <= '0;
      part_idx_q   <= '0;
      sub_idx_q    <= '0;
      bs_v_q       <= '0;
      bs_h_q       <= '0;
      next_addr_q  <= '0;
      mb_addr_q    <= '0;
      col_base_q   <= '0;
      stage_q      <= '0;
      active_q     <= '0;
      active_tag_q <= '0;
      active_set_q <= 1'b0;
    end else begin
      if (ref_valid_i && !ref_i.list) begin
        stage_q[ref_i.idx] <= '{valid: ref_i.valid, long_term: ref_i.long_term,
                                slot: ref_i.slot, poc: ref_i.poc};
      end

      case (state_q)
        MS_IDLE: begin
          if (save_go) begin
            state_q <= MS_SAVE;
          end else if (restore_go) begin
            state_q <= MS_RESTORE;
          end else if (syn_valid_i && syn_ready_o) begin
            syn_q      <= syn_i;
            win_q      <= syn_above_i;
            sedge_q    <= syn_edge_i;
            hdr_q      <= syn_hdr_i;
            mv_q       <= '0;
            done_q     <= '0;
            part_idx_q <= '0;
            sub_idx_q  <= '0;
            mb_addr_q  <= MBADDR_W'(syn_i.hdr.mb_y) * MBADDR_W'(syn_hdr_i.width_mbs)
                        + MBADDR_W'(syn_i.hdr.mb_x);
            // A slice can get the entry of the slice before it, so its first
            // macroblock loads the lists even when the tag is the same
            if (!active_set_q || syn_i.hdr.sp_tag != active_tag_q ||
                (syn_i.hdr.kind == REC_MB && syn_i.hdr.first_in_slice)) begin
              active_q     <= stage_q;
              active_tag_q <= syn_i.hdr.sp_tag;
              active_set_q <= 1'b1;
            end
            if (syn_i.hdr.kind != REC_MB) begin
              state_q <= MS_OUT;
            end else if (syn_i.mbc == MBC_P || syn_i.mbc == MBC_P_SKIP) begin
              state_q <= MS_PART;
            end else begin
              state_q <= MS_BS;
            end
          end
        end

        MS_PART: begin
          for (int b = 0; b < 16; b++) begin
            if (part_mask[b]) begin
              mv_q[b]   <= mv_new;
              done_q[b] <= 1'b1;
            end
          end
          if (!skip && syn_q.part == PART_8X8 && 3'(sub_idx_q) + 3'd1 != num_subs) begin
            sub_idx_q <= sub_idx_q + 1'b1;
          end else if (!skip && 3'(part_idx_q) + 3'd1 != num_parts) begin
            sub_idx_q  <= '0;
            part_idx_q <= part_idx_q + 1'b1;
          end else begin
            state_q <= MS_BS;
          end
        end

        MS_BS: begin
          bs_v_q <= conceal ? '0 : bs_v;
          bs_h_q <= conceal ? '0 : bs_h;
          // Frame slot of the picture, then the motion area after both planes
          col_base_q <= frame_base_i
                      + (AXI_ADDR_W'(hdr_q.cur_slot) * AXI_ADDR_W'(slot_stride_i) << PAGE_SHIFT)
                      + AXI_ADDR_W'(MBADDR_W'(hdr_q.width_mbs) * MBADDR_W'(hdr_q.height_mbs)) * 384;
          state_q <= MS_OUT;
        end

        MS_OUT: begin
          if (!out_valid_q || mb_ready_i) begin
            if (!is_mb) begin
              state_q <= MS_IDLE;
            end else if (aw_ready && cw_ready) begin
              left_q      <= right;
              next_addr_q <= mb_addr_q + 1'b1;
              state_q     <= MS_IDLE;
            end
          end
        end

        MS_SAVE: begin
          if (save_done_o) begin
            state_q <= MS_IDLE;
          end
        end

        MS_RESTORE: begin
          if (restore_done_o) begin
            left_q       <= save_back.left;
            active_q     <= save_back.refs;
            next_addr_q  <= save_back.next_addr;
            active_tag_q <= resume_tag_valid_i ? resume_tag_i : save_back.tag;
            active_set_q <= 1'b1;
            state_q      <= MS_IDLE;
          end
        end

        default: state_q <= MS_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic emit;

  assign emit = (state_q == MS_OUT) && (!out_valid_q || mb_ready_i) && (!is_mb || (aw_ready && cw_ready));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
      out_q       <= rec;
    end else if (mb_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign mb_valid_o = out_valid_q;
  assign mb_o       = out_q;

  assign busy_o = (state_q != MS_IDLE) || out_valid_q || !mem_idle || (sv_state_q != SV_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_in;
  assign unused_in = ^{sv_rsp_i.tag, sv_rsp_i.last, sv_rsp_i.err, sv_wrsp_i, ref_i.list};
  /* verilator lint_on UNUSEDSIGNAL */

  `HV_ASSERT_HANDSHAKE(a_mb_out, mb_valid_o, mb_ready_i, mb_o)
  `HV_ASSERT(a_syn_idle, !(syn_valid_i && syn_ready_o) || state_q == MS_IDLE)
  `HV_ASSERT(a_skip_one_part, !(state_q == MS_PART && skip) || part_idx_q == '0)
  `HV_ASSERT(a_out_pair, !(emit && is_mb) || (aw_ready && cw_ready))
  `HV_ASSERT(a_save_fits, MVP_SAVE_BEATS * AXI_DATA_W / 8 <= 512)

endmodule
