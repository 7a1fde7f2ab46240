-- ============================================================================
-- mc_cache.m : cycle model of the hv_mc window lookup and line hold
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
  NUM_FILL    : 3;

  -- Window sequence numbers wrap at the smallest count that still tells
  -- every queued window apart. The model keeps them relative to the
  -- window in the select, which is always number 0.
  NUM_SEQ     : 3;

  -- Design rules, each true in the design cut. The fault cuts of mc_run.sh
  -- clear them and expect the matching counterexample.
  CTX_IN_TAG   : true;
  WAIT_FILLS   : true;
  ENTRY_BLOCK  : true;
  LOCK_INVALID : true;
  SEQ_HOLD     : true;
  EARLY_HOLD   : true;
  DRAIN_WAIT   : true;
  FWD_SELECT   : true;
  FWD_READ     : true;
  FWD_SWEEP    : true;
  SWEEP_CLEAN  : true;

  -- Cut switches: contexts are disabled, drained and enabled again,
  -- pictures start with the invalidation of their slot, and windows hold
  -- two lines of one bank
  DRAINS       : true;
  PICTURES     : true;
  TWO_LINES    : true;

type
  ctx_t   : scalarset(NUM_CTX);
  slot_t  : scalarset(NUM_SLOT);
  way_t   : scalarset(NUM_WAY);
  line_t  : scalarset(NUM_LINE);
  ver_t   : 0..NUM_VER-1;
  seq_t   : 0..NUM_SEQ-1;
  wq_n_t  : 0..WQ_DEPTH;
  fill_n_t: 0..NUM_FILL;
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

  -- One way of the tag RAM word. The sequence number of the last window
  -- that touched the line stays after the line is invalid.
  tag_t : record
    valid : boolean;
    seq   : seq_t;
    ctx   : ctx_t;
    slot  : slot_t;
    line  : line_t;
  end;

  word_t : array [way_t] of tag_t;

  -- Fill table entry, in request order
  fill_t : record
    way  : way_t;
    data : data_t;
    done : boolean;
  end;

  -- A window has one line in each half. Both lines fall in one bank, so
  -- the halves are looked up in consecutive beats, as the two lines of one
  -- bank are in the design. K_INV is the slot invalidation of the first
  -- record of a picture. wait counts the fill table entries, from the
  -- oldest, that must retire before the window is read.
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
    wait  : fill_n_t;
  end;

  hits_t : array [way_t] of boolean;

-- ============================================================================
-- State
-- ============================================================================

var
  ctx_state : array [ctx_t] of ctx_state_t;
  dram_ver  : array [ctx_t] of array [slot_t] of ver_t;
  inv_wait  : array [ctx_t] of array [slot_t] of boolean;
  sweep_req : array [ctx_t] of boolean;

  -- Sweep of the set for one slot or for the drained contexts of its
  -- mask. It reads the set in a cycle without a tag read and writes it in
  -- the next, while windows of other slots and contexts go on.
  sw_on     : boolean;
  sw_key    : boolean;
  sw_drain  : boolean;
  sw_ctx    : ctx_t;
  sw_slot   : slot_t;
  sw_mask   : array [ctx_t] of boolean;
  sw_wait   : fill_n_t;
  sw_rd     : boolean;
  sw_fwd    : boolean;
  sw_word   : word_t;

  -- One set of one bank: every line of the model collides here
  ram       : word_t;
  data      : array [way_t] of data_t;

  -- Fills in flight, oldest first
  fills     : array [0..NUM_FILL-1] of fill_t;
  fill_n    : fill_n_t;

  -- Tag read: one half of t_win
  t_on      : boolean;
  t_half    : pos_t;
  t_win     : win_t;

  -- Compare: one half of c_win with the word that its read returned
  c_on      : boolean;
  c_half    : pos_t;
  c_win     : win_t;
  c_word    : word_t;
  c_dirty   : boolean;

  -- Tag write of the last cycle, which the read of that cycle missed
  wr_on     : boolean;
  wr_word   : word_t;

  -- Way select: one half of s_win with its registered compare and word
  s_on      : boolean;
  s_half    : pos_t;
  s_hit     : hits_t;
  s_word    : word_t;
  s_win     : win_t;

  -- Early half of a window while its late half is read
  e_on      : boolean;
  e_win     : win_t;

  -- Looked-up windows waiting for interpolation, oldest first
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

