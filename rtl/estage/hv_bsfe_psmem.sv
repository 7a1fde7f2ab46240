// ============================================================================
// hv_bsfe_psmem.sv : parameter-set tables in the work window
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_psmem
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input ctx_cfg_t [   NUM_CTX-1:0] ctx_cfg_i,
  input logic     [     CTX_W-1:0] ctx_i,
  input logic     [AXI_ADDR_W-1:0] work_base_i,
  input logic                      invalidate_i,

  // Store of a parsed set: fields, scaling-list beats, then the POC cycle
  // table of an SPS; starts are pulses
  input  logic                          store_valid_i,
  input  nal_type_e                     store_nal_i,
  input  sps_rec_t                      store_sps_i,
  input  logic      [              4:0] store_sps_id_i,
  input  pps_rec_t                      store_pps_i,
  input  logic      [              7:0] store_pps_id_i,
  output logic      [PS_BUF_ADDR_W-1:0] sl_raddr_o,
  input  logic      [   AXI_DATA_W-1:0] sl_rdata_i,
  output logic                          store_done_o,

  // Load of a PPS and its SPS
  input  logic           load_valid_i,
  input  logic     [7:0] load_pps_id_i,
  output logic           load_done_o,
  output logic           load_err_o,
  output sps_rec_t       sps_o,
  output pps_rec_t       pps_o,

  // Scaling lists of the loaded sets
  input  logic                  list_pps_i,
  input  logic [           3:0] list_raddr_i,
  output logic [AXI_DATA_W-1:0] list_rdata_o,

  // Work window reads
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output mem_req_t req_o,
  input  logic     rsp_valid_i,
  output logic     rsp_ready_o,
  input  mem_rsp_t rsp_i,

  // Work window writes
  output logic      wreq_valid_o,
  input  logic      wreq_ready_i,
  output mem_req_t  wreq_o,
  output logic      wdat_valid_o,
  input  logic      wdat_ready_i,
  output mem_wdat_t wdat_o,
  input  logic      wrsp_valid_i,
  output logic      wrsp_ready_o,
  input  mem_wrsp_t wrsp_i,

  // Context of the operation under way, which can outlast its job
  output logic [CTX_W-1:0] op_ctx_o,
  output logic             store_data_o,

  output logic busy_o
);

  typedef enum logic [3:0] {
    P_IDLE,
    P_ST_REQ,
    P_ST_DATA,
    P_ST_RSP,
    P_LD_PPS_REQ,
    P_LD_PPS,
    P_LD_SPS_REQ,
    P_LD_SPS,
    P_DONE
  } ps_state_e;

  localparam int unsigned SPS_IDS = 32;
  localparam int unsigned PPS_IDS = 256;
  localparam int unsigned DEF_W = SPS_IDS + PPS_IDS;

  ps_state_e                  state_q;
  logic      [           3:0] beat_q;
  logic      [           2:0] chunk_q;
  logic      [           6:0] cycle_beats_q;
  logic      [           3:0] chunk_last;
  sps_rec_t                   store_sps;
  logic                       store_is_sps;
  logic      [           7:0] store_id;
  logic      [         255:0] store_fields;
  logic                       settle_q;
  logic                       err_q;
  logic                       op_store_q;
  logic                       store_sps_q;
  logic      [           7:0] store_id_q;
  logic      [         255:0] fields_q;
  logic                       loaded_q;
  logic      [           7:0] loaded_pps_q;
  logic      [           4:0] loaded_sps_q;
  logic      [         255:0] sps_bits_q;
  logic      [         255:0] pps_bits_q;
  sps_rec_t                   sps_view;
  pps_rec_t                   pps_view;
  logic                       list_pps_q;
  logic      [AXI_DATA_W-1:0] sps_list_rdata;
  logic      [AXI_DATA_W-1:0] pps_list_rdata;
  logic                       rsp_take;
  logic                       list_we;
  logic                       unused_psmem;
  logic                       load_stale_q;
  logic                       table_left;
  logic      [     CTX_W-1:0] op_ctx_q;
  logic      [AXI_ADDR_W-1:0] op_base_q;
  logic      [           7:0] op_pps_id_q;

  // Sets stored since the context was enabled
  logic      [   NUM_CTX-1:0] enable;
  logic      [   NUM_CTX-1:0] enable_q;
  logic      [   NUM_CTX-1:0] stale_q;
  logic      [     DEF_W-1:0] def_rdata;
  logic      [     DEF_W-1:0] def_row;
  logic      [     DEF_W-1:0] def_wdata;
  logic                       def_we;
  logic                       undef_q;
  logic      [     CTX_W-1:0] def_ctx_q;
  logic      [     CTX_W-1:0] def_raddr;
  logic                       pps_defined;
  logic                       sps_defined;

  assign sps_view    = sps_rec_t'(sps_bits_q[$bits(sps_rec_t)-1:0]);
  assign pps_view    = pps_rec_t'(pps_bits_q[$bits(pps_rec_t)-1:0]);
  assign sps_o       = sps_view;
  assign pps_o       = pps_view;

  // ==========================================================================
  // Requests
  // ==========================================================================

  assign req_valid_o = (state_q == P_LD_PPS_REQ) || (state_q == P_LD_SPS_REQ);
  always_comb begin
    req_o     = '0;
    req_o.ctx = op_ctx_q;
    req_o.win = WIN_WORK;
    req_o.len = AXI_LEN_W'(PS_BEATS - 1);
    req_o.tag = '0;
    if (state_q == P_LD_PPS_REQ) begin
      req_o.addr = op_base_q + AXI_ADDR_W'(WK_PPS) + {24'b0, op_pps_id_q, 8'h00};
    end else begin
      req_o.addr = op_base_q + AXI_ADDR_W'(WK_SPS) + {27'b0, pps_view.sps_id, 8'h00};
    end
  end

  // Chunk 0 is the record, chunks 1 to 4 the cycle table in 256-byte bursts
  // The NAL unit type picks the set to store
  assign store_is_sps = (store_nal_i == NAL_SPS);
  assign store_id = store_is_sps ? {3'b0, store_sps_id_i} : store_pps_id_i;
  assign store_fields = store_is_sps ? 256'(store_sps_i) : 256'(store_pps_i);

  assign store_sps = sps_rec_t'(store_fields[$bits(sps_rec_t)-1:0]);
  assign chunk_last = (chunk_q == '0) ? 4'(PS_BEATS - 1)
                    : (cycle_beats_q > {chunk_q, 4'h0}) ? 4'd15
                    : 4'(cycle_beats_q - 7'd1);

  assign wreq_valid_o = (state_q == P_ST_REQ);
  always_comb begin
    wreq_o     = '0;
    wreq_o.ctx = op_ctx_q;
    wreq_o.win = WIN_WORK;
    wreq_o.len = AXI_LEN_W'(chunk_last);
    if (chunk_q != '0) begin
      wreq_o.addr = op_base_q + AXI_ADDR_W'(WK_CYCLE) + AXI_ADDR_W'({store_id_q[4:0], 10'h000})
                  + AXI_ADDR_W'({2'(chunk_q - 3'd1), 8'h00});
    end else begin
      wreq_o.addr = op_base_q + (store_sps_q ? AXI_ADDR_W'(WK_SPS) : AXI_ADDR_W'(WK_PPS))
                  + {24'b0, store_id_q, 8'h00};
    end
  end

  // Table beats come from a RAM, so each beat waits one cycle to settle
  always_comb begin
    if (chunk_q != '0) begin
      sl_raddr_o = PS_BUF_ADDR_W'(SCALE_BEATS) + {2'(chunk_q - 3'd1), beat_q};
    end else begin
      sl_raddr_o = (beat_q < 4'd2) ? '0 : PS_BUF_ADDR_W'(beat_q - 4'd2);
    end
  end

  assign wdat_valid_o = (state_q == P_ST_DATA) && settle_q;
  always_comb begin
    wdat_o      = '0;
    wdat_o.strb = '1;
    wdat_o.last = (beat_q == chunk_last);
    wdat_o.data = sl_rdata_i;
    if (chunk_q == '0 && beat_q == 4'd0) begin
      wdat_o.data = fields_q[127:0];
    end else if (chunk_q == '0 && beat_q == 4'd1) begin
      wdat_o.data = fields_q[255:128];
    end
  end

  assign wrsp_ready_o = (state_q == P_ST_RSP);
  assign rsp_ready_o  = 1'b1;
  assign rsp_take     = rsp_valid_i && ((state_q == P_LD_PPS) || (state_q == P_LD_SPS));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= P_IDLE;
      beat_q        <= '0;
      chunk_q       <= '0;
      cycle_beats_q <= '0;
      undef_q       <= 1'b0;
      settle_q      <= 1'b0;
      err_q         <= 1'b0;
      op_store_q    <= 1'b0;
      store_sps_q   <= 1'b0;
      store_id_q    <= '0;
      fields_q      <= '0;
      loaded_q      <= 1'b0;
      loaded_pps_q  <= '0;
      loaded_sps_q  <= '0;
      sps_bits_q    <= '0;
      pps_bits_q    <= '0;
      load_stale_q  <= 1'b0;
      op_ctx_q      <= '0;
      op_base_q     <= '0;
      op_pps_id_q   <= '0;
    end else begin
      // A load that a new job meets is not kept as loaded
      if (invalidate_i) begin
        loaded_q     <= 1'b0;
        load_stale_q <= (state_q != P_IDLE);
      end
      unique case (state_q)
        P_IDLE: begin
          beat_q       <= '0;
          chunk_q      <= '0;
          settle_q     <= 1'b0;
          load_stale_q <= 1'b0;
          if (store_valid_i || load_valid_i) begin
            op_ctx_q    <= ctx_i;
            op_base_q   <= work_base_i;
            op_pps_id_q <= load_pps_id_i;
          end
          op_store_q <= store_valid_i;
          if (store_valid_i) begin
            store_sps_q   <= store_is_sps;
            store_id_q    <= store_id;
            fields_q      <= store_fields;
            cycle_beats_q <= '0;
            if (store_is_sps && store_sps.poc_type == 2'd1 && store_sps.poc_cycle_len > 8'd1) begin
              cycle_beats_q <= 7'({1'b0, store_sps.poc_cycle_len} + 9'd3 >> 2);
            end
            state_q <= P_ST_REQ;
            if (store_is_sps ? (store_id[4:0] == loaded_sps_q) : (store_id == loaded_pps_q)) begin
              loaded_q <= 1'b0;
            end
          end else if (load_valid_i) begin
            err_q   <= 1'b0;
            undef_q <= 1'b0;
            if (loaded_q && loaded_pps_q == load_pps_id_i && !invalidate_i) begin
              state_q <= P_DONE;
            end else if (!pps_defined) begin
              loaded_q <= 1'b0;
              undef_q  <= 1'b1;
              state_q  <= P_DONE;
            end else begin
              loaded_q <= 1'b0;
              state_q  <= P_LD_PPS_REQ;
            end
          end
        end

        // Store
        P_ST_REQ: begin
          if (wreq_ready_i) begin
            state_q <= P_ST_DATA;
          end
        end
        P_ST_DATA: begin
          settle_q <= 1'b1;
          if (wdat_valid_o && wdat_ready_i) begin
            settle_q <= 1'b0;
            beat_q   <= beat_q + 4'd1;
            if (beat_q == chunk_last) begin
              state_q <= P_ST_RSP;
            end
          end
        end
        P_ST_RSP: begin
          beat_q <= '0;
          if (wrsp_valid_i) begin
            if ({chunk_q, 4'h0} < cycle_beats_q) begin
              chunk_q <= chunk_q + 3'd1;
              state_q <= P_ST_REQ;
            end else begin
              state_q <= P_DONE;
            end
          end
        end

        // Load
        P_LD_PPS_REQ, P_LD_SPS_REQ: begin
          beat_q <= '0;
          if (req_ready_i) begin
            state_q <= (state_q == P_LD_PPS_REQ) ? P_LD_PPS : P_LD_SPS;
          end
        end
        P_LD_PPS, P_LD_SPS: begin
          if (rsp_take) begin
            beat_q <= beat_q + 4'd1;
            err_q  <= err_q || rsp_i.err;
            if (beat_q == 4'd0) begin
              if (state_q == P_LD_PPS) begin
                pps_bits_q[127:0] <= rsp_i.data;
              end else begin
                sps_bits_q[127:0] <= rsp_i.data;
              end
            end else if (beat_q == 4'd1) begin
              if (state_q == P_LD_PPS) begin
                pps_bits_q[255:128] <= rsp_i.data;
              end else begin
                sps_bits_q[255:128] <= rsp_i.data;
              end
            end
            if (rsp_i.last) begin
              if (state_q == P_LD_PPS && !sps_defined) begin
                undef_q <= 1'b1;
                state_q <= P_DONE;
              end else if (state_q == P_LD_PPS) begin
                state_q <= P_LD_SPS_REQ;
              end else begin
                loaded_q     <= !err_q && !rsp_i.err && !load_stale_q && !invalidate_i;
                loaded_pps_q <= op_pps_id_q;
                loaded_sps_q <= pps_view.sps_id;
                state_q      <= P_DONE;
              end
            end
          end
        end

        P_DONE: begin
          state_q <= P_IDLE;
        end

        default: begin
          state_q <= P_IDLE;
        end
      endcase
    end
  end

  assign store_done_o = (state_q == P_DONE) && op_store_q;
  assign load_done_o  = (state_q == P_DONE) && !op_store_q;
  assign load_err_o   = err_q || undef_q;
  assign busy_o       = (state_q != P_IDLE);
  assign op_ctx_o     = op_ctx_q;
  assign store_data_o = table_left;

  // Beats still to be read from the table buffer, those of the POC cycle
  // chunks after a response included
  always_comb begin
    table_left = (state_q == P_ST_REQ) || (state_q == P_ST_DATA);
    if (state_q == P_ST_RSP) begin
      table_left = ({chunk_q, 4'h0} < cycle_beats_q);
    end
  end

  // ==========================================================================
  // Defined sets
  // ==========================================================================

  // One row per context: bit s for SPS id s, bit 32 + p for PPS id p. A row
  // marked stale reads as empty until its next write, which clears a context
  // at its enable without a pass over the RAM.
  hv_ram_1r1w #(
    .WIDTH(DEF_W),
    .DEPTH(NUM_CTX)
  ) u_defined (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (def_we),
    .waddr_i(op_ctx_q),
    .wdata_i(def_wdata),
    .re_i   (1'b1),
    .raddr_i(def_raddr),
    .rdata_o(def_rdata)
  );

  // Context enables
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      enable[c] = ctx_cfg_i[c].enable;
    end
  end

  // A store or load reads the row of its own context, which can outlast its job
  assign def_raddr = (state_q == P_IDLE || state_q == P_DONE) ? ctx_i : op_ctx_q;
  assign def_row = stale_q[def_ctx_q] ? '0 : def_rdata;
  assign pps_defined = def_row[9'(SPS_IDS)+{1'b0, load_pps_id_i}];
  assign sps_defined = def_row[{4'b0, pps_view.sps_id}];

  assign def_we = (state_q == P_ST_RSP) && wrsp_valid_i && ({chunk_q, 4'h0} >= cycle_beats_q);
  assign def_wdata   = def_row | (store_sps_q ? DEF_W'(1) << store_id_q[4:0]
                                              : DEF_W'(1) << (SPS_IDS + 32'(store_id_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      def_ctx_q <= '0;
      enable_q  <= '0;
      stale_q   <= '1;
    end else begin
      def_ctx_q <= def_raddr;
      enable_q  <= enable;
      if (def_we) begin
        stale_q[op_ctx_q] <= 1'b0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (enable[c] && !enable_q[c]) begin
          stale_q[c] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Loaded scaling lists
  // ==========================================================================

  assign list_we = rsp_take && (beat_q >= 4'd2);

  hv_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(PS_BEATS - PS_FIELD_BEATS)
  ) u_sps_lists (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (list_we && state_q == P_LD_SPS),
    .waddr_i(beat_q - 4'd2),
    .wdata_i(rsp_i.data),
    .re_i   (1'b1),
    .raddr_i(list_raddr_i),
    .rdata_o(sps_list_rdata)
  );

  hv_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(PS_BEATS - PS_FIELD_BEATS)
  ) u_pps_lists (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (list_we && state_q == P_LD_PPS),
    .waddr_i(beat_q - 4'd2),
    .wdata_i(rsp_i.data),
    .re_i   (1'b1),
    .raddr_i(list_raddr_i),
    .rdata_o(pps_list_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_pps_q <= 1'b0;
    end else begin
      list_pps_q <= list_pps_i;
    end
  end

  assign list_rdata_o = list_pps_q ? pps_list_rdata : sps_list_rdata;

  assign unused_psmem = ^{rsp_i.tag, wrsp_i, sps_bits_q, pps_bits_q, store_sps, ctx_cfg_i};

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_req, req_valid_o, req_ready_i, req_o)
  `HV_ASSERT_HANDSHAKE(a_wreq, wreq_valid_o, wreq_ready_i, wreq_o)
  `HV_ASSERT_HANDSHAKE(a_wdat, wdat_valid_o, wdat_ready_i, wdat_o)
  `HV_ASSERT(a_rsp_expected, !rsp_valid_i || state_q == P_LD_PPS || state_q == P_LD_SPS)
  `HV_ASSERT(a_wrsp_expected, !wrsp_valid_i || state_q == P_ST_RSP)
  `HV_ASSERT(a_not_both, !(store_valid_i && load_valid_i))
  `HV_ASSERT(a_start_idle, !(store_valid_i || load_valid_i) || state_q == P_IDLE)
  `HV_ASSERT(a_def_ctx_steady, !(load_valid_i && state_q == P_IDLE) || ctx_i == def_ctx_q)
  `HV_ASSERT(a_def_ctx_op, !(state_q == P_ST_RSP || state_q == P_LD_PPS) || def_ctx_q == op_ctx_q)
  `HV_ASSERT(a_cycle_beats, cycle_beats_q <= 7'(CYCLE_BEATS))
  `HV_ASSERT_KNOWN(a_state_known, state_q)

endmodule
