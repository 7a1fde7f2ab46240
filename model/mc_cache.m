-- ============================================================================
-- mc_cache.m : cycle model of the hv_mc window lookup and lock
-- ============================================================================

-- ============================================================================
-- Sizes and switches
-- ============================================================================

const
  NUM_CTX     : 2;
  NUM_SLOT    : 1;
  NUM_WAY     : 2;
  NUM_LINE    : 2;
  WQ_DEPTH    : 2;
  NUM_VER     : 2;

  -- Design rules, each true in the design cut. The fault cuts of mc_run.sh
  -- clear them and expect the matching counterexample.
  CTX_IN_TAG   : true;
  WAIT_FILLS   : true;
  INV_PENDING  : true;
  LOCK_INVALID : true;
  FILL_LOCK    : true;
  FWD_SELECT   : true;

type
  ctx_t   : scalarset(NUM_CTX);
  slot_t  : scalarset(NUM_SLOT);
  way_t   : scalarset(NUM_WAY);
  line_t  : scalarset(NUM_LINE);
  ver_t   : 0..NUM_VER-1;
  lock_t  : 0..2*WQ_DEPTH+2;
  wq_n_t  : 0..WQ_DEPTH;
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
    fver  : ver_t;
    ctx   : ctx_t;
    slot  : slot_t;
    line  : line_t;
    data  : data_t;
  end;

  -- A window has one line in each half. Both lines fall in one bank, so
  -- the halves are looked up in consecutive beats, as the two lines of one
  -- bank are in the design. K_INV is the slot invalidation of the first
  -- record of a picture.
  win_t : record
    kind  : kind_t;
    ctx   : ctx_t;
    slot  : slot_t;
    ver   : ver_t;
    n     : nlin_t;
    line  : array [pos_t] of line_t;
    way   : array [pos_t] of way_t;
    held  : array [pos_t] of boolean;
    noop  : boolean;
  end;

  hits_t : array [way_t] of boolean;

-- ============================================================================
-- State
-- ============================================================================

var
  ctx_state : array [ctx_t] of ctx_state_t;
  dram_ver  : array [ctx_t] of array [slot_t] of ver_t;
  inv_wait  : array [ctx_t] of array [slot_t] of boolean;

  -- One set of one bank: every line of the model collides here
  way       : array [way_t] of way_rec_t;

  -- Tag read: one half of t_win
  t_on      : boolean;
  t_half    : pos_t;
  t_win     : win_t;

  -- Way select: one half of s_win with its registered compare
  s_on      : boolean;
  s_half    : pos_t;
  s_hit     : hits_t;
  s_win     : win_t;

  -- Locked windows waiting for interpolation, oldest first
  wq        : array [0..WQ_DEPTH-1] of win_t;
  wq_n      : wq_n_t;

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

function compare(x : win_t; h : pos_t) : hits_t;
var r : hits_t;
begin
  for w : way_t do
    r[w] := x.kind = K_WIN & tag_match(w, x.ctx, x.slot, x.line[h]);
  endfor;
  return r;
end;

function fills_busy() : boolean;
begin
  for w : way_t do
    if way[w].pend then return true; endif;
  endfor;
  return false;
end;

function held_by(x : win_t; w : way_t) : 0..2;
var n : 0..2;
begin
  n := 0;
  if x.kind = K_WIN then
    for p : pos_t do
      if p < x.n then
        if x.held[p] & x.way[p] = w then n := n + 1; endif;
      endif;
    endfor;
  endif;
  return n;
end;

function locks_held(w : way_t) : 0..2*WQ_DEPTH+2;
var n : 0..2*WQ_DEPTH+2;
begin
  n := 0;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n then n := n + held_by(wq[i], w); endif;
  endfor;
  if s_on then n := n + held_by(s_win, w); endif;
  return n;
end;

function victim_ok(w : way_t) : boolean;
begin
  if !FILL_LOCK then
    return !way[w].pend;
  endif;
  if LOCK_INVALID then
    return way[w].lock = 0 & !way[w].pend;
  endif;
  return !way[w].valid | (way[w].lock = 0 & !way[w].pend);
end;

function ctx_busy(c : ctx_t) : boolean;
begin
  if t_on & t_win.ctx = c then return true; endif;
  if s_on & s_win.ctx = c then return true; endif;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n & wq[i].ctx = c then return true; endif;
  endfor;
  for w : way_t do
    if way[w].pend & way[w].ctx = c then return true; endif;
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
    undefine way[w].fver;
  endif;