function seq_dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + NUM_SEQ - b) % NUM_SEQ;
end;

function head_seq() : seq_t;
begin
  return (NUM_SEQ - wq_n) % NUM_SEQ;
end;

function prev_seq(s : seq_t) : seq_t;
begin
  if s = 0 then return NUM_SEQ - 1; endif;
  return s - 1;
end;

function compare(x : win_t; h : pos_t; t : word_t) : hits_t;
var r : hits_t;
begin
  for w : way_t do
    r[w] := false;
    if x.kind = K_WIN & t[w].valid then
      r[w] := t[w].slot = x.slot & t[w].line = x.line[h] &
              (!CTX_IN_TAG | t[w].ctx = x.ctx);
    endif;
  endfor;
  return r;
end;

function fill_pending(w : way_t) : boolean;
begin
  for i : 0..NUM_FILL-1 do
    if i < fill_n then
      if !fills[i].done & fills[i].way = w then return true; endif;
    endif;
  endfor;
  return false;
end;

-- A line of the swept slot, or of a drained context of the mask. The key
-- stays after the sweep for a compare of a word read while it ran.
function key_match(t : tag_t) : boolean;
begin
  if !sw_key | !t.valid then return false; endif;
  if !CTX_IN_TAG then
    if sw_drain then return true; endif;
    return t.slot = sw_slot;
  endif;
  if sw_drain then return sw_mask[t.ctx]; endif;
  return t.ctx = sw_ctx & t.slot = sw_slot;
end;

function swept(t : tag_t) : boolean;
begin
  return sw_on & key_match(t);
end;

function sweep_blocks(c : ctx_t; s : slot_t) : boolean;
begin
  if !sw_on then return false; endif;
  if sw_drain then return sw_mask[c]; endif;
  return sw_ctx = c & sw_slot = s;
end;

function fills_busy() : boolean;
begin
  for i : 0..NUM_FILL-1 do
    if i < fill_n then
      if !fills[i].done then return true; endif;
    endif;
  endfor;
  return false;
end;

-- The late beat of the window in the select holds the way of its early
-- beat through a register, not through the sequence number
function early_hold(w : way_t) : boolean;
begin
  if s_on then
    if s_win.kind = K_WIN & s_half = 1 then
      return s_win.held[0] & s_win.way[0] = w;
    endif;
  endif;
  return false;
end;

-- A line is held while a queued window touched it last. Without
-- EARLY_HOLD the range takes the window in the select as well.
function held(t : tag_t; w : way_t) : boolean;
var head : seq_t;
begin
  if !SEQ_HOLD then return early_hold(w); endif;
  head := head_seq();
  if !EARLY_HOLD then
    return seq_dist(t.seq, head) <= wq_n;
  endif;
  if seq_dist(t.seq, head) < wq_n then return true; endif;
  return early_hold(w);
end;

function victim_ok(w : way_t) : boolean;
begin
  if !LOCK_INVALID & !s_word[w].valid then return true; endif;
  return !held(s_word[w], w);
end;

function ctx_busy(c : ctx_t) : boolean;
begin
  if t_on & t_win.ctx = c then return true; endif;
  if c_on & c_win.ctx = c then return true; endif;
  if s_on & s_win.ctx = c then return true; endif;
  if e_on & e_win.ctx = c then return true; endif;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n & wq[i].ctx = c then return true; endif;
  endfor;
  for i : 0..NUM_FILL-1 do
    if i < fill_n then
      if !fills[i].done & fills[i].data.ctx = c then return true; endif;
    endif;
  endfor;
  return false;
end;

function inv_inside() : boolean;
begin
  if t_on & t_win.kind = K_INV then return true; endif;
  if c_on & c_win.kind = K_INV then return true; endif;
  if s_on & s_win.kind = K_INV then return true; endif;
  return false;
end;

function window_holds(x : win_t; w : way_t) : boolean;
begin
  if x.kind = K_WIN then
    for p : pos_t do
      if p < x.n then
        if x.held[p] & x.way[p] = w then return true; endif;
      endif;
    endfor;
  endif;
  return false;
