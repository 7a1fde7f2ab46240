// ============================================================================
// tb_mem_pkg.sv : client settings and shared state of the hv_mem bench
// ============================================================================

package tb_mem_pkg;

  import hv_pkg::*;
  import hv_tb_pkg::*;

  // ==========================================================================
  // Address plan: 16 MB per context
  // ==========================================================================

  localparam longint unsigned CTX_SPAN = 64'h0100_0000;
  localparam longint unsigned CTX_ORG = 64'h01_0000_0000;
  localparam int unsigned TB_CTX = 8;

  localparam longint unsigned WIN_OFFSET[NUM_WIN] = '{
      64'h00_0000,  // bitstream
      64'h10_0000,  // descriptor ring
      64'h18_0000,  // completion ring
      64'h40_0000,  // frame store
      64'h20_0000,  // work
      64'h30_0000  // output
  };

  localparam longint unsigned WIN_BYTES[NUM_WIN] = '{
      64'h10_0000,
      64'h01_0000,
      64'h08_0000,
      64'h40_0000,
      64'h08_0000,
      64'h10_0000
  };

  // Unregistered gap inside every context span
  localparam longint unsigned GAP_OFFSET = 64'h12_0000;

  function automatic longint unsigned win_origin(int ctx, int win);
    return CTX_ORG + CTX_SPAN * ctx + WIN_OFFSET[win];
  endfunction

  // Read clients read windows nobody writes, and write clients own a private
  // stripe of the writable windows, so expected data never races. A stripe
  // is one pattern block, so the bank XOR keeps a write inside its stripe.
  localparam longint unsigned STRIPE = 64'h1_0000;
  localparam longint unsigned READ_FRAME = 64'h10_0000;

  // ==========================================================================
  // Client settings, changed by the test at run time
  // ==========================================================================

  typedef struct {
    bit          active;
    logic [31:0] ctx_mask;
    int          req_percent;
    int          max_out;
    int          max_len;
    int          long_percent;
    int          cross_percent;
    int          bad_percent;
    int          swz_percent;
    int          ready_percent;
    int          strb_percent;
  } client_cfg_t;

  client_cfg_t rd_cfg[NUM_RD_CLIENTS];
  client_cfg_t wr_cfg[NUM_WR_CLIENTS];

  hv_dram_store store;
  dram_map_t map;

  // Contexts whose requests may end with err: draining, halting or in error
  logic [NUM_CTX-1:0] tainted = '0;
  logic [NUM_CTX-1:0] draining = '0;

  // Expected DRAM image of completed writes, and beats whose fate is open
  logic [AXI_DATA_W-1:0] expected_beats[bit [AXI_ADDR_W-5:0]];
  bit unknown_beats[bit [AXI_ADDR_W-5:0]];

  function automatic void expect_write(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data,
                                       logic [AXI_STRB_W-1:0] strb, bit known);
    bit   [AXI_ADDR_W-5:0] index;
    logic [AXI_DATA_W-1:0] merged;
    index = addr[AXI_ADDR_W-1:4];
    if (known && strb == '1 && unknown_beats.exists(index)) unknown_beats.delete(index);
    if (!known || unknown_beats.exists(index)) begin
      unknown_beats[index] = 1;
      if (expected_beats.exists(index)) expected_beats.delete(index);
      return;
    end
    merged = expected_beats.exists(index) ? expected_beats[index] : store.fill_value(addr);
    for (int b = 0; b < AXI_STRB_W; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    expected_beats[index] = merged;
  endfunction

  // Totals kept by the clients
  int unsigned rd_issued[NUM_RD_CLIENTS] = '{default: 0};
  int unsigned rd_done[NUM_RD_CLIENTS] = '{default: 0};
  int unsigned rd_errors[NUM_RD_CLIENTS] = '{default: 0};
  int unsigned wr_issued[NUM_WR_CLIENTS] = '{default: 0};
  int unsigned wr_done[NUM_WR_CLIENTS] = '{default: 0};
  int unsigned wr_errors[NUM_WR_CLIENTS] = '{default: 0};
  int unsigned bad_issued = 0;

  function automatic client_cfg_t quiet_cfg();
    client_cfg_t cfg;
    cfg.active        = 0;
    cfg.ctx_mask      = 32'h0000_00FF;
    cfg.req_percent   = 30;
    cfg.max_out       = 6;
    cfg.max_len       = 7;
    cfg.long_percent  = 5;
    cfg.cross_percent = 10;
    cfg.bad_percent   = 0;
    cfg.swz_percent   = 30;
    cfg.ready_percent = 80;
    cfg.strb_percent  = 20;
    return cfg;
  endfunction

  function automatic int pick_ctx(logic [31:0] mask);
    int candidates[$];
    for (int c = 0; c < TB_CTX; c++) if (mask[c]) candidates.push_back(c);
    if (candidates.size() == 0) return 0;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic int pick_len(client_cfg_t cfg);
    if (chance(cfg.long_percent)) return urange(16, 255);
    return urange(0, cfg.max_len);
  endfunction

  // ==========================================================================
  // Request records kept by the clients
  // ==========================================================================

  class mem_txn;
    mem_req_t                     req;
    logic        [AXI_ADDR_W-1:0] final_addr;
    bit                           bad;
    bit                           may_err;
    int unsigned                  beat;
    logic        [AXI_DATA_W-1:0] data       [$];
    logic        [AXI_STRB_W-1:0] strb       [$];
  endclass

  // Writes placed by a directed test, taken ahead of random traffic
  mem_txn wr_script[NUM_WR_CLIENTS][$];

endpackage
