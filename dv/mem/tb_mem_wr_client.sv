// ============================================================================
// tb_mem_wr_client.sv : random write client of hv_mem
// ============================================================================

module tb_mem_wr_client
  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    wreq_valid_o,
    input  logic                    wreq_ready_i,
    output mem_req_t                wreq_o,
    output logic                    wdat_valid_o,
    input  logic                    wdat_ready_i,
    output mem_wdat_t               wdat_o,
    input  logic                    wrsp_valid_i,
    output logic                    wrsp_ready_o,
    input  mem_wrsp_t               wrsp_i,
    input  logic      [NUM_CTX-1:0] busy_i
);

  mem_txn                      pending;
  mem_txn                      outstanding[bit [MEM_TAG_W-1:0]];
  mem_txn                      data_queue [$];
  int unsigned                 data_beat;
  logic        [MEM_TAG_W-1:0] next_tag;

  // ==========================================================================
  // Request generation
  // ==========================================================================

  function automatic bit clashes(mem_txn txn);
    longint unsigned first;
    longint unsigned last;
    first = longint'(txn.final_addr);
    last  = first + 16 * (longint'(txn.req.len) + 1);
    foreach (outstanding[tag]) begin
      longint unsigned other;
      other = longint'(outstanding[tag].final_addr);
      if (first < other + 16 * (longint'(outstanding[tag].req.len) + 1) && last > other) return 1;
    end
    return 0;
  endfunction

  function automatic mem_txn make_txn(client_cfg_t cfg);
    mem_txn          txn;
    int              win;
    int              len;
    longint unsigned low;
    longint unsigned addr;

    txn = new();
    txn.req = '0;
    txn.req.ctx = CTX_W'(pick_ctx(cfg.ctx_mask & ~draining));
    txn.bad = chance(cfg.bad_percent);
    len = pick_len(cfg);

    case (urange(
        0, 3
    ))
      0:       win = WIN_COMP;
      1:       win = WIN_WORK;
      2:       win = WIN_OUTPUT;
      default: win = WIN_FRAME;
    endcase
    low = win_origin(txn.req.ctx, win) + STRIPE * CLIENT;

    if (txn.bad) begin
      addr = CTX_ORG + CTX_SPAN * txn.req.ctx + GAP_OFFSET + 16 * urange(0, 255);
      if (len > 15) len = 15;
    end else if (chance(cfg.cross_percent)) begin
      if (len == 0) len = 1;
      addr = low + 4096 * urange(1, int'(STRIPE / 4096) - 2) - 16 * urange(1, len);
    end else begin
      addr = low + 16 * (longint'($urandom) % (STRIPE / 16));
      if (addr + 16 * (len + 1) > low + STRIPE) len = int'((low + STRIPE - addr) / 16) - 1;
    end

    txn.req.win  = win_e'(win);
    txn.req.addr = AXI_ADDR_W'(addr);
    txn.req.len  = AXI_LEN_W'(len);
    txn.req.tag  = next_tag;
    if (win == WIN_FRAME && chance(cfg.swz_percent)) begin
      txn.req.swz  = 1'b1;
      txn.req.slot = SLOT_W'($urandom);
    end
    txn.final_addr = txn.req.swz ? swizzle(txn.req.addr, txn.req.slot, map) : txn.req.addr;
    txn.may_err = tainted[txn.req.ctx];

    for (int i = 0; i <= len; i++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int w = 0; w < AXI_DATA_W / 32; w++) data[32*w+:32] = $urandom;
      txn.data.push_back(data);
      txn.strb.push_back(chance(cfg.strb_percent) ? AXI_STRB_W'($urandom) : '1);
    end
    return txn;
  endfunction

  // ==========================================================================
  // Response check
  // ==========================================================================

  function automatic void check_rsp(mem_wrsp_t rsp);
    mem_txn txn;
    if (!outstanding.exists(rsp.tag)) begin
      tb_fail($sformatf("write client %0d: response with tag %0d, none outstanding", CLIENT, rsp.tag
              ));
      return;
    end
    txn = outstanding[rsp.tag];
    outstanding.delete(rsp.tag);
    wr_done[CLIENT]++;
    if (rsp.err) wr_errors[CLIENT]++;

    // A dropped write may answer with or without err. Its absence from DRAM is checked instead.
    if (!txn.bad && !txn.may_err) begin
      tb_check(!rsp.err, $sformatf(
               "write client %0d: tag %0d ctx %0d addr %h answered with err",
               CLIENT,
               rsp.tag,
               txn.req.ctx,
               txn.req.addr
               ));
    end
    if (txn.bad) return;
    for (int i = 0; i <= txn.req.len; i++) begin
      logic [AXI_ADDR_W-1:0] beat_addr;
      beat_addr = txn.req.addr + AXI_ADDR_W'(16 * i);
      if (txn.req.swz) beat_addr = swizzle(beat_addr, txn.req.slot, map);
      expect_write(beat_addr, txn.data[i], txn.strb[i], !txn.may_err && !rsp.err);
    end
  endfunction

  // Writes lost to a reset leave their beats open
  function automatic void forget_all();
    foreach (outstanding[tag]) begin
      mem_txn txn;
      txn = outstanding[tag];
      if (txn.bad) continue;
      for (int i = 0; i <= txn.req.len; i++) begin
        logic [AXI_ADDR_W-1:0] beat_addr;
        beat_addr = txn.req.addr + AXI_ADDR_W'(16 * i);
        if (txn.req.swz) beat_addr = swizzle(beat_addr, txn.req.slot, map);
        expect_write(beat_addr, '0, '0, 0);
      end
    end
    outstanding.delete();
  endfunction

  // ==========================================================================
  // Client process
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forget_all();
      data_queue.delete();
      pending   = null;
      data_beat = 0;
      next_tag  = '0;
      wreq_valid_o <= 1'b0;
      wreq_o       <= '0;
      wdat_valid_o <= 1'b0;
      wdat_o       <= '0;
      wrsp_ready_o <= 1'b0;
    end else begin
      client_cfg_t cfg;
      cfg = wr_cfg[CLIENT];

      foreach (outstanding[tag]) begin
        if (tainted[outstanding[tag].req.ctx]) outstanding[tag].may_err = 1;
      end

      if (wrsp_valid_i && wrsp_ready_o) check_rsp(wrsp_i);

      if (wreq_valid_o && wreq_ready_i) begin
        wr_issued[CLIENT]++;
        if (pending.bad) bad_issued++;
        pending = null;
      end

      // Data beats follow request order and may run ahead of the request handshake
      if (wdat_valid_o && wdat_ready_i) begin
        data_beat++;
        if (data_beat > data_queue[0].req.len) begin
          void'(data_queue.pop_front());
          data_beat = 0;
        end
      end
      if (!wdat_valid_o || wdat_ready_i) begin
        if (data_queue.size() != 0 && chance(70)) begin
          wdat_valid_o <= 1'b1;
          wdat_o.data  <= data_queue[0].data[data_beat];
          wdat_o.strb  <= data_queue[0].strb[data_beat];
          wdat_o.last  <= (data_beat == data_queue[0].req.len);
        end else begin
          wdat_valid_o <= 1'b0;
        end
      end

      if (pending == null && wr_script[CLIENT].size() != 0 && !outstanding.exists(next_tag)) begin
        mem_txn txn;
        txn = wr_script[CLIENT].pop_front();
        txn.req.tag = next_tag;
        txn.may_err = tainted[txn.req.ctx];
        pending = txn;
        outstanding[txn.req.tag] = txn;
        data_queue.push_back(txn);
        next_tag++;
      end else if (pending == null && cfg.active && (cfg.ctx_mask & ~draining) != 0 &&
          outstanding.size() < cfg.max_out && chance(
              cfg.req_percent
          ) && !outstanding.exists(
              next_tag
          )) begin
        mem_txn txn;
        txn = make_txn(cfg);
        if (!clashes(txn)) begin
          pending = txn;
          outstanding[txn.req.tag] = txn;
          data_queue.push_back(txn);
          next_tag++;
        end
      end
      if (pending != null && tainted[pending.req.ctx]) pending.may_err = 1;
      wreq_valid_o <= (pending != null);
      if (pending != null) wreq_o <= pending.req;

      wrsp_ready_o <= chance(cfg.ready_percent);
    end
  end

  // ==========================================================================
  // Port rules: busy covers accepted requests, responses held until taken
  // ==========================================================================

  logic      held_valid;
  mem_wrsp_t held_rsp;
  bit        busy_reported = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid <= 1'b0;
    end else begin
      if (held_valid && (wrsp_valid_i !== 1'b1 || wrsp_i !== held_rsp)) begin
        tb_fail($sformatf(
                "write client %0d: response dropped or changed before it was taken", CLIENT));
      end
      held_valid <= wrsp_valid_i && !wrsp_ready_o;
      held_rsp   <= wrsp_i;
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni && !busy_reported) begin
      foreach (outstanding[tag]) begin
        if (outstanding[tag] == pending) continue;
        if (busy_i[outstanding[tag].req.ctx] !== 1'b1) begin
          tb_fail($sformatf(
                  "write client %0d: busy_o[%0d] low with tag %0d outstanding",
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
    return outstanding.size();
  endfunction

endmodule
