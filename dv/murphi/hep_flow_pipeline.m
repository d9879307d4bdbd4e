-- =============================================================================
-- hep_flow_pipeline.m   Flow table lookup pipeline against maintenance engine
-- =============================================================================

const
  SUBTABLES    : 2;
  BUCKETS      : 2;
  WAYS         : 2;
  KEYS         : 7;
  GENERATIONS  : 2;
  MAX_MOVES    : 2;
  SEARCH_READS : 2;
  ENGINE_SLOT  : 4;

  -- Key numbers. Inserting N from the start state takes a two-move chain.
  KEY_N : 0;
  KEY_A : 1;
  KEY_B : 2;
  KEY_C : 3;
  KEY_X : 4;
  KEY_Y : 5;
  KEY_Z : 6;

  -- Protocol choices. The shipped settings are the ones the specification
  -- takes, and the Makefile flips them one at a time to replay each
  -- counterexample.
  SWEEP_BETWEEN_COMMANDS : true;
  ENTRY_GEN_FROM_STAMP   : true;
  MOVE_DROPS_STALE       : true;

type
  sub_t    : 0..SUBTABLES-1;
  bucket_t : 0..BUCKETS-1;
  way_t    : 0..WAYS-1;
  key_t    : 0..KEYS-1;
  gen_t    : 0..GENERATIONS-1;
  hop_t    : 0..MAX_MOVES;
  reads_t  : 0..SEARCH_READS;
  wait_t   : 0..ENGINE_SLOT-1;

  entry_t : record
    valid : boolean;
    key   : key_t;
    gen   : gen_t;
    alt   : bucket_t;
  end;

  location_t : record
    sub    : sub_t;
    bucket : bucket_t;
    way    : way_t;
  end;

  expect_t : enum { EXPECT_HIT, EXPECT_MISS, EXPECT_EITHER };

  -- A lookup reads every way RAM of both buckets in one cycle, so the stage
  -- after the read carries the generations it found for its key.
  lookup_t : record
    valid  : boolean;
    key    : key_t;
    seen   : array[gen_t] of boolean;
    expect : expect_t;
  end;

  op_t : enum { CMD_INSERT, CMD_DELETE };
  command_t : record
    valid : boolean;
    op    : op_t;
    key   : key_t;
    stamp : gen_t;
  end;

  engine_state_t : enum { E_IDLE, E_SEARCH, E_MOVE, E_CLEAR };

  engine_t : record
    state  : engine_state_t;
    cmd    : command_t;
    hops   : hop_t;
    reads  : reads_t;
    path   : array[hop_t] of location_t;
    carry  : array[hop_t] of entry_t;
    target : location_t;
  end;

  sweep_t : record
    active : boolean;
    sub    : sub_t;
    bucket : bucket_t;
    read   : boolean;
    stale  : array[way_t] of boolean;
  end;

var
  table     : array[sub_t] of array[bucket_t] of array[way_t] of entry_t;
  occupied  : array[sub_t] of array[bucket_t] of array[way_t] of boolean;
  gen_cur   : gen_t;
  dirty     : array[gen_t] of boolean;

  fifo      : command_t;
  engine    : engine_t;
  sweep     : sweep_t;

  held      : key_t;
  holding   : boolean;
  compare   : lookup_t;
  denied    : wait_t;

  -- ghost state
  present   : array[key_t] of boolean;
  window    : array[key_t] of boolean;

-- =============================================================================
-- Hashes
-- =============================================================================

-- N, X, Y and Z share both buckets, A links bucket 0 of sub-table 0 to
-- bucket 1 of sub-table 1, and B and C sit in the second buckets.
function hash(s : sub_t; k : key_t) : bucket_t;
begin
  switch k
  case KEY_N, KEY_X, KEY_Y, KEY_Z: return 0;
  case KEY_A:                      if s = 0 then return 0; else return 1; endif;
  case KEY_B, KEY_C:               return 1;
  endswitch;
end;

function other(s : sub_t) : sub_t;
begin
  return 1 - s;
end;

-- =============================================================================
-- Helpers
-- =============================================================================

function make_entry(k : key_t; g : gen_t; s : sub_t) : entry_t;
var e : entry_t;
begin
  e.valid := true;
  e.key   := k;
  e.gen   := g;
  e.alt   := hash(other(s), k);
  return e;
end;

function free_way(s : sub_t; b : bucket_t) : way_t;
var found : boolean;
    way   : way_t;
