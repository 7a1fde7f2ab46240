// ============================================================================
// hv_ram_1p.sv : one-port RAM wrapper
// ============================================================================

`include "hv_assert.svh"

module hv_ram_1p #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // Arrays over 4,096 bits are built from macros in a technology build
`ifdef HV_ASAP7
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // ========================================================================
    // Macro geometry
    // ========================================================================

    // The one-port macros have no write mask, so words are never packed
    localparam int unsigned LINE_W = 64;
    localparam int unsigned ROWS = 256;
    localparam int unsigned ROW_W = 8;
    localparam int unsigned BANKS = (DEPTH + ROWS - 1) / ROWS;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned COLUMNS = (WIDTH + LINE_W - 1) / LINE_W;
    localparam int unsigned LINE_ADDR = ROW_W + BANK_W;

    logic [     LINE_ADDR-1:0] addr_wide;
    logic [        BANK_W-1:0] bank;
    logic [COLUMNS*LINE_W-1:0] line_wdata;
    logic [COLUMNS*LINE_W-1:0] line_rdata [BANKS];
    logic [COLUMNS*LINE_W-1:0] bank_rdata;
    logic [        BANK_W-1:0] rbank_q;
    logic                      read_q;
    logic [         WIDTH-1:0] hold_q;

    assign addr_wide  = LINE_ADDR'(addr_i);
    assign line_wdata = (COLUMNS * LINE_W)'(wdata_i);

    if (BANKS > 1) begin : g_bank_sel
      assign bank = addr_wide[ROW_W+:BANK_W];
    end else begin : g_bank_one
      assign bank = '0;
    end

    // ========================================================================
    // Macros
    // ========================================================================

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_ce;

      assign bank_ce = req_i && (bank == BANK_W'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (bank_ce),
          .we_in  (we_i),
          .addr_in(addr_wide[ROW_W-1:0]),
          .wd_in  (line_wdata[c*LINE_W+:LINE_W]),
          .rd_out (line_rdata[b][c*LINE_W+:LINE_W])
        );
      end
    end

    // ========================================================================
    // Read select and hold
    // ========================================================================

    // The macro output is not defined after a write or an idle cycle, so
    // the last word read is kept here to match the behavioural model
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= 1'b0;
        rbank_q <= '0;
      end else begin
        read_q <= req_i && !we_i;
        if (req_i && !we_i) begin
          rbank_q <= bank;
        end
      end
    end

    assign bank_rdata = line_rdata[rbank_q];

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= bank_rdata[WIDTH-1:0];
      end
    end

    assign rdata_o = read_q ? bank_rdata[WIDTH-1:0] : hold_q;

  end

  `HV_ASSERT(a_addr_range, !req_i || (int'(addr_i) < DEPTH))

endmodule
