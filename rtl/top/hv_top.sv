// ============================================================================
// hv_top.sv : Harpswell-VDEC top level
// ============================================================================

`include "hv_assert.svh"

module hv_top
  import hv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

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
  output logic                  m_axi_rready_o,

  // AXI4-Lite slave
  input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [              2:0] s_axil_awprot_i,
  input  logic                     s_axil_awvalid_i,
  output logic                     s_axil_awready_o,
  input  logic [  AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
  input  logic                     s_axil_wvalid_i,
  output logic                     s_axil_wready_o,
  output logic [              1:0] s_axil_bresp_o,
  output logic                     s_axil_bvalid_o,
  input  logic                     s_axil_bready_i,
  input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [              2:0] s_axil_arprot_i,
  input  logic                     s_axil_arvalid_i,
  output logic                     s_axil_arready_o,
  output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [              1:0] s_axil_rresp_o,
  output logic                     s_axil_rvalid_o,
  input  logic                     s_axil_rready_i,

  // Interrupt
  output logic irq_o
);


  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  hv_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );


  // ==========================================================================
  // Memory clients
  // ==========================================================================

  logic       [NUM_RD_CLIENTS-1:0]                rd_req_valid;
  logic       [NUM_RD_CLIENTS-1:0]                rd_req_ready;
  mem_req_t   [NUM_RD_CLIENTS-1:0]                rd_req;
  logic       [NUM_RD_CLIENTS-1:0]                rd_rsp_valid;
  logic       [NUM_RD_CLIENTS-1:0]                rd_rsp_ready;
  mem_rsp_t   [NUM_RD_CLIENTS-1:0]                rd_rsp;
  logic       [NUM_WR_CLIENTS-1:0]                wreq_valid;
  logic       [NUM_WR_CLIENTS-1:0]                wreq_ready;
  mem_req_t   [NUM_WR_CLIENTS-1:0]                wreq;
  logic       [NUM_WR_CLIENTS-1:0]                wdat_valid;
  logic       [NUM_WR_CLIENTS-1:0]                wdat_ready;
  mem_wdat_t  [NUM_WR_CLIENTS-1:0]                wdat;
  logic       [NUM_WR_CLIENTS-1:0]                wrsp_valid;
  logic       [NUM_WR_CLIENTS-1:0]                wrsp_ready;
  mem_wrsp_t  [NUM_WR_CLIENTS-1:0]                wrsp;

  // ==========================================================================
  // Configuration, scheduling and status
  // ==========================================================================

  ctx_cfg_t   [       NUM_CTX-1:0]                ctx_cfg;
  logic       [      WT_PORTS-1:0]                win_re;
  wt_addr_t   [      WT_PORTS-1:0]                win_raddr;
  win_cfg_t   [      WT_PORTS-1:0]                win_rdata;
  glb_cfg_t                                       glb_cfg;
  logic                                           glb_enable;
  logic       [       NUM_CTX-1:0][         15:0] desc_pi;
  logic       [       NUM_CTX-1:0][         15:0] comp_ci;
  logic       [       NUM_CTX-1:0]                halt_req;
  logic                                           slot_rel_valid;
  logic       [         CTX_W-1:0]                slot_rel_ctx;
  logic       [        SLOT_W-1:0]                slot_rel_slot;
  ctx_state_e [       NUM_CTX-1:0]                ctx_state;
  logic       [       NUM_CTX-1:0]                job_running;
  logic       [       NUM_CTX-1:0]                backlogged;
  logic       [       NUM_CTX-1:0][         15:0] desc_ci;
  logic       [       NUM_CTX-1:0][         15:0] comp_pi;
  logic       [       NUM_CTX-1:0]                irq_set;
  logic       [       NUM_CTX-1:0][    ERR_W-1:0] err_set;
  logic                                           stat_valid;
  logic       [         CTX_W-1:0]                stat_ctx;
  logic       [        MBADDR_W:0]                stat_mbs;
  logic       [        MBADDR_W:0]                stat_conceal;
  logic       [              47:0]                stat_cycles;
  logic                                           stat_error;
  logic       [       NUM_CTX-1:0]                slot_free;
  logic       [       NUM_CTX-1:0][NUM_SLOTS-1:0] slot_held;
  logic       [       NUM_CTX-1:0]                drain;
  logic       [       NUM_CTX-1:0]                mem_drain;
  logic       [       NUM_CTX-1:0]                estage_busy;
  logic       [       NUM_CTX-1:0]                rstage_busy;
  logic       [       NUM_CTX-1:0]                e2r_busy;
  logic       [       NUM_CTX-1:0]                dstage_busy;
  logic       [       NUM_CTX-1:0]                mem_busy;
  logic       [       NUM_CTX-1:0]                wr_pending;
  logic                                           mem_err_valid;
  logic       [         CTX_W-1:0]                mem_err_ctx;
  logic       [         ERR_W-1:0]                mem_err_code;
  logic                                           late_err_valid;
  logic       [         CTX_W-1:0]                late_err_ctx;
  logic       [         ERR_W-1:0]                late_err_code;

  // Scheduler to E stage
  logic                                           grant_valid;
  logic                                           grant_ready;
  grant_t                                         grant;
  logic                                           sp_valid;
  sp_req_t                                        sp_req;
  logic                                           sp_ack;
  logic                                           sp_yield;
  logic                                           switched;
  logic                                           job_done_valid;
  logic                                           job_done_ready;
  job_done_t                                      job_done;
  logic                                           sched_done_valid;
  logic                                           sched_done_ready;
  logic                                           fence_valid;
  logic       [         CTX_W-1:0]                fence_ctx;
  logic       [       NUM_CTX-1:0]                fence_busy;
  logic       [       NUM_CTX-1:0]                fence_wait;
  logic       [       NUM_CTX-1:0]                mark_wait;
  logic                                           stop;
  logic                                           out_valid;
  logic                                           out_ready;
  out_rec_t                                       out_rec;
  logic       [         CTX_W-1:0]                out_ctx;

  hv_regs u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .irq_o           (irq_o),
    .ctx_cfg_o       (ctx_cfg),
    .win_re_i        (win_re),
    .win_raddr_i     (win_raddr),
    .win_rdata_o     (win_rdata),
    .glb_cfg_o       (glb_cfg),
    .glb_enable_o    (glb_enable),
    .desc_pi_o       (desc_pi),
    .comp_ci_o       (comp_ci),
    .halt_req_o      (halt_req),
    .slot_rel_valid_o(slot_rel_valid),
    .slot_rel_ctx_o  (slot_rel_ctx),
    .slot_rel_slot_o (slot_rel_slot),
    .ctx_state_i     (ctx_state),
    .job_running_i   (job_running),
    .backlogged_i    (backlogged),
    .desc_ci_i       (desc_ci),
    .comp_pi_i       (comp_pi),
    .irq_set_i       (irq_set),
    .err_set_i       (err_set),
    .stat_valid_i    (stat_valid),
    .stat_ctx_i      (stat_ctx),
    .stat_mbs_i      (stat_mbs),
    .stat_conceal_i  (stat_conceal),
    .stat_cycles_i   (stat_cycles),
    .stat_error_i    (stat_error),
    .slot_free_i     (slot_free),
    .slot_held_i     (slot_held)
  );

  hv_sched u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ctx_cfg_i        (ctx_cfg),
    .win_re_o         (win_re[WT_SCHED]),
    .win_raddr_o      (win_raddr[WT_SCHED]),
    .win_rdata_i      (win_rdata[WT_SCHED]),
    .glb_cfg_i        (glb_cfg),
    .glb_enable_i     (glb_enable),
    .desc_pi_i        (desc_pi),
    .comp_ci_i        (comp_ci),
    .halt_req_i       (halt_req),
    .ctx_state_o      (ctx_state),
    .job_running_o    (job_running),
    .backlogged_o     (backlogged),
    .desc_ci_o        (desc_ci),
    .comp_pi_o        (comp_pi),
    .irq_set_o        (irq_set),
    .err_set_o        (err_set),
    .stat_valid_o     (stat_valid),
    .stat_ctx_o       (stat_ctx),
    .stat_mbs_o       (stat_mbs),
    .stat_conceal_o   (stat_conceal),
    .stat_cycles_o    (stat_cycles),
    .stat_error_o     (stat_error),
    .drain_o          (drain),
    .mem_drain_o      (mem_drain),
    .estage_busy_i    (estage_busy),
    .rstage_busy_i    (rstage_busy | e2r_busy | fence_busy),
    .dstage_busy_i    (dstage_busy),
    .mem_busy_i       (mem_busy),
    .wr_pending_i     (wr_pending),
    .mem_err_valid_i  (mem_err_valid),
    .mem_err_ctx_i    (mem_err_ctx),
    .mem_err_code_i   (mem_err_code),
    .late_err_valid_i (late_err_valid),
    .late_err_ctx_i   (late_err_ctx),
    .late_err_code_i  (late_err_code),
    .slot_free_i      (slot_free),
    .grant_valid_o    (grant_valid),
    .grant_ready_i    (grant_ready),
    .grant_o          (grant),
    .sp_valid_i       (sp_valid),
    .sp_i             (sp_req),
    .sp_ack_o         (sp_ack),
    .sp_yield_o       (sp_yield),
    .switched_i       (switched),
    .job_done_valid_i (sched_done_valid),
    .job_done_ready_o (sched_done_ready),
    .job_done_i       (job_done),
    .fence_valid_i    (fence_valid),
    .fence_ctx_i      (fence_ctx),
    .mark_wait_i      (mark_wait),
    .fence_wait_o     (fence_wait),
    .stop_o           (stop),
    .out_valid_i      (out_valid),
    .out_ready_o      (out_ready),
    .out_i            (out_rec),
    .out_ctx_i        (out_ctx),
    .desc_req_valid_o (rd_req_valid[RD_SCHED]),
    .desc_req_ready_i (rd_req_ready[RD_SCHED]),
    .desc_req_o       (rd_req[RD_SCHED]),
    .desc_rsp_valid_i (rd_rsp_valid[RD_SCHED]),
    .desc_rsp_ready_o (rd_rsp_ready[RD_SCHED]),
    .desc_rsp_i       (rd_rsp[RD_SCHED]),
    .comp_wreq_valid_o(wreq_valid[WR_SCHED]),
    .comp_wreq_ready_i(wreq_ready[WR_SCHED]),
    .comp_wreq_o      (wreq[WR_SCHED]),
    .comp_wdat_valid_o(wdat_valid[WR_SCHED]),
    .comp_wdat_ready_i(wdat_ready[WR_SCHED]),
    .comp_wdat_o      (wdat[WR_SCHED]),
    .comp_wrsp_valid_i(wrsp_valid[WR_SCHED]),
    .comp_wrsp_ready_o(wrsp_ready[WR_SCHED]),
    .comp_wrsp_i      (wrsp[WR_SCHED])
  );

  // ==========================================================================
  // Memory unit
  // ==========================================================================

  hv_mem u_mem (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .glb_cfg_i      (glb_cfg),
    .win_re_o       (win_re[WT_MEM_WR:WT_MEM_RD]),
    .win_raddr_o    (win_raddr[WT_MEM_WR:WT_MEM_RD]),
    .win_rdata_i    (win_rdata[WT_MEM_WR:WT_MEM_RD]),
    .drain_i        (mem_drain),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_rsp_valid_o (rd_rsp_valid),
    .rd_rsp_ready_i (rd_rsp_ready),
    .rd_rsp_o       (rd_rsp),
    .wreq_valid_i   (wreq_valid),
    .wreq_ready_o   (wreq_ready),
    .wreq_i         (wreq),
    .wdat_valid_i   (wdat_valid),
    .wdat_ready_o   (wdat_ready),
    .wdat_i         (wdat),
    .wrsp_valid_o   (wrsp_valid),
    .wrsp_ready_i   (wrsp_ready),
    .wrsp_o         (wrsp),
    .busy_o         (mem_busy),
    .wr_pending_o   (wr_pending),
    .err_valid_o    (mem_err_valid),
    .err_ctx_o      (mem_err_ctx),
    .err_code_o     (mem_err_code),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awlock_o (m_axi_awlock_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_awqos_o  (m_axi_awqos_o),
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
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arlock_o (m_axi_arlock_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_arqos_o  (m_axi_arqos_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o)
  );

  // ==========================================================================
  // Slice parameter table, coefficient buffer, E-to-R records
  // ==========================================================================

  localparam int unsigned SP_RD_R = 0;
  localparam int unsigned SP_RD_D = 1;
  localparam int unsigned SP_RD_MC = 2;
  localparam int unsigned SP_RD_E = 3;
  localparam int unsigned SP_RD_N = 4;
  localparam int unsigned SP_FREE_E = 0;
  localparam int unsigned SP_FREE_D = 1;

  logic                                sp_alloc_req;
  logic                                sp_alloc_gnt;
  logic   [SP_TAG_W-1:0]               sp_alloc_tag;
  logic   [         1:0]               sp_free_valid;
  logic   [         1:0][SP_TAG_W-1:0] sp_free_tag;
  logic                                sp_wr_valid;
  sp_wr_t                              sp_wr;
  logic   [ SP_RD_N-1:0]               sp_rd_valid;
  logic   [ SP_RD_N-1:0]               sp_rd_ready;
  sp_rd_t [ SP_RD_N-1:0]               sp_rd;
  logic   [ SP_RD_N-1:0]               sp_rdata_valid;
  logic   [        31:0]               sp_rdata;
  logic   [SP_ROW_W-1:0]               sp_rdata_row;

  hv_sptab #(
    .NUM_RD  (SP_RD_N),
    .NUM_FREE(2),
    .ROW_RD  (SP_RD_N'(1) << SP_RD_E)
  ) u_sptab (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .alloc_req_i  (sp_alloc_req),
    .alloc_gnt_o  (sp_alloc_gnt),
    .alloc_tag_o  (sp_alloc_tag),
    .free_valid_i (sp_free_valid),
    .free_tag_i   (sp_free_tag),
    .wr_valid_i   (sp_wr_valid),
    .wr_i         (sp_wr),
    .rd_valid_i   (sp_rd_valid),
    .rd_ready_o   (sp_rd_ready),
    .rd_i         (sp_rd),
    .rdata_valid_o(sp_rdata_valid),
    .rdata_o      (sp_rdata),
    .rdata_row_o  (sp_rdata_row),
    .busy_o       ()
  );

  logic                                          coef_wr_ready;
  logic                                          coef_wr_valid;
  coef_wr_t                                      coef_wr;
  logic                                          coef_commit;
  logic                                          coef_discard;
  logic                                          coef_rd_avail;
  logic                                          coef_rd_en;
  logic        [COEF_RD_ADDR_W-1:0]              coef_rd_addr;
  logic signed [ COEF_RD_LANES-1:0][LEVEL_W-1:0] coef_rd_data;
  logic                                          coef_release;

  hv_coefbuf u_coefbuf (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .wr_ready_o(coef_wr_ready),
    .wr_valid_i(coef_wr_valid),
    .wr_i      (coef_wr),
    .commit_i  (coef_commit),
    .discard_i (coef_discard),
    .rd_avail_o(coef_rd_avail),
    .rd_en_i   (coef_rd_en),
    .rd_addr_i (coef_rd_addr),
    .rd_data_o (coef_rd_data),
    .release_i (coef_release)
  );

  // Job markers have entries of their own behind those of E
  localparam int unsigned MARK_SLOTS = 2;
  localparam int unsigned BUF_DEPTH = E2R_DEPTH + MARK_SLOTS;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  logic                    e_mb_valid;
  logic                    e_mb_ready;
  mb_rec_t                 e_mb;
  logic                    buf_valid;
  logic                    buf_ready;
  mb_rec_t                 buf_rec;
  logic                    head_hold;
  logic                    r_in_ready;
  logic                    r_mb_valid;
  logic                    r_mb_ready;
  mb_rec_t                 r_mb;
  logic    [BUF_CNT_W-1:0] buf_count;
  logic    [E2R_CNT_W-1:0] e2r_count;

  hv_fifo #(
    .T    (mb_rec_t),
    .DEPTH(BUF_DEPTH)
  ) u_e2r (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .flush_i    (1'b0),
    .in_valid_i (buf_valid),
    .in_ready_o (buf_ready),
    .in_data_i  (buf_rec),
    .out_valid_o(r_mb_valid),
    .out_ready_i(r_mb_ready),
    .out_data_o (r_mb),
    .count_o    (buf_count)
  );

  // Records of a context's next job wait at the head until the job before
  // has its fence (hv_sched_fence)
  assign r_mb_ready = r_in_ready && !head_hold;

  // Records per context in the E-to-R buffer, and the one E offers, count as
  // work of R, so no job record is written ahead of its macroblocks
  logic [NUM_CTX-1:0][BUF_CNT_W-1:0] e2r_count_q;
  logic                              e2r_push;
  logic                              e2r_pop;

  assign e2r_push = buf_valid && buf_ready;
  assign e2r_pop  = r_mb_valid && r_mb_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      e2r_count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        case ({
          e2r_push && (buf_rec.hdr.ctx == CTX_W'(c)), e2r_pop && (r_mb.hdr.ctx == CTX_W'(c))
        })
          2'b10:   e2r_count_q[c] <= e2r_count_q[c] + 1'b1;
          2'b01:   e2r_count_q[c] <= e2r_count_q[c] - 1'b1;
          default: e2r_count_q[c] <= e2r_count_q[c];
        endcase
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      e2r_busy[c] = (e2r_count_q[c] != '0) || (e_mb_valid && (e_mb.hdr.ctx == CTX_W'(c)));
    end
  end

  // ==========================================================================
  // E stage
  // ==========================================================================

  // The MVP's co-located reads of a job may name the slot that the job
  // before it in the same context is still writing, so its frame-store reads
  // of a context wait while that job has R or D writes without their
  // responses (Interface Specification, section 8.1, rule O2)
  logic mvp_req_valid;
  logic mvp_req_ready;
  logic mvp_req_hold;

  assign mvp_req_hold         = fence_wait[rd_req[RD_MVP].ctx] && (rd_req[RD_MVP].win == WIN_FRAME);
  assign rd_req_valid[RD_MVP] = mvp_req_valid && !mvp_req_hold;
  assign mvp_req_ready        = rd_req_ready[RD_MVP] && !mvp_req_hold;

  hv_estage u_estage (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ctx_cfg_i        (ctx_cfg),
    .win_re_o         (win_re[WT_ESTAGE]),
    .win_raddr_o      (win_raddr[WT_ESTAGE]),
    .win_rdata_i      (win_rdata[WT_ESTAGE]),
    .glb_cfg_i        (glb_cfg),
    .drain_i          (drain),
    .grant_valid_i    (grant_valid),
    .grant_ready_o    (grant_ready),
    .grant_i          (grant),
    .sp_valid_o       (sp_valid),
    .sp_o             (sp_req),
    .sp_ack_i         (sp_ack),
    .sp_yield_i       (sp_yield),
    .switched_o       (switched),
    .job_done_valid_o (job_done_valid),
    .job_done_ready_i (job_done_ready),
    .job_done_o       (job_done),
    .stop_i           (stop),
    .out_valid_o      (out_valid),
    .out_ready_i      (out_ready),
    .out_o            (out_rec),
    .out_ctx_o        (out_ctx),
    .slot_rel_valid_i (slot_rel_valid),
    .slot_rel_ctx_i   (slot_rel_ctx),
    .slot_rel_slot_i  (slot_rel_slot),
    .slot_free_o      (slot_free),
    .slot_held_o      (slot_held),
    .spt_alloc_req_o  (sp_alloc_req),
    .spt_alloc_gnt_i  (sp_alloc_gnt),
    .spt_alloc_tag_i  (sp_alloc_tag),
    .spt_wr_valid_o   (sp_wr_valid),
    .spt_wr_o         (sp_wr),
    .spt_free_valid_o (sp_free_valid[SP_FREE_E]),
    .spt_free_tag_o   (sp_free_tag[SP_FREE_E]),
    .spt_rd_valid_o   (sp_rd_valid[SP_RD_E]),
    .spt_rd_ready_i   (sp_rd_ready[SP_RD_E]),
    .spt_rd_o         (sp_rd[SP_RD_E]),
    .spt_rdata_valid_i(sp_rdata_valid[SP_RD_E]),
    .spt_rdata_i      (sp_rdata_row),
    .coef_wr_valid_o  (coef_wr_valid),
    .coef_wr_ready_i  (coef_wr_ready),
    .coef_wr_o        (coef_wr),
    .coef_commit_o    (coef_commit),
    .coef_discard_o   (coef_discard),
    .mb_valid_o       (e_mb_valid),
    .mb_ready_i       (e_mb_ready),
    .mb_o             (e_mb),
    .e2r_count_i      (e2r_count),
    .bsfe_req_valid_o (rd_req_valid[RD_BSFE]),
    .bsfe_req_ready_i (rd_req_ready[RD_BSFE]),
    .bsfe_req_o       (rd_req[RD_BSFE]),
    .bsfe_rsp_valid_i (rd_rsp_valid[RD_BSFE]),
    .bsfe_rsp_ready_o (rd_rsp_ready[RD_BSFE]),
    .bsfe_rsp_i       (rd_rsp[RD_BSFE]),
    .bsfe_wreq_valid_o(wreq_valid[WR_BSFE]),
    .bsfe_wreq_ready_i(wreq_ready[WR_BSFE]),
    .bsfe_wreq_o      (wreq[WR_BSFE]),
    .bsfe_wdat_valid_o(wdat_valid[WR_BSFE]),
    .bsfe_wdat_ready_i(wdat_ready[WR_BSFE]),
    .bsfe_wdat_o      (wdat[WR_BSFE]),
    .bsfe_wrsp_valid_i(wrsp_valid[WR_BSFE]),
    .bsfe_wrsp_ready_o(wrsp_ready[WR_BSFE]),
    .bsfe_wrsp_i      (wrsp[WR_BSFE]),
    .pm_req_valid_o   (rd_req_valid[RD_PICMGR]),
    .pm_req_ready_i   (rd_req_ready[RD_PICMGR]),
    .pm_req_o         (rd_req[RD_PICMGR]),
    .pm_rsp_valid_i   (rd_rsp_valid[RD_PICMGR]),
    .pm_rsp_ready_o   (rd_rsp_ready[RD_PICMGR]),
    .pm_rsp_i         (rd_rsp[RD_PICMGR]),
    .pm_wreq_valid_o  (wreq_valid[WR_PICMGR]),
    .pm_wreq_ready_i  (wreq_ready[WR_PICMGR]),
    .pm_wreq_o        (wreq[WR_PICMGR]),
    .pm_wdat_valid_o  (wdat_valid[WR_PICMGR]),
    .pm_wdat_ready_i  (wdat_ready[WR_PICMGR]),
    .pm_wdat_o        (wdat[WR_PICMGR]),
    .pm_wrsp_valid_i  (wrsp_valid[WR_PICMGR]),
    .pm_wrsp_ready_o  (wrsp_ready[WR_PICMGR]),
    .pm_wrsp_i        (wrsp[WR_PICMGR]),
    .esv_req_valid_o  (rd_req_valid[RD_ESAVE]),
    .esv_req_ready_i  (rd_req_ready[RD_ESAVE]),
    .esv_req_o        (rd_req[RD_ESAVE]),
    .esv_rsp_valid_i  (rd_rsp_valid[RD_ESAVE]),
    .esv_rsp_ready_o  (rd_rsp_ready[RD_ESAVE]),
    .esv_rsp_i        (rd_rsp[RD_ESAVE]),
    .esv_wreq_valid_o (wreq_valid[WR_ESAVE]),
    .esv_wreq_ready_i (wreq_ready[WR_ESAVE]),
    .esv_wreq_o       (wreq[WR_ESAVE]),
    .esv_wdat_valid_o (wdat_valid[WR_ESAVE]),
    .esv_wdat_ready_i (wdat_ready[WR_ESAVE]),
    .esv_wdat_o       (wdat[WR_ESAVE]),
    .esv_wrsp_valid_i (wrsp_valid[WR_ESAVE]),
    .esv_wrsp_ready_o (wrsp_ready[WR_ESAVE]),
    .esv_wrsp_i       (wrsp[WR_ESAVE]),
    .mvp_req_valid_o  (mvp_req_valid),
    .mvp_req_ready_i  (mvp_req_ready),
    .mvp_req_o        (rd_req[RD_MVP]),
    .mvp_rsp_valid_i  (rd_rsp_valid[RD_MVP]),
    .mvp_rsp_ready_o  (rd_rsp_ready[RD_MVP]),
    .mvp_rsp_i        (rd_rsp[RD_MVP]),
    .mvp_wreq_valid_o (wreq_valid[WR_MVP]),
    .mvp_wreq_ready_i (wreq_ready[WR_MVP]),
    .mvp_wreq_o       (wreq[WR_MVP]),
    .mvp_wdat_valid_o (wdat_valid[WR_MVP]),
    .mvp_wdat_ready_i (wdat_ready[WR_MVP]),
    .mvp_wdat_o       (wdat[WR_MVP]),
    .mvp_wrsp_valid_i (wrsp_valid[WR_MVP]),
    .mvp_wrsp_ready_o (wrsp_ready[WR_MVP]),
    .mvp_wrsp_i       (wrsp[WR_MVP]),
    .late_err_valid_o (late_err_valid),
    .late_err_ctx_o   (late_err_ctx),
    .late_err_code_o  (late_err_code),
    .busy_o           (estage_busy)
  );

  // ==========================================================================
  // R stage
  // ==========================================================================

  logic                rd_hdr_valid;
  logic                rd_hdr_ready;
  logic                d_hdr_valid;
  logic                d_hdr_ready;
  logic                d_mark_valid;
  logic    [CTX_W-1:0] d_mark_ctx;
  rd_hdr_t             rd_hdr;
  logic                rd_pix_valid;
  logic                rd_pix_ready;
  rd_pix_t             rd_pix;

  hv_rstage u_rstage (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ctx_cfg_i          (ctx_cfg),
    .drain_i            (drain),
    .busy_o             (rstage_busy),
    .mb_valid_i         (r_mb_valid && !head_hold),
    .mb_ready_o         (r_in_ready),
    .mb_i               (r_mb),
    .coef_rd_avail_i    (coef_rd_avail),
    .coef_rd_en_o       (coef_rd_en),
    .coef_rd_addr_o     (coef_rd_addr),
    .coef_rd_data_i     (coef_rd_data),
    .coef_release_o     (coef_release),
    .sp_rd_valid_o      (sp_rd_valid[SP_RD_R]),
    .sp_rd_ready_i      (sp_rd_ready[SP_RD_R]),
    .sp_rd_o            (sp_rd[SP_RD_R]),
    .sp_rdata_valid_i   (sp_rdata_valid[SP_RD_R]),
    .sp_rdata_i         (sp_rdata),
    .mc_sp_rd_valid_o   (sp_rd_valid[SP_RD_MC]),
    .mc_sp_rd_ready_i   (sp_rd_ready[SP_RD_MC]),
    .mc_sp_rd_o         (sp_rd[SP_RD_MC]),
    .mc_sp_rdata_valid_i(sp_rdata_valid[SP_RD_MC]),
    .mc_sp_rdata_i      (sp_rdata),
    .mc_req_valid_o     (rd_req_valid[RD_MC]),
    .mc_req_ready_i     (rd_req_ready[RD_MC]),
    .mc_req_o           (rd_req[RD_MC]),
    .mc_rsp_valid_i     (rd_rsp_valid[RD_MC]),
    .mc_rsp_ready_o     (rd_rsp_ready[RD_MC]),
    .mc_rsp_i           (rd_rsp[RD_MC]),
    .intra_req_valid_o  (rd_req_valid[RD_INTRA]),
    .intra_req_ready_i  (rd_req_ready[RD_INTRA]),
    .intra_req_o        (rd_req[RD_INTRA]),
    .intra_rsp_valid_i  (rd_rsp_valid[RD_INTRA]),
    .intra_rsp_ready_o  (rd_rsp_ready[RD_INTRA]),
    .intra_rsp_i        (rd_rsp[RD_INTRA]),
    .intra_wreq_valid_o (wreq_valid[WR_INTRA]),
    .intra_wreq_ready_i (wreq_ready[WR_INTRA]),
    .intra_wreq_o       (wreq[WR_INTRA]),
    .intra_wdat_valid_o (wdat_valid[WR_INTRA]),
    .intra_wdat_ready_i (wdat_ready[WR_INTRA]),
    .intra_wdat_o       (wdat[WR_INTRA]),
    .intra_wrsp_valid_i (wrsp_valid[WR_INTRA]),
    .intra_wrsp_ready_o (wrsp_ready[WR_INTRA]),
    .intra_wrsp_i       (wrsp[WR_INTRA]),
    .hdr_valid_o        (rd_hdr_valid),
    .hdr_ready_i        (rd_hdr_ready),
    .hdr_o              (rd_hdr),
    .pix_valid_o        (rd_pix_valid),
    .pix_ready_i        (rd_pix_ready),
    .pix_o              (rd_pix)
  );

  // ==========================================================================
  // D stage
  // ==========================================================================

  hv_dbf u_dbf (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctx_cfg_i       (ctx_cfg),
    .drain_i         (drain),
    .hdr_valid_i     (d_hdr_valid),
    .hdr_ready_o     (d_hdr_ready),
    .hdr_i           (rd_hdr),
    .pix_valid_i     (rd_pix_valid),
    .pix_ready_o     (rd_pix_ready),
    .pix_i           (rd_pix),
    .sp_rd_valid_o   (sp_rd_valid[SP_RD_D]),
    .sp_rd_ready_i   (sp_rd_ready[SP_RD_D]),
    .sp_rd_o         (sp_rd[SP_RD_D]),
    .sp_rdata_valid_i(sp_rdata_valid[SP_RD_D]),
    .sp_rdata_i      (sp_rdata),
    .sp_free_valid_o (sp_free_valid[SP_FREE_D]),
    .sp_free_tag_o   (sp_free_tag[SP_FREE_D]),
    .dbf_req_valid_o (rd_req_valid[RD_DBF]),
    .dbf_req_ready_i (rd_req_ready[RD_DBF]),
    .dbf_req_o       (rd_req[RD_DBF]),
    .dbf_rsp_valid_i (rd_rsp_valid[RD_DBF]),
    .dbf_rsp_ready_o (rd_rsp_ready[RD_DBF]),
    .dbf_rsp_i       (rd_rsp[RD_DBF]),
    .dbf_wreq_valid_o(wreq_valid[WR_DBF]),
    .dbf_wreq_ready_i(wreq_ready[WR_DBF]),
    .dbf_wreq_o      (wreq[WR_DBF]),
    .dbf_wdat_valid_o(wdat_valid[WR_DBF]),
    .dbf_wdat_ready_i(wdat_ready[WR_DBF]),
    .dbf_wdat_o      (wdat[WR_DBF]),
    .dbf_wrsp_valid_i(wrsp_valid[WR_DBF]),
    .dbf_wrsp_ready_o(wrsp_ready[WR_DBF]),
    .dbf_wrsp_i      (wrsp[WR_DBF]),
    .job_mark_valid_o(d_mark_valid),
    .job_mark_ctx_o  (d_mark_ctx),
    .busy_o          (dstage_busy)
  );

  // ==========================================================================
  // Job boundaries
  // ==========================================================================

  hv_sched_fence #(
    .FIFO_DEPTH(E2R_DEPTH),
    .MARK_SLOTS(MARK_SLOTS)
  ) u_fence (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .e_done_valid_i(job_done_valid),
    .e_done_ready_o(job_done_ready),
    .e_done_ctx_i  (job_done.ctx),
    .s_done_valid_o(sched_done_valid),
    .s_done_ready_i(sched_done_ready),
    .e_mb_valid_i  (e_mb_valid),
    .e_mb_ready_o  (e_mb_ready),
    .e_mb_i        (e_mb),
    .buf_valid_o   (buf_valid),
    .buf_ready_i   (buf_ready),
    .buf_o         (buf_rec),
    .buf_count_i   (buf_count),
    .e_count_o     (e2r_count),
    .head_valid_i  (r_mb_valid),
    .head_kind_i   (r_mb.hdr.kind),
    .head_ctx_i    (r_mb.hdr.ctx),
    .head_pop_i    (e2r_pop),
    .head_hold_o   (head_hold),
    .r_hdr_valid_i (rd_hdr_valid),
    .r_hdr_ready_o (rd_hdr_ready),
    .r_hdr_kind_i  (rd_hdr.hdr.kind),
    .r_hdr_ctx_i   (rd_hdr.hdr.ctx),
    .d_hdr_valid_o (d_hdr_valid),
    .d_hdr_ready_i (d_hdr_ready),
    .r_wreq_valid_i(wreq_valid[WR_INTRA]),
    .r_wreq_ready_i(wreq_ready[WR_INTRA]),
    .r_wrsp_valid_i(wrsp_valid[WR_INTRA]),
    .r_wrsp_ready_i(wrsp_ready[WR_INTRA]),
    .d_wreq_valid_i(wreq_valid[WR_DBF]),
    .d_wreq_ready_i(wreq_ready[WR_DBF]),
    .d_wrsp_valid_i(wrsp_valid[WR_DBF]),
    .d_wrsp_ready_i(wrsp_ready[WR_DBF]),
    .d_mark_valid_i(d_mark_valid),
    .d_mark_ctx_i  (d_mark_ctx),
    .fence_valid_o (fence_valid),
    .fence_ctx_o   (fence_ctx),
    .busy_o        (fence_busy),
    .mark_wait_o   (mark_wait)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HV_ASSERT_KNOWN(a_irq_known, irq_o)
  `HV_ASSERT(a_no_arvalid_in_reset, rst_n || !m_axi_arvalid_o)
  `HV_ASSERT(a_e2r_count, !e2r_pop || (e2r_count_q[r_mb.hdr.ctx] != '0))
  `HV_ASSERT(a_e2r_room, !e2r_push || (e2r_count_q[buf_rec.hdr.ctx] != BUF_CNT_W'(BUF_DEPTH)))

endmodule
