// ============================================================================
// hv_mvp_rec.sv : macroblock record, edge records and co-located motion
// ============================================================================

module hv_mvp_rec
  import hv_pkg::*;
  import hv_mbsyn_pkg::*;
  import hv_mvp_pkg::*;
(
  // Macroblock and its class
  /* verilator lint_off UNUSEDSIGNAL */
  input mb_syn_t   syn_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input syn_edge_t edge_i,
  input logic      is_mb_i,
  input logic      inter_i,
  input logic      conceal_i,
  input logic      implicit_i,

  // Motion of both lists
  input logic        [       1:0][         3:0]               pred_i,
  input logic        [       1:0][         3:0][REFIDX_W-1:0] ref_idx_i,
  input logic        [       1:0][         3:0][  SLOT_W-1:0] ref_slot_i,
  input mv_t         [       1:0][        15:0]               mv_i,
  input logic signed [       3:0][WEIGHT_W-1:0]               w1_i,
  input ref_list_t   [       1:0]                             lists_i,
  input logic                                                 conceal_copy_i,
  input logic        [SLOT_W-1:0]                             conceal_slot_i,

  // Deblocking controls
  input logic              filter_left_i,
  input logic              filter_top_i,
  input logic              filter_inner_i,
  input logic signed [4:0] alpha_off_i,
  input logic signed [4:0] beta_off_i,
  input bs_edges_t         bs_v_i,
  input bs_edges_t         bs_h_i,

  output mb_rec_t                       rec_o,
  output edge_t                         above_o,
  output list_edge_t                    bottom_l1_o,
  output mvp_edge_t                     right_o,
  output list_edge_t                    right_l1_o,
  output logic       [8*AXI_DATA_W-1:0] col_o
);

  // ==========================================================================
  // Record to R
  // ==========================================================================

  always_comb begin
    rec_o     = '0;
    rec_o.hdr = syn_i.hdr;
    rec_o.mbc = syn_i.mbc;
    if (is_mb_i) begin
      rec_o.part         = syn_i.part;
      rec_o.sub_part     = syn_i.sub_part;
      rec_o.intra_mode   = syn_i.intra_mode;
      rec_o.i16_mode     = syn_i.i16_mode;
      rec_o.chroma_mode  = syn_i.chroma_mode;
      rec_o.nb_avail     = syn_i.nb_avail;
      rec_o.t8x8         = syn_i.t8x8;
      rec_o.qp_y         = syn_i.qp_y;
      rec_o.qp_cb        = syn_i.qp_cb;
      rec_o.qp_cr        = syn_i.qp_cr;
      rec_o.cbf          = syn_i.cbf;
      rec_o.conceal_fill = conceal_i && !conceal_copy_i;
      if (inter_i) begin
        rec_o.pred_flag = pred_i;
        rec_o.ref_idx   = ref_idx_i;
        rec_o.ref_slot  = ref_slot_i;
        rec_o.mv        = mv_i;
        rec_o.impl_w1   = implicit_i ? w1_i : '0;
      end
      if (conceal_i) begin
        rec_o.ref_slot[0] = {4{conceal_slot_i}};
      end
      rec_o.dbf.filter_left  = filter_left_i;
      rec_o.dbf.filter_top   = filter_top_i;
      rec_o.dbf.filter_inner = filter_inner_i;
      rec_o.dbf.alpha_off    = alpha_off_i;
      rec_o.dbf.beta_off     = beta_off_i;
      rec_o.dbf.bs_v         = bs_v_i;
      rec_o.dbf.bs_h         = bs_h_i;
    end
  end

  // ==========================================================================
  // Bottom row for the row below, right column for the next macroblock
  // ==========================================================================

  mvp_edge_t bottom;

  always_comb begin
    bottom          = '0;
    bottom.avail    = !conceal_i;
    bottom.slice_id = syn_i.slice_id;
    bottom.intra    = is_intra(syn_i.mbc);
    bottom.t8x8     = syn_i.t8x8;
    right_o         = bottom;
    bottom_l1_o     = '0;
    right_l1_o      = '0;
    for (int i = 0; i < 4; i++) begin
      bottom.nz[i]      = syn_i.nz_luma[blk_idx(2'(i), 2'd3)];
      bottom.mv[i]      = inter_i ? mv_i[0][blk_idx(2'(i), 2'd3)] : '0;
      bottom_l1_o.mv[i] = inter_i ? mv_i[1][blk_idx(2'(i), 2'd3)] : '0;
      right_o.nz[i]     = syn_i.nz_luma[blk_idx(2'd3, 2'(i))];
      right_o.mv[i]     = inter_i ? mv_i[0][blk_idx(2'd3, 2'(i))] : '0;
      right_l1_o.mv[i]  = inter_i ? mv_i[1][blk_idx(2'd3, 2'(i))] : '0;
    end
    for (int i = 0; i < 2; i++) begin
      bottom.pred[i]          = pred_i[0][2+i];
      bottom.ref_idx[i]       = ref_idx_i[0][2+i];
      bottom.ref_slot[i]      = ref_slot_i[0][2+i];
      bottom_l1_o.pred[i]     = pred_i[1][2+i];
      bottom_l1_o.ref_idx[i]  = ref_idx_i[1][2+i];
      bottom_l1_o.ref_slot[i] = ref_slot_i[1][2+i];
      right_o.pred[i]         = pred_i[0][2*i+1];
      right_o.ref_idx[i]      = ref_idx_i[0][2*i+1];
      right_o.ref_slot[i]     = ref_slot_i[0][2*i+1];
      right_l1_o.pred[i]      = pred_i[1][2*i+1];
      right_l1_o.ref_idx[i]   = ref_idx_i[1][2*i+1];
      right_l1_o.ref_slot[i]  = ref_slot_i[1][2*i+1];
    end
    above_o.syn = edge_i;
    above_o.mvp = bottom;
  end

  // ==========================================================================
  // Co-located motion: the list 0 vector, or list 1 where list 0 is not used
  // ==========================================================================

  always_comb begin
    col_mb_t store;
    store = '0;
    for (int k = 0; k < 4; k++) begin
      logic                used;
      logic                list;
      logic [REFIDX_W-1:0] index;
      used  = pred_i[0][k] || pred_i[1][k];
      list  = !pred_i[0][k];
      index = ref_idx_i[list][k];
      for (int i = 0; i < 4; i++) begin
        store.mv[4*k+i] = used ? mv_i[list][4*k+i] : '0;
      end
      store.entry[k].intra = !used;
      if (used) begin
        store.entry[k].long_term = lists_i[list][index].long_term;
        store.entry[k].from_l1   = list;
        store.entry[k].slot      = 8'(lists_i[list][index].slot);
        store.entry[k].ref_idx   = 8'(index);
        store.entry[k].poc       = lists_i[list][index].poc;
      end
    end
    col_o = store;
  end

endmodule
