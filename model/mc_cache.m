-- ============================================================================
-- mc_cache.m : cycle model of the hv_mc reference cache pipeline
-- ============================================================================

-- ============================================================================
-- Sizes and switches
-- ============================================================================

const
  NUM_CTX     : 2;
  NUM_SLOT    : 2;
  NUM_WAY     : 2;
  NUM_LINE    : 2;
  WQ_DEPTH    : 2;
  FILL_DEPTH  : 2;
  NUM_VER     : 2;

  -- Design rules, each true in the design cut. The fault cuts of mc_run.sh
  -- clear them and expect the matching counterexample.
  CTX_IN_TAG   : true;
  WAIT_FILLS   : true;
  INV_PENDING  : true;
  LOCK_INVALID : true;

type
  ctx_t   : scalarset(NUM_CTX);
  slot_t  : scalarset(NUM_SLOT);
  way_t   : 0..NUM_WAY-1;
  line_t  : 0..NUM_LINE-1;
  ver_t   : 0..NUM_VER-1;
  lock_t  : 0..WQ_DEPTH;
  wq_n_t  : 0..WQ_DEPTH;
  fill_t  : 0..FILL_DEPTH-1;
  nlin_t  : 1..2;
  pos_t   : 0..1;

  ctx_state_t : enum { C_IDLE, C_ACTIVE, C_DRAIN };
  kind_t      : enum { K_WIN, K_INV };

  -- Pixels of a line: whose picture they are, or the zeros of a drained read
  data_t : record
    ctx  : ctx_t;
    slot : slot_t;
    line : line_t;
    ver  : ver_t;
    err  : boolean;
  end;

  way_rec_t : record
    valid : boolean;
    pend  : boolean;
    lock  : lock_t;
    ctx   : ctx_t;
    slot  : slot_t;
    line  : line_t;
    data  : data_t;
  end;

  -- One interpolation window of one or two lines, or a slot invalidation
  win_t : record
    kind  : kind_t;
    ctx   : ctx_t;
    slot  : slot_t;
    ver   : ver_t;
    n     : nlin_t;
    line  : array [pos_t] of line_t;
    way   : array [pos_t] of way_t;
    noop  : boolean;
  end;

  fill_rec_t : record
    busy : boolean;
    way  : way_t;
    ctx  : ctx_t;
    slot : slot_t;
    line : line_t;
    ver  : ver_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  ctx_state : array [ctx_t] of ctx_state_t;
  dram_ver  : array [ctx_t] of array [slot_t] of ver_t;
  inv_wait  : array [ctx_t] of array [slot_t] of boolean;

  -- Single bank and set: every line of the model collides here
  way       : array [way_t] of way_rec_t;

  -- Record stream: lookup input, then looked-up windows
  in_valid  : boolean;
  in_win    : win_t;
  wq        : array [0..WQ_DEPTH-1] of win_t;
  wq_n      : wq_n_t;

  fill      : array [fill_t] of fill_rec_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function next_ver(v : ver_t) : ver_t;
begin
  if v = NUM_VER - 1 then return 0; endif;
  return v + 1;
end;

function tag_match(w : way_t; c : ctx_t; s : slot_t; l : line_t) : boolean;
begin
  return way[w].valid & way[w].slot = s & way[w].line = l &
         (!CTX_IN_TAG | way[w].ctx = c);
end;

function fills_busy() : boolean;
begin
  for f : fill_t do
    if fill[f].busy then return true; endif;
  endfor;
  return false;
end;

function free_fills() : 0..FILL_DEPTH;
var n : 0..FILL_DEPTH;
begin
  n := 0;
  for f : fill_t do
    if !fill[f].busy then n := n + 1; endif;
  endfor;
  return n;
end;

function locks_held(w : way_t) : 0..2*WQ_DEPTH;
var n : 0..2*WQ_DEPTH;
begin
  n := 0;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n & !wq[i].noop then
      if wq[i].way[0] = w then n := n + 1; endif;
      if wq[i].n = 2 then
        if wq[i].way[1] = w then n := n + 1; endif;
      endif;
    endif;
  endfor;
  return n;
end;

function victim_ok(w : way_t) : boolean;
begin
  if LOCK_INVALID then
    return way[w].lock = 0 & !way[w].pend;
  endif;
  return !way[w].valid | (way[w].lock = 0 & !way[w].pend);
end;

function ctx_busy(c : ctx_t) : boolean;
begin
  if in_valid & in_win.ctx = c then return true; endif;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n & wq[i].ctx = c then return true; endif;
  endfor;
  for f : fill_t do
    if fill[f].busy & fill[f].ctx = c then return true; endif;
  endfor;
  return false;
end;

procedure clear_way(w : way_t);
begin
  way[w].valid := false;
  if way[w].lock = 0 & !way[w].pend then
    undefine way[w].ctx;
    undefine way[w].slot;
    undefine way[w].line;
    undefine way[w].data;
  endif;
end;

