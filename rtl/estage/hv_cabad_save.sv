// ============================================================================
// hv_cabad_save.sv : save and restore of engine state and dirty groups
// ============================================================================

`include "hv_assert.svh"

module hv_cabad_save
  import hv_pkg::*;
  import hv_cabad_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Commands from the CABAD control
  input  logic                  save_i,
  input  logic                  restore_i,
  input  logic                  restore_drop_i,
  input  logic                  abort_i,
  input  logic                  init_busy_i,
  output logic                  done_o,
  input  logic [AXI_ADDR_W-1:0] base_i,
  input  logic [     CTX_W-1:0] ctx_i,

  // Engine state and dirty groups
  input  logic [           8:0] range_i,
  input  logic [           8:0] offset_i,
  input  logic                  pending_i,
  input  logic [NUM_GROUPS-1:0] groups_i,
  output logic                  engine_load_o,
  output logic [           8:0] range_o,
  output logic [           8:0] offset_o,
  output logic                  pending_o,
  output logic [NUM_GROUPS-1:0] groups_o,

  // Context store
  output logic       [LANES-1:0]      st_re_o,
  output logic       [LANES-1:0][6:0] st_raddr_o,
  input  ctx_state_t [LANES-1:0]      st_rdata_i,
  output logic       [LANES-1:0]      st_we_o,
  output logic       [LANES-1:0][6:0] st_waddr_o,
  output ctx_state_t [LANES-1:0]      st_wdata_o,

  // Save record reads
  output logic     rd_req_valid_o,
  input  logic     rd_req_ready_i,
  output mem_req_t rd_req_o,
  input  logic     rd_rsp_valid_i,
  output logic     rd_rsp_ready_o,
  input  mem_rsp_t rd_rsp_i,

  // Save record writes
  output logic      wr_req_valid_o,
  input  logic      wr_req_ready_i,
  output mem_req_t  wr_req_o,
  output logic      wr_dat_valid_o,
  input  logic      wr_dat_ready_i,
  output mem_wdat_t wr_dat_o,
  input  logic      wr_rsp_valid_i,
  output logic      wr_rsp_ready_o,
  input  mem_wrsp_t wr_rsp_i
);

  typedef enum logic [3:0] {
    SV_IDLE     = 4'd0,
    SV_ENG_REQ  = 4'd1,
    SV_ENG_DAT  = 4'd2,
    SV_NEXT     = 4'd3,
    SV_GRP_REQ  = 4'd4,
    SV_READ_LO  = 4'd5,
    SV_READ_HI  = 4'd6,
    SV_GRP_DAT  = 4'd7,
    SV_WAIT     = 4'd8,
    RS_ENG_REQ  = 4'd9,
    RS_ENG_RSP  = 4'd10,
    RS_NEXT     = 4'd11,
    RS_GRP_RSP  = 4'd12,
    RS_WRITE_LO = 4'd13,
    RS_WRITE_HI = 4'd14,
    RS_DONE     = 4'd15
  } save_state_e;

  save_state_e                  state_q;
  logic        [NUM_GROUPS-1:0] todo_q;
  logic        [           4:0] group_q;
  logic                         beat_q;
  logic        [         127:0] beat_data_q;
  logic        [           4:0] outstanding_q;
  logic                         load_lo_q;
  logic                         load_hi_q;
  logic        [           8:0] range_q;
  logic        [           8:0] offset_q;
  logic                         pending_q;
  logic        [NUM_GROUPS-1:0] groups_q;
  logic        [NUM_GROUPS-1:0] ask_q;
  logic        [           4:0] ask_group_q;
  logic                         ask_valid_q;
  logic        [           4:0] next_group;
  logic        [           4:0] next_ask;
  logic                         any_left;
  logic                         restoring;

  // Lowest group still to move, and lowest still to request
  always_comb begin
    next_group = '0;
    next_ask   = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (todo_q[g]) begin
        next_group = 5'(g);
      end
      if (ask_q[g]) begin
        next_ask = 5'(g);
      end
    end
  end

  assign any_left  = (todo_q != '0);
  assign restoring = state_q inside {RS_NEXT, RS_GRP_RSP, RS_WRITE_LO, RS_WRITE_HI};

  // ==========================================================================
  // Memory requests
  // ==========================================================================

  logic [AXI_ADDR_W-1:0] engine_addr;
  logic [AXI_ADDR_W-1:0] group_addr;
  logic [AXI_ADDR_W-1:0] ask_addr;
  logic [         127:0] engine_beat;

  assign engine_addr = base_i + AXI_ADDR_W'(SAVE_ENGINE_OFS);
  assign group_addr  = base_i + AXI_ADDR_W'(SAVE_CONTEXT_OFS) + AXI_ADDR_W'({group_q, 5'd0});
  assign ask_addr    = base_i + AXI_ADDR_W'(SAVE_CONTEXT_OFS) + AXI_ADDR_W'({ask_group_q, 5'd0});
  assign engine_beat = {32'd0, groups_i, 31'd0, pending_i, 7'd0, offset_i, 7'd0, range_i};

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.ctx  = ctx_i;
    rd_req_o.win  = WIN_WORK;
    rd_req_o.addr = (state_q == RS_ENG_REQ) ? engine_addr : ask_addr;
    rd_req_o.len  = (state_q == RS_ENG_REQ) ? 8'd0 : 8'd1;
    wr_req_o      = rd_req_o;
    wr_req_o.addr = (state_q == SV_ENG_REQ) ? engine_addr : group_addr;
    wr_req_o.len  = (state_q == SV_ENG_REQ) ? 8'd0 : 8'd1;
  end

  // Group reads are issued back to back once the engine beat names them.
  // Their beats wait at the port while the store is still initialized.
  assign rd_req_valid_o = (state_q == RS_ENG_REQ) || (restoring && ask_valid_q);
  assign rd_rsp_ready_o = (state_q == RS_ENG_RSP) || (state_q == RS_GRP_RSP);
  assign wr_req_valid_o = (state_q == SV_ENG_REQ) || (state_q == SV_GRP_REQ);
  assign wr_dat_valid_o = (state_q == SV_ENG_DAT) || ((state_q == SV_GRP_DAT) && !load_hi_q);
  assign wr_rsp_ready_o = 1'b1;

  always_comb begin
    wr_dat_o      = '0;
    wr_dat_o.strb = '1;
    wr_dat_o.last = (state_q == SV_ENG_DAT) || beat_q;
    wr_dat_o.data = (state_q == SV_ENG_DAT) ? engine_beat : beat_data_q;
  end

  // ==========================================================================
  // Store accesses: two words of eight contexts make one beat
  // ==========================================================================

  logic [6:0] word;

  assign word = {group_q, beat_q, 1'b0};

  always_comb begin
    st_re_o    = '0;
    st_raddr_o = '0;
    st_we_o    = '0;
    st_waddr_o = '0;
    st_wdata_o = '0;
    for (int j = 0; j < LANES; j++) begin
      st_raddr_o[j] = word | {6'd0, state_q == SV_READ_HI};
      st_re_o[j] = (state_q == SV_READ_LO) || (state_q == SV_READ_HI);
      st_waddr_o[j] = word | {6'd0, state_q == RS_WRITE_HI};
      st_we_o[j] = (state_q == RS_WRITE_LO) || (state_q == RS_WRITE_HI);
      st_wdata_o[j] = (state_q == RS_WRITE_HI) ? beat_data_q[64 + 8*j +: STATE_W]
                                               : beat_data_q[8*j +: STATE_W];
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SV_IDLE;
      todo_q        <= '0;
      group_q       <= '0;
      beat_q        <= 1'b0;
      beat_data_q   <= '0;
      outstanding_q <= '0;
      load_lo_q     <= 1'b0;
      load_hi_q     <= 1'b0;
      range_q       <= 9'd510;
      offset_q      <= '0;
      pending_q     <= 1'b1;
      groups_q      <= '0;
      ask_q         <= '0;
      ask_group_q   <= '0;
      ask_valid_q   <= 1'b0;
    end else begin
      load_lo_q <= (state_q == SV_READ_LO);
      load_hi_q <= (state_q == SV_READ_HI);
      if (load_lo_q || load_hi_q) begin
        for (int j = 0; j < LANES; j++) begin
          beat_data_q[(load_hi_q?64 : 0)+8*j+:8] <= {1'b0, st_rdata_i[j]};
        end
      end

      outstanding_q <= outstanding_q + 5'(wr_req_valid_o && wr_req_ready_i) - 5'(wr_rsp_valid_i);

      // Next group read, held until the port takes it
      if (!restoring) begin
        ask_valid_q <= 1'b0;
      end else if (!ask_valid_q || rd_req_ready_i) begin
        ask_valid_q <= (ask_q != '0);
        if (ask_q != '0) begin
          ask_group_q     <= next_ask;
          ask_q[next_ask] <= 1'b0;
        end
      end

      unique case (state_q)
        SV_IDLE: begin
          if (save_i) begin
            todo_q  <= groups_i;
            state_q <= SV_ENG_REQ;
          end else if (restore_i) begin
            state_q <= RS_ENG_REQ;
          end
        end

        // Save: engine beat, then every dirty group
        SV_ENG_REQ: begin
          if (wr_req_ready_i) begin
            state_q <= SV_ENG_DAT;
          end
        end
        SV_ENG_DAT: begin
          if (wr_dat_ready_i) begin
            state_q <= SV_NEXT;
          end
        end
        // A stop or drain ends the save at the next group, since the job ends
        SV_NEXT: begin
          beat_q  <= 1'b0;
          group_q <= next_group;
          state_q <= (any_left && !abort_i) ? SV_GRP_REQ : SV_WAIT;
        end
        SV_GRP_REQ: begin
          if (wr_req_ready_i) begin
            todo_q[group_q] <= 1'b0;
            state_q         <= SV_READ_LO;
          end
        end
        SV_READ_LO: begin
          state_q <= SV_READ_HI;
        end
        SV_READ_HI: begin
          state_q <= SV_GRP_DAT;
        end
        SV_GRP_DAT: begin
          if (wr_dat_valid_o && wr_dat_ready_i) begin
            beat_q  <= 1'b1;
            state_q <= beat_q ? SV_NEXT : SV_READ_LO;
          end
        end
        SV_WAIT: begin
          if (outstanding_q == '0) begin
            state_q <= SV_IDLE;
          end
        end

        // Restore: engine beat, then the saved groups once the store is initialized
        RS_ENG_REQ: begin
          if (rd_req_ready_i) begin
            state_q <= RS_ENG_RSP;
          end
        end
        RS_ENG_RSP: begin
          if (rd_rsp_valid_i) begin
            range_q   <= rd_rsp_i.data[8:0];
            offset_q  <= rd_rsp_i.data[24:16];
            pending_q <= rd_rsp_i.data[32] || rd_rsp_i.err;
            groups_q  <= rd_rsp_i.err ? '0 : rd_rsp_i.data[95:64];
            todo_q    <= rd_rsp_i.err ? '0 : rd_rsp_i.data[95:64];
            ask_q     <= rd_rsp_i.err ? '0 : rd_rsp_i.data[95:64];
            state_q   <= RS_NEXT;
          end
        end
        RS_NEXT: begin
          beat_q  <= 1'b0;
          group_q <= next_group;
          if (!init_busy_i) begin
            state_q <= any_left ? RS_GRP_RSP : RS_DONE;
          end
        end
        RS_GRP_RSP: begin
          if (rd_rsp_valid_i) begin
            beat_data_q <= rd_rsp_i.data;
            state_q     <= RS_WRITE_LO;
          end
        end
        RS_WRITE_LO: begin
          state_q <= RS_WRITE_HI;
        end
        RS_WRITE_HI: begin
          beat_q <= 1'b1;
          if (beat_q) begin
            todo_q[group_q] <= 1'b0;
            state_q         <= RS_NEXT;
          end else begin
            state_q <= RS_GRP_RSP;
          end
        end
        default: begin
          state_q <= SV_IDLE;
        end
      endcase

      // A dropped restore leaves at once. The save port takes over the
      // request it has shown and drops the beats still owed.
      if (restore_drop_i && (restoring || state_q inside {RS_ENG_REQ, RS_ENG_RSP})) begin
        ask_q   <= '0;
        state_q <= SV_IDLE;
      end
    end
  end

  assign done_o        = ((state_q == SV_WAIT) && (outstanding_q == '0)) || (state_q == RS_DONE);
  assign engine_load_o = (state_q == RS_DONE);
  assign range_o       = range_q;
  assign offset_o      = offset_q;
  assign pending_o     = pending_q;
  assign groups_o      = groups_q;

  logic unused_rsp;

  assign unused_rsp = ^{rd_rsp_i.tag, rd_rsp_i.last, wr_rsp_i};

  `HV_ASSERT_HANDSHAKE_ABORT(a_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, restore_drop_i)
  `HV_ASSERT_HANDSHAKE(a_wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `HV_ASSERT_HANDSHAKE(a_wr_dat, wr_dat_valid_o, wr_dat_ready_i, wr_dat_o)
  `HV_ASSERT(a_outstanding, outstanding_q != 5'd31)
  `HV_ASSERT(a_ask_ahead, !ask_valid_q || todo_q[ask_group_q])
  `HV_ASSERT(
    a_write_in_order,
    !(rd_rsp_valid_i && state_q == RS_GRP_RSP) || !(ask_q[group_q] || (ask_valid_q && ask_group_q == group_q)))

endmodule
