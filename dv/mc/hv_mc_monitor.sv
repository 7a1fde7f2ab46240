// ============================================================================
// hv_mc_monitor.sv : hv_mc cycles and fill traffic, bound into hv_mc
// ============================================================================

module hv_mc_monitor
  import hv_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [NUM_CTX-1:0]     busy_o,
  input  logic                   req_valid_i,
  input  logic                   req_ready_o,
  input  mb_rec_t                req_i,
  input  logic                   mc_rsp_valid_i,
  input  logic                   mc_rsp_ready_o,
  input  logic                   pred_valid_o,
  input  logic                   pred_ready_i
);

  longint unsigned busy_cycles   = 0;
  longint unsigned predicted     = 0;
  longint unsigned pred_beats    = 0;
  longint unsigned fill_bytes    = 0;
  longint unsigned uncached      = 0;

  // ==========================================================================
  // Uncached window bytes of one record
  // ==========================================================================

  // Partition k of the record as x, y, w, h in luma samples
  function automatic int part_count(input mb_rec_t rec);
    int count;
    unique case (rec.part)
      PART_16X16: return 1;
      PART_16X8,
      PART_8X16:  return 2;
      default: begin
        count = 0;
        for (int s = 0; s < 4; s++) begin
          count += (rec.sub_part[s] == SUB_8X8) ? 1 : (rec.sub_part[s] == SUB_4X4) ? 4 : 2;
        end
        return count;
      end
    endcase
  endfunction

  function automatic void part_box(input mb_rec_t rec, input int k,
                                   output int x, output int y, output int w, output int h);
    int index;
    x = 0;
    y = 0;
    w = 16;
    h = 16;
    unique case (rec.part)
      PART_16X16: ;
      PART_16X8: begin
        y = 8 * k;
        h = 8;
      end
      PART_8X16: begin
        x = 8 * k;
        w = 8;
      end
      default: begin
        index = k;
        for (int s = 0; s < 4; s++) begin
          int n;
          n = (rec.sub_part[s] == SUB_8X8) ? 1 : (rec.sub_part[s] == SUB_4X4) ? 4 : 2;
          if (index >= 0 && index < n) begin
            x = 8 * (s % 2);
            y = 8 * (s / 2);
            unique case (rec.sub_part[s])
              SUB_8X8: begin
                w = 8;
                h = 8;
              end
              SUB_8X4: begin
                w = 8;
                h = 4;
                y += 4 * index;
              end
              SUB_4X8: begin
                w = 4;
                h = 8;
                x += 4 * index;
              end
              default: begin
                w = 4;
                h = 4;
                x += 4 * (index % 2);
                y += 4 * (index / 2);
              end
            endcase
          end
          index -= n;
        end
      end
    endcase
  endfunction

  // Luma is w+5 wide only at a fractional horizontal position and h+5 high
  // only at a fractional vertical one, each chroma plane one sample more
  function automatic int window_bytes(input int w, input int h, input mv_t mv);
    int fx;
    int fy;
    fx = (mv.x[1:0] != 2'd0) ? 1 : 0;
    fy = (mv.y[1:0] != 2'd0) ? 1 : 0;
    return (w + 5 * fx) * (h + 5 * fy) + 2 * (w / 2 + fx) * (h / 2 + fy);
  endfunction

  function automatic int record_bytes(input mb_rec_t rec);
    int total;
    int x;
    int y;
    int w;
    int h;
    int blk;
    if (rec.mbc == MBC_CONCEAL) begin
      return window_bytes(16, 16, '0);
    end
    total = 0;
    for (int list = 0; list < 2; list++) begin
      for (int k = 0; k < part_count(rec); k++) begin
        part_box(rec, k, x, y, w, h);
        if (rec.pred_flag[list][(y / 8) * 2 + x / 8]) begin
          blk = 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + (x % 8) / 4;
          total += window_bytes(w, h, rec.mv[list][blk]);
        end
      end
    end
    return total;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (busy_o != '0) begin
        busy_cycles <= busy_cycles + 1;
      end
      if (mc_rsp_valid_i && mc_rsp_ready_o) begin
        fill_bytes <= fill_bytes + 16;
      end
      if (pred_valid_o && pred_ready_i) begin
        pred_beats <= pred_beats + 1;
      end
      if (req_valid_i && req_ready_o && req_i.hdr.kind == REC_MB &&
          (req_i.mbc inside {MBC_P, MBC_P_SKIP, MBC_B, MBC_B_SKIP} ||
           (req_i.mbc == MBC_CONCEAL && !req_i.conceal_fill))) begin
        predicted <= predicted + 1;
        uncached  <= uncached + longint'(record_bytes(req_i));
      end
    end
  end

  final begin
    $display("PROFILE mc: %0d predicted macroblocks, %0d prediction beats, %0d busy cycles (%0.1f/MB), %0d fill bytes, %0d uncached window bytes, ratio %0.3f",
             predicted, pred_beats, busy_cycles,
             real'(busy_cycles) / real'((predicted == 0) ? 1 : predicted),
             fill_bytes, uncached,
             (uncached == 0) ? 0.0 : real'(fill_bytes) / real'(uncached));
  end

endmodule

bind hv_mc hv_mc_monitor u_monitor (.*);