end;

function data_needed(w : way_t) : boolean;
begin
  if ram[w].valid | fill_pending(w) then return true; endif;
  if s_on then
    if window_holds(s_win, w) then return true; endif;
  endif;
  if e_on then
    if window_holds(e_win, w) then return true; endif;
  endif;
  for i : 0..WQ_DEPTH-1 do
    if i < wq_n then
      if window_holds(wq[i], w) then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Fields that nothing reads any more are forgotten, so that equal
-- designs meet in one state
procedure tidy();
begin
  for w : way_t do
    if !ram[w].valid then
      undefine ram[w].ctx;
      undefine ram[w].slot;
      undefine ram[w].line;
    endif;
    if !data_needed(w) then
      undefine data[w];
    endif;
  endfor;
end;

procedure clear_tag(w : way_t);
begin
  ram[w].valid := false;
  undefine ram[w].ctx;
  undefine ram[w].slot;
  undefine ram[w].line;
end;

procedure clean(var x : word_t);
begin
  for w : way_t do
    if key_match(x[w]) then
      x[w].valid := false;
      undefine x[w].ctx;
      undefine x[w].slot;
      undefine x[w].line;
    endif;
  endfor;
end;

procedure drop_key();
begin
  sw_key   := false;
  sw_drain := false;
  undefine sw_ctx;
  undefine sw_slot;
  for c : ctx_t do sw_mask[c] := false; endfor;
end;

procedure wq_push(x : win_t);
begin
  assert wq_n < WQ_DEPTH "window queue overflow";
  wq[wq_n] := x;
  wq_n := wq_n + 1;
end;

-- Once a window is queued the next one takes the select, so every stored
-- number moves down by one
procedure rotate_seqs();
begin
  for w : way_t do
    ram[w].seq := prev_seq(ram[w].seq);
    if c_on then c_word[w].seq := prev_seq(c_word[w].seq); endif;
    if s_on then s_word[w].seq := prev_seq(s_word[w].seq); endif;
    if sw_rd then sw_word[w].seq := prev_seq(sw_word[w].seq); endif;
  endfor;
end;

procedure wq_pop();
begin
  for i : 0..WQ_DEPTH-1 do
    if i + 1 < wq_n then wq[i] := wq[i + 1]; endif;
  endfor;
  undefine wq[wq_n - 1];
  wq_n := wq_n - 1;
end;

-- Returned fills leave the table in request order, and every queued
-- window then waits for one entry less
procedure fill_retire();
begin
  while fill_n > 0 & fills[0].done do
    for i : 0..NUM_FILL-1 do
      if i + 1 < fill_n then fills[i] := fills[i + 1]; endif;
    endfor;
    undefine fills[fill_n - 1];
    fill_n := fill_n - 1;
    for i : 0..WQ_DEPTH-1 do
      if i < wq_n then
        if wq[i].wait > 0 then wq[i].wait := wq[i].wait - 1; endif;
      endif;
    endfor;
    if sw_wait > 0 then sw_wait := sw_wait - 1; endif;
  endwhile;
end;

-- ============================================================================
-- Record stream
-- ============================================================================

function may_enter(c : ctx_t; s : slot_t) : boolean;
begin
  if t_on | ctx_state[c] != C_ACTIVE | inv_wait[c][s] then return false; endif;
  if ENTRY_BLOCK & (inv_inside() | sweep_req[c] | sweep_blocks(c, s)) then
    return false;
  endif;
  return true;
end;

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
  undefine t_win.wait;
end;

ruleset c : ctx_t; s : slot_t; l0 : line_t; l1 : line_t do
  rule "window of one line"
    may_enter(c, s) & l0 = l1
  ==>
  begin
    new_window(c, s, 1, l0, l1);
  end;

  rule "window of two lines"
    TWO_LINES & may_enter(c, s) & l0 != l1
  ==>
  begin
    new_window(c, s, 2, l0, l1);
  end;
end;