end;

procedure wq_push(x : win_t);
begin
  assert wq_n < WQ_DEPTH "window queue overflow";
  wq[wq_n] := x;
  wq_n := wq_n + 1;
end;

procedure wq_pop();
begin
  for i : 0..WQ_DEPTH-1 do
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
-- Record stream
-- ============================================================================

procedure new_window(c : ctx_t; s : slot_t; n : nlin_t; l0 : line_t; l1 : line_t);
begin
  t_on           := true;
  t_half         := 0;
  t_win.kind     := K_WIN;
  t_win.ctx      := c;
  t_win.slot     := s;
  t_win.ver      := dram_ver[c][s];
  t_win.n        := n;
  t_win.line[0]  := l0;
  if n = 2 then
    t_win.line[1] := l1;
  else
    undefine t_win.line[1];
  endif;
  undefine t_win.way;
  t_win.held[0]  := false;
  t_win.held[1]  := false;
  t_win.noop     := false;
end;

ruleset c : ctx_t; s : slot_t; l0 : line_t; l1 : line_t do
  rule "window of one line"
    !t_on & ctx_state[c] = C_ACTIVE & !inv_wait[c][s] & l0 = l1
  ==>
  begin
    new_window(c, s, 1, l0, l1);
  end;

  rule "window of two lines"
    !t_on & ctx_state[c] = C_ACTIVE & !inv_wait[c][s] & l0 != l1
  ==>
  begin
    new_window(c, s, 2, l0, l1);
  end;
end;

-- First macroblock record of a picture that is decoded into slot s
ruleset c : ctx_t; s : slot_t do
  rule "picture start"
    !t_on & ctx_state[c] = C_ACTIVE & !inv_wait[c][s]
  ==>
  begin
    t_on        := true;
    t_half      := 0;
    t_win.kind := K_INV;
    t_win.ctx  := c;
    t_win.slot := s;
    undefine t_win.ver;
    t_win.n    := 1;
    undefine t_win.line;
    undefine t_win.way;
    t_win.held[0] := false;
    t_win.held[1] := false;
    t_win.noop := false;
    inv_wait[c][s] := true;
  end;
end;

-- ============================================================================
-- Lookup pipeline, one rule per clock
-- ============================================================================

-- Each victim choice is its own rule, so every replacement policy is
-- covered. The beat in way select acts on the compare registered in the
-- cycle before, while the beat behind it reads the tags that the select
-- writes in this same cycle.
ruleset v : way_t do
  rule "lookup cycle"
    (t_on | s_on)
  ==>
  var go      : boolean;
      last    : boolean;
      hit     : boolean;
      hw      : way_t;
      nhit    : 0..NUM_WAY;
      tcmp    : hits_t;
      x       : win_t;
      h       : pos_t;
  begin
    go   := true;
    last := false;

    -- Tag read of the beat behind, before this cycle's writes
    if t_on then
      tcmp := compare(t_win, t_half);
    else
      undefine tcmp;
    endif;

    -- Way select
    if s_on then
      x    := s_win;
      h    := s_half;
      last := h + 1 = x.n;

      if x.kind = K_INV then
        if WAIT_FILLS & fills_busy() then
          go := false;
        else
          for w : way_t do
            if way[w].valid & way[w].slot = x.slot &
               (!CTX_IN_TAG | way[w].ctx = x.ctx) &
               (INV_PENDING | !way[w].pend) then
              clear_way(w);
            endif;
          endfor;
          -- From here on the frame writer may overwrite the slot
          dram_ver[x.ctx][x.slot] := next_ver(dram_ver[x.ctx][x.slot]);
          inv_wait[x.ctx][x.slot] := false;
        endif;

      elsif ctx_state[x.ctx] != C_ACTIVE then
        -- A draining context locks nothing more
        x.noop := true;
        if last & wq_n = WQ_DEPTH then go := false; endif;

      else
        if last & wq_n = WQ_DEPTH then go := false; endif;
        nhit := 0;
        hit  := false;
        for w : way_t do
          if s_hit[w] then
            nhit := nhit + 1;
            hit  := true;
            hw   := w;
          endif;
        endfor;
        assert nhit <= 1 "tag match in two ways";

        if go & hit then
          assert way[hw].ctx = x.ctx "hit crosses contexts";
          way[hw].lock := way[hw].lock + 1;
          x.way[h]  := hw;
          x.held[h] := true;
        elsif go then
          if !victim_ok(v) then
            go := false;
          else
            way[v].valid := true;
            way[v].pend  := true;
            way[v].lock  := way[v].lock + 1;
            way[v].ctx   := x.ctx;
            way[v].slot  := x.slot;
            way[v].line  := x.line[h];
            way[v].fver  := dram_ver[x.ctx][x.slot];
            undefine way[v].data;
            x.way[h]  := v;
            x.held[h] := true;
          endif;
        endif;
      endif;
    endif;

    -- A stall holds every stage, and nothing above was written
    if go then
      if s_on then
        if last then
          if x.kind = K_WIN then wq_push(x); endif;
          s_on := false;
          undefine s_win;
          undefine s_half;
          undefine s_hit;
        else
          s_win := x;
        endif;
      endif;

      -- Cleared, the registered compare misses the select's own write
      if t_on & FWD_SELECT then
        tcmp := compare(t_win, t_half);
      endif;

      if t_on then
        if t_half = 0 then
          s_win  := t_win;
          s_half := 0;
          s_hit  := tcmp;
          s_on   := true;
          if t_win.kind = K_WIN & t_win.n = 2 then
            t_half := 1;
          else
            t_on := false;
            undefine t_win;
            undefine t_half;
          endif;
        else
          s_half := 1;
          s_hit  := tcmp;
          s_on   := true;
          t_on   := false;
          undefine t_win;
          undefine t_half;
        endif;
      endif;
    endif;
  end;
