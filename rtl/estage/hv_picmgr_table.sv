// ============================================================================
// hv_picmgr_table.sv : DPB table and its write path
// ============================================================================

`include "hv_assert.svh"

module hv_picmgr_table
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
  import hv_picmgr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input tab_wr_t   wr_i,
  input pm_state_t st_i,

  // Output records
  input  logic     [ENT_W-1:0] best_i,
  output out_rec_t             best_out_o,
  output out_rec_t             cur_out_o,

  output dpb_ent_t ent_o[DPB_ENTRIES]
);

  dpb_ent_t ent_q[DPB_ENTRIES];
  dpb_ent_t ent_d[DPB_ENTRIES];

  // ==========================================================================
  // Output records
  // ==========================================================================

  function automatic out_rec_t make_out(input logic [ENT_W-1:0] index);
    out_rec_t r;
    r         = '0;
    r.slot    = ent_q[index].slot;
    r.poc     = ent_q[index].poc;
    r.crop_x  = st_i.crop_x;
    r.crop_y  = st_i.crop_y;
    r.crop_w  = st_i.crop_w;
    r.crop_h  = st_i.crop_h;
    r.tag     = ent_q[index].tag;
    r.damaged = ent_q[index].damaged;
    return r;
  endfunction

  assign best_out_o = make_out(best_i);
  assign cur_out_o  = make_out(ENT_W'(CUR_ENT));

  // ==========================================================================
  // Write path
  // ==========================================================================

  // Ages of the stored frames are distinct and below DPB_MAX. An insertion
  // moves up only the frames whose age and every smaller one are taken, so
  // the first free age absorbs the shift. Frames that leave the DPB never
  // let the ages of the others grow past the count of stored frames, so the
  // order of any two frames is kept however many pictures are stored.
  localparam int unsigned AGE_W = $clog2(DPB_MAX);

  logic [DPB_MAX-1:0] age_taken_d;
  logic [DPB_MAX-1:0] age_taken_q;
  logic [DPB_MAX-1:0] age_run;

  // The taken ages are computed from the next table and registered, so the
  // runs come from a flop. With the entries and the runs in one cone, some
  // nodes are equal only by a pigeonhole argument (16 distinct ages need 16
  // valid entries), and the SAT sweep of ABC does not finish on them.
  always_comb begin
    age_taken_d = '0;
    for (int e = 0; e < DPB_MAX; e++) begin
      if (ent_d[e].valid) begin
        age_taken_d[ent_d[e].age[AGE_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int a = 0; a < DPB_MAX; a++) begin
      age_run[a] = &(age_taken_q | ~((DPB_MAX)'((1 << (a + 1)) - 1)));
    end
  end

  // Order below matters only for the requests of one cycle. An insertion
  // ages the stored frames and then overwrites the free entry, and a
  // marking command gives make_long priority over unmark.
  always_comb begin
    for (int e = 0; e < DPB_ENTRIES; e++) begin
      ent_d[e] = ent_q[e];

      // Stored frames
      if (e < DPB_MAX) begin
        if (wr_i.insert && ent_q[e].valid && age_run[ent_q[e].age[AGE_W-1:0]]) begin
          ent_d[e].age = ent_q[e].age + 1'b1;
        end
        if (wr_i.make_long[e]) begin
          ent_d[e].marking  = MARK_LONG;
          ent_d[e].long_idx = wr_i.long_idx;
        end else if (wr_i.unmark[e]) begin
          ent_d[e].marking = MARK_UNUSED;
        end
        if (wr_i.drop[e] || (wr_i.purge && ent_q[e].valid && !ent_q[e].output_needed
                             && ent_q[e].marking == MARK_UNUSED)) begin
          ent_d[e].valid = 1'b0;
        end
        if (wr_i.insert && ENT_W'(e) == wr_i.free_idx) begin
          ent_d[e]     = ent_q[CUR_ENT];
          ent_d[e].age = '0;
        end
      end

      // One entry by index
      if (ENT_W'(e) == wr_i.op_idx) begin
        unique case (wr_i.op)
          ENT_UNMARK: ent_d[e].marking = MARK_UNUSED;
          ENT_DROP:   ent_d[e].valid = 1'b0;
          ENT_SHOWN:  ent_d[e].output_needed = 1'b0;
          ENT_BUMPED: begin
            ent_d[e].output_needed = 1'b0;
            ent_d[e].valid         = ent_q[e].marking != MARK_UNUSED;
          end
          default:    ;
        endcase
      end

      // Current picture
      if (e == CUR_ENT) begin
        if (wr_i.cur_mark) begin
          ent_d[e].marking  = wr_i.cur_marking;
          ent_d[e].long_idx = wr_i.cur_long_idx;
        end
        if (wr_i.cur_short && ent_q[e].marking != MARK_LONG) begin
          ent_d[e].marking = MARK_SHORT;
        end
        if (wr_i.cur_finish) begin
          if (wr_i.cur_rebase) begin
            ent_d[e].poc       = '0;
            ent_d[e].frame_num = '0;
          end
          ent_d[e].output_needed = 1'b1;
          ent_d[e].damaged       = wr_i.cur_damaged;
        end
      end

      // Whole entry
      if (wr_i.put && ENT_W'(e) == wr_i.put_idx) begin
        ent_d[e] = wr_i.put_ent;
      end
      if (wr_i.clear) begin
        ent_d[e] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < DPB_ENTRIES; e++) begin
        ent_q[e] <= '0;
      end
      age_taken_q <= '0;
    end else begin
      for (int e = 0; e < DPB_ENTRIES; e++) begin
        ent_q[e] <= ent_d[e];
      end
      age_taken_q <= age_taken_d;
    end
  end

  assign ent_o = ent_q;

  logic unused_table;
  assign unused_table = ^{st_i};

  `HV_ASSERT(a_one_whole_write, !(wr_i.clear && wr_i.put))
  `HV_ASSERT(a_insert_free, !wr_i.insert || wr_i.free_idx < ENT_W'(DPB_MAX))

  // Stored ages are distinct and below DPB_MAX whenever a frame is stored.
  // They are checked only then, because an image load writes the entries
  // one beat at a time over those of the context before.
  logic age_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int e = 0; e < DPB_MAX; e++) begin
      if (ent_q[e].valid && ent_q[e].age >= 16'(DPB_MAX)) begin
        age_ok = 1'b0;
      end
      for (int f = e + 1; f < DPB_MAX; f++) begin
        if (ent_q[e].valid && ent_q[f].valid && ent_q[e].age == ent_q[f].age) begin
          age_ok = 1'b0;
        end
      end
    end
  end

  `HV_ASSERT(a_age_rank, !wr_i.insert || age_ok)

`ifndef SYNTHESIS
  logic [DPB_MAX-1:0] age_taken_now;
  logic [DPB_MAX-1:0] age_run_now;

  always_comb begin
    age_taken_now = '0;
    for (int e = 0; e < DPB_MAX; e++) begin
      if (ent_q[e].valid) begin
        age_taken_now[ent_q[e].age[AGE_W-1:0]] = 1'b1;
      end
    end
    for (int a = 0; a < DPB_MAX; a++) begin
      age_run_now[a] = &(age_taken_now | ~((DPB_MAX)'((1 << (a + 1)) - 1)));
    end
  end

  `HV_ASSERT(a_age_run, age_run == age_run_now)
`endif

endmodule
