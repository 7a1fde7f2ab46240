// ============================================================================
// hv_axil_if.sv : AXI4-Lite signals for the register driver
// ============================================================================

interface hv_axil_if
  import hv_pkg::*;
(
    input logic clk_i
);

  logic [  AXIL_ADDR_W-1:0] awaddr;
  logic [              2:0] awprot;
  logic                     awvalid;
  logic                     awready;
  logic [  AXIL_DATA_W-1:0] wdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic                     wvalid;
  logic                     wready;
  logic [              1:0] bresp;
  logic                     bvalid;
  logic                     bready;
  logic [  AXIL_ADDR_W-1:0] araddr;
  logic [              2:0] arprot;
  logic                     arvalid;
  logic                     arready;
  logic [  AXIL_DATA_W-1:0] rdata;
  logic [              1:0] rresp;
  logic                     rvalid;
  logic                     rready;

  // Inputs only: outputs are driven with nonblocking assignments, because a
  // clocking output that starts from a random value can miss its first drive.
  clocking cb @(posedge clk_i);
    default input #1step;
    input awready, wready, bresp, bvalid, arready, rdata, rresp, rvalid;
  endclocking

endinterface
