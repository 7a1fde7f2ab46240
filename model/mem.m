-- ============================================================================
-- mem.m : message model of the hv_mem memory unit
-- ============================================================================

-- ============================================================================
-- Sizes and switches
-- ============================================================================

const
  NUM_CTX     : 2;
  NUM_CLI     : 2;
  NUM_ID      : 2;
  RQ_DEPTH    : 2;
  WQ_DEPTH    : 1;
  ROB_DEPTH   : 2;
  CLI_READS   : 2;

  -- Client 1 plays the reference fetcher: ref_fetch reads only, two open
  -- at a time, and no writes. Client 0 keeps one plain read and one write.
  REF_CLI     : 1;

  -- Run by run.sh in two cuts, each under five minutes: reordering and
  -- merging without errors, then errors and halts without reordering
  WITH_REFS   : true;
  WITH_ERRORS : false;

  -- A detected error halts the context inside the unit at once. Cleared, the
  -- gap until the scheduler raises drain lets a stale read through.
  HALT_LATCH  : true;

type
  ctx_t   : scalarset(NUM_CTX);
  cli_t   : 0..NUM_CLI-1;
  id_t    : scalarset(NUM_ID);
  slot_t  : 0..CLI_READS-1;
  ep_t    : 0..1;
  rq_n_t  : 0..RQ_DEPTH;
  wq_n_t  : 0..WQ_DEPTH;
  rob_n_t : 0..ROB_DEPTH;

  ctx_state_t : enum { C_IDLE, C_ACTIVE, C_DRAIN };

  -- Read request; poison records that the client had a write of the
  -- context dropped before it issued the read
  rd_t : record
    ctx    : ctx_t;
    ep     : ep_t;
    cli    : cli_t;
    slot   : slot_t;
    reff   : boolean;
    bad    : boolean;
    poison : boolean;
  end;

  wr_t : record
    ctx    : ctx_t;
    ep     : ep_t;
    cli    : cli_t;
    bad    : boolean;
  end;

  -- Read transaction on one AXI ID, two requests when merged
  rid_t : record
    busy   : boolean;
    merged : boolean;
    sub    : array [0..1] of rd_t;
  end;

  rob_t : record
    ready  : boolean;
    req    : rd_t;
    err    : boolean;
  end;

  wid_t : record
    busy   : boolean;
    req    : wr_t;
  end;

  wcomp_t : record
    valid  : boolean;
    req    : wr_t;
    err    : boolean;
  end;

  cli_rd_t : record
    valid  : boolean;
    req    : rd_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- Contexts and the halt latch
  ctx_state : array [ctx_t] of ctx_state_t;
  ctx_ep    : array [ctx_t] of ep_t;
  halt      : array [ctx_t] of boolean;

  -- Read side of the unit
  rq        : array [0..RQ_DEPTH-1] of rd_t;
  rq_n      : rq_n_t;
  rid       : array [id_t] of rid_t;
  rob       : array [cli_t] of array [0..ROB_DEPTH-1] of rob_t;
  rob_n     : array [cli_t] of rob_n_t;

  -- Plain reads taken before the queued write of their context or in its
  -- cycle, which the write waits for until their data is back. Addresses
  -- are not modelled, so every such read counts as overlapping the write.
  rq_war    : array [0..RQ_DEPTH-1] of boolean;
  rid_war   : array [id_t] of boolean;

  -- Write side of the unit
  wq        : array [0..WQ_DEPTH-1] of wr_t;
  wq_n      : wq_n_t;
  wdata     : array [cli_t] of boolean;
  wid       : array [id_t] of wid_t;
  wcomp     : array [cli_t] of wcomp_t;

  -- Clients
  cli_rd    : array [cli_t] of array [slot_t] of cli_rd_t;
  cli_older : array [cli_t] of slot_t;
  cli_wr    : array [cli_t] of boolean;
  cli_wctx  : array [cli_t] of ctx_t;
  cli_wdone : array [cli_t] of boolean;
  poisoned  : array [cli_t] of array [ctx_t] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function stopping(c : ctx_t) : boolean;
begin
  return ctx_state[c] = C_DRAIN | (HALT_LATCH & halt[c]);
end;

