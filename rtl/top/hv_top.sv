// ============================================================================
// hv_top.sv : Harpswell-VDEC top level
// ============================================================================

`include "hv_assert.svh"

module hv_top
  import hv_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // AXI4 master: write address
  output logic [AXI_ID_W-1:0]     m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]   m_axi_awaddr_o,
  output logic [AXI_LEN_W-1:0]    m_axi_awlen_o,
  output logic [2:0]              m_axi_awsize_o,
  output logic [1:0]              m_axi_awburst_o,
  output logic                    m_axi_awlock_o,
  output logic [3:0]              m_axi_awcache_o,
  output logic [2:0]              m_axi_awprot_o,
  output logic [3:0]              m_axi_awqos_o,
  output logic                    m_axi_awvalid_o,
  input  logic                    m_axi_awready_i,

  // AXI4 master: write data
  output logic [AXI_DATA_W-1:0]   m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]   m_axi_wstrb_o,
  output logic                    m_axi_wlast_o,
  output logic                    m_axi_wvalid_o,
  input  logic                    m_axi_wready_i,

  // AXI4 master: write response
  input  logic [AXI_ID_W-1:0]     m_axi_bid_i,
  input  logic [1:0]              m_axi_bresp_i,
  input  logic                    m_axi_bvalid_i,
  output logic                    m_axi_bready_o,

  // AXI4 master: read address
  output logic [AXI_ID_W-1:0]     m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]   m_axi_araddr_o,
  output logic [AXI_LEN_W-1:0]    m_axi_arlen_o,
  output logic [2:0]              m_axi_arsize_o,
  output logic [1:0]              m_axi_arburst_o,
  output logic                    m_axi_arlock_o,
  output logic [3:0]              m_axi_arcache_o,
  output logic [2:0]              m_axi_arprot_o,
  output logic [3:0]              m_axi_arqos_o,
  output logic                    m_axi_arvalid_o,
  input  logic                    m_axi_arready_i,

  // AXI4 master: read data
  input  logic [AXI_ID_W-1:0]     m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]   m_axi_rdata_i,
  input  logic [1:0]              m_axi_rresp_i,
  input  logic                    m_axi_rlast_i,
  input  logic                    m_axi_rvalid_i,
  output logic                    m_axi_rready_o,

  // AXI4-Lite slave
  input  logic [AXIL_ADDR_W-1:0]  s_axil_awaddr_i,
  input  logic [2:0]              s_axil_awprot_i,
  input  logic                    s_axil_awvalid_i,
  output logic                    s_axil_awready_o,
  input  logic [AXIL_DATA_W-1:0]  s_axil_wdata_i,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
  input  logic                    s_axil_wvalid_i,
  output logic                    s_axil_wready_o,
  output logic [1:0]              s_axil_bresp_o,
  output logic                    s_axil_bvalid_o,
  input  logic                    s_axil_bready_i,
  input  logic [AXIL_ADDR_W-1:0]  s_axil_araddr_i,
  input  logic [2:0]              s_axil_arprot_i,
  input  logic                    s_axil_arvalid_i,
  output logic                    s_axil_arready_o,
  output logic [AXIL_DATA_W-1:0]  s_axil_rdata_o,
  output logic [1:0]              s_axil_rresp_o,
  output logic                    s_axil_rvalid_o,
  input  logic                    s_axil_rready_i,

  // Interrupt
  output logic                    irq_o
);

  // Unit instances are added here as the units land

endmodule
