// ============================================================================
// hv_mc.sv : motion compensation with reference cache
// ============================================================================

`include "hv_assert.svh"

module hv_mc
  import hv_pkg::*;
  import hv_mc_pkg::*;
#(
  parameter int unsigned SETS = MC_SETS
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [NUM_CTX-1:0] drain_i,
  output logic [NUM_CTX-1:0] busy_o,

  // Records from the R stage queue
  input  logic    req_valid_i,
  output logic    req_ready_o,
  input  mb_rec_t req_i,

  // Slice parameter table
  output logic          sp_rd_valid_o,
  input  logic          sp_rd_ready_i,
  output sp_rd_t        sp_rd_o,
  input  logic          sp_rdata_valid_i,
  input  logic   [31:0] sp_rdata_i,

  // Memory read client RD_MC
  output logic     mc_req_valid_o,
  input  logic     mc_req_ready_i,
  output mem_req_t mc_req_o,
  input  logic     mc_rsp_valid_i,
  output logic     mc_rsp_ready_o,
  input  mem_rsp_t mc_rsp_i,

  // Prediction beats in the pixel beat order
  output logic                  pred_valid_o,
  input  logic                  pred_ready_i,
  output logic [AXI_DATA_W-1:0] pred_pix_o
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int unsigned CREDITS = 8;

  logic                                           win_valid;
  logic                                           win_ready;
  mc_win_t                                        win;

  logic                                           smp_valid;
  logic     [  WIN_LUMA-1:0][  WIN_LUMA-1:0][7:0] smp_luma;
  logic     [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cb;
  logic     [WIN_CHROMA-1:0][WIN_CHROMA-1:0][7:0] smp_cr;
  logic     [           1:0]                      smp_frac_x;
  logic     [           1:0]                      smp_frac_y;
  logic     [           2:0]                      smp_cfrac_x;
  logic     [           2:0]                      smp_cfrac_y;
  mc_side_t                                       smp_side;

  logic                                           ip_valid;
  logic     [          15:0][           7:0]      ip_luma;
  logic     [           3:0][           7:0]      ip_cb;
  logic     [           3:0][           7:0]      ip_cr;
  mc_side_t                                       ip_side;

  logic                                           absorb;
  logic                                           blk_valid;
  mc_blk_t                                        blk;
  logic                                           taken;
  logic     [           1:0]                      credit;

  logic     [   NUM_CTX-1:0]                      front_busy;
  logic     [   NUM_CTX-1:0]                      cache_busy;
  logic     [   NUM_CTX-1:0]                      interp_busy;
  logic     [   NUM_CTX-1:0]                      weight_busy;
  logic     [   NUM_CTX-1:0]                      out_busy;
  logic     [   NUM_CTX-1:0]                      clear;

  // ==========================================================================
  // Units
  // ==========================================================================

  hv_mc_front u_front (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .drain_i         (drain_i),
    .busy_o          (front_busy),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .req_i           (req_i),
    .sp_rd_valid_o   (sp_rd_valid_o),
    .sp_rd_ready_i   (sp_rd_ready_i),
    .sp_rd_o         (sp_rd_o),
    .sp_rdata_valid_i(sp_rdata_valid_i),
    .sp_rdata_i      (sp_rdata_i),
    .win_valid_o     (win_valid),
    .win_ready_i     (win_ready),
    .win_o           (win)
  );

  hv_mc_cache #(
    .CREDITS(CREDITS),
    .SETS   (SETS)
  ) u_cache (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .drain_i        (drain_i),
    .clear_i        (clear),
    .busy_o         (cache_busy),
    .win_valid_i    (win_valid),
    .win_ready_o    (win_ready),
    .win_i          (win),
    .mem_req_valid_o(mc_req_valid_o),
    .mem_req_ready_i(mc_req_ready_i),
    .mem_req_o      (mc_req_o),
    .mem_rsp_valid_i(mc_rsp_valid_i),
    .mem_rsp_ready_o(mc_rsp_ready_o),
    .mem_rsp_i      (mc_rsp_i),
    .smp_valid_o    (smp_valid),
    .smp_luma_o     (smp_luma),
    .smp_cb_o       (smp_cb),
    .smp_cr_o       (smp_cr),
    .smp_frac_x_o   (smp_frac_x),
    .smp_frac_y_o   (smp_frac_y),
    .smp_cfrac_x_o  (smp_cfrac_x),
    .smp_cfrac_y_o  (smp_cfrac_y),
    .smp_side_o     (smp_side),
    .credit_i       (credit)
  );

  hv_mc_interp u_interp (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .smp_valid_i  (smp_valid),
    .smp_luma_i   (smp_luma),
    .smp_cb_i     (smp_cb),
    .smp_cr_i     (smp_cr),
    .smp_frac_x_i (smp_frac_x),
    .smp_frac_y_i (smp_frac_y),
    .smp_cfrac_x_i(smp_cfrac_x),
    .smp_cfrac_y_i(smp_cfrac_y),
    .smp_side_i   (smp_side),
    .out_valid_o  (ip_valid),
    .out_luma_o   (ip_luma),
    .out_cb_o     (ip_cb),
    .out_cr_o     (ip_cr),
    .out_side_o   (ip_side),
    .busy_o       (interp_busy)
  );

  hv_mc_weight u_weight (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (ip_valid),
    .in_luma_i  (ip_luma),
    .in_cb_i    (ip_cb),
    .in_cr_i    (ip_cr),
    .in_side_i  (ip_side),
    .absorb_o   (absorb),
    .out_valid_o(blk_valid),
    .out_o      (blk),
    .busy_o     (weight_busy)
  );

  hv_mc_out #(
    .DEPTH(CREDITS)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .blk_valid_i (blk_valid),
    .blk_i       (blk),
    .credit_o    (taken),
    .pred_valid_o(pred_valid_o),
    .pred_ready_i(pred_ready_i),
    .pred_pix_o  (pred_pix_o),
    .busy_o      (out_busy)
  );

  assign credit = 2'(absorb) + 2'(taken);

  // ==========================================================================
  // Busy and drained contexts
  // ==========================================================================

  assign busy_o = front_busy | cache_busy | interp_busy | weight_busy | out_busy;

  // A drained context loses its lines once nothing of it is left inside
  assign clear  = drain_i & ~busy_o;

  `HV_ASSERT_HANDSHAKE(a_req, req_valid_i, req_ready_o, req_i)
  `HV_ASSERT_HANDSHAKE(a_mc_req, mc_req_valid_o, mc_req_ready_i, mc_req_o)

endmodule