procedure raise_error(c : ctx_t; e : ep_t);
begin
  assert ctx_state[c] != C_IDLE "error charged to an idle context";
  assert ctx_ep[c] = e "error charged to a later context";
  halt[c] := true;
end;

function cli_reads(k : cli_t) : 0..CLI_READS;
var n : 0..CLI_READS;
begin
  n := 0;
  for s : slot_t do
    if cli_rd[k][s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

-- Anything of context c still inside the unit or owed to a client
function ctx_busy(c : ctx_t) : boolean;
begin
  for i : 0..RQ_DEPTH-1 do
    if i < rq_n & rq[i].ctx = c then return true; endif;
  endfor;
  for j : id_t do
    if rid[j].busy & rid[j].sub[0].ctx = c then return true; endif;
    if wid[j].busy & wid[j].req.ctx = c then return true; endif;
  endfor;
  for k : cli_t do
    for i : 0..ROB_DEPTH-1 do
      if i < rob_n[k] & rob[k][i].req.ctx = c then return true; endif;
    endfor;
    for s : slot_t do
      if cli_rd[k][s].valid & cli_rd[k][s].req.ctx = c then return true; endif;
    endfor;
    if cli_wr[k] & cli_wctx[k] = c then return true; endif;
  endfor;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n & wq[i].ctx = c then return true; endif;
  endfor;
  return false;
end;

procedure rq_remove(i : 0..RQ_DEPTH-1);
begin
  for p : 0..RQ_DEPTH-2 do
    if p >= i & p + 1 < rq_n then
      rq[p]     := rq[p + 1];
      rq_war[p] := rq_war[p + 1];
    endif;
  endfor;
  undefine rq[rq_n - 1];
  rq_war[rq_n - 1] := false;
  rq_n := rq_n - 1;
end;

-- A read that the queued write still waits for
function war_open() : boolean;
begin
  for i : 0..RQ_DEPTH-1 do
    if i < rq_n & rq_war[i] then return true; endif;
  endfor;
  for j : id_t do
    if rid[j].busy & rid_war[j] then return true; endif;
  endfor;
  return false;
end;

procedure rob_push(k : cli_t; r : rd_t; ready : boolean; err : boolean);
begin
  assert rob_n[k] < ROB_DEPTH "response space not reserved";
  rob[k][rob_n[k]].req   := r;
  rob[k][rob_n[k]].ready := ready;
  rob[k][rob_n[k]].err   := err;
  rob_n[k] := rob_n[k] + 1;
end;

-- Fill the waiting descriptor that belongs to request r
procedure rob_fill(r : rd_t; err : boolean);
var hits : 0..ROB_DEPTH;
begin
  hits := 0;
  for i : 0..ROB_DEPTH-1 do
    if i < rob_n[r.cli] & !rob[r.cli][i].ready & rob[r.cli][i].req = r then
      rob[r.cli][i].ready := true;
      rob[r.cli][i].err   := err;
      hits := hits + 1;
    endif;
  endfor;
  assert hits = 1 "read data without exactly one reserved descriptor";
end;

-- Where a client read request lives inside the unit
function rd_copies(k : cli_t; s : slot_t) : 0..8;
var n : 0..8;
begin
  n := 0;
  for i : 0..RQ_DEPTH-1 do
    if i < rq_n & rq[i].cli = k & rq[i].slot = s then n := n + 1; endif;
  endfor;
  for j : id_t do
    if rid[j].busy then
      if rid[j].sub[0].cli = k & rid[j].sub[0].slot = s then n := n + 1; endif;
      if rid[j].merged & rid[j].sub[1].cli = k & rid[j].sub[1].slot = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  for i : 0..ROB_DEPTH-1 do
    if i < rob_n[k] & rob[k][i].req.slot = s & rob[k][i].ready then n := n + 1; endif;
  endfor;
  return n;
end;

function wr_copies(k : cli_t) : 0..4;
var n : 0..4;
begin
  n := 0;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n & wq[i].cli = k then n := n + 1; endif;
  endfor;
  for j : id_t do
    if wid[j].busy & wid[j].req.cli = k then n := n + 1; endif;
  endfor;
  if wcomp[k].valid then n := n + 1; endif;
  return n;
end;

-- ============================================================================
-- Contexts: enable, disable or halt, drain to idle
-- ============================================================================

ruleset c : ctx_t do

  rule "enable"
    ctx_state[c] = C_IDLE
  ==>
  begin
    ctx_state[c] := C_ACTIVE;
    ctx_ep[c]    := 1 - ctx_ep[c];
    for k : cli_t do poisoned[k][c] := false; endfor;
  end;

  rule "disable"
    ctx_state[c] = C_ACTIVE
  ==>
  begin
    ctx_state[c] := C_DRAIN;
  end;

  -- The scheduler sees the error some cycles later and starts the drain
  rule "scheduler halts"
    ctx_state[c] = C_ACTIVE & halt[c]
  ==>
  begin
    ctx_state[c] := C_DRAIN;
  end;

  rule "drain covers halt"
    ctx_state[c] = C_DRAIN & halt[c]
  ==>
  begin
    halt[c] := false;
  end;

  rule "drained"
    ctx_state[c] = C_DRAIN & !halt[c] & !ctx_busy(c)
  ==>
  begin
    ctx_state[c] := C_IDLE;
  end;

endruleset;

-- ============================================================================
-- Clients
-- ============================================================================

ruleset k : cli_t; c : ctx_t; s : slot_t; reff : boolean; bad : boolean;
        same : boolean do

  -- A client can still present a request while the drain reaches it. A
  -- plain read may be taken in the cycle of the queued write of its
  -- context, and that write then waits for it as well.
  rule "client read"
    ctx_state[c] != C_IDLE & !cli_rd[k][s].valid & rq_n < RQ_DEPTH
    & (s = 0 | (WITH_REFS & k = REF_CLI))
    & reff = (WITH_REFS & k = REF_CLI)
    & (!bad | WITH_ERRORS)
    & (!same | (wq_n > 0 & wq[0].ctx = c & !wq[0].bad & !reff & !bad))
  ==>
  var r : rd_t;
  begin
    r.ctx    := c;
    r.ep     := ctx_ep[c];
    r.cli    := k;
    r.slot   := s;
    r.reff   := reff;
    r.bad    := bad;
    r.poison := poisoned[k][c];
    cli_rd[k][s].valid := true;
    cli_rd[k][s].req   := r;
    if cli_rd[k][1 - s].valid then
      cli_older[k] := 1 - s;
    else
      cli_older[k] := s;
    endif;
    rq[rq_n]     := r;
    rq_war[rq_n] := same;
    rq_n := rq_n + 1;
    if bad then raise_error(c, r.ep); endif;
  end;

endruleset;

ruleset k : cli_t; c : ctx_t; bad : boolean do

  rule "client write request"
    ctx_state[c] != C_IDLE & !cli_wr[k] & wq_n < WQ_DEPTH & (!bad | WITH_ERRORS)
    & k != REF_CLI
  ==>
  begin
    cli_wr[k]    := true;
    cli_wctx[k]  := c;
    cli_wdone[k] := false;
    wq[wq_n].ctx := c;
    wq[wq_n].ep  := ctx_ep[c];
    wq[wq_n].cli := k;
    wq[wq_n].bad := bad;
    wq_n := wq_n + 1;
    if bad then raise_error(c, ctx_ep[c]); endif;

    -- Plain reads of the context taken so far are older than the write
    for i : 0..RQ_DEPTH-1 do
      if i < rq_n then
        rq_war[i] := rq[i].ctx = c & !rq[i].reff & !rq[i].bad;
      endif;
    endfor;
    for j : id_t do
      rid_war[j] := rid[j].busy & !rid[j].merged & rid[j].sub[0].ctx = c
                    & !rid[j].sub[0].reff;
    endfor;
  end;

endruleset;

ruleset k : cli_t do

  -- Write data depends on the client's own reads being answered
  rule "client write data"
    cli_wr[k] & !cli_wdone[k] & !wdata[k] & cli_reads(k) = 0
  ==>
  begin
    wdata[k]     := true;
    cli_wdone[k] := true;
  end;

endruleset;

-- ============================================================================
-- Read issue: queue to AXI ID or to a completed error response
-- ============================================================================

ruleset i : 0..RQ_DEPTH-1 do

  rule "read issue"
    i < rq_n
    & rob_n[rq[i].cli] < ROB_DEPTH
    & (rq[i].reff | forall p : 0..RQ_DEPTH-1 do
                      p >= i | rq[p].reff
                    endforall)
    & (stopping(rq[i].ctx) | rq[i].bad
       | exists j : id_t do !rid[j].busy endexists)
  ==>
  var r : rd_t;
  var placed : boolean;
  begin
    r := rq[i];
    if stopping(r.ctx) | r.bad then
      rob_push(r.cli, r, true, true);
    else
      rob_push(r.cli, r, false, false);
      placed := false;
      for j : id_t do
        if !placed & !rid[j].busy then
          rid[j].busy   := true;
          rid[j].merged := false;
          rid[j].sub[0] := r;
          rid_war[j]    := rq_war[i];
          placed := true;
        endif;
      endfor;
    endif;
    rq_remove(i);
  end;

endruleset;

-- Two back-to-back reference fetches of one client and context share a burst
rule "read issue merged"
  rq_n = 2 & rq[0].reff & rq[1].reff & rq[0].cli = rq[1].cli
  & rq[0].ctx = rq[1].ctx & !rq[0].bad & !rq[1].bad & !stopping(rq[0].ctx)
  & rob_n[rq[0].cli] = 0
  & exists j : id_t do !rid[j].busy endexists
==>
var placed : boolean;
begin
  rob_push(rq[0].cli, rq[0], false, false);
  rob_push(rq[1].cli, rq[1], false, false);
  placed := false;
  for j : id_t do
    if !placed & !rid[j].busy then
      rid[j].busy   := true;
      rid[j].merged := true;
      rid[j].sub[0] := rq[0];
      rid[j].sub[1] := rq[1];
      rid_war[j]    := false;
      placed := true;
    endif;
  endfor;
  rq_remove(1);
  rq_remove(0);
end;

-- ============================================================================
-- AXI read data, any ID first, never backpressured
-- ============================================================================

ruleset j : id_t; slverr : boolean do

  rule "axi read data"
    rid[j].busy & (!slverr | WITH_ERRORS)
  ==>
  begin
    rob_fill(rid[j].sub[0], slverr);
    if rid[j].merged then
      rob_fill(rid[j].sub[1], slverr);
    endif;
    if slverr then raise_error(rid[j].sub[0].ctx, rid[j].sub[0].ep); endif;
    rid[j].busy := false;
    rid_war[j]  := false;
    undefine rid[j].sub;
    undefine rid[j].merged;
  end;

endruleset;

-- ============================================================================
-- Read response to the client, head of its buffer only
-- ============================================================================

ruleset k : cli_t do

  rule "read response"
    rob_n[k] > 0 & rob[k][0].ready
  ==>
  var r : rd_t;
  var err : boolean;
  var s : slot_t;
  begin
    r   := rob[k][0].req;
    err := rob[k][0].err | stopping(r.ctx);
    s   := r.slot;

    -- Ownership, order, data
    assert r.cli = k "response routed to another client";
    assert cli_rd[k][s].valid & cli_rd[k][s].req = r "response without request";
    assert r.ep = ctx_ep[r.ctx] "response reaches a later context";
    assert !(!r.reff & cli_rd[k][1 - s].valid & cli_older[k] = 1 - s
             & !cli_rd[k][1 - s].req.reff) "plain reads answered out of order";
    assert err | !r.poison "read after a dropped write returned data";

    cli_rd[k][s].valid := false;
    undefine cli_rd[k][s].req;
    if cli_rd[k][1 - s].valid then cli_older[k] := 1 - s; endif;

    for p : 0..ROB_DEPTH-2 do
      if p + 1 < rob_n[k] then rob[k][p] := rob[k][p + 1]; endif;
    endfor;
    undefine rob[k][rob_n[k] - 1];
    rob_n[k] := rob_n[k] - 1;
  end;

endruleset;

-- ============================================================================
-- Write issue: address and data together, or dropped after the data when
-- it is outside its windows. A write of a draining or halted context is
-- issued, and it waits for the older reads of its context.
-- ============================================================================

rule "write issue"
  wq_n > 0 & wdata[wq[0].cli] & !wcomp[wq[0].cli].valid
  & (wq[0].bad
     | (!war_open() & exists j : id_t do !wid[j].busy endexists))
==>
var w : wr_t;
var placed : boolean;
begin
  w := wq[0];
  wdata[w.cli] := false;
  if w.bad then
    wcomp[w.cli].valid := true;
    wcomp[w.cli].req   := w;
    wcomp[w.cli].err   := true;
  else
    placed := false;
    for j : id_t do
      if !placed & !wid[j].busy then
        wid[j].busy := true;
        wid[j].req  := w;
        placed := true;
      endif;
    endfor;
  endif;
  undefine wq[0];
  wq_n := 0;
end;

ruleset j : id_t; slverr : boolean do

  rule "axi write response"
    wid[j].busy & (!slverr | WITH_ERRORS)
  ==>
  var w : wr_t;
  begin
    w := wid[j].req;
    assert !wcomp[w.cli].valid "second write completion for one client";
    wcomp[w.cli].valid := true;
    wcomp[w.cli].req   := w;
    wcomp[w.cli].err   := slverr;
    if slverr then raise_error(w.ctx, w.ep); endif;
    wid[j].busy := false;
    undefine wid[j].req;
  end;

endruleset;

ruleset k : cli_t do

  rule "write response"
    wcomp[k].valid
  ==>
  var w : wr_t;
  begin
    w := wcomp[k].req;
    assert w.cli = k "write response routed to another client";
    assert cli_wr[k] & cli_wctx[k] = w.ctx "write response without request";
    assert w.ep = ctx_ep[w.ctx] "write response reaches a later context";
    if wcomp[k].err then
      poisoned[k][w.ctx] := true;
    endif;
    cli_wr[k] := false;
    undefine cli_wctx[k];
    undefine cli_wdone[k];
    wcomp[k].valid := false;
    undefine wcomp[k].req;
    undefine wcomp[k].err;
  end;

endruleset;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  for c : ctx_t do
    ctx_state[c] := C_IDLE;
    ctx_ep[c]    := 0;
    halt[c]      := false;
  end;
  for i : 0..RQ_DEPTH-1 do
    undefine rq[i];
    rq_war[i] := false;
  endfor;
  rq_n := 0;
  for j : id_t do
    rid[j].busy := false;
    undefine rid[j].merged;
    undefine rid[j].sub;
    wid[j].busy := false;
    undefine wid[j].req;
    rid_war[j]  := false;
  endfor;
  for i : 0..WQ_DEPTH-1 do undefine wq[i]; endfor;
  wq_n := 0;
  for k : cli_t do
    for i : 0..ROB_DEPTH-1 do undefine rob[k][i]; endfor;
    rob_n[k] := 0;
    wdata[k] := false;
    wcomp[k].valid := false;
    undefine wcomp[k].req;
    undefine wcomp[k].err;
    for s : slot_t do
      cli_rd[k][s].valid := false;
      undefine cli_rd[k][s].req;
    endfor;
    cli_older[k] := 0;
    cli_wr[k]    := false;
    undefine cli_wctx[k];
    undefine cli_wdone[k];
    for c : ctx_t do
      poisoned[k][c] := false;
    endfor;
  endfor;
end;

-- ============================================================================
-- Properties
-- ============================================================================

-- Nothing lost or duplicated: each open client request sits in one place
invariant "read held exactly once"
  forall k : cli_t do forall s : slot_t do
    cli_rd[k][s].valid -> rd_copies(k, s) = 1
  endforall endforall;

invariant "no stray read"
  forall k : cli_t do forall s : slot_t do
    !cli_rd[k][s].valid -> rd_copies(k, s) = 0
  endforall endforall;

invariant "write held exactly once"
  forall k : cli_t do
    (cli_wr[k] -> wr_copies(k) = 1) & (!cli_wr[k] -> wr_copies(k) = 0)
  endforall;

invariant "response buffer within reservation"
  forall k : cli_t do rob_n[k] <= ROB_DEPTH endforall;

-- Every request of every client is answered, whatever the write queue holds
liveness "client 0 answered"
  !cli_wr[0] & cli_reads(0) = 0;

liveness "client 1 answered"
  !cli_wr[1] & cli_reads(1) = 0;
