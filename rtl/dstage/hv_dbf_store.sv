// ============================================================================
// hv_dbf_store.sv : deblocking pixel store and its access paths
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_store
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Loads of pixel beats, above-row beats and saved left beats
  input logic                     load_valid_i,
  input load_sel_e                load_sel_i,
  input logic      [  4:0]        load_beat_i,
  input logic      [127:0]        load_data_i,
  input logic                     above_all_i,
  input logic      [  7:0][127:0] above_buf_i,

  // Current macroblock becomes the left macroblock; the left macroblock
  // and the lines above the current one are parked for the writer
  input logic shift_i,
  input logic park_i,

  // Filter read, combinational
  input  dbf_step_t                 rd_step_i,
  output logic      [3:0][3:0][7:0] rd_p_o,
  output logic      [3:0][3:0][7:0] rd_q_o,

  // Filter write-back
  input logic                      wr_valid_i,
  input dbf_step_t                 wr_step_i,
  input logic      [3:0][2:0][7:0] wr_p_i,
  input logic      [3:0][2:0][7:0] wr_q_i,

  // Write-back beat, combinational, of the parked or the held macroblock
  input  logic             wb_parked_i,
  input  wb_kind_e         wb_kind_i,
  input  logic     [  4:0] wb_beat_i,
  output logic     [127:0] wb_data_o,

  // One final line for the NV12 copy, combinational
  input  logic [  5:0] line_sel_i,
  output logic [127:0] line_data_o
);

  // Luma rows 0-3 hold lines 12-15 of the macroblock above, rows 4-19 the
  // macroblock rows; columns 0-15 the left macroblock, 16-31 the current.
  // Chroma rows 0-1 hold lines 6-7 above, rows 2-9 the macroblock rows;
  // columns 0-7 left, 8-15 current.
  localparam int unsigned LROWS = 20;
  localparam int unsigned LCOLS = 32;
  localparam int unsigned CROWS = 10;
  localparam int unsigned CCOLS = 16;

  logic [7:0] luma_q     [  LROWS][LCOLS];
  logic [7:0] cb_q       [  CROWS][CCOLS];
  logic [7:0] cr_q       [  CROWS][CCOLS];

  // Parked copy in the same row and column numbering: rows 4-19 of the
  // left columns, and rows 0-3 of the current columns
  logic [7:0] park_luma_q[LROWS-4][   16];
  logic [7:0] park_cb_q  [CROWS-2][    8];
  logic [7:0] park_cr_q  [CROWS-2][    8];
  logic [7:0] late_luma_q[      4][   16];
  logic [7:0] late_cb_q  [      2][    8];
  logic [7:0] late_cr_q  [      2][    8];

  // ==========================================================================
  // Filter read
  // ==========================================================================

  function automatic logic [7:0] chroma_px(input plane_e plane, input logic [3:0] row,
                                           input logic [3:0] col);
    return (plane == PLANE_CB) ? cb_q[row[3:0]][col] : cr_q[row[3:0]][col];
  endfunction

  always_comb begin
    logic [4:0] line_row;
    logic [4:0] line_col;
    int         edge_pos;
    line_row = '0;
    line_col = '0;
    edge_pos = 0;
    rd_p_o   = '0;
    rd_q_o   = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (rd_step_i.plane == PLANE_Y) begin
        edge_pos = 4 * int'(rd_step_i.edge_idx);
        if (!rd_step_i.horiz) begin
          line_row = 5'(4 + 4 * int'(rd_step_i.seg) + lane);
          for (int k = 0; k < 4; k++) begin
            rd_p_o[lane][k] = luma_q[line_row][16+edge_pos-1-k];
            rd_q_o[lane][k] = luma_q[line_row][16+edge_pos+k];
          end
        end else begin
          line_col = 5'(16 + 4 * int'(rd_step_i.seg) + lane);
          for (int k = 0; k < 4; k++) begin
            rd_p_o[lane][k] = luma_q[4+edge_pos-1-k][line_col];
            rd_q_o[lane][k] = luma_q[4+edge_pos+k][line_col];
          end
        end
      end else begin
        edge_pos = 4 * int'(rd_step_i.edge_idx[0]);
        if (!rd_step_i.horiz) begin
          line_row = 5'(2 + 4 * int'(rd_step_i.seg[0]) + lane);
          for (int k = 0; k < 2; k++) begin
            rd_p_o[lane][k] = chroma_px(rd_step_i.plane, line_row[3:0], 4'(8 + edge_pos - 1 - k));
            rd_q_o[lane][k] = chroma_px(rd_step_i.plane, line_row[3:0], 4'(8 + edge_pos + k));
          end
        end else begin
          line_col = 5'(8 + 4 * int'(rd_step_i.seg[0]) + lane);
          for (int k = 0; k < 2; k++) begin
            rd_p_o[lane][k] = chroma_px(rd_step_i.plane, 4'(2 + edge_pos - 1 - k), line_col[3:0]);
            rd_q_o[lane][k] = chroma_px(rd_step_i.plane, 4'(2 + edge_pos + k), line_col[3:0]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Store updates
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    int         beat;
    logic [4:0] row;
    logic [4:0] col;
    int         edge_pos;
    beat = int'(load_beat_i);
    row  = '0;
    col  = '0;

    // Loads
    if (load_valid_i) begin
      unique case (load_sel_i)
        LD_PIX: begin
          if (beat < 16) begin
            for (int x = 0; x < 16; x++) begin
              luma_q[4+beat][16+x] <= load_data_i[8*x+:8];
            end
          end else begin
            for (int x = 0; x < 8; x++) begin
              cb_q[2+beat-16][8+x] <= load_data_i[8*x+:8];
              cr_q[2+beat-16][8+x] <= load_data_i[64+8*x+:8];
            end
          end
        end
        LD_ABOVE: begin
          if (beat < 4) begin
            for (int x = 0; x < 16; x++) begin
              luma_q[beat][16+x] <= load_data_i[8*x+:8];
            end
          end else if (beat == 4) begin
            for (int x = 0; x < 8; x++) begin
              cb_q[0][8+x] <= load_data_i[8*x+:8];
              cb_q[1][8+x] <= load_data_i[64+8*x+:8];
            end
          end else if (beat == 5) begin
            for (int x = 0; x < 8; x++) begin
              cr_q[0][8+x] <= load_data_i[8*x+:8];
              cr_q[1][8+x] <= load_data_i[64+8*x+:8];
            end
          end
        end
        LD_RESTORE: begin
          if (beat < 16) begin
            for (int x = 0; x < 16; x++) begin
              luma_q[4+beat][x] <= load_data_i[8*x+:8];
            end
          end else if (beat < 24) begin
            for (int x = 0; x < 8; x++) begin
              cb_q[2+beat-16][x] <= load_data_i[8*x+:8];
              cr_q[2+beat-16][x] <= load_data_i[64+8*x+:8];
            end
          end
        end
        default: begin
        end
      endcase
    end

    // Lines above from the prefetch buffer, all beats at once
    if (above_all_i) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 16; x++) begin
          luma_q[y][16+x] <= above_buf_i[y][8*x+:8];
        end
      end
      for (int x = 0; x < 8; x++) begin
        cb_q[0][8+x] <= above_buf_i[4][8*x+:8];
        cb_q[1][8+x] <= above_buf_i[4][64+8*x+:8];
        cr_q[0][8+x] <= above_buf_i[5][8*x+:8];
        cr_q[1][8+x] <= above_buf_i[5][64+8*x+:8];
      end
    end

    // Parked copy for the writer
    if (park_i) begin
      for (int y = 0; y < LROWS - 4; y++) begin
        for (int x = 0; x < 16; x++) begin
          park_luma_q[y][x] <= luma_q[4+y][x];
        end
      end
      for (int y = 0; y < CROWS - 2; y++) begin
        for (int x = 0; x < 8; x++) begin
          park_cb_q[y][x] <= cb_q[2+y][x];
          park_cr_q[y][x] <= cr_q[2+y][x];
        end
      end
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 16; x++) begin
          late_luma_q[y][x] <= luma_q[y][16+x];
        end
      end
      for (int y = 0; y < 2; y++) begin
        for (int x = 0; x < 8; x++) begin
          late_cb_q[y][x] <= cb_q[y][8+x];
          late_cr_q[y][x] <= cr_q[y][8+x];
        end
      end
    end

    // Current to left
    if (shift_i) begin
      for (int y = 4; y < LROWS; y++) begin
        for (int x = 0; x < 16; x++) begin
          luma_q[y][x] <= luma_q[y][16+x];
        end
      end
      for (int y = 2; y < CROWS; y++) begin
        for (int x = 0; x < 8; x++) begin
          cb_q[y][x] <= cb_q[y][8+x];
          cr_q[y][x] <= cr_q[y][8+x];
        end
      end
    end

    // Filter write-back
    if (wr_valid_i) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (wr_step_i.plane == PLANE_Y) begin
          edge_pos = 4 * int'(wr_step_i.edge_idx);
          if (!wr_step_i.horiz) begin
            row = 5'(4 + 4 * int'(wr_step_i.seg) + lane);
            for (int k = 0; k < 3; k++) begin
              luma_q[row][16+edge_pos-1-k] <= wr_p_i[lane][k];
              luma_q[row][16+edge_pos+k]   <= wr_q_i[lane][k];
            end
          end else begin
            col = 5'(16 + 4 * int'(wr_step_i.seg) + lane);
            for (int k = 0; k < 3; k++) begin
              luma_q[4+edge_pos-1-k][col] <= wr_p_i[lane][k];
              luma_q[4+edge_pos+k][col]   <= wr_q_i[lane][k];
            end
          end
        end else begin
          edge_pos = 4 * int'(wr_step_i.edge_idx[0]);
          if (!wr_step_i.horiz) begin
            row = 5'(2 + 4 * int'(wr_step_i.seg[0]) + lane);
            if (wr_step_i.plane == PLANE_CB) begin
              cb_q[row[3:0]][8+edge_pos-1] <= wr_p_i[lane][0];
              cb_q[row[3:0]][8+edge_pos]   <= wr_q_i[lane][0];
            end else begin
              cr_q[row[3:0]][8+edge_pos-1] <= wr_p_i[lane][0];
              cr_q[row[3:0]][8+edge_pos]   <= wr_q_i[lane][0];
            end
          end else begin
            col = 5'(8 + 4 * int'(wr_step_i.seg[0]) + lane);
            if (wr_step_i.plane == PLANE_CB) begin
              cb_q[2+edge_pos-1][col[3:0]] <= wr_p_i[lane][0];
              cb_q[2+edge_pos][col[3:0]]   <= wr_q_i[lane][0];
            end else begin
              cr_q[2+edge_pos-1][col[3:0]] <= wr_p_i[lane][0];
              cr_q[2+edge_pos][col[3:0]]   <= wr_q_i[lane][0];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Write-back beats
  // ==========================================================================

  // Pixels as the writer sees them, from the parked copy when it is selected
  function automatic logic [7:0] luma_px(input logic parked, input logic [4:0] row,
                                         input logic [4:0] col);
    if (parked && row >= 5'd4) begin
      return park_luma_q[4'(row-5'd4)][col[3:0]];
    end
    if (parked) begin
      return late_luma_q[row[1:0]][col[3:0]];
    end
    return luma_q[row][col];
  endfunction

  function automatic logic [7:0] chroma_px_wb(input logic parked, input plane_e plane,
                                              input logic [3:0] row, input logic [3:0] col);
    if (parked && row >= 4'd2) begin
      return (plane == PLANE_CB) ? park_cb_q[3'(row - 4'd2)][col[2:0]] : park_cr_q[3'(row - 4'd2)][col[2:0]];
    end
    if (parked) begin
      return (plane == PLANE_CB) ? late_cb_q[row[0]][col[2:0]] : late_cr_q[row[0]][col[2:0]];
    end
    return (plane == PLANE_CB) ? cb_q[row][col] : cr_q[row][col];
  endfunction

  function automatic logic [63:0] luma_half(input logic parked, input logic [4:0] row,
                                            input logic [4:0] col);
    logic [63:0] half;
    for (int x = 0; x < 8; x++) begin
      half[8*x+:8] = luma_px(parked, row, col + 5'(x));
    end
    return half;
  endfunction

  function automatic logic [63:0] chroma_unit(input logic parked, input logic [3:0] row,
                                              input logic [3:0] col);
    logic [63:0] unit;
    for (int x = 0; x < 4; x++) begin
      unit[16*x+:8]   = chroma_px_wb(parked, PLANE_CB, row, col + 4'(x));
      unit[16*x+8+:8] = chroma_px_wb(parked, PLANE_CR, row, col + 4'(x));
    end
    return unit;
  endfunction

  function automatic logic [63:0] chroma_line(input logic parked, input plane_e plane,
                                              input logic [3:0] row);
    logic [63:0] line;
    for (int x = 0; x < 8; x++) begin
      line[8*x+:8] = chroma_px_wb(parked, plane, row, 4'(x));
    end
    return line;
  endfunction

  always_comb begin
    int   beat;
    logic parked;
    beat      = int'(wb_beat_i);
    parked    = wb_parked_i;
    wb_data_o = '0;
    unique case (wb_kind_i)
      WB_LUMA0:
      wb_data_o = {
        luma_half(parked, 5'(5 + 2 * beat), 5'd0), luma_half(parked, 5'(4 + 2 * beat), 5'd0)
      };
      WB_LUMA1:
      wb_data_o = {
        luma_half(parked, 5'(5 + 2 * beat), 5'd8), luma_half(parked, 5'(4 + 2 * beat), 5'd8)
      };
      WB_CHROMA0:
      wb_data_o = {
        chroma_unit(parked, 4'(3 + 2 * beat), 4'd0), chroma_unit(parked, 4'(2 + 2 * beat), 4'd0)
      };
      WB_CHROMA1:
      wb_data_o = {
        chroma_unit(parked, 4'(3 + 2 * beat), 4'd4), chroma_unit(parked, 4'(2 + 2 * beat), 4'd4)
      };
      WB_LATE_L0:
      wb_data_o = {
        luma_half(parked, 5'(1 + 2 * beat), 5'd16), luma_half(parked, 5'(2 * beat), 5'd16)
      };
      WB_LATE_L1:
      wb_data_o = {
        luma_half(parked, 5'(1 + 2 * beat), 5'd24), luma_half(parked, 5'(2 * beat), 5'd24)
      };
      WB_LATE_C0: wb_data_o = {chroma_unit(parked, 4'd1, 4'd8), chroma_unit(parked, 4'd0, 4'd8)};
      WB_LATE_C1: wb_data_o = {chroma_unit(parked, 4'd1, 4'd12), chroma_unit(parked, 4'd0, 4'd12)};
      WB_ABOVE: begin
        if (beat < 4) begin
          wb_data_o = {
            luma_half(parked, 5'(16 + beat), 5'd8), luma_half(parked, 5'(16 + beat), 5'd0)
          };
        end else if (beat == 4) begin
          wb_data_o = {chroma_line(parked, PLANE_CB, 4'd9), chroma_line(parked, PLANE_CB, 4'd8)};
        end else if (beat == 5) begin
          wb_data_o = {chroma_line(parked, PLANE_CR, 4'd9), chroma_line(parked, PLANE_CR, 4'd8)};
        end
      end
      WB_SAVE: begin
        if (beat < 16) begin
          wb_data_o = {
            luma_half(parked, 5'(4 + beat), 5'd8), luma_half(parked, 5'(4 + beat), 5'd0)
          };
        end else if (beat < 24) begin
          wb_data_o = {
            chroma_line(parked, PLANE_CR, 4'(2 + beat - 16)),
            chroma_line(parked, PLANE_CB, 4'(2 + beat - 16))
          };
        end
      end
      default: wb_data_o = '0;
    endcase
  end

  // NV12 lines: pending rows and chroma pairs, or the lines above
  function automatic logic [127:0] chroma_pairs(input logic [3:0] row, input logic [3:0] col);
    logic [127:0] pairs;
    for (int x = 0; x < 8; x++) begin
      pairs[16*x+:8]   = cb_q[row][col+4'(x)];
      pairs[16*x+8+:8] = cr_q[row][col+4'(x)];
    end
    return pairs;
  endfunction

  always_comb begin
    logic [4:0] line;
    line = line_sel_i[4:0];
    if (!line_sel_i[5]) begin
      line_data_o = (line < 5'd16) ?
        {luma_half(1'b0, 5'd4 + line, 5'd8), luma_half(1'b0, 5'd4 + line, 5'd0)} :
        chroma_pairs(4'(line - 5'd14), 4'd0);
    end else begin
      line_data_o = (line < 5'd4) ? {luma_half(1'b0, line, 5'd24), luma_half(1'b0, line, 5'd16)} :
        chroma_pairs(4'(line - 5'd4), 4'd8);
    end
  end

  `HV_ASSERT(a_no_load_during_filter, !(load_valid_i && wr_valid_i))
  `HV_ASSERT(a_one_above_load, !(above_all_i && load_valid_i))
  `HV_ASSERT(a_no_shift_during_filter, !(shift_i && wr_valid_i))

endmodule
