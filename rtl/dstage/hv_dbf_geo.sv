// ============================================================================
// hv_dbf_geo.sv : slice geometry and NV12 settings of the deblocking stage
// ============================================================================

`include "hv_assert.svh"

module hv_dbf_geo
  import hv_pkg::*;
  import hv_dbf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Sequencer phases of a load, and the end of a slice
  input logic                wait_i,
  input logic                done_i,
  input logic                clear_i,
  input logic [ NUM_CTX-1:0] drain_i,
  input logic [   CTX_W-1:0] ctx_i,
  input logic [SP_TAG_W-1:0] tag_i,

  // Slice parameter words in order
  input  logic                 sp_rdata_valid_i,
  input  logic [         31:0] sp_rdata_i,
  output logic [          2:0] word_o,
  output logic [SP_WORD_W-1:0] sp_word_o,

  // Settings of the loaded slice
  output dbf_geo_t                 geo_o,
  output nv12_cfg_t                nv_cfg_o,
  output logic                     valid_o,
  output logic      [SP_TAG_W-1:0] tag_o,
  output logic      [   CTX_W-1:0] ctx_o
);

  logic      [          2:0] word_q;
  dbf_geo_t                  geo_q;
  nv12_cfg_t                 nv_cfg_q;
  logic      [PIX_POS_W-1:0] nv_lines_q;
  logic                      valid_q;
  logic      [ SP_TAG_W-1:0] tag_q;
  logic      [    CTX_W-1:0] ctx_q;
  sp_geom_t                  sp_geom;
  sp_crop_t                  sp_crop;

  assign sp_geom = sp_geom_t'(sp_rdata_i);
  assign sp_crop = sp_crop_t'(sp_rdata_i);

  always_comb begin
    unique case (word_q)
      3'd0:    sp_word_o = SPW_GEOM;
      3'd1:    sp_word_o = SPW_FRAME_LO;
      3'd2:    sp_word_o = SPW_FRAME_HI;
      3'd3:    sp_word_o = SPW_NV12_CTL;
      3'd4:    sp_word_o = SPW_NV12_LO;
      3'd5:    sp_word_o = SPW_NV12_HI;
      3'd6:    sp_word_o = SPW_CROP;
      default: sp_word_o = SPW_CROP_TB;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q     <= '0;
      geo_q      <= '0;
      nv_cfg_q   <= '0;
      nv_lines_q <= '0;
      valid_q    <= 1'b0;
      tag_q      <= '0;
      ctx_q      <= '0;
    end else begin
      // A drained context can come back with new windows and the same tag,
      // so its loaded slice is forgotten as soon as the drain starts
      if ((clear_i && (tag_q == tag_i)) || drain_i[ctx_q]) begin
        valid_q <= 1'b0;
      end
      if (wait_i && sp_rdata_valid_i) begin
        word_q <= word_q + 1'b1;
        unique case (word_q)
          3'd0: begin
            geo_q.width     <= sp_geom.width_mbs;
            geo_q.height    <= sp_geom.height_mbs;
            geo_q.slot      <= sp_geom.cur_slot;
            nv_cfg_q.width  <= sp_geom.width_mbs;
            nv_cfg_q.height <= sp_geom.height_mbs;
            nv_cfg_q.ctx    <= ctx_i;
          end
          3'd1: geo_q.slot_addr[31:0] <= sp_rdata_i;
          3'd2: geo_q.slot_addr[AXI_ADDR_W-1:32] <= sp_rdata_i[AXI_ADDR_W-33:0];
          3'd3: begin
            nv_cfg_q.enable <= sp_rdata_i[0];
            nv_cfg_q.stride <= sp_rdata_i[31:16];
          end
          3'd4: nv_cfg_q.base[31:0] <= sp_rdata_i;
          3'd5: nv_cfg_q.base[AXI_ADDR_W-1:32] <= sp_rdata_i[AXI_ADDR_W-33:0];
          3'd6: begin
            nv_cfg_q.crop_left  <= PIX_POS_W'(sp_crop.near_ofs);
            nv_cfg_q.crop_right <= PIX_POS_W'(sp_crop.far_ofs);
          end
          default: begin
            nv_cfg_q.crop_top <= PIX_POS_W'(sp_crop.near_ofs);
            nv_cfg_q.crop_bottom <= PIX_POS_W'(sp_crop.far_ofs);
            nv_lines_q <= PIX_POS_W'({geo_q.height, 4'd0}) - PIX_POS_W'(sp_crop.near_ofs)
                        - PIX_POS_W'(sp_crop.far_ofs);
          end
        endcase
      end
      if (done_i) begin
        word_q              <= '0;
        geo_q.chroma_ofs    <= 24'({16'(geo_q.width) * 16'(geo_q.height), 8'd0});
        nv_cfg_q.chroma_ofs <= 32'(nv_lines_q) * 32'(nv_cfg_q.stride);
        valid_q             <= 1'b1;
        tag_q               <= tag_i;
        ctx_q               <= ctx_i;
      end
    end
  end

  assign word_o   = word_q;
  assign geo_o    = geo_q;
  assign nv_cfg_o = nv_cfg_q;
  assign valid_o  = valid_q;
  assign tag_o    = tag_q;
  assign ctx_o    = ctx_q;

  logic unused_fields;
  assign unused_fields = ^{sp_crop.near_ofs[CROP_W-1:PIX_POS_W], sp_crop.far_ofs[CROP_W-1:PIX_POS_W],
                           sp_geom.rsvd, sp_geom.slice_type, sp_geom.ref_pic};

  `HV_ASSERT(a_one_phase, !(wait_i && done_i))

endmodule
