// ============================================================================
// tb_mem_rd_client.sv : random read client of hv_mem
// ============================================================================

module tb_mem_rd_client
  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output mem_req_t               req_o,
    input  logic                   rsp_valid_i,
    output logic                   rsp_ready_o,
    input  mem_rsp_t               rsp_i,
    input  logic     [NUM_CTX-1:0] busy_i
);

  mem_txn                 pending;
  mem_txn                 outstanding[bit [MEM_TAG_W-1:0]];
  logic   [MEM_TAG_W-1:0] next_tag;

  // ==========================================================================
  // Request generation
  // ==========================================================================

  function automatic mem_txn make_txn(client_cfg_t cfg);
    mem_txn          txn;
    int              win;
    int              len;
    longint unsigned low;
    longint unsigned high;
    longint unsigned addr;

    txn = new();
    txn.req = '0;
    txn.req.ctx = CTX_W'(pick_ctx(cfg.ctx_mask & ~draining));
    txn.bad = chance(cfg.bad_percent);
    len = pick_len(cfg);

    // Windows that nobody writes: bitstream, descriptor ring, upper frame store
    case (urange(
        0, 2
    ))
      0:       win = WIN_BITSTREAM;
      1:       win = WIN_DESC;
      default: win = WIN_FRAME;
    endcase
    low  = win_origin(txn.req.ctx, win);
    high = low + WIN_BYTES[win];
    if (win == WIN_FRAME) low += READ_FRAME;

    if (txn.bad) begin
      addr = win_origin(txn.req.ctx, 0) - WIN_OFFSET[0] + GAP_OFFSET + 16 * urange(0, 255);
      if (len > 15) len = 15;
    end else if (chance(cfg.cross_percent)) begin
      addr = low + 4096 * urange(1, int'((high - low) / 4096) - 2);
      addr -= 16 * urange(1, len + 1 > 1 ? len : 1);
      if (len == 0) len = 1;
    end else begin
      addr = low + 16 * (longint'($urandom) % ((high - low) / 16));
      if (addr + 16 * (len + 1) > high) len = int'((high - addr) / 16) - 1;
    end

    txn.req.win  = win_e'(win);
    txn.req.addr = AXI_ADDR_W'(addr);
    txn.req.len  = AXI_LEN_W'(len);
    txn.req.tag  = next_tag;
    if (win == WIN_FRAME && chance(cfg.swz_percent)) begin
      txn.req.swz  = 1'b1;
      txn.req.slot = SLOT_W'($urandom);
    end
    txn.req.ref_fetch = (win == WIN_FRAME) && chance(50);
    txn.may_err = tainted[txn.req.ctx];
    return txn;
  endfunction

  function automatic bit tag_free(logic [MEM_TAG_W-1:0] tag);
    return !outstanding.exists(tag);
  endfunction

  // ==========================================================================
  // Response check
  // ==========================================================================

  function automatic void check_beat(mem_rsp_t rsp);
    mem_txn                  txn;
    logic   [AXI_ADDR_W-1:0] beat_addr;
    logic   [AXI_DATA_W-1:0] expected;
    bit                      data_ok;
    bit                      zero_ok;

    if (!outstanding.exists(rsp.tag)) begin
      tb_fail($sformatf("read client %0d: response with tag %0d, none outstanding", CLIENT, rsp.tag
              ));
      return;
    end
    txn = outstanding[rsp.tag];
    beat_addr = txn.req.addr + AXI_ADDR_W'(16 * txn.beat);
    if (txn.req.swz) beat_addr = swizzle(beat_addr, txn.req.slot, map);
    expected = store.read_beat(beat_addr);
    data_ok  = !rsp.err && rsp.data == expected;
    zero_ok  = rsp.err && rsp.data == '0;

    if (txn.bad) begin
      tb_check(zero_ok, $sformatf(
               "read client %0d: tag %0d out of window, beat %0d: err %0d data %h, expected zeros with err",
               CLIENT,
               rsp.tag,
               txn.beat,
               rsp.err,
               rsp.data
               ));
    end else if (txn.may_err) begin
      tb_check(data_ok || zero_ok, $sformatf(
               "read client %0d: tag %0d context %0d draining, beat %0d: err %0d data %h",
               CLIENT,
               rsp.tag,
               txn.req.ctx,
               txn.beat,
               rsp.err,
               rsp.data
               ));
    end else begin
      tb_check(data_ok, $sformatf(
               {"read client %0d: tag %0d ctx %0d addr %h len %0d swz %0d slot %0d beat %0d: ",
                "err %0d data %h, expected %h"},
               CLIENT,
               rsp.tag,
               txn.req.ctx,
               txn.req.addr,
               txn.req.len,
               txn.req.swz,
               txn.req.slot,
               txn.beat,
               rsp.err,
               rsp.data,
               expected
               ));
    end
    if (rsp.err) rd_errors[CLIENT]++;

    tb_check(rsp.last == (txn.beat == txn.req.len), $sformatf(
             "read client %0d: tag %0d last %0d on beat %0d of %0d",
             CLIENT,
             rsp.tag,
             rsp.last,
             txn.beat,
             txn.req.len + 1
             ));
    txn.beat++;
    if (rsp.last || txn.beat > txn.req.len) begin
      outstanding.delete(rsp.tag);
      rd_done[CLIENT]++;
    end
  endfunction

  // ==========================================================================
  // Client process
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding.delete();
      pending  = null;
      next_tag = '0;
      req_valid_o <= 1'b0;
      req_o       <= '0;
      rsp_ready_o <= 1'b0;
    end else begin
      client_cfg_t cfg;
      cfg = rd_cfg[CLIENT];

      // Taint follows drains and errors of the context
      foreach (outstanding[tag]) begin
        if (tainted[outstanding[tag].req.ctx]) outstanding[tag].may_err = 1;
      end
      if (pending != null && tainted[pending.req.ctx]) pending.may_err = 1;

      if (rsp_valid_i && rsp_ready_o) check_beat(rsp_i);

      if (req_valid_o && req_ready_i) begin
        outstanding[pending.req.tag] = pending;
        rd_issued[CLIENT]++;
        if (pending.bad) bad_issued++;
        pending = null;
      end

      if (pending == null && cfg.active && (cfg.ctx_mask & ~draining) != 0 &&
          outstanding.size() < cfg.max_out && chance(
              cfg.req_percent
          ) && tag_free(
              next_tag
          )) begin
        pending = make_txn(cfg);
        next_tag++;
      end
      req_valid_o <= (pending != null);
      if (pending != null) req_o <= pending.req;

      rsp_ready_o <= chance(cfg.ready_percent);
    end
  end

  // ==========================================================================
  // Port rules: busy covers accepted requests, responses held until taken
  // ==========================================================================

  logic     held_valid;
  mem_rsp_t held_rsp;
  bit       busy_reported = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid <= 1'b0;
    end else begin
      if (held_valid && (rsp_valid_i !== 1'b1 || rsp_i !== held_rsp)) begin
        tb_fail($sformatf("read client %0d: response dropped or changed before it was taken", CLIENT
                ));
      end
      held_valid <= rsp_valid_i && !rsp_ready_o;
      held_rsp   <= rsp_i;
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni && !busy_reported) begin
      foreach (outstanding[tag]) begin
        if (busy_i[outstanding[tag].req.ctx] !== 1'b1) begin
          tb_fail($sformatf(
                  "read client %0d: busy_o[%0d] low with tag %0d outstanding",
                  CLIENT,
                  outstanding[tag].req.ctx,
                  tag
                  ));
          busy_reported = 1;
          break;
        end
      end
    end
  end

  function automatic int unsigned open_count();
    return outstanding.size() + (pending != null ? 1 : 0);
  endfunction

endmodule
