// ============================================================================
// hv_bsfe_fetch.sv : bitstream prefetch buffer and byte source
// ============================================================================

`include "hv_assert.svh"

module hv_bsfe_fetch
  import hv_pkg::*;
  import hv_bsfe_pkg::*;
#(
  parameter  int unsigned LANES  = 4,
  localparam int unsigned LANE_W = $clog2(LANES + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Restart at a byte offset of an access unit
  input logic                  start_i,
  input logic [     CTX_W-1:0] ctx_i,
  input logic [AXI_ADDR_W-1:0] base_i,
  input logic [     OFS_W-1:0] length_i,
  input logic [     OFS_W-1:0] ofs_i,
  input logic                  stop_i,

  // Raw bytes in stream order, up to LANES a cycle from the current beat
  output logic               byte_valid_o,
  output logic [ LANE_W-1:0] byte_count_o,
  output logic [8*LANES-1:0] bytes_o,
  output logic [  OFS_W-1:0] byte_ofs_o,
  input  logic [ LANE_W-1:0] take_i,
  output logic               done_o,
  output logic               err_o,
  output logic               busy_o,

  // RD_BSFE client
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output mem_req_t req_o,
  input  logic     rsp_valid_i,
  output logic     rsp_ready_o,
  input  mem_rsp_t rsp_i
);

  localparam int unsigned INFLIGHT_W = $clog2(BUF_REGIONS + 1);

  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [REGION_W-1:0] region_t;

  // Stream position
  logic      [              CTX_W-1:0] ctx_q;
  logic      [         AXI_ADDR_W-1:0] end_addr_q;
  logic      [         AXI_ADDR_W-1:0] fetch_addr_q;
  logic      [         AXI_ADDR_W-1:0] read_addr_q;
  logic      [              OFS_W-1:0] ofs_q;
  logic      [              OFS_W-1:0] length_q;
  logic      [              OFS_W-1:0] left_q;
  logic                                running_q;
  logic                                err_q;
  logic                                flushing_q;

  // Buffer regions
  logic      [        BUF_REGIONS-1:0] region_busy_q;
  beat_idx_t                           first_q        [BUF_REGIONS];
  beat_idx_t                           last_q         [BUF_REGIONS];
  logic      [           BEAT_IDX_W:0] recv_q         [BUF_REGIONS];
  region_t                             issue_region_q;
  region_t                             read_region_q;
  logic      [         INFLIGHT_W-1:0] inflight_q;

  // Read side
  logic                                beat_valid_q;
  logic                                ram_re;
  logic      [         AXI_DATA_W-1:0] ram_rdata;
  logic                                ram_we;
  logic      [REGION_W+BEAT_IDX_W-1:0] ram_waddr;
  beat_idx_t                           read_beat;
  beat_idx_t                           next_beat;
  logic                                next_ready;
  logic                                byte_take;
  logic      [                    4:0] beat_left;
  logic                                beat_end;
  logic                                region_end;
  logic                                stream_end;

  // Issue side
  logic      [         AXI_ADDR_W-5:0] beats_left;
  beat_idx_t                           burst_first;
  beat_idx_t                           burst_last;
  logic                                issue;
  logic                                load;
  logic                                pend_q;
  logic                                stale_q;
  mem_req_t                            req_q;
  logic      [         INFLIGHT_W-1:0] inflight_next;
  logic                                rsp_take;

  // ==========================================================================
  // Burst issue
  // ==========================================================================

  // Bursts stay inside one 128-byte block, so they never cross 4 KB
  assign beats_left  = end_addr_q[AXI_ADDR_W-1:4] - fetch_addr_q[AXI_ADDR_W-1:4]
                     + {{(AXI_ADDR_W-5){1'b0}}, end_addr_q[3:0] != 4'd0};
  assign burst_first = fetch_addr_q[6:4];
  always_comb begin
    burst_last = 3'd7;
    if (beats_left < (AXI_ADDR_W - 4)'(8 - int'(burst_first))) begin
      burst_last = burst_first + beat_idx_t'(beats_left - 1'b1);
    end
  end

  // A burst is booked into its region when it is loaded into the request
  // register, which then holds it until taken, also across a restart
  assign load  = running_q && !stop_i && !flushing_q && !pend_q && !start_i
              && (fetch_addr_q < end_addr_q) && !region_busy_q[issue_region_q];
  assign issue = pend_q && req_ready_i;

  assign req_valid_o = pend_q;
  assign req_o = req_q;

  always_comb begin
    inflight_next = inflight_q;
    if (issue && !(rsp_take && rsp_i.last)) begin
      inflight_next = inflight_q + 1'b1;
    end else if (!issue && rsp_take && rsp_i.last) begin
      inflight_next = inflight_q - 1'b1;
    end
  end

  // ==========================================================================
  // Responses into the buffer
  // ==========================================================================

  // Responses of bursts issued before a restart are dropped
  assign rsp_ready_o = 1'b1;
  assign rsp_take = rsp_valid_i;
  assign ram_we = rsp_take && !flushing_q;
  assign ram_waddr = {
    region_t'(rsp_i.tag), first_q[region_t'(rsp_i.tag)] + beat_idx_t'(recv_q[region_t'(rsp_i.tag)])
  };

  hv_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(BUF_REGIONS * REGION_BEATS)
  ) u_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(rsp_i.data),
    .re_i   (ram_re),
    .raddr_i({read_region_q, next_beat}),
    .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Byte output
  // ==========================================================================

  // The RAM output register holds the current beat until the next read.
  // Bytes are offered up to the end of the beat, so a take never spans two.
  assign read_beat    = read_addr_q[6:4];
  assign stream_end   = (left_q == '0);
  assign beat_left    = 5'd16 - {1'b0, read_addr_q[3:0]};
  assign byte_valid_o = running_q && beat_valid_q && !stream_end;
  assign byte_ofs_o   = ofs_q;
  assign done_o       = running_q && stream_end;
  assign err_o        = err_q;
  assign busy_o       = (inflight_q != '0) || pend_q;

  always_comb begin
    bytes_o = '0;
    for (int i = 0; i < LANES; i++) begin
      if (int'(read_addr_q[3:0]) + i < 16) begin
        bytes_o[8*i+:8] = ram_rdata[8*(int'(read_addr_q[3:0])+i)+:8];
      end
    end
    byte_count_o = '0;
    if (byte_valid_o) begin
      byte_count_o = LANE_W'(LANES);
      if (beat_left < 5'(LANES)) begin
        byte_count_o = LANE_W'(beat_left);
      end
      if (left_q < OFS_W'(byte_count_o)) begin
        byte_count_o = LANE_W'(left_q);
      end
    end
  end

  assign byte_take  = byte_valid_o && (take_i != '0);
  assign beat_end   = byte_take && (5'(take_i) == beat_left);
  assign region_end = beat_end && (read_beat == last_q[read_region_q]);

  // Next beat to load: in this region, or the first of the next region
  always_comb begin
    next_beat = read_beat;
    if (beat_valid_q) begin
      next_beat = read_beat + 1'b1;
    end
    next_ready = region_busy_q[read_region_q]
              && ({1'b0, next_beat} - {1'b0, first_q[read_region_q]}
                  < recv_q[read_region_q])
              && (next_beat >= first_q[read_region_q]);
  end

  assign ram_re = running_q && !flushing_q && next_ready
               && (!beat_valid_q || (beat_end && !region_end));

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q          <= '0;
      end_addr_q     <= '0;
      fetch_addr_q   <= '0;
      read_addr_q    <= '0;
      ofs_q          <= '0;
      length_q       <= '0;
      left_q         <= '0;
      running_q      <= 1'b0;
      err_q          <= 1'b0;
      flushing_q     <= 1'b0;
      pend_q         <= 1'b0;
      stale_q        <= 1'b0;
      req_q          <= '0;
      region_busy_q  <= '0;
      issue_region_q <= '0;
      read_region_q  <= '0;
      inflight_q     <= '0;
      beat_valid_q   <= 1'b0;
      for (int i = 0; i < BUF_REGIONS; i++) begin
        first_q[i] <= '0;
        last_q[i]  <= '0;
        recv_q[i]  <= '0;
      end
    end else begin

      // In-flight bursts and the request register
      inflight_q <= inflight_next;
      if (issue) begin
        pend_q  <= 1'b0;
        stale_q <= 1'b0;
      end
      if (load) begin
        pend_q     <= 1'b1;
        stale_q    <= 1'b0;
        req_q      <= '0;
        req_q.ctx  <= ctx_q;
        req_q.win  <= WIN_BITSTREAM;
        req_q.addr <= {fetch_addr_q[AXI_ADDR_W-1:4], 4'h0};
        req_q.len  <= AXI_LEN_W'(burst_last - burst_first);
        req_q.tag  <= MEM_TAG_W'(issue_region_q);
      end
      if (flushing_q && inflight_next == '0 && !(pend_q && !issue)) begin
        flushing_q <= 1'b0;
      end

      if (start_i) begin
        ctx_q          <= ctx_i;
        end_addr_q     <= base_i + AXI_ADDR_W'(length_i);
        fetch_addr_q   <= base_i + AXI_ADDR_W'(ofs_i);
        read_addr_q    <= base_i + AXI_ADDR_W'(ofs_i);
        ofs_q          <= ofs_i;
        length_q       <= length_i;
        left_q         <= length_i - ofs_i;
        running_q      <= 1'b1;
        err_q          <= 1'b0;
        flushing_q     <= (inflight_next != '0) || (pend_q && !issue);
        stale_q        <= pend_q && !issue;
        region_busy_q  <= '0;
        issue_region_q <= '0;
        read_region_q  <= '0;
        beat_valid_q   <= 1'b0;
        for (int i = 0; i < BUF_REGIONS; i++) begin
          recv_q[i] <= '0;
        end
      end else begin

        // Booking
        if (load) begin
          region_busy_q[issue_region_q] <= 1'b1;
          first_q[issue_region_q]       <= burst_first;
          last_q[issue_region_q]        <= burst_last;
          recv_q[issue_region_q]        <= '0;
          issue_region_q                <= issue_region_q + 1'b1;
          fetch_addr_q                  <= {fetch_addr_q[AXI_ADDR_W-1:7] + 1'b1, 7'h00};
        end

        // Fill
        if (ram_we) begin
          recv_q[region_t'(rsp_i.tag)] <= recv_q[region_t'(rsp_i.tag)] + 1'b1;
          err_q                        <= err_q || rsp_i.err;
        end

        // Drain
        if (byte_take) begin
          read_addr_q <= read_addr_q + AXI_ADDR_W'(take_i);
          ofs_q       <= ofs_q + OFS_W'(take_i);
          left_q      <= left_q - OFS_W'(take_i);
        end
        if (region_end) begin
          region_busy_q[read_region_q] <= 1'b0;
          read_region_q                <= read_region_q + 1'b1;
        end
        if (ram_re) begin
          beat_valid_q <= 1'b1;
        end else if (beat_end) begin
          beat_valid_q <= 1'b0;
        end
        if (stop_i) begin
          running_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_HANDSHAKE(a_req, req_valid_o, req_ready_i, req_o)
  `HV_ASSERT(a_inflight_range, inflight_q <= INFLIGHT_W'(BUF_REGIONS))
  `HV_ASSERT(a_fill_busy, !ram_we || region_busy_q[region_t'(rsp_i.tag)])
  `HV_ASSERT(
    a_fill_range,
    !ram_we || (recv_q[region_t'(rsp_i.tag)] <= 4'(last_q[region_t'(rsp_i.tag)] - first_q[region_t'(rsp_i.tag)])))
  `HV_ASSERT(a_no_stray_rsp, !rsp_valid_i || inflight_q != '0)
  `HV_ASSERT(a_stale_flushing, !stale_q || flushing_q)
  `HV_ASSERT(a_take_count, take_i <= byte_count_o)
  `HV_ASSERT(a_left_match, !running_q || (left_q == length_q - ofs_q))
  `HV_ASSERT_KNOWN(a_req_valid_known, req_valid_o)

endmodule
