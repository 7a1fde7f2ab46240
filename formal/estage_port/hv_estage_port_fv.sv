// ============================================================================
// hv_estage_port_fv.sv : save write beats against their requests
// ============================================================================

module hv_estage_port_fv
  import hv_pkg::*;
  import hv_estage_pkg::*;
(
  input logic clk_i,

  // Free inputs of the solver
  input logic     quit_i,
  input logic     wreq_valid_i,
  input logic     wreq_len_i,
  input logic     wdat_valid_i,
  input logic     mem_wreq_ready_i,
  input logic     mem_wdat_ready_i,
  input logic     mem_wrsp_valid_i
);

  localparam int unsigned CNT_W = 6;

  // ==========================================================================
  // Reset for the first cycle
  // ==========================================================================

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // ==========================================================================
  // Port under proof, unit 0 the only writer
  // ==========================================================================

  logic      [UNITS-1:0] u_wreq_valid;
  mem_req_t  [UNITS-1:0] u_wreq;
  logic      [UNITS-1:0] u_wdat_valid;
  mem_wdat_t [UNITS-1:0] u_wdat;
  logic      [UNITS-1:0] unit_wreq_ready_all;
  logic      [UNITS-1:0] unit_wdat_ready_all;
  logic                  unit_wreq_ready;
  logic                  unit_wdat_ready;
  logic                  esv_wreq_valid;
  mem_req_t              esv_wreq;
  logic                  esv_wdat_valid;
  mem_wdat_t             esv_wdat;
  logic                  writes_open;
  logic                  unit_beat_last;

  always_comb begin
    u_wreq_valid        = '0;
    u_wreq              = '0;
    u_wdat_valid        = '0;
    u_wdat              = '0;
    u_wreq_valid[0]     = wreq_valid_i;
    u_wreq[0].len       = AXI_LEN_W'(wreq_len_i);
    u_wdat_valid[0]     = wdat_valid_i;
    u_wdat[0].last      = unit_beat_last;
  end

  hv_estage_port u_port (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .quit_i           (quit_i),
    .restore_req_i    ('0),
    .restore_drop_i   ('0),
    .u_req_valid_i    ('0),
    .u_req_i          ('0),
    .u_rsp_ready_i    ('1),
    .u_wreq_valid_i   (u_wreq_valid),
    .u_wreq_i         (u_wreq),
    .u_wdat_valid_i   (u_wdat_valid),
    .u_wdat_i         (u_wdat),
    .u_wrsp_ready_i   ('1),
    .unit_req_ready_o (),
    .unit_rsp_valid_o (),
    .unit_wreq_ready_o(unit_wreq_ready_all),
    .unit_wdat_ready_o(unit_wdat_ready_all),
    .unit_wrsp_valid_o(),
    .esv_req_valid_o  (),
    .esv_req_ready_i  (1'b0),
    .esv_req_o        (),
    .esv_rsp_valid_i  (1'b0),
    .esv_rsp_ready_o  (),
    .esv_rsp_i        ('0),
    .esv_wreq_valid_o (esv_wreq_valid),
    .esv_wreq_ready_i (mem_wreq_ready_i),
    .esv_wreq_o       (esv_wreq),
    .esv_wdat_valid_o (esv_wdat_valid),
    .esv_wdat_ready_i (mem_wdat_ready_i),
    .esv_wdat_o       (esv_wdat),
    .esv_wrsp_valid_i (mem_wrsp_valid_i),
    .esv_wrsp_ready_o (),
    .esv_wrsp_i       ('0),
    .reads_open_o     (),
    .writes_open_o    (writes_open),
    .answers_owed_o   (),
    .unit_done_i      ('0),
    .err_clear_i      (1'b0),
    .err_o            ()
  );

  assign unit_wreq_ready = unit_wreq_ready_all[0];
  assign unit_wdat_ready = unit_wdat_ready_all[0];

  // ==========================================================================
  // Unit side: a request first shown commits its beats
  // ==========================================================================

  logic             req_held_q;
  logic             len_held_q;
  logic             dat_held_q;
  logic [CNT_W-1:0] committed_q;
  logic [CNT_W-1:0] beats_q;
  logic             second_beat_q;
  logic             quit_q;
  logic             req_first;
  logic             unit_dat_take;

  // Lengths of the bursts whose last beat has not left the unit
  logic [1:0]       len_queue_q;
  logic [1:0]       len_count_q;
  logic [1:0]       len_queue_d;
  logic [1:0]       len_count_d;

  assign req_first      = wreq_valid_i && !req_held_q;
  assign unit_dat_take  = wdat_valid_i && unit_wdat_ready;
  assign unit_beat_last = second_beat_q || !len_queue_q[0];

  always_comb begin
    len_queue_d = len_queue_q;
    len_count_d = len_count_q;
    if (unit_dat_take && unit_beat_last) begin
      len_queue_d = {1'b0, len_queue_d[1]};
      len_count_d = len_count_d - 2'd1;
    end
    if (req_first) begin
      len_queue_d[len_count_d[0]] = wreq_len_i;
      len_count_d                 = len_count_d + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_held_q    <= 1'b0;
      len_held_q    <= 1'b0;
      dat_held_q    <= 1'b0;
      committed_q   <= '0;
      beats_q       <= '0;
      second_beat_q <= 1'b0;
      quit_q        <= 1'b0;
      len_queue_q   <= '0;
      len_count_q   <= '0;
    end else begin
      req_held_q  <= wreq_valid_i && !unit_wreq_ready;
      len_held_q  <= wreq_len_i;
      dat_held_q  <= wdat_valid_i && !unit_wdat_ready;
      quit_q      <= quit_q || quit_i;
      len_queue_q <= len_queue_d;
      len_count_q <= len_count_d;
      if (req_first) begin
        committed_q <= committed_q + CNT_W'(wreq_len_i) + CNT_W'(1);
      end
      if (unit_dat_take) begin
        beats_q       <= beats_q + CNT_W'(1);
        second_beat_q <= !unit_beat_last;
      end
    end
  end

  // ==========================================================================
  // Memory side: beats owed by the requests it took
  // ==========================================================================

  logic signed [CNT_W:0] owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q
              + ((esv_wreq_valid && mem_wreq_ready_i) ? (CNT_W + 1)'(esv_wreq.len) + 7'sd1 : 7'sd0)
              - ((esv_wdat_valid && mem_wdat_ready_i) ? 7'sd1 : 7'sd0);
    end
  end

  // ==========================================================================
  // Constraints and property
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Requests and beats held until taken, at most two bursts open, a
      // burst's beats offered from the cycle after its request is shown
      if (req_held_q) assume (wreq_valid_i && (wreq_len_i == len_held_q));
      if (dat_held_q) assume (wdat_valid_i);
      if (len_count_q == 2'd2) assume (!req_first);
      if (wdat_valid_i) assume (beats_q != committed_q);
      if (quit_q) assume (quit_i);
      // The memory answers only writes it took
      if (mem_wrsp_valid_i) assume (writes_open);
    end
  end

  // Once every beat and request has left the unit and the port offers
  // nothing more, the memory holds exactly the beats of the requests it took
  always_ff @(posedge clk_i) begin
    if (rst_ni && !wreq_valid_i && (beats_q == committed_q) && !wdat_valid_i && !esv_wreq_valid
        && !esv_wdat_valid) begin
      a_beats_match : assert (owed_q == '0);
    end
  end

  // After a quit the unit never waits for the memory
  always_ff @(posedge clk_i) begin
    if (rst_ni && quit_i && wdat_valid_i) begin
      a_quit_beat_taken : assert (unit_wdat_ready);
    end
    if (rst_ni && quit_i && wreq_valid_i && (len_count_q == (req_held_q ? 2'd1 : 2'd0))) begin
      a_quit_req_taken : assert (unit_wreq_ready);
    end
  end

endmodule
