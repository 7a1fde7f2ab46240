// ============================================================================
// hv_rstage_head.sv : record queue head and output to D
// ============================================================================

`include "hv_assert.svh"

module hv_rstage_head
  import hv_pkg::*;
  import hv_rstage_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NUM_CTX-1:0] drain_i,

  // Head record and its progress
  input  logic      valid_i,
  input  rq_entry_t head_i,
  input  logic      rebuilt_i,
  input  logic      built_i,
  input  logic      read_done_i,
  output logic      pop_o,
  output logic      release_o,
  output logic      flush_o,

  // Left state holder and saved contexts
  input  logic [  CTX_W-1:0] holder_i,
  input  logic               take_i,
  input  logic [  CTX_W-1:0] take_ctx_i,
  output logic [NUM_CTX-1:0] saved_o,

  // Above-row and save write
  output logic wr_valid_o,
  input  logic wr_ready_i,
  input  logic wr_active_i,

  // Output copy reads
  output logic                  pix_rd_o,
  output logic [PIX_BEAT_W-1:0] pix_rd_beat_o,
  input  logic [AXI_DATA_W-1:0] pix_data_i,

  // Header and pixels to D
  output logic    hdr_valid_o,
  input  logic    hdr_ready_i,
  output rd_hdr_t hdr_o,
  output logic    pix_valid_o,
  input  logic    pix_ready_i,
  output rd_pix_t pix_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  typedef enum logic [2:0] {
    HD_IDLE,
    HD_DROP,
    HD_WSTART,
    HD_HDR,
    HD_BEATS,
    HD_WRITE,
    HD_MARKER,
    HD_POP
  } head_state_e;

  head_state_e                  hd_state_q;
  logic                         marker_saves;
  logic        [   NUM_CTX-1:0] saved_q;
  logic        [PIX_BEAT_W-1:0] beat_q;
  logic                         wr_start;
  logic                         draining;

  // ==========================================================================
  // Markers, output and pop
  // ==========================================================================

  assign draining = drain_i[head_i.hdr.ctx];

  // A switch marker saves the left state only when it belongs to the marker's
  // context, so a second switch without a macroblock keeps the first save.
  assign marker_saves = (head_i.hdr.kind == REC_SWITCH) && !head_i.noop &&
                        !drain_i[head_i.hdr.ctx] && (holder_i == head_i.hdr.ctx);

  assign wr_valid_o = (hd_state_q == HD_WSTART) && !draining;
  assign wr_start = wr_valid_o && wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_state_q <= HD_IDLE;
      saved_q    <= '0;
      beat_q     <= '0;
    end else begin
      case (hd_state_q)
        HD_IDLE: begin
          beat_q <= '0;
          if (valid_i) begin
            if (head_i.hdr.kind != REC_MB) begin
              hd_state_q <= marker_saves ? HD_WSTART : HD_MARKER;
            end else if (rebuilt_i) begin
              hd_state_q <= (built_i && !draining) ? HD_WSTART : HD_DROP;
            end
          end
        end
        HD_DROP: begin
          if (pop_o) begin
            hd_state_q <= HD_IDLE;
          end
        end
        HD_WSTART: begin
          if (draining) begin
            hd_state_q <= (head_i.hdr.kind == REC_MB) ? HD_DROP : HD_MARKER;
          end else if (wr_start) begin
            if (head_i.hdr.kind == REC_MB) begin
              hd_state_q <= HD_HDR;
            end else begin
              saved_q[head_i.hdr.ctx] <= 1'b1;
              hd_state_q              <= HD_MARKER;
            end
          end
        end
        HD_HDR: begin
          if (hdr_ready_i) begin
            hd_state_q <= HD_BEATS;
          end
        end
        HD_BEATS: begin
          if (pix_ready_i) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == PIX_BEAT_W'(PIX_BEATS - 1)) begin
              beat_q     <= '0;
              hd_state_q <= HD_WRITE;
            end
          end
        end
        HD_MARKER: begin
          if (hdr_ready_i) begin
            hd_state_q <= HD_WRITE;
          end
        end
        HD_WRITE: begin
          if (!wr_active_i) begin
            hd_state_q <= HD_POP;
          end
        end
        default: begin
          hd_state_q <= HD_IDLE;
        end
      endcase

      // Reconstruction takes the left state, so the context is no longer saved
      if (take_i) begin
        saved_q[take_ctx_i] <= 1'b0;
      end
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (drain_i[c]) begin
          saved_q[c] <= 1'b0;
        end
      end
    end
  end

  assign saved_o = saved_q;
  assign pop_o = (hd_state_q == HD_POP) || (hd_state_q == HD_DROP && read_done_i);
  assign flush_o = (hd_state_q == HD_MARKER) && hdr_ready_i;

  // The output copy of hv_intra holds one rebuilt macroblock until its last
  // beat has gone to D, or until the head drops it
  assign release_o = (hd_state_q == HD_BEATS && pix_ready_i && pix_o.last) ||
                     (hd_state_q == HD_DROP && pop_o && built_i);

  // ==========================================================================
  // Output to D
  // ==========================================================================

  assign hdr_valid_o = (hd_state_q == HD_HDR) || (hd_state_q == HD_MARKER);

  always_comb begin
    hdr_o         = '0;
    hdr_o.hdr     = head_i.hdr;
    hdr_o.intra   = (head_i.hdr.kind == REC_MB) && is_intra(head_i.mbc);
    hdr_o.pcm     = (head_i.hdr.kind == REC_MB) && (head_i.mbc == MBC_IPCM);
    hdr_o.conceal = (head_i.hdr.kind == REC_MB) && (head_i.mbc == MBC_CONCEAL);
    hdr_o.t8x8    = head_i.t8x8;
    hdr_o.qp_y    = head_i.qp_y;
    hdr_o.qp_cb   = head_i.qp_cb;
    hdr_o.qp_cr   = head_i.qp_cr;
    hdr_o.dbf     = head_i.dbf;
  end

  // The output copy is a RAM, so each beat is read in the cycle before it is
  // offered: the first one while the header waits, the next one as a beat is
  // taken
  assign pix_rd_o      = (hd_state_q == HD_HDR) ||
                         ((hd_state_q == HD_BEATS) && pix_ready_i && !pix_o.last);
  assign pix_rd_beat_o = (hd_state_q == HD_HDR) ? '0 : beat_q + 1'b1;

  assign pix_valid_o = (hd_state_q == HD_BEATS);
  assign pix_o.data = pix_data_i;
  assign pix_o.last = (beat_q == PIX_BEAT_W'(PIX_BEATS - 1));

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic unused_fields;
  assign unused_fields = ^{head_i.intra_mode, head_i.i16_mode, head_i.chroma_mode,
                           head_i.nb_avail, head_i.conceal_fill, head_i.mc_beats};

  `HV_ASSERT_HANDSHAKE(a_hdr, hdr_valid_o, hdr_ready_i, hdr_o)
  `HV_ASSERT_HANDSHAKE(a_pix, pix_valid_o, pix_ready_i, pix_o)
  `HV_ASSERT(a_pop_valid, !pop_o || valid_i)
  `HV_ASSERT(a_pop_rebuilt, !pop_o || head_i.hdr.kind != REC_MB || rebuilt_i)
  `HV_ASSERT_KNOWN(a_state_known, hd_state_q)

endmodule