begin
  found := false;
  for w : way_t do
    if !found & !occupied[s][b][w] then found := true; way := w; endif;
  endfor;
  return way;
end;

function has_free(s : sub_t; b : bucket_t) : boolean;
begin
  return exists w : way_t do !occupied[s][b][w] endexists;
end;

function engine_wants() : boolean;
begin
  return engine.state != E_IDLE | fifo.valid | sweep.active
         | exists g : gen_t do dirty[g] endexists;
end;

function copies(k : key_t) : 0..SUBTABLES*WAYS;
var n : 0..SUBTABLES*WAYS;
begin
  n := 0;
  for s : sub_t do for w : way_t do
    if table[s][hash(s, k)][w].valid & table[s][hash(s, k)][w].key = k
       & table[s][hash(s, k)][w].gen = gen_cur then
      n := n + 1;
    endif;
  endfor; endfor;
  return n;
end;

procedure write_way(l : location_t; e : entry_t);
begin
  table[l.sub][l.bucket][l.way] := e;
  occupied[l.sub][l.bucket][l.way] := true;
end;

procedure clear_way(s : sub_t; b : bucket_t; w : way_t);
begin
  undefine table[s][b][w];
  table[s][b][w].valid := false;
  occupied[s][b][w] := false;
end;

procedure mark_overlap(k : key_t);
begin
  if compare.valid & compare.key = k then compare.expect := EXPECT_EITHER; endif;
end;

procedure open_window(k : key_t);
begin
  window[k] := true;
  mark_overlap(k);
end;

procedure close_window(k : key_t);
begin
  window[k] := false;
  mark_overlap(k);
end;

procedure engine_done();
begin
  undefine engine;
  engine.state := E_IDLE;
end;

-- Breadth-first search over the stored alternate indices, at most MAX_MOVES
-- moves. The path runs from the way the new key takes to a free way.
procedure plan_path(k : key_t);
var found : boolean;
    l0, l1, l2 : location_t;
    e0, e1 : entry_t;
begin
  found := false;
  for s0 : sub_t do for w0 : way_t do
    if !found then
      l0.sub := s0; l0.bucket := hash(s0, k); l0.way := w0;
      e0 := table[s0][l0.bucket][w0];
      if has_free(other(s0), e0.alt) then
        found := true;
        engine.hops := 1;
        engine.path[0] := l0;
        engine.path[1].sub := other(s0);
        engine.path[1].bucket := e0.alt;
        engine.path[1].way := free_way(other(s0), e0.alt);
        engine.carry[0] := e0;
      endif;
    endif;
  endfor; endfor;

  for s0 : sub_t do for w0 : way_t do for w1 : way_t do
    if !found then
      l0.sub := s0; l0.bucket := hash(s0, k); l0.way := w0;
      e0 := table[s0][l0.bucket][w0];
      l1.sub := other(s0); l1.bucket := e0.alt; l1.way := w1;
      e1 := table[l1.sub][l1.bucket][w1];
      if has_free(s0, e1.alt) then
        found := true;
        engine.hops := 2;
        engine.path[0] := l0;
        engine.path[1] := l1;
        engine.path[2].sub := s0;
        engine.path[2].bucket := e1.alt;
        engine.path[2].way := free_way(s0, e1.alt);
        engine.carry[0] := e0;
        engine.carry[1] := e1;
      endif;
    endif;
  endfor; endfor; endfor;

  if !found then engine.hops := 0; endif;
end;

-- =============================================================================
-- Engine slot
-- =============================================================================

procedure read_candidates();
var found : boolean;
    e     : entry_t;
    k     : key_t;
begin
  k := engine.cmd.key;
  found := false;
  for s : sub_t do for w : way_t do
    e := table[s][hash(s, k)][w];
    if !found & e.valid & e.key = k & e.gen = gen_cur then
      found := true;
      engine.target.sub := s;
      engine.target.bucket := hash(s, k);
      engine.target.way := w;
    endif;
  endfor; endfor;

  if engine.cmd.op = CMD_DELETE then
    if found then
      engine.state := E_CLEAR;
    else
      close_window(k);
      engine_done();
    endif;
  elsif found then
    close_window(k);
    engine_done();
  elsif has_free(0, hash(0, k)) | has_free(1, hash(1, k)) then
    if has_free(0, hash(0, k)) then
      engine.path[0].sub := 0;
    else
      engine.path[0].sub := 1;
    endif;
    engine.path[0].bucket := hash(engine.path[0].sub, k);
    engine.path[0].way := free_way(engine.path[0].sub, engine.path[0].bucket);
    engine.hops := 0;
    engine.state := E_MOVE;
  else
    engine.reads := SEARCH_READS;
    engine.state := E_SEARCH;
  endif;