-- First macroblock record of a picture that is decoded into slot s
ruleset c : ctx_t; s : slot_t do
  rule "picture start"
    PICTURES & may_enter(c, s)
  ==>
  begin
    t_on       := true;
    t_half     := 0;
    t_win.kind := K_INV;
    t_win.ctx  := c;
    t_win.slot := s;
    t_win.n    := 1;
    t_win.held[0] := false;
    t_win.held[1] := false;
    t_win.noop := false;
    undefine t_win.ver;
    undefine t_win.line;
    undefine t_win.way;
    undefine t_win.wait;
    inv_wait[c][s] := true;
  end;
end;

-- ============================================================================
-- Lookup pipeline, one rule per clock
-- ============================================================================

-- Each victim choice is its own rule, so every replacement policy is
-- covered. The tag read returns the RAM as it was before this cycle's
-- write. The compare of the next cycle takes the write of the read cycle
-- from a register and the write of its own cycle from the select, and the
-- select acts on the compare registered in the cycle before. Every beat
-- that is not a no-op writes the whole word of its set.
--
-- The sweep reads the set in a cycle in which the read and compare stages
-- are empty and writes it in the next, when the select waits. Its word
-- takes the select write of the read cycle from the register. While the
-- sweep runs, and in the compare of a word read while it ran, the words of
-- the compare and select lose the swept lines, so that no beat writes one
-- back.
ruleset v : way_t do
  rule "lookup cycle"
    (t_on | c_on | s_on | wr_on | sw_on)
  ==>
  var go      : boolean;
      last    : boolean;
      hit     : boolean;
      wrote   : boolean;
      hw      : way_t;
      nhit    : 0..NUM_WAY;
      x       : win_t;
      h       : pos_t;
      old     : word_t;
      view    : word_t;
      fresh   : boolean;
      pushed  : boolean;
      t0      : boolean;
      c0      : boolean;
      sw_rd0  : boolean;
      note    : boolean;
      sweep_w : word_t;
  begin
    t0     := t_on;
    c0     := c_on;
    sw_rd0 := sw_rd;
    note   := false;
    fresh  := false;
    pushed := false;
    go    := true;
    last  := false;
    wrote := false;
    old   := ram;

    -- Way select
    if s_on then
      x    := s_win;
      h    := s_half;
      last := h + 1 = x.n;

      if x.kind = K_INV then
        -- One sweep at a time. The invalidation notes its sweep and leaves.
        if sw_on then
          go := false;
        else
          note := true;
        endif;

      elsif ctx_state[x.ctx] != C_ACTIVE then
        -- A draining context touches no line
        x.noop := true;
        if last & wq_n = WQ_DEPTH then go := false; endif;

      else
        if last & wq_n = WQ_DEPTH then go := false; endif;
        -- The sweep write of this cycle owns the write port
        if sw_rd0 then go := false; endif;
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
          assert s_word[hw].ctx = x.ctx "hit crosses contexts";
          assert !swept(s_word[hw]) "hit on a swept line";
          ram          := s_word;
          ram[hw].seq  := 0;
          wrote        := true;
          x.way[h]     := hw;
          x.held[h]    := true;
        elsif go then
          if !victim_ok(v) then
            go := false;
          else
            assert fill_n < NUM_FILL "fill table overflow";
            ram          := s_word;
            ram[v].valid := true;
            ram[v].seq   := 0;
            ram[v].ctx   := x.ctx;
            ram[v].slot  := x.slot;
            ram[v].line  := x.line[h];
            wrote        := true;
            fills[fill_n].way       := v;
            fills[fill_n].data.ctx  := x.ctx;
            fills[fill_n].data.slot := x.slot;
            fills[fill_n].data.line := x.line[h];
            fills[fill_n].data.ver  := dram_ver[x.ctx][x.slot];
            fills[fill_n].data.err  := false;
            fills[fill_n].done      := false;
            fill_n := fill_n + 1;
            x.way[h]  := v;
            x.held[h] := true;
          endif;
        endif;
      endif;
    endif;

    -- Compare with the writes that the read missed. Cleared, FWD_READ
    -- drops the registered write and FWD_SELECT the select's own.
    if c_on then
      view := c_word;
      if FWD_READ & wr_on then
        view := wr_word;
      endif;
      if FWD_SELECT & wrote then
        view := ram;
      endif;
      if SWEEP_CLEAN & (sw_on | c_dirty) then
        clean(view);
      endif;
    else
      undefine view;
    endif;

    -- A stall holds the select and the stages behind it
    if go then
      if s_on then
        s_on := false;
        undefine s_win;
        undefine s_half;
        undefine s_hit;
        undefine s_word;
        if last then
          if x.kind = K_WIN then
            x.wait := fill_n;
            wq_push(x);
            pushed := true;
          endif;
        else
          e_on  := true;
          e_win := x;
        endif;
      endif;

      if c_on then
        if c_half = 0 then
          s_win := c_win;
        else
          s_win := e_win;
          e_on  := false;
          undefine e_win;
        endif;
        s_half := c_half;
        s_hit  := compare(c_win, c_half, view);
        s_word := view;
        s_on   := true;
        c_on   := false;
        c_dirty := false;
        undefine c_win;
        undefine c_half;
        undefine c_word;
      endif;

      if t_on then
        c_on   := true;
        c_win  := t_win;
        c_half := t_half;
        c_word := old;
        c_dirty := sw_on;
        fresh  := true;
        if t_half = 0 & t_win.kind = K_WIN & t_win.n = 2 then
          t_half := 1;
        else
          t_on := false;
          undefine t_win;
          undefine t_half;
        endif;
      endif;
    elsif c_on then
      c_word  := view;
      c_dirty := false;
    elsif t_on then
      -- An empty compare stage takes the next read behind a stalled select
      c_on   := true;
      c_win  := t_win;
      c_half := t_half;
      c_word := old;
      c_dirty := sw_on;
      fresh  := true;
      if t_half = 0 & t_win.kind = K_WIN & t_win.n = 2 then
        t_half := 1;
      else
        t_on := false;
        undefine t_win;
        undefine t_half;
      endif;
    endif;

    -- Sweep write of the set read in the last cycle, then its read
    if sw_rd0 then
      if FWD_SWEEP & sw_fwd then
        sweep_w := ram;
      else
        sweep_w := sw_word;
      endif;
      clean(sweep_w);
      ram   := sweep_w;
      sw_rd := false;
      undefine sw_word;
      sw_fwd := false;
    elsif sw_on & sw_wait = 0 & !t0 & !c0 then
      sw_rd   := true;
      sw_word := old;
      sw_fwd  := wrote;
    endif;

    -- A select that waits keeps its word without the swept lines
    if SWEEP_CLEAN & s_on & sw_on then
      clean(s_word);
    endif;

    if pushed then rotate_seqs(); endif;

    if sw_rd0 then
      sw_on   := false;
      sw_wait := 0;
    endif;
    if !sw_on & !(c_on & c_dirty) then
      drop_key();
    endif;

    -- From here on the frame writer may overwrite the slot
    if note then
      sw_on    := true;
      sw_key   := true;
      sw_drain := false;
      sw_ctx   := x.ctx;
      sw_slot  := x.slot;
      sw_rd    := false;
      sw_fwd   := false;
      if WAIT_FILLS then sw_wait := fill_n; else sw_wait := 0; endif;
      dram_ver[x.ctx][x.slot] := next_ver(dram_ver[x.ctx][x.slot]);
      inv_wait[x.ctx][x.slot] := false;
    endif;

    -- Only a read of this cycle can miss this cycle's write
    wr_on := wrote & fresh;
    if wr_on then
      wr_word := ram;
    else
      undefine wr_word;
    endif;
    tidy();
  end;
