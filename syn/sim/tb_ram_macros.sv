// ============================================================================
// tb_ram_macros.sv : RAM wrappers on macro models against a reference array
// ============================================================================

module tb_ram_macros;

  logic clk_i;
  logic rst_ni;
  logic filling;
  int   fill_addr;
  int   errors;
  int   reads;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // ==========================================================================
  // One-read one-write wrapper of one shape
  // ==========================================================================

  for (genvar shape = 0; shape < 5; shape++) begin : g_1r1w
    localparam int unsigned WIDTHS [5] = '{8, 129, 122, 128, 20};
    localparam int unsigned DEPTHS [5] = '{4096, 32, 544, 96, 300};
    localparam int unsigned WIDTH  = WIDTHS[shape];
    localparam int unsigned DEPTH  = DEPTHS[shape];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [WIDTH-1:0]  wdata;
    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [WIDTH-1:0]  rdata;
    logic [WIDTH-1:0]  model [DEPTH];
    logic [WIDTH-1:0]  expect_q;
    logic              expect_valid_q;

    hv_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (we),
      .waddr_i (waddr),
      .wdata_i (wdata),
      .re_i    (re),
      .raddr_i (raddr),
      .rdata_o (rdata)
    );

    // Every word written once, then random traffic, also reads of the
    // address written in the same cycle
    always @(negedge clk_i) begin
      wdata = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
      if (filling) begin
        we    = fill_addr < DEPTH;
        waddr = ADDR_W'(fill_addr);
        re    = 1'b0;
        raddr = '0;
      end else begin
        we    = ($urandom % 2) == 0;
        waddr = ADDR_W'($urandom % DEPTH);
        re    = ($urandom % 3) != 0;
        raddr = (($urandom % 4) == 0) ? waddr : ADDR_W'($urandom % DEPTH);
      end
    end

    always @(posedge clk_i) begin
      if (re) begin
        expect_q       <= model[raddr];
        expect_valid_q <= 1'b1;
      end
      if (we) begin
        model[waddr] <= wdata;
      end
    end

    // Read data is checked away from the clock edge
    always @(negedge clk_i) begin
      if (expect_valid_q && !filling) begin
        if (rdata !== expect_q) begin
          errors++;
          if (errors < 10) begin
            $display("FAIL: 1r1w %0dx%0d read %h, expected %h", WIDTH, DEPTH, rdata, expect_q);
          end
        end
        reads++;
      end
    end

    initial begin
      expect_valid_q = 1'b0;
    end
  end

  // ==========================================================================
  // One-port wrapper
  // ==========================================================================

  localparam int unsigned P_WIDTH  = 72;
  localparam int unsigned P_DEPTH  = 600;
  localparam int unsigned P_ADDR_W = $clog2(P_DEPTH);

  logic                req;
  logic                pwe;
  logic [P_ADDR_W-1:0] paddr;
  logic [P_WIDTH-1:0]  pwdata;
  logic [P_WIDTH-1:0]  prdata;
  logic [P_WIDTH-1:0]  pmodel [P_DEPTH];
  logic [P_WIDTH-1:0]  pexpect_q;

  hv_ram_1p #(
    .WIDTH (P_WIDTH),
    .DEPTH (P_DEPTH)
  ) u_ram_1p (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req),
    .we_i    (pwe),
    .addr_i  (paddr),
    .wdata_i (pwdata),
    .rdata_o (prdata)
  );

  logic                pexpect_valid_q;

  always @(negedge clk_i) begin
    pwdata = P_WIDTH'({$urandom, $urandom, $urandom});
    if (filling) begin
      req   = fill_addr < P_DEPTH;
      pwe   = 1'b1;
      paddr = P_ADDR_W'(fill_addr);
    end else begin
      req   = ($urandom % 4) != 0;
      pwe   = ($urandom % 2) == 0;
      paddr = P_ADDR_W'($urandom % P_DEPTH);
    end
  end

  always @(posedge clk_i) begin
    if (req && pwe) begin
      pmodel[paddr] <= pwdata;
    end else if (req) begin
      pexpect_q       <= pmodel[paddr];
      pexpect_valid_q <= 1'b1;
    end
  end

  always @(negedge clk_i) begin
    if (pexpect_valid_q && !filling) begin
      if (prdata !== pexpect_q) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL: 1p read %h, expected %h", prdata, pexpect_q);
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors          = 0;
    reads           = 0;
    pexpect_valid_q = 1'b0;
    filling         = 1'b1;
    fill_addr       = 0;
    rst_ni          = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    while (fill_addr < 4096) begin
      @(posedge clk_i);
      fill_addr++;
    end
    @(negedge clk_i);
    filling = 1'b0;
    repeat (50000) @(posedge clk_i);
    $display("RESULT: %0d passed, %0d failed", reads, errors);
    $finish;
  end

endmodule
