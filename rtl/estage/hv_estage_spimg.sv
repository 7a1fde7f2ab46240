// ============================================================================
// hv_estage_spimg.sv : slice parameter entry image save and restore
// ============================================================================

`include "hv_assert.svh"

module hv_estage_spimg
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] base_i,

  // Save of the entry named by save_tag_i, when the slice is open
  input  logic                save_req_i,
  input  logic                save_open_i,
  input  logic [SP_TAG_W-1:0] save_tag_i,
  output logic                save_done_o,
  input  logic                quit_i,
  output logic                idle_o,

  // Restore into a newly allocated entry, when the slice was open
  input  logic                restore_req_i,
  input  logic                restore_open_i,
  output logic                restore_done_o,
  output logic                restore_tag_ready_o,
  output logic                resume_tag_valid_o,
  output logic [SP_TAG_W-1:0] resume_tag_o,
  input  logic                read_yield_i,

  // Slice parameter table
  output logic                  alloc_req_o,
  input  logic                  alloc_gnt_i,
  input  logic   [SP_TAG_W-1:0] alloc_tag_i,
  output logic                  rd_valid_o,
  input  logic                  rd_ready_i,
  output sp_rd_t                rd_o,
  input  logic                  rdata_valid_i,
  input  logic   [SP_ROW_W-1:0] rdata_i,
  output logic                  wr_valid_o,
  input  logic                  wr_ready_i,
  output sp_wr_t                wr_o,

  // Save record port
  output logic      sv_req_valid_o,
  input  logic      sv_req_ready_i,
  output mem_req_t  sv_req_o,
  input  logic      sv_rsp_valid_i,
  output logic      sv_rsp_ready_o,
  input  mem_rsp_t  sv_rsp_i,
  output logic      sv_wreq_valid_o,
  input  logic      sv_wreq_ready_i,
  output mem_req_t  sv_wreq_o,
  output logic      sv_wdat_valid_o,
  input  logic      sv_wdat_ready_i,
  output mem_wdat_t sv_wdat_o,
  input  logic      sv_wrsp_valid_i,
  output logic      sv_wrsp_ready_o,
  input  mem_wrsp_t sv_wrsp_i
);

  localparam int unsigned IMG_ROWS = (SP_USED_WORDS + SP_ROW_WORDS - 1) / SP_ROW_WORDS;
  localparam int unsigned CHUNK_BEATS = 16;
  localparam int unsigned CHUNKS = (IMG_ROWS + CHUNK_BEATS - 1) / CHUNK_BEATS;
  localparam int unsigned LAST_BEATS = IMG_ROWS - (CHUNKS - 1) * CHUNK_BEATS;
  localparam int unsigned ROW_IDX_W = $clog2(IMG_ROWS + 1);
  localparam int unsigned CHUNK_W = $clog2(CHUNKS + 1);
  localparam int unsigned CBEAT_W = $clog2(CHUNK_BEATS);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned HELD_W = FIFO_CNT_W + 1;

  typedef enum logic [2:0] {
    I_IDLE,
    I_SAVE_REQ,
    I_SAVE_DATA,
    I_SAVE_RSP,
    I_ALLOC,
    I_LOAD,
    I_DONE
  } img_state_e;

  img_state_e                  state_q;
  logic       [  SP_TAG_W-1:0] tag_q;
  logic                        resume_open_q;
  logic       [   CHUNK_W-1:0] chunk_q;
  logic       [   CBEAT_W-1:0] beat_q;
  logic       [ ROW_IDX_W-1:0] rd_row_q;
  logic       [           2:0] in_flight_q;
  logic       [   CHUNK_W-1:0] req_chunk_q;
  logic       [ ROW_IDX_W-1:0] wr_row_q;
  logic                        load_full_q;
  logic       [  SP_ROW_W-1:0] load_q;
  logic       [   CHUNK_W-1:0] chunks_open_q;
  logic                        req_shown_q;

  logic                        fifo_ready;
  logic                        fifo_valid;
  logic       [AXI_DATA_W-1:0] fifo_data;
  logic       [FIFO_CNT_W-1:0] fifo_count;
  logic       [    HELD_W-1:0] rows_held;
  logic                        saving;
  logic       [   CHUNK_W-1:0] addr_chunk;
  logic       [   CBEAT_W-1:0] chunk_last;
  logic                        load_take;
  logic                        load_write;
  logic                        restore_drop;

  // A restore whose request is withdrawn before its done is dropped. The
  // save port takes over the request it has shown and drops the beats
  // still owed, and an entry already allocated is freed after the job
  // result.
  assign restore_drop = !restore_req_i && (state_q == I_ALLOC || state_q == I_LOAD);

  // ==========================================================================
  // Table reads, one row to a beat
  // ==========================================================================

  // Reads run ahead of the write beats only as far as the beat buffer
  // reaches, counting rows buffered and in flight
  assign saving = (state_q == I_SAVE_REQ) || (state_q == I_SAVE_DATA);
  assign rows_held = HELD_W'(fifo_count) + HELD_W'(in_flight_q);
  assign rd_valid_o = saving && !quit_i && (rd_row_q < ROW_IDX_W'(IMG_ROWS))
                   && (rows_held < HELD_W'(FIFO_DEPTH));
  assign rd_o.entry = tag_q;
  assign rd_o.word = SP_WORD_W'({rd_row_q, 2'b00});

  hv_fifo #(
    .T    (logic [AXI_DATA_W-1:0]),
    .DEPTH(FIFO_DEPTH)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (state_q == I_IDLE),
    .in_valid_i (rdata_valid_i),
    .in_ready_o (fifo_ready),
    .in_data_i  (AXI_DATA_W'(rdata_i)),
    .out_valid_o(fifo_valid),
    .out_ready_i(sv_wdat_ready_i && state_q == I_SAVE_DATA),
    .out_data_o (fifo_data),
    .count_o    (fifo_count)
  );

  // ==========================================================================
  // Save record port
  // ==========================================================================

  // Restore reads are issued chunk after chunk while the beats return
  assign addr_chunk = (state_q == I_LOAD) ? req_chunk_q : chunk_q;
  assign chunk_last = (addr_chunk == CHUNK_W'(CHUNKS - 1)) ? CBEAT_W'(LAST_BEATS - 1)
                                                             : CBEAT_W'(CHUNK_BEATS - 1);

  always_comb begin
    sv_req_o      = '0;
    sv_req_o.ctx  = ctx_i;
    sv_req_o.win  = WIN_WORK;
    sv_req_o.addr = base_i + AXI_ADDR_W'({addr_chunk, CBEAT_W'(0), 4'b0000});
    sv_req_o.len  = AXI_LEN_W'(chunk_last);
  end

  assign sv_wreq_o = sv_req_o;
  assign sv_wreq_valid_o = (state_q == I_SAVE_REQ);
  // An abandoned save ends its open burst at once with whatever is buffered
  assign sv_wdat_valid_o = (state_q == I_SAVE_DATA) && (fifo_valid || (quit_i && in_flight_q == '0));
  assign sv_wdat_o.data = fifo_data;
  assign sv_wdat_o.strb = '1;
  assign sv_wdat_o.last = (beat_q == chunk_last);
  assign sv_wrsp_ready_o = (state_q == I_SAVE_RSP);

  // While other units restore, one chunk at a time is read, because beats
  // return in request order and their records would otherwise wait behind
  // the whole image
  assign sv_req_valid_o = (state_q == I_LOAD) && (req_chunk_q < CHUNK_W'(CHUNKS))
                       && (req_shown_q || !read_yield_i || (chunks_open_q == '0));
  assign sv_rsp_ready_o = (state_q == I_LOAD) && (!load_full_q || load_write);

  // ==========================================================================
  // Table writes on a restore, one row a cycle
  // ==========================================================================

  // A drained context allocates too, because its end marker frees the entry
  assign alloc_req_o = (state_q == I_ALLOC);

  assign load_take = sv_rsp_valid_i && sv_rsp_ready_o;
  assign load_write = load_full_q && wr_ready_i;

  always_comb begin
    wr_o        = '0;
    wr_o.entry  = tag_q;
    wr_o.word   = SP_WORD_W'({wr_row_q, 2'b00});
    wr_o.data   = load_q[31:0];
    wr_o.be     = 4'hF;
    wr_o.row    = 1'b1;
    wr_o.row_hi = load_q[SP_ROW_W-1:32];
  end
  assign wr_valid_o          = load_full_q;

  assign save_done_o         = (state_q == I_DONE) && save_req_i;
  assign idle_o              = (state_q == I_IDLE);
  assign restore_done_o      = (state_q == I_DONE) && restore_req_i;
  assign restore_tag_ready_o = restore_req_i && (state_q == I_LOAD || state_q == I_DONE);
  // The front end can leave its slice on a stop before the syntax decoder is
  // restored, so the new entry is named from the choice made at the restore
  // start. Otherwise that decoder keeps the saved tag, which is freed already.
  assign resume_tag_valid_o  = resume_open_q;
  assign resume_tag_o        = tag_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= I_IDLE;
      tag_q         <= '0;
      resume_open_q <= 1'b0;
      chunk_q       <= '0;
      beat_q        <= '0;
      rd_row_q      <= '0;
      in_flight_q   <= '0;
      req_chunk_q   <= '0;
      wr_row_q      <= '0;
      load_full_q   <= 1'b0;
      load_q        <= '0;
      chunks_open_q <= '0;
      req_shown_q   <= 1'b0;
    end else begin
      // Save reads in flight
      in_flight_q <= in_flight_q + 3'(rd_valid_o && rd_ready_i) - 3'(rdata_valid_i);
      if (rd_valid_o && rd_ready_i) begin
        rd_row_q <= rd_row_q + 1'b1;
      end

      // Restore beats, held one at a time for the table write port
      if (sv_req_valid_o && sv_req_ready_i) begin
        req_chunk_q <= req_chunk_q + 1'b1;
      end
      req_shown_q <= sv_req_valid_o && !sv_req_ready_i && !restore_drop;
      if (restore_drop) begin
        chunks_open_q <= '0;
      end else begin
        chunks_open_q <= chunks_open_q + CHUNK_W'(sv_req_valid_o && sv_req_ready_i)
                       - CHUNK_W'(load_take && sv_rsp_i.last);
      end
      if (load_take) begin
        load_q <= sv_rsp_i.data;
      end
      if (restore_drop) begin
        load_full_q <= 1'b0;
      end else if (load_take) begin
        load_full_q <= 1'b1;
      end else if (load_write) begin
        load_full_q <= 1'b0;
      end
      if (load_write) begin
        wr_row_q <= wr_row_q + 1'b1;
      end

      unique case (state_q)
        I_IDLE: begin
          chunk_q     <= '0;
          beat_q      <= '0;
          rd_row_q    <= '0;
          req_chunk_q <= '0;
          wr_row_q    <= '0;
          if (save_req_i) begin
            tag_q   <= save_tag_i;
            state_q <= save_open_i ? I_SAVE_REQ : I_DONE;
          end else if (restore_req_i) begin
            resume_open_q <= restore_open_i;
            state_q       <= restore_open_i ? I_ALLOC : I_DONE;
          end
        end

        // Save: one write burst a chunk, data from the beat buffer
        I_SAVE_REQ: begin
          if (sv_wreq_ready_i) begin
            beat_q  <= '0;
            state_q <= I_SAVE_DATA;
          end
        end
        I_SAVE_DATA: begin
          if (sv_wdat_valid_o && sv_wdat_ready_i) begin
            beat_q <= beat_q + 1'b1;
            if (sv_wdat_o.last) begin
              state_q <= I_SAVE_RSP;
            end
          end
        end
        I_SAVE_RSP: begin
          if (sv_wrsp_valid_i) begin
            chunk_q <= chunk_q + 1'b1;
            state_q <= (quit_i || chunk_q == CHUNK_W'(CHUNKS - 1)) ? I_DONE : I_SAVE_REQ;
          end
        end

        // Restore: a new entry, then the image read back and written a row
        // a cycle
        I_ALLOC: begin
          if (alloc_gnt_i) begin
            tag_q   <= alloc_tag_i;
            state_q <= restore_drop ? I_IDLE : I_LOAD;
          end else if (restore_drop) begin
            state_q <= I_IDLE;
          end
        end
        I_LOAD: begin
          if (restore_drop) begin
            state_q <= I_IDLE;
          end else if (load_write && wr_row_q == ROW_IDX_W'(IMG_ROWS - 1)) begin
            state_q <= I_DONE;
          end
        end

        I_DONE: begin
          if (!save_req_i && !restore_req_i) begin
            state_q <= I_IDLE;
          end
        end

        default: state_q <= I_IDLE;
      endcase
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_img;
  assign unused_img = ^{sv_rsp_i.tag, sv_rsp_i.err, sv_wrsp_i, fifo_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT(a_row_is_beat, SP_ROW_W == AXI_DATA_W)
  `HV_ASSERT(a_image_fits, IMG_ROWS <= SP_ROWS)
  `HV_ASSERT(a_push_room, !rdata_valid_i || fifo_ready)
  `HV_ASSERT(a_reads_in_save, !rdata_valid_i || saving || state_q == I_SAVE_RSP)
  `HV_ASSERT(a_load_in_order, !load_take || state_q == I_LOAD)
  `HV_ASSERT(a_load_rows, !(load_take && !load_write && load_full_q))
  `HV_ASSERT(a_chunks_open, !(load_take && sv_rsp_i.last && chunks_open_q == '0))
  `HV_ASSERT_HANDSHAKE(a_wreq, sv_wreq_valid_o, sv_wreq_ready_i, sv_wreq_o)
  `HV_ASSERT_HANDSHAKE_ABORT(a_req, sv_req_valid_o, sv_req_ready_i, sv_req_o, restore_drop)
  `HV_ASSERT(a_load_after_drop, !(load_take && restore_drop))
  `HV_ASSERT_HANDSHAKE(a_wdat, sv_wdat_valid_o, sv_wdat_ready_i, sv_wdat_o)

endmodule
