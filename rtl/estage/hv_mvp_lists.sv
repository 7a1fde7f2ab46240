// ============================================================================
// hv_mvp_lists.sv : staged and active reference lists of the MVP
// ============================================================================

`include "hv_assert.svh"

module hv_mvp_lists
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic [CTX_W-1:0] ctx_i,

  // Entries of a later slice from the picture manager, with the header of
  // that slice from the front end
  input logic       ref_valid_i,
  input ref_entry_t ref_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input slice_hdr_t ref_hdr_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // First macroblock of a slice takes the staged lists of its entry
  input logic                      take_i,
  input logic       [SP_TAG_W-1:0] take_tag_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input slice_hdr_t                take_hdr_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Accepted macroblock that was decoded, not concealed
  input logic decoded_i,

  // Lists of a resumed slice
  input logic                     restore_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input mvp_save_t                restore_data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                     resume_tag_valid_i,
  input logic      [SP_TAG_W-1:0] resume_tag_i,

  output ref_list_t [         1:0] active_o,
  output logic      [SP_TAG_W-1:0] tag_o,
  output logic                     set_o,
  output logic                     recent_o,
  output logic      [  SLOT_W-1:0] recent_slot_o,
  output logic                     source_o,
  output logic      [  SLOT_W-1:0] source_slot_o,

  // A staged B slice with its co-located picture, at the end of its lists
  output logic              next_valid_o,
  output logic [SLOT_W-1:0] next_slot_o
);

  // The front end can parse the next slice header, and the picture manager
  // send its lists, before the first macroblock of the slice before it
  // reaches the MVP. Each slice's lists are therefore staged in a set of
  // their own, named by context and slice parameter entry.
  localparam int unsigned SETS = 2;
  localparam int unsigned SET_W = $clog2(SETS);

  // A frame slice has at most 16 active entries per list, so a staged set
  // holds 16 and an entry past them is dropped. The active lists keep
  // NUM_REFS, and a non-conforming slice finds its later entries invalid.
  localparam int unsigned STAGE_REFS = 16;

  // ==========================================================================
  // Staged sets
  // ==========================================================================

  logic      [ SETS-1:0]                               set_valid_q;
  logic      [ SETS-1:0]                               set_taken_q;
  logic      [ SETS-1:0][   CTX_W-1:0]                 set_ctx_q;
  logic      [ SETS-1:0][SP_TAG_W-1:0]                 set_tag_q;
  ref_info_t [ SETS-1:0][         1:0][STAGE_REFS-1:0] set_lists_q;
  logic      [ SETS-1:0]                               set_recent_q;
  logic      [ SETS-1:0][  SLOT_W-1:0]                 set_recent_slot_q;
  logic      [SET_W-1:0]                               newest_q;

  logic      [ SETS-1:0]                               fill_hit;
  logic                                                fill_any;
  logic      [SET_W-1:0]                               fill_set;
  logic      [SET_W-1:0]                               alloc_set;
  logic      [SET_W-1:0]                               put_set;
  logic      [ SETS-1:0]                               take_hit;
  logic                                                take_any;
  logic      [SET_W-1:0]                               take_set;

  // An entry joins the open set of its slice or opens one. A new set goes to
  // a free or taken set first, and otherwise replaces the older one, which
  // then belongs to a slice that never reached the MVP (a stopped job).
  always_comb begin
    fill_hit  = '0;
    fill_any  = 1'b0;
    fill_set  = '0;
    take_hit  = '0;
    take_any  = 1'b0;
    take_set  = '0;
    alloc_set = SET_W'(~newest_q);
    for (int s = SETS - 1; s >= 0; s--) begin
      if (set_valid_q[s] && set_taken_q[s]) begin
        alloc_set = SET_W'(s);
      end
    end
    for (int s = SETS - 1; s >= 0; s--) begin
      if (!set_valid_q[s]) begin
        alloc_set = SET_W'(s);
      end
    end
    for (int s = 0; s < SETS; s++) begin
      fill_hit[s] = set_valid_q[s] && !set_taken_q[s] && set_ctx_q[s] == ctx_i
                 && set_tag_q[s] == ref_hdr_i.sp_tag;
      take_hit[s] = set_valid_q[s] && !set_taken_q[s] && set_ctx_q[s] == ctx_i
                 && set_tag_q[s] == take_tag_i;
      if (fill_hit[s]) begin
        fill_any = 1'b1;
        fill_set = SET_W'(s);
      end
      if (take_hit[s]) begin
        take_any = 1'b1;
        take_set = SET_W'(s);
      end
    end
  end

  assign put_set = fill_any ? fill_set : alloc_set;

  // The recent entry is the last of a slice
  assign next_valid_o = ref_valid_i && ref_i.recent && fill_any && ref_hdr_i.slice_type == SLICE_B
                     && ref_hdr_i.num_ref_l1 != '0 && set_lists_q[fill_set][1][0].valid;
  assign next_slot_o = set_lists_q[fill_set][1][0].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_q       <= '0;
      set_taken_q       <= '0;
      set_ctx_q         <= '0;
      set_tag_q         <= '0;
      set_lists_q       <= '0;
      set_recent_q      <= '0;
      set_recent_slot_q <= '0;
      newest_q          <= '0;
    end else begin
      if (take_i && take_any) begin
        set_taken_q[take_set] <= 1'b1;
      end

      if (ref_valid_i) begin
        if (!fill_any) begin
          set_valid_q[put_set]       <= 1'b1;
          set_taken_q[put_set]       <= 1'b0;
          set_ctx_q[put_set]         <= ctx_i;
          set_tag_q[put_set]         <= ref_hdr_i.sp_tag;
          set_lists_q[put_set]       <= '0;
          set_recent_q[put_set]      <= 1'b0;
          set_recent_slot_q[put_set] <= '0;
          newest_q                   <= put_set;
        end
        if (ref_i.recent) begin
          set_recent_q[put_set]      <= ref_i.valid;
          set_recent_slot_q[put_set] <= ref_i.slot;
        end else if (ref_i.idx < REFIDX_W'(STAGE_REFS)) begin
          set_lists_q[put_set][ref_i.list][ref_i.idx[$clog2(STAGE_REFS)-1:0]] <=
            '{valid: ref_i.valid, long_term: ref_i.long_term, slot: ref_i.slot, poc: ref_i.poc};
        end
      end
    end
  end

  // ==========================================================================
  // Active lists
  // ==========================================================================

  ref_list_t [1:0] take_used;

  // Entries past the active counts of the slice are not references
  always_comb begin
    take_used = active_o;
    if (take_any) begin
      take_used = '0;
      for (int l = 0; l < 2; l++) begin
        for (int i = 0; i < STAGE_REFS; i++) begin
          take_used[l][i] = set_lists_q[take_set][l][i];
        end
      end
    end
    for (int i = 0; i < NUM_REFS; i++) begin
      if (take_hdr_i.slice_type == SLICE_I || 6'(i) >= take_hdr_i.num_ref_l0) begin
        take_used[0][i].valid = 1'b0;
      end
      if (take_hdr_i.slice_type != SLICE_B || 6'(i) >= take_hdr_i.num_ref_l1) begin
        take_used[1][i].valid = 1'b0;
      end
    end
  end

  // A take that finds no staged set keeps the active lists under the counts
  // of its slice. This is the second take of a picture that starts
  // concealed, whose first decoded macroblock takes the lists of its slice
  // again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_o      <= '0;
      tag_o         <= '0;
      set_o         <= 1'b0;
      recent_o      <= 1'b0;
      recent_slot_o <= '0;
    end else begin
      if (take_i) begin
        tag_o    <= take_tag_i;
        set_o    <= 1'b1;
        active_o <= take_used;
        if (take_any) begin
          recent_o      <= set_recent_q[take_set];
          recent_slot_o <= set_recent_slot_q[take_set];
        end
      end else if (restore_i) begin
        active_o      <= restore_data_i.refs;
        tag_o         <= resume_tag_valid_i ? resume_tag_i : restore_data_i.tag;
        set_o         <= 1'b1;
        recent_o      <= restore_data_i.recent;
        recent_slot_o <= restore_data_i.recent_slot;
      end
    end
  end

  // ==========================================================================
  // Concealment source
  // ==========================================================================

  // RefPicList0[0] of the slice of the last decoded macroblock, which the
  // records concealed after it copy even when they carry a later tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_o      <= 1'b0;
      source_slot_o <= '0;
    end else begin
      if (decoded_i) begin
        source_o      <= take_i ? take_used[0][0].valid : active_o[0][0].valid;
        source_slot_o <= take_i ? take_used[0][0].slot : active_o[0][0].slot;
      end else if (restore_i) begin
        source_o      <= restore_data_i.source;
        source_slot_o <= restore_data_i.source_slot;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Slices whose staged set was replaced before it was taken. The front end
  // parses a slice header only after the syntax decoder has finished the
  // slice before it, so a replaced set must belong to a slice that never
  // reaches the MVP, such as the next slice of a stopped job.
  logic [NUM_CTX-1:0][(1 << SP_TAG_W)-1:0] lost_q;
  logic                                    replace;

  assign replace = ref_valid_i && !fill_any && set_valid_q[put_set] && !set_taken_q[put_set];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      if (replace) begin
        lost_q[set_ctx_q[put_set]][set_tag_q[put_set]] <= 1'b1;
      end
      if (ref_valid_i && !fill_any) begin
        lost_q[ctx_i][ref_hdr_i.sp_tag] <= 1'b0;
      end
    end
  end

  `HV_ASSERT(a_no_lost_set, !(take_i && lost_q[ctx_i][take_tag_i]))
`endif

  `HV_ASSERT(a_take_restore, !(take_i && restore_i))
  `HV_ASSERT(a_decoded_restore, !(decoded_i && restore_i))
  `HV_ASSERT(a_one_fill, $onehot0(fill_hit))
  `HV_ASSERT(a_one_take, $onehot0(take_hit))

endmodule
