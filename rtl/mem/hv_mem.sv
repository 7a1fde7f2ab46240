// ============================================================================
// hv_mem.sv : memory unit, AXI4 master for every client
// ============================================================================

`include "hv_assert.svh"

module hv_mem
  import hv_pkg::*;
  import hv_mem_pkg::*;
#(
  parameter int unsigned N_RD = NUM_RD_CLIENTS,
  parameter int unsigned N_WR = NUM_WR_CLIENTS
) (
  input logic clk_i,
  input logic rst_ni,

  input glb_cfg_t               glb_cfg_i,
  input logic     [NUM_CTX-1:0] drain_i,

  // Window table ports of the read and write checks
  output logic     [1:0] win_re_o,
  output wt_addr_t [1:0] win_raddr_o,
  input  win_cfg_t [1:0] win_rdata_i,

  // Read clients
  input  logic     [N_RD-1:0] rd_req_valid_i,
  output logic     [N_RD-1:0] rd_req_ready_o,
  input  mem_req_t [N_RD-1:0] rd_req_i,
  output logic     [N_RD-1:0] rd_rsp_valid_o,
  input  logic     [N_RD-1:0] rd_rsp_ready_i,
  output mem_rsp_t [N_RD-1:0] rd_rsp_o,

  // Write clients
  input  logic      [N_WR-1:0] wreq_valid_i,
  output logic      [N_WR-1:0] wreq_ready_o,
  input  mem_req_t  [N_WR-1:0] wreq_i,
  input  logic      [N_WR-1:0] wdat_valid_i,
  output logic      [N_WR-1:0] wdat_ready_o,
  input  mem_wdat_t [N_WR-1:0] wdat_i,
  output logic      [N_WR-1:0] wrsp_valid_o,
  input  logic      [N_WR-1:0] wrsp_ready_i,
  output mem_wrsp_t [N_WR-1:0] wrsp_o,

  // Context status
  output logic [NUM_CTX-1:0] busy_o,
  output logic [NUM_CTX-1:0] wr_pending_o,
  output logic               err_valid_o,
  output logic [  CTX_W-1:0] err_ctx_o,
  output logic [  ERR_W-1:0] err_code_o,

  // AXI4 master: write address
  output logic [  AXI_ID_W-1:0] m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic                  m_axi_awlock_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic [           3:0] m_axi_awqos_o,
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,

  // AXI4 master: write data
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,

  // AXI4 master: write response
  input  logic [AXI_ID_W-1:0] m_axi_bid_i,
  input  logic [         1:0] m_axi_bresp_i,
  input  logic                m_axi_bvalid_i,
  output logic                m_axi_bready_o,

  // AXI4 master: read address
  output logic [  AXI_ID_W-1:0] m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic                  m_axi_arlock_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  output logic [           3:0] m_axi_arqos_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,

  // AXI4 master: read data
  input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o
);

  logic [NUM_CTX-1:0]            stop;

  logic [   N_RD-1:0]            rd_done;
  logic [   N_RD-1:0][CTX_W-1:0] rd_done_ctx;
  logic [   N_WR-1:0]            wr_done;
  logic [   N_WR-1:0][CTX_W-1:0] wr_done_ctx;

  logic                          rd_viol;
  logic [  CTX_W-1:0]            rd_viol_ctx;
  logic                          rd_axi_err;
  logic [  CTX_W-1:0]            rd_axi_err_ctx;
  logic                          wr_viol;
  logic [  CTX_W-1:0]            wr_viol_ctx;
  logic                          wr_axi_err;
  logic [  CTX_W-1:0]            wr_axi_err_ctx;

  // The paths are built for the client counts of hv_pkg
  if (N_RD != NUM_RD_CLIENTS || N_WR != NUM_WR_CLIENTS) begin : g_bad_count
    $error("hv_mem: client counts must match hv_pkg");
  end

  // ==========================================================================
  // Context status
  // ==========================================================================

  hv_mem_ctx u_ctx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .drain_i         (drain_i),
    .stop_o          (stop),
    .rd_req_valid_i  (rd_req_valid_i),
    .rd_req_ready_i  (rd_req_ready_o),
    .rd_req_i        (rd_req_i),
    .wreq_valid_i    (wreq_valid_i),
    .wreq_ready_i    (wreq_ready_o),
    .wreq_i          (wreq_i),
    .rd_done_i       (rd_done),
    .rd_done_ctx_i   (rd_done_ctx),
    .wr_done_i       (wr_done),
    .wr_done_ctx_i   (wr_done_ctx),
    .rd_viol_i       (rd_viol),
    .rd_viol_ctx_i   (rd_viol_ctx),
    .rd_axi_err_i    (rd_axi_err),
    .rd_axi_err_ctx_i(rd_axi_err_ctx),
    .wr_viol_i       (wr_viol),
    .wr_viol_ctx_i   (wr_viol_ctx),
    .wr_axi_err_i    (wr_axi_err),
    .wr_axi_err_ctx_i(wr_axi_err_ctx),
    .busy_o          (busy_o),
    .wr_pending_o    (wr_pending_o),
    .err_valid_o     (err_valid_o),
    .err_ctx_o       (err_ctx_o),
    .err_code_o      (err_code_o)
  );

  // ==========================================================================
  // Read path
  // ==========================================================================

  // Work-window reads that later writes wait for
  logic       [ TRK_DEPTH-1:0]                 trk_valid;
  trk_range_t [ TRK_DEPTH-1:0]                 trk;
  logic       [ TRK_DEPTH-1:0]                 trk_free;
  logic                                        trk_add;
  logic       [     TRK_W-1:0]                 trk_add_idx;
  trk_range_t                                  trk_add_range;

  // Response buffers
  logic       [      N_RD-1:0]                 rob_res;
  logic       [  BEAT_SHIFT:0]                 rob_beats;
  logic       [      N_RD-1:0][   ROB_PTR_W:0] rob_free;
  logic       [      N_RD-1:0][ ROB_PTR_W-1:0] rob_base;
  logic       [      N_RD-1:0]                 rob_desc_valid;
  logic       [      N_RD-1:0]                 rob_desc_ready;
  logic       [      N_RD-1:0][DESC_CNT_W-1:0] rob_desc_free;
  rob_desc_t                                   rob_desc;
  logic       [      N_RD-1:0]                 rob_wr;
  logic       [ ROB_PTR_W-1:0]                 rob_wr_ptr;
  logic       [AXI_DATA_W-1:0]                 rob_wr_data;
  logic                                        rob_wr_err;

  hv_mem_rd u_rd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .glb_cfg_i       (glb_cfg_i),
    .win_re_o        (win_re_o[0]),
    .win_raddr_o     (win_raddr_o[0]),
    .win_rdata_i     (win_rdata_i[0]),
    .stop_i          (stop),
    .req_valid_i     (rd_req_valid_i),
    .req_ready_o     (rd_req_ready_o),
    .req_i           (rd_req_i),
    .rob_res_o       (rob_res),
    .rob_beats_o     (rob_beats),
    .rob_free_i      (rob_free),
    .rob_base_i      (rob_base),
    .rob_desc_valid_o(rob_desc_valid),
    .rob_desc_ready_i(rob_desc_ready),
    .rob_desc_free_i (rob_desc_free),
    .rob_desc_o      (rob_desc),
    .rob_wr_o        (rob_wr),
    .rob_wr_ptr_o    (rob_wr_ptr),
    .rob_wr_data_o   (rob_wr_data),
    .rob_wr_err_o    (rob_wr_err),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .trk_valid_o     (trk_valid),
    .trk_o           (trk),
    .trk_free_o      (trk_free),
    .trk_add_o       (trk_add),
    .trk_add_idx_o   (trk_add_idx),
    .trk_add_range_o (trk_add_range),
    .viol_o          (rd_viol),
    .viol_ctx_o      (rd_viol_ctx),
    .axi_err_o       (rd_axi_err),
    .axi_err_ctx_o   (rd_axi_err_ctx)
  );

  for (genvar c = 0; c < N_RD; c++) begin : g_rob
    hv_mem_rob u_rob (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stop_i      (stop),
      .res_valid_i (rob_res[c]),
      .res_beats_i (rob_beats),
      .free_o      (rob_free[c]),
      .base_o      (rob_base[c]),
      .desc_valid_i(rob_desc_valid[c]),
      .desc_ready_o(rob_desc_ready[c]),
      .desc_free_o (rob_desc_free[c]),
      .desc_i      (rob_desc),
      .wr_valid_i  (rob_wr[c]),
      .wr_ptr_i    (rob_wr_ptr),
      .wr_data_i   (rob_wr_data),
      .wr_err_i    (rob_wr_err),
      .rsp_valid_o (rd_rsp_valid_o[c]),
      .rsp_ready_i (rd_rsp_ready_i[c]),
      .rsp_o       (rd_rsp_o[c]),
      .done_o      (rd_done[c]),
      .done_ctx_o  (rd_done_ctx[c])
    );
  end

  // ==========================================================================
  // Write path
  // ==========================================================================

  logic                                 wr_open;
  logic      [N_WR-1:0]                 dat_valid;
  logic      [N_WR-1:0]                 dat_pop;
  mem_wdat_t [N_WR-1:0]                 dat;
  logic      [N_WR-1:0][WDAT_CNT_W-1:0] dat_count;

  for (genvar c = 0; c < N_WR; c++) begin : g_wbuf
    hv_mem_wbuf u_wbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .open_i      (wr_open),
      .wdat_valid_i(wdat_valid_i[c]),
      .wdat_ready_o(wdat_ready_o[c]),
      .wdat_i      (wdat_i[c]),
      .dat_valid_o (dat_valid[c]),
      .dat_pop_i   (dat_pop[c]),
      .dat_o       (dat[c]),
      .dat_count_o (dat_count[c])
    );
  end

  hv_mem_wr u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .glb_cfg_i      (glb_cfg_i),
    .win_re_o       (win_re_o[1]),
    .win_raddr_o    (win_raddr_o[1]),
    .win_rdata_i    (win_rdata_i[1]),
    .trk_valid_i    (trk_valid),
    .trk_i          (trk),
    .trk_free_i     (trk_free),
    .trk_add_i      (trk_add),
    .trk_add_idx_i  (trk_add_idx),
    .trk_add_range_i(trk_add_range),
    .wreq_valid_i   (wreq_valid_i),
    .wreq_ready_o   (wreq_ready_o),
    .wreq_i         (wreq_i),
    .wrsp_valid_o   (wrsp_valid_o),
    .wrsp_ready_i   (wrsp_ready_i),
    .wrsp_o         (wrsp_o),
    .open_o         (wr_open),
    .dat_valid_i    (dat_valid),
    .dat_pop_o      (dat_pop),
    .dat_i          (dat),
    .dat_count_i    (dat_count),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .done_o         (wr_done),
    .done_ctx_o     (wr_done_ctx),
    .viol_o         (wr_viol),
    .viol_ctx_o     (wr_viol_ctx),
    .axi_err_o      (wr_axi_err),
    .axi_err_ctx_o  (wr_axi_err_ctx)
  );

  // Fixed burst attributes
  assign m_axi_awsize_o  = 3'd4;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_awqos_o   = 4'd0;
  assign m_axi_arsize_o  = 3'd4;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arqos_o   = 4'd0;

  // ==========================================================================
  // Checks
  // ==========================================================================

  for (genvar c = 0; c < N_RD; c++) begin : g_rd_chk
    `HV_ASSERT_HANDSHAKE(a_rd_req, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c])
    `HV_ASSERT_HANDSHAKE(a_rd_rsp, rd_rsp_valid_o[c], rd_rsp_ready_i[c], rd_rsp_o[c])
  end
  for (genvar c = 0; c < N_WR; c++) begin : g_wr_chk
    `HV_ASSERT_HANDSHAKE(a_wreq, wreq_valid_i[c], wreq_ready_o[c], wreq_i[c])
  end

endmodule
