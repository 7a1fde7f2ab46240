// ============================================================================
// tb_top_mem_monitor.svh : client requests of hv_mem for the issuer check
// ============================================================================

// Requests are taken at the falling edge, so a request is always known to
// the DRAM model before the rising edge at which any burst it causes can
// appear on the master port.



longint unsigned mon_first_late [NUM_CTX];
longint unsigned mon_first_any  [NUM_CTX];
longint unsigned mon_rd_requests[NUM_CTX];
longint unsigned mon_wr_requests[NUM_CTX];

// First request of a context from the R or D stage, after it is armed
function automatic void mon_arm(int ctx);
  mon_first_late[ctx] = 0;
  mon_first_any[ctx]  = 0;
endfunction

function automatic bit mon_late_read(int client);
  return client inside {RD_INTRA, RD_MC, RD_DBF};
endfunction

function automatic bit mon_late_write(int client);
  return client inside {WR_INTRA, WR_DBF};
endfunction

function automatic void mon_take(int client, bit write, mem_req_t req);
  int ctx;
  ctx = int'(req.ctx);
  if (write) mon_wr_requests[ctx]++;
  else mon_rd_requests[ctx]++;
  if (mon_first_any[ctx] == 0) mon_first_any[ctx] = top_cycle;
  if (mon_first_late[ctx] == 0 && (write ? mon_late_write(client) : mon_late_read(client))) begin
    mon_first_late[ctx] = top_cycle;
  end
  if (model != null) begin
    u_dram.store.note_request(ctx, int'(req.win), write, req.addr, int'(req.len) + 1, req.swz,
                              int'(req.slot), model.map());
  end
endfunction

initial begin
  for (int c = 0; c < NUM_CTX; c++) begin
    mon_first_late[c]  = 0;
    mon_first_any[c]   = 0;
    mon_rd_requests[c] = 0;
    mon_wr_requests[c] = 0;
  end
end

always @(negedge clk) begin
  if (!rst_n || !powered) begin
    u_dram.store.clear_claims();
  end else begin
    for (int i = 0; i < NUM_RD_CLIENTS; i++) begin
      if (u_dut.u_mem.rd_req_valid_i[i] === 1'b1 && u_dut.u_mem.rd_req_ready_o[i] === 1'b1) begin
        mon_take(i, 1'b0, u_dut.u_mem.rd_req_i[i]);
      end
    end
    for (int i = 0; i < NUM_WR_CLIENTS; i++) begin
      if (u_dut.u_mem.wreq_valid_i[i] === 1'b1 && u_dut.u_mem.wreq_ready_o[i] === 1'b1) begin
        mon_take(i, 1'b1, u_dut.u_mem.wreq_i[i]);
      end
    end
  end
end