procedure start_fill(w : way_t; c : ctx_t; s : slot_t; l : line_t);
var placed : boolean;
begin
  placed := false;
  for f : fill_t do
    if !placed & !fill[f].busy then
      fill[f].busy := true;
      fill[f].way  := w;
      fill[f].ctx  := c;
      fill[f].slot := s;
      fill[f].line := l;
      fill[f].ver  := dram_ver[c][s];
      placed := true;
    endif;
  endfor;
  assert placed "fill table overflow";
end;

procedure wq_push(x : win_t);
begin
  assert wq_n < WQ_DEPTH "window queue overflow";
  wq[wq_n] := x;
  wq_n := wq_n + 1;
end;

procedure wq_pop();
begin
  for i : 0..WQ_DEPTH-2 do
    if i + 1 < wq_n then wq[i] := wq[i + 1]; endif;
  endfor;
  undefine wq[wq_n - 1];
  wq_n := wq_n - 1;
end;

procedure unlock(w : way_t);
begin
  assert way[w].lock > 0 "unlock of an unlocked line";
  way[w].lock := way[w].lock - 1;
  if !way[w].valid & way[w].lock = 0 & !way[w].pend then
    clear_way(w);
  endif;
end;

-- ============================================================================
-- Record stream into lookup
-- ============================================================================

ruleset c : ctx_t; s : slot_t; n : nlin_t; l : line_t do
  rule "window"
    !in_valid & ctx_state[c] = C_ACTIVE & !inv_wait[c][s] &
    (n = 1 | l = 0)
  ==>
  begin
    in_valid       := true;
    in_win.kind    := K_WIN;
    in_win.ctx     := c;
    in_win.slot    := s;
    in_win.ver     := dram_ver[c][s];
    in_win.n       := n;
    in_win.line[0] := l;
    if n = 2 then
      in_win.line[1] := 1 - l;
    else
      undefine in_win.line[1];
    endif;
    undefine in_win.way;
    in_win.noop    := false;
  end;
end;

-- First macroblock record of a picture that is decoded into slot s
ruleset c : ctx_t; s : slot_t do
  rule "picture start"
    !in_valid & ctx_state[c] = C_ACTIVE & !inv_wait[c][s]
  ==>
  begin
    in_valid    := true;
    in_win.kind := K_INV;
    in_win.ctx  := c;
    in_win.slot := s;
    undefine in_win.ver;
    in_win.n    := 1;
    undefine in_win.line;
    undefine in_win.way;
    in_win.noop := false;
    inv_wait[c][s] := true;
  end;
end;

-- ============================================================================
-- Lookup and lock
-- ============================================================================

-- Cleared, INV_PENDING leaves lines that wait for their fill untouched
rule "invalidate slot"
  in_valid & in_win.kind = K_INV & (!WAIT_FILLS | !fills_busy())
==>
begin
  for w : way_t do
    if way[w].valid & way[w].slot = in_win.slot &
       (!CTX_IN_TAG | way[w].ctx = in_win.ctx) &
       (INV_PENDING | !way[w].pend) then
      clear_way(w);
    endif;
  endfor;

  -- From here on the frame writer may overwrite the slot
  dram_ver[in_win.ctx][in_win.slot] := next_ver(dram_ver[in_win.ctx][in_win.slot]);
  inv_wait[in_win.ctx][in_win.slot] := false;
  in_valid := false;
  undefine in_win;
end;

rule "lookup of a draining context"
  in_valid & in_win.kind = K_WIN & ctx_state[in_win.ctx] != C_ACTIVE &
  wq_n < WQ_DEPTH
==>
var x : win_t;
begin
  x := in_win;
  x.noop := true;
  undefine x.way;
  wq_push(x);
  in_valid := false;
  undefine in_win;
end;

-- Each free choice of victims is a rule, so every replacement policy is
-- covered. A window either locks all of its lines in one step or stalls.
ruleset v0 : way_t; v1 : way_t do
  rule "lookup"
    in_valid & in_win.kind = K_WIN & ctx_state[in_win.ctx] = C_ACTIVE &
    wq_n < WQ_DEPTH
  ==>
  var x    : win_t;
      hit  : array [pos_t] of boolean;
      hw   : array [pos_t] of way_t;
      vic  : array [pos_t] of way_t;
      ok   : boolean;
      need : 0..2;
  begin
    x  := in_win;
    ok := true;
    need := 0;
    vic[0] := v0;
    vic[1] := v1;

    -- Tag compare
    for p : pos_t do
      hit[p] := false;
      if p < x.n then
        for w : way_t do
          if tag_match(w, x.ctx, x.slot, x.line[p]) then
            hit[p] := true;
            hw[p]  := w;
          endif;
        endfor;
        if !hit[p] then need := need + 1; endif;
      endif;
    endfor;

    -- Victims must be free, distinct and not hit by the other line
    for p : pos_t do
      if p < x.n & !hit[p] then
        if !victim_ok(vic[p]) then ok := false; endif;
        for q : pos_t do
          if q < x.n & q != p then
            if hit[q] & hw[q] = vic[p] then ok := false; endif;
            if !hit[q] & q < p & vic[q] = vic[p] then ok := false; endif;
          endif;
        endfor;
      endif;
    endfor;
    if need > free_fills() then ok := false; endif;

    if ok then
      for p : pos_t do
        if p < x.n then
          if hit[p] then
            assert way[hw[p]].ctx = x.ctx "hit crosses contexts";
            way[hw[p]].lock := way[hw[p]].lock + 1;
            x.way[p] := hw[p];
          else
            way[vic[p]].valid := true;
            way[vic[p]].pend  := true;
            way[vic[p]].lock  := 1;
            way[vic[p]].ctx   := x.ctx;
            way[vic[p]].slot  := x.slot;
            way[vic[p]].line  := x.line[p];
            undefine way[vic[p]].data;
            start_fill(vic[p], x.ctx, x.slot, x.line[p]);
            x.way[p] := vic[p];
          endif;
        else
          undefine x.way[p];
        endif;
      endfor;
      wq_push(x);
      in_valid := false;
      undefine in_win;
    endif;
  end;