end;

-- ============================================================================
-- Fill return, any order
-- ============================================================================

ruleset i : 0..NUM_FILL-1 do
  rule "fill return"
    i < fill_n & !fills[i].done
  ==>
  begin
    data[fills[i].way]     := fills[i].data;
    data[fills[i].way].err := ctx_state[fills[i].data.ctx] != C_ACTIVE;
    fills[i].done := true;
    fill_retire();
    tidy();
  end;
end;

-- ============================================================================
-- Interpolation read
-- ============================================================================

function window_ready(x : win_t) : boolean;
begin
  if !DRAIN_WAIT & (x.noop | ctx_state[x.ctx] != C_ACTIVE) then return true; endif;
  return x.wait = 0;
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
        assert !data[x.way[p]].err "window reads zeros of a drained read";
        assert data[x.way[p]].ctx = x.ctx "window reads another context";
        assert data[x.way[p]].slot = x.slot &
               data[x.way[p]].line = x.line[p] "window reads another line";
        assert data[x.way[p]].ver = x.ver "window reads another picture";
      endif;
    endfor;
  endif;
  wq_pop();
  tidy();
end;

-- ============================================================================
-- Context enable, disable, drain and sweep
-- ============================================================================

ruleset c : ctx_t do
  rule "disable"
    DRAINS & ctx_state[c] = C_ACTIVE
  ==>
  begin
    ctx_state[c] := C_DRAIN;
  end;

  -- The clear of a drained context asks for a sweep of its lines
  rule "drained"
    ctx_state[c] = C_DRAIN & !ctx_busy(c)
  ==>
  begin
    sweep_req[c] := true;
    ctx_state[c] := C_IDLE;
  end;

  -- The sweep of the drained contexts starts when no other sweep runs
  -- and no compare still needs the key of the last one
  rule "drain sweep"
    sweep_req[c] & !sw_key
  ==>
  begin
    sw_on    := true;
    sw_key   := true;
    sw_drain := true;
    sw_rd    := false;
    sw_fwd   := false;
    sw_wait  := 0;
    undefine sw_ctx;
    undefine sw_slot;
    for d : ctx_t do
      sw_mask[d]   := sweep_req[d];
      sweep_req[d] := false;
    endfor;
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
    sweep_req[c] := false;
    for s : slot_t do
      dram_ver[c][s] := 0;
      inv_wait[c][s] := false;
    endfor;
  endfor;
  for w : way_t do
    ram[w].valid := false;
    ram[w].seq   := 0;
    undefine ram[w].ctx;
    undefine ram[w].slot;
    undefine ram[w].line;
    undefine data[w];
  endfor;
  undefine fills;
  fill_n := 0;
  t_on := false;
  undefine t_half;
  undefine t_win;
  c_on := false;
  undefine c_half;
  undefine c_win;
  undefine c_word;
  wr_on := false;
  undefine wr_word;
  c_dirty := false;
  sw_on := false;
  sw_key := false;
  sw_drain := false;
  undefine sw_ctx;
  undefine sw_slot;
  for c : ctx_t do sw_mask[c] := false; endfor;
  sw_wait := 0;
  sw_rd := false;
  sw_fwd := false;
  undefine sw_word;
  e_on := false;
  undefine e_win;
  s_on := false;
  undefine s_half;
  undefine s_hit;
  undefine s_word;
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
    (ram[w].valid & !fill_pending(w) & ctx_state[ram[w].ctx] = C_ACTIVE &
     !sweep_req[ram[w].ctx] & !swept(ram[w]))
    -> (data[w].err | data[w].ver = dram_ver[ram[w].ctx][ram[w].slot])
  end;