end;

-- ============================================================================
-- Fill return, any order
-- ============================================================================

-- A pending way keeps its tag fields until its fill returns, so they name
-- the pixels in flight
ruleset w : way_t do
  rule "fill return"
    way[w].pend
  ==>
  begin
    way[w].data.ctx  := way[w].ctx;
    way[w].data.slot := way[w].slot;
    way[w].data.line := way[w].line;
    way[w].data.ver  := way[w].fver;
    way[w].data.err  := ctx_state[way[w].ctx] != C_ACTIVE;
    way[w].pend := false;
    undefine way[w].fver;
    if !way[w].valid & way[w].lock = 0 then
      clear_way(w);
    endif;
  end;
end;

-- ============================================================================
-- Interpolation read and unlock
-- ============================================================================

function window_ready(x : win_t) : boolean;
begin
  if x.noop | ctx_state[x.ctx] != C_ACTIVE then return true; endif;
  for p : pos_t do
    if p < x.n then
      if way[x.way[p]].pend then return false; endif;
    endif;
  endfor;
  return true;
end;

rule "interpolate"
  wq_n > 0 & window_ready(wq[0])
==>
var x : win_t;
begin
  x := wq[0];
  if !x.noop & ctx_state[x.ctx] = C_ACTIVE then
    for p : pos_t do
      if p < x.n then
        assert !way[x.way[p]].data.err "window reads zeros of a drained read";
        assert way[x.way[p]].data.ctx = x.ctx "window reads another context";
        assert way[x.way[p]].data.slot = x.slot &
               way[x.way[p]].data.line = x.line[p] "window reads another line";
        assert way[x.way[p]].data.ver = x.ver "window reads another picture";
      endif;
    endfor;
  endif;
  for p : pos_t do
    if p < x.n then
      if x.held[p] then unlock(x.way[p]); endif;
    endif;
  endfor;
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
    undefine way[w].fver;
  endfor;
  t_on := false;
  undefine t_half;
  undefine t_win;
  s_on := false;
  undefine s_half;
  undefine s_hit;
  undefine s_win;
  undefine wq;
  wq_n := 0;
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

invariant "one way per tag"
  forall w0 : way_t do forall w1 : way_t do
    (w0 != w1 & way[w0].valid & way[w1].valid)
    -> !(way[w0].slot = way[w1].slot & way[w0].line = way[w1].line &
         (!CTX_IN_TAG | way[w0].ctx = way[w1].ctx))
  end end;

invariant "lock count matches held lines"
  forall w : way_t do way[w].lock = locks_held(w) end;

-- Deadlock: the window in way select with nothing ahead of it always fits
invariant "oldest window fits"
  (s_on & s_win.kind = K_WIN & ctx_state[s_win.ctx] = C_ACTIVE &
   wq_n = 0 & !fills_busy() & !exists w : way_t do s_hit[w] end)
  -> exists w : way_t do victim_ok(w) end;