end;

procedure sweep_read();
var e : entry_t;
begin
  for w : way_t do
    e := table[sweep.sub][sweep.bucket][w];
    sweep.stale[w] := e.valid & e.gen != gen_cur;
  endfor;
  sweep.read := true;
end;

procedure sweep_clear();
begin
  for w : way_t do
    if sweep.stale[w] then
      cover "sweep clears a way" true;
      clear_way(sweep.sub, sweep.bucket, w);
    endif;
  endfor;
  sweep.read := false;
  undefine sweep.stale;
  if sweep.sub = SUBTABLES - 1 & sweep.bucket = BUCKETS - 1 then
    for g : gen_t do
      if g != gen_cur then dirty[g] := false; endif;
    endfor;
    undefine sweep;
    sweep.active := false;
    sweep.read := false;
  elsif sweep.bucket = BUCKETS - 1 then
    sweep.sub := sweep.sub + 1;
    sweep.bucket := 0;
  else
    sweep.bucket := sweep.bucket + 1;
  endif;
end;

procedure engine_step();
var e : entry_t;
    l : location_t;
    h : hop_t;
begin
  switch engine.state
  case E_IDLE:
    -- The sweep reads a bucket in one slot and clears its stale ways in a
    -- later one.
    if sweep.read & (SWEEP_BETWEEN_COMMANDS | !fifo.valid) then
      sweep_clear();
    elsif fifo.valid then
      engine.cmd := fifo;
      undefine fifo;
      fifo.valid := false;
      if engine.cmd.stamp != gen_cur then
        cover "stale command discarded" true;
        engine_done();
      else
        open_window(engine.cmd.key);
        read_candidates();
      endif;
    elsif sweep.active then
      sweep_read();
    elsif exists g : gen_t do dirty[g] endexists then
      sweep.active := true;
      sweep.sub := 0;
      sweep.bucket := 0;
      sweep_read();
    endif;

  case E_SEARCH:
    engine.reads := engine.reads - 1;
    if engine.reads = 0 then
      undefine engine.reads;
      plan_path(engine.cmd.key);
      cover "two-move chain planned" engine.hops = 2;
      cover "insert finds no path" engine.hops = 0;
      if engine.hops = 0 then
        close_window(engine.cmd.key);
        engine_done();
      else
        engine.state := E_MOVE;
      endif;
    endif;

  case E_MOVE:
    -- Copy the entry nearest the free end. The way it leaves is overwritten
    -- by the next copy, in a later slot. An entry of an old generation is
    -- dropped rather than copied, because the copy could land in a bucket
    -- that the sweep has already passed.
    if engine.hops > 0 then
      h := engine.hops;
      e := engine.carry[h - 1];
      e.alt := engine.path[h - 1].bucket;
      if e.gen = gen_cur | !MOVE_DROPS_STALE then
        write_way(engine.path[h], e);
      endif;
      cover "move drops a stale entry" e.gen != gen_cur;
      undefine engine.carry[h - 1];
      undefine engine.path[h];
      engine.hops := h - 1;
    else
      l := engine.path[0];
      if ENTRY_GEN_FROM_STAMP then
        write_way(l, make_entry(engine.cmd.key, engine.cmd.stamp, l.sub));
      else
        write_way(l, make_entry(engine.cmd.key, gen_cur, l.sub));
      endif;
      if engine.cmd.stamp = gen_cur then present[engine.cmd.key] := true; endif;
      close_window(engine.cmd.key);
      engine_done();
    endif;

  case E_CLEAR:
    clear_way(engine.target.sub, engine.target.bucket, engine.target.way);
    if engine.cmd.stamp = gen_cur then present[engine.cmd.key] := false; endif;
    close_window(engine.cmd.key);
    engine_done();
  endswitch;
end;

-- =============================================================================
-- Start state
-- =============================================================================

procedure place(k : key_t; s : sub_t; w : way_t);
var l : location_t;
begin
  l.sub := s;
  l.bucket := hash(s, k);
  l.way := w;
  write_way(l, make_entry(k, 0, s));
  present[k] := true;
end;