invariant "one way per tag"
  forall w0 : way_t do forall w1 : way_t do
    (w0 != w1 & ram[w0].valid & ram[w1].valid)
    -> !(ram[w0].slot = ram[w1].slot & ram[w0].line = ram[w1].line &
         (!CTX_IN_TAG | ram[w0].ctx = ram[w1].ctx))
  end end;

-- A way with a fill in flight is never taken again before the fill is back
invariant "one fill per way"
  forall i : 0..NUM_FILL-1 do forall j : 0..NUM_FILL-1 do
    (i < j & j < fill_n) -> !(!fills[i].done & !fills[j].done & fills[i].way = fills[j].way)
  end end;

-- A line with a fill in flight is held by the window that asked for it
invariant "fill target held"
  forall i : 0..NUM_FILL-1 do
    (i < fill_n & !fills[i].done) ->
    (early_hold(fills[i].way) |
     seq_dist(ram[fills[i].way].seq, head_seq()) < wq_n |
     (e_on & window_holds(e_win, fills[i].way)) |
     (s_on & window_holds(s_win, fills[i].way)))
  end;

-- Deadlock: the window in way select with nothing ahead of it always fits
invariant "oldest window fits"
  (s_on & s_win.kind = K_WIN & ctx_state[s_win.ctx] = C_ACTIVE &
   wq_n = 0 & !fills_busy() & !exists w : way_t do s_hit[w] end)
  -> exists w : way_t do victim_ok(w) end;
