// ============================================================================
// tb_sched_mem.sv : memory ports of hv_sched served from the DRAM model
// ============================================================================

module tb_sched_mem
  import hv_pkg::*;
  import hv_tb_pkg::*;
  import tb_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  mem_req_t req_i,
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output mem_rsp_t rsp_o,

    input  logic      wreq_valid_i,
    output logic      wreq_ready_o,
    input  mem_req_t  wreq_i,
    input  logic      wdat_valid_i,
    output logic      wdat_ready_o,
    input  mem_wdat_t wdat_i,
    output logic      wrsp_valid_o,
    input  logic      wrsp_ready_i,
    output mem_wrsp_t wrsp_o,

    input  logic [NUM_CTX-1:0] drain_i,
    input  logic [NUM_CTX-1:0] data_pending_i,
    output logic [NUM_CTX-1:0] busy_o
);

  typedef struct {
    mem_req_t              req;
    longint unsigned       ready_at;
    int unsigned           beat;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
  } port_txn_t;

  hv_dram_store    store = new();
  int              ready_percent = 70;
  int unsigned     latency_min = 60;
  int unsigned     latency_max = 260;
  longint unsigned cycle = 0;

  port_txn_t       reads              [$];
  port_txn_t       writes             [$];
  port_txn_t       done_writes        [$];
  longint unsigned record_writes = 0;
  int unsigned     o3_violations = 0;

  // ==========================================================================
  // A job record follows every data write of its own job
  // ==========================================================================

  function automatic void check_job_data(port_txn_t txn);
    int          key;
    logic [15:0] index;
    if (txn.data[0][7:0] != REC_TYPE_JOB) return;
    index = txn.data[1][79:64];
    key   = int'(txn.req.ctx) * 65536 + int'(index);
    if (job_data_until.exists(key) && job_data_until[key] > now) begin
      o3_violations++;
      tb_fail($sformatf(
              "job record of context %0d descriptor %0d written while its data writes lack responses",
              txn.req.ctx,
              index
              ));
    end
  endfunction

  // ==========================================================================
  // Window of the issuing context
  // ==========================================================================

  function automatic void check_window(mem_req_t req, bit write);
    longint unsigned first;
    longint unsigned last;
    longint unsigned base;
    first = longint'(req.addr);
    last  = first + 16 * (longint'(req.len) + 1);
    base  = store.win_base[req.ctx][req.win];
    if (!store.win_valid[req.ctx][req.win] || first < base ||
        last > base + store.win_size[req.ctx][req.win]) begin
      tb_fail($sformatf(
              "scheduler %s of context %0d window %0d at 0x%010h, %0d beats, outside the window",
              write ? "write" : "read",
              req.ctx,
              req.win,
              req.addr,
              req.len + 1
              ));
    end
    if (write && req.win != WIN_COMP) tb_fail($sformatf("scheduler write to window %0d", req.win));
    if (!write && req.win != WIN_DESC)
      tb_fail($sformatf("scheduler read from window %0d", req.win));
    if (req.addr[3:0] != 0)
      tb_fail($sformatf("scheduler request at 0x%010h not aligned", req.addr));
  endfunction

  // ==========================================================================
  // Port process
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      done_writes.delete();
      req_ready_o  <= 1'b0;
      rsp_valid_o  <= 1'b0;
      rsp_o        <= '0;
      wreq_ready_o <= 1'b0;
      wdat_ready_o <= 1'b0;
      wrsp_valid_o <= 1'b0;
      wrsp_o       <= '0;
      busy_o       <= '0;
    end else begin
      cycle++;

      // Read requests
      if (req_valid_i && req_ready_o) begin
        port_txn_t txn;
        check_window(req_i, 1'b0);
        txn.req      = req_i;
        txn.ready_at = cycle + urange(latency_min, latency_max);
        txn.beat     = 0;
        reads.push_back(txn);
      end

      // Read responses in order, zeros with err for a draining context
      if (rsp_valid_o && rsp_ready_i) begin
        reads[0].beat++;
        if (reads[0].beat > reads[0].req.len) void'(reads.pop_front());
      end
      if (!rsp_valid_o || rsp_ready_i) begin
        if (reads.size() != 0 && reads[0].ready_at <= cycle && chance(80)) begin
          logic [AXI_ADDR_W-1:0] addr;
          addr = reads[0].req.addr + AXI_ADDR_W'(16 * reads[0].beat);
          rsp_valid_o <= 1'b1;
          rsp_o.tag   <= reads[0].req.tag;
          rsp_o.last  <= (reads[0].beat == reads[0].req.len);
          if (drain_i[reads[0].req.ctx]) begin
            rsp_o.data <= '0;
            rsp_o.err  <= 1'b1;
          end else begin
            rsp_o.data <= store.read_beat(addr);
            rsp_o.err  <= 1'b0;
          end
        end else begin
          rsp_valid_o <= 1'b0;
        end
      end

      // Write requests: records wait for every data write of their context
      if (wreq_valid_i && wreq_ready_o) begin
        port_txn_t txn;
        check_window(wreq_i, 1'b1);
        txn.req      = wreq_i;
        txn.ready_at = 0;
        txn.beat     = 0;
        writes.push_back(txn);
        record_writes++;
      end
      if (wdat_valid_i && wdat_ready_o) begin
        int index;
        index = -1;
        foreach (writes[i]) if (index < 0 && writes[i].data.size() <= writes[i].req.len) index = i;
        if (index < 0) begin
          tb_fail("record write data beat ahead of its request");
        end else begin
          writes[index].data.push_back(wdat_i.data);
          writes[index].strb.push_back(wdat_i.strb);
          tb_check(wdat_i.last == (writes[index].data.size() == writes[index].req.len + 1),
                   "record write beat with a wrong last flag");
          if (writes[index].data.size() == writes[index].req.len + 1) begin
            writes[index].ready_at = cycle + urange(latency_min, latency_max);
            check_job_data(writes[index]);
          end
        end
      end

      // Write responses in order, data landing with the response
      if (wrsp_valid_o && wrsp_ready_i) void'(writes.pop_front());
      if (!wrsp_valid_o || wrsp_ready_i) begin
        if (writes.size() != 0 && writes[0].ready_at != 0 && writes[0].ready_at <= cycle && chance(
                80
            )) begin
          for (int i = 0; i <= int'(writes[0].req.len); i++) begin
            store.write_beat(writes[0].req.addr + AXI_ADDR_W'(16 * i), writes[0].data[i],
                             writes[0].strb[i]);
          end
          wrsp_valid_o <= 1'b1;
          wrsp_o.tag   <= writes[0].req.tag;
          wrsp_o.err   <= 1'b0;
          // Mark it so the same write does not land twice while the response waits
          writes[0].ready_at = 64'hFFFF_FFFF_FFFF_FFFF;
        end else if (!(wrsp_valid_o && !wrsp_ready_i)) begin
          wrsp_valid_o <= 1'b0;
        end
      end

      req_ready_o  <= chance(ready_percent);
      wreq_ready_o <= chance(ready_percent);
      wdat_ready_o <= chance(ready_percent);

      begin
        logic [NUM_CTX-1:0] active;
        active = data_pending_i;
        foreach (reads[i]) active[reads[i].req.ctx] = 1'b1;
        foreach (writes[i]) active[writes[i].req.ctx] = 1'b1;
        busy_o <= active;
      end
    end
  end

endmodule