end;

-- ============================================================================
-- Fill return, any order
-- ============================================================================

ruleset f : fill_t do
  rule "fill return"
    fill[f].busy
  ==>
  var w : way_t;
  begin
    w := fill[f].way;
    assert way[w].pend "fill into a line that is not pending";
    way[w].data.ctx  := fill[f].ctx;
    way[w].data.slot := fill[f].slot;
    way[w].data.line := fill[f].line;
    way[w].data.ver  := fill[f].ver;
    way[w].data.err  := ctx_state[fill[f].ctx] != C_ACTIVE;
    way[w].pend := false;
    if !way[w].valid & way[w].lock = 0 then
      clear_way(w);
    endif;
    undefine fill[f];
    fill[f].busy := false;
  end;
end;

-- ============================================================================
-- Interpolation read and unlock
-- ============================================================================

rule "interpolate"
  wq_n > 0 &
  (wq[0].noop | ctx_state[wq[0].ctx] != C_ACTIVE |
   ((!way[wq[0].way[0]].pend) & (wq[0].n = 1 | !way[wq[0].way[1]].pend)))
==>
var x : win_t;
begin
  x := wq[0];
  if !x.noop then
    for p : pos_t do
      if p < x.n then
        if ctx_state[x.ctx] = C_ACTIVE then
          assert !way[x.way[p]].data.err "window reads zeros of a drained read";
          assert way[x.way[p]].data.ctx = x.ctx "window reads another context";
          assert way[x.way[p]].data.slot = x.slot &
                 way[x.way[p]].data.line = x.line[p] "window reads another line";
          assert way[x.way[p]].data.ver = x.ver "window reads another picture";
        endif;
      endif;
    endfor;
    for p : pos_t do
      if p < x.n then unlock(x.way[p]); endif;
    endfor;
  endif;
  wq_pop();
end;

-- ============================================================================
-- Context enable, disable and drain
-- ============================================================================

ruleset c : ctx_t do
  rule "disable"
    ctx_state[c] = C_ACTIVE
  ==>
  begin
    ctx_state[c] := C_DRAIN;
  end;

  rule "drained"
    ctx_state[c] = C_DRAIN & !ctx_busy(c)
  ==>
  begin
    for w : way_t do
      if way[w].valid & (!CTX_IN_TAG | way[w].ctx = c) then
        clear_way(w);
      endif;
    endfor;
    ctx_state[c] := C_IDLE;
  end;

  -- A new tenant brings new pictures into every slot
  rule "enable"
    ctx_state[c] = C_IDLE
  ==>
  begin
    for s : slot_t do
      dram_ver[c][s] := next_ver(dram_ver[c][s]);
    endfor;
    ctx_state[c] := C_ACTIVE;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  for c : ctx_t do
    ctx_state[c] := C_ACTIVE;
    for s : slot_t do
      dram_ver[c][s] := 0;
      inv_wait[c][s] := false;
    endfor;
  endfor;
  for w : way_t do
    way[w].valid := false;
    way[w].pend  := false;
    way[w].lock  := 0;
    undefine way[w].ctx;
    undefine way[w].slot;
    undefine way[w].line;
    undefine way[w].data;
  endfor;
  in_valid := false;
  undefine in_win;
  undefine wq;
  wq_n := 0;
  for f : fill_t do
    undefine fill[f];
    fill[f].busy := false;
  endfor;
end;

-- ============================================================================
-- Properties
-- ============================================================================

-- Order: a line that can still be hit holds its slot's current picture
invariant "no stale line after invalidation"
  forall w : way_t do
    (way[w].valid & !way[w].pend & !way[w].data.err &
     ctx_state[way[w].ctx] = C_ACTIVE)
    -> way[w].data.ver = dram_ver[way[w].ctx][way[w].slot]
  end;

-- Deadlock: with nothing ahead of it the waiting window always fits
invariant "oldest window fits"
  (in_valid & in_win.kind = K_WIN & ctx_state[in_win.ctx] = C_ACTIVE &
   wq_n = 0 & !fills_busy())
  -> forall w : way_t do victim_ok(w) end;

invariant "lock count matches queued windows"
  forall w : way_t do way[w].lock = locks_held(w) end;