startstate "table with one free bucket"
begin
  for s : sub_t do for b : bucket_t do for w : way_t do
    clear_way(s, b, w);
  endfor; endfor; endfor;
  for k : key_t do
    present[k] := false;
    window[k] := false;
  endfor;

  place(KEY_A, 0, 0);
  place(KEY_X, 0, 1);
  place(KEY_Y, 1, 0);
  place(KEY_Z, 1, 1);
  place(KEY_B, 1, 0);
  place(KEY_C, 1, 1);

  gen_cur := 0;
  for g : gen_t do dirty[g] := false; endfor;

  undefine fifo;
  fifo.valid := false;
  engine_done();
  undefine sweep;
  sweep.active := false;
  sweep.read := false;

  undefine held;
  holding := false;
  undefine compare;
  compare.valid := false;
  denied := 0;
end;

-- =============================================================================
-- Host side
-- =============================================================================

ruleset k : key_t; op : op_t do
  rule "host writes command"
    !fifo.valid & (k = KEY_N | k = KEY_A | k = KEY_B)
  ==>
  begin
    fifo.valid := true;
    fifo.op    := op;
    fifo.key   := k;
    fifo.stamp := gen_cur;
  end;
end;

-- A function reset raises the flow generation. The old value is reused only
-- after the sweep has cleared it.
rule "function reset raises generation"
  !dirty[1 - gen_cur]
==>
begin
  dirty[gen_cur] := true;
  gen_cur := 1 - gen_cur;
  for k : key_t do present[k] := false; endfor;
  if compare.valid then compare.expect := EXPECT_EITHER; endif;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- One rule firing is one clock cycle. Input KEYS means no new key this cycle.
-- Lookups are made of N, which commands insert and delete, and of A, which
-- the chain moves.
ruleset input : 0..KEYS do
  rule "clock"
    (input = KEYS | (!holding & input <= KEY_A))
  ==>
  var want_lookup : boolean;
      key         : key_t;
      hit         : boolean;
  begin
    -- verdict of last cycle's read
    if compare.valid then
      hit := compare.seen[gen_cur];
      if compare.expect = EXPECT_HIT & !hit then
        error "lookup missed a key present throughout";
      endif;
      if compare.expect = EXPECT_MISS & hit then
        error "lookup hit a key absent throughout";
      endif;
      undefine compare;
      compare.valid := false;
    endif;

    -- port arbitration
    want_lookup := holding | input != KEYS;
    if want_lookup then
      if holding then key := held; else key := input; endif;
    endif;

    if engine_wants() & (!want_lookup | denied = ENGINE_SLOT - 1) then
      cover "engine takes its guaranteed slot" want_lookup;
      denied := 0;
      engine_step();
      if want_lookup then
        held := key;
        holding := true;
      endif;
    else
      if want_lookup then
        if engine_wants() then denied := denied + 1; endif;
        compare.valid := true;
        compare.key := key;
        for g : gen_t do compare.seen[g] := false; endfor;
        for s : sub_t do for w : way_t do
          if table[s][hash(s, key)][w].valid
             & table[s][hash(s, key)][w].key = key then
            compare.seen[table[s][hash(s, key)][w].gen] := true;
          endif;
        endfor; endfor;
        cover "lookup reads a key held in two ways" copies(key) = 2;
        cover "lookup reads during a move chain"
          engine.state = E_MOVE & engine.hops > 0;
        if window[key] then
          compare.expect := EXPECT_EITHER;
        elsif present[key] then
          compare.expect := EXPECT_HIT;
        else
          compare.expect := EXPECT_MISS;
        endif;
        undefine held;
        holding := false;
      endif;
    endif;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "occupancy flops match the table"
  forall s : sub_t do forall b : bucket_t do forall w : way_t do
    occupied[s][b][w] = table[s][b][w].valid
  endforall endforall endforall;

invariant "entries sit in their own buckets"
  forall s : sub_t do forall b : bucket_t do forall w : way_t do
    !table[s][b][w].valid
    | (hash(s, table[s][b][w].key) = b
       & table[s][b][w].alt = hash(other(s), table[s][b][w].key))
  endforall endforall endforall;

-- State form of the lookup property for every key, since a lookup reads
-- both buckets in one cycle.
invariant "present key visible in every cycle"
  forall k : key_t do !present[k] | window[k] | copies(k) >= 1 endforall;

invariant "absent key invisible in every cycle"
  forall k : key_t do present[k] | window[k] | copies(k) = 0 endforall;

invariant "each present key exactly once between commands"
  engine.state != E_IDLE
  | forall k : key_t do
      (present[k] & copies(k) = 1) | (!present[k] & copies(k) = 0)
    endforall;

liveness "engine returns to idle"
  engine.state = E_IDLE & !fifo.valid;
