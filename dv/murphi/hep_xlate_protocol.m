-- =============================================================================
-- hep_xlate_protocol.m   Translation, pinning and invalidation protocol model
-- =============================================================================

const
  PAGES         : 2;
  WAYS          : 1;
  CONTEXTS      : 1;
  TAGS          : 2;
  GENERATIONS   : 2;
  REMAPS        : 1;
  SPLITS        : 2;

  -- Protocol choices. The shipped settings are the ones the specification
  -- takes, and the Makefile flips them one at a time to replay each
  -- counterexample.
  PUBLISH_AT_HIT       : true;
  WALK_CACHE_KILL      : true;
  TAG_SNAPSHOT         : true;
  TAG_INHERIT          : true;
  RESTART_ONLY_COVERED : true;
  UNCOVERED_FILL_SMALL : true;

type
  page_t     : 0..PAGES-1;
  way_t      : 0..WAYS-1;
  set_t      : page_t;
  ctx_t      : 0..CONTEXTS-1;
  tag_t      : 0..TAGS-1;
  gen_t      : 0..GENERATIONS-1;
  epoch_t    : 0..REMAPS;
  pins_t     : 0..CONTEXTS;
  split_t    : 0..SPLITS;
  restarts_t : 0..2;

  size_t     : enum { SMALL, LARGE };
  epochs_t   : array[page_t] of epoch_t;

  -- Leaf as read from the tables. A 4 KB leaf holds the epoch of its own
  -- page only.
  leaf_t : record
    size  : size_t;
    page  : page_t;
    epoch : epochs_t;
  end;

  entry_t : record
    valid : boolean;
    gen   : gen_t;
    leaf  : leaf_t;
    pins  : pins_t;
  end;

  walk_cache_t : record
    valid : boolean;
    gen   : gen_t;
    leaf  : leaf_t;
  end;

  ctx_state_t : enum { C_IDLE, C_HIT, C_PINNED };
  context_t : record
    state : ctx_state_t;
    page  : page_t;
    way   : way_t;
    epoch : epoch_t;
    size  : size_t;
  end;

  owner_t : enum { T_FREE, T_WALK, T_READ };
  tag_rec_t : record
    owner   : owner_t;
    page    : page_t;
    epoch   : epoch_t;
    size    : size_t;
    discard : boolean;
    snap    : boolean;
  end;

  walk_state_t : enum { W_IDLE, W_START, W_READ, W_FILL };
  walker_t : record
    state      : walk_state_t;
    page       : page_t;
    gen        : gen_t;
    tag        : tag_t;
    replied    : boolean;
    leaf       : leaf_t;
    restart    : boolean;
    abort      : boolean;
    skip_cache : boolean;
    small_only : boolean;
    foreign    : restarts_t;
  end;

  cmd_state_t : enum { Q_IDLE, Q_QUEUED, Q_WAIT };
  command_t : record
    state    : cmd_state_t;
    whole    : boolean;
    page     : page_t;
    retire   : epochs_t;
    snap_ctx : array[ctx_t] of boolean;
  end;

  flr_state_t : enum { F_NONE, F_QUIESCE, F_DRAIN, F_RESET };

var
  -- host page tables and the ghost record of retired translations
  host_large : boolean;
  host_epoch : epochs_t;
  safe_from  : epochs_t;

  -- translation unit
  shared_set : boolean;
  iotlb      : array[set_t] of array[way_t] of entry_t;
  walk_cache : walk_cache_t;
  walker     : walker_t;
  command    : command_t;
  gen_cur    : gen_t;
  dirty      : array[gen_t] of boolean;
  scrubbing  : boolean;
  scrub_gen  : gen_t;
  scrub_set  : set_t;

  -- requesters, tags and the link
  ctx        : array[ctx_t] of context_t;
  tags       : array[tag_t] of tag_rec_t;
  owed       : array[tag_t] of split_t;
  flr        : flr_state_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function next_gen(g : gen_t) : gen_t;
begin
  if g = GENERATIONS - 1 then return 0; else return g + 1; endif;
end;

function covers(leaf : leaf_t; p : page_t) : boolean;
begin
  return leaf.size = LARGE | leaf.page = p;
end;

function in_range(p : page_t; s : size_t) : boolean;
begin
  return command.whole | s = LARGE | p = command.page;
end;

-- The set index hashes the 4 KB page number. Both outcomes are explored: the
-- two pages in separate sets, or in one set.
function set_of(p : page_t) : set_t;
begin
  if shared_set then return 0; else return p; endif;
end;

function holders(i : set_t; w : way_t) : pins_t;
var n : pins_t;
begin
  n := 0;
  for c : ctx_t do
    if (ctx[c].state = C_HIT | ctx[c].state = C_PINNED)
       & set_of(ctx[c].page) = i & ctx[c].way = w then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function quiesced() : boolean;
begin
  return flr = F_DRAIN | flr = F_RESET;
end;

function host_leaf(p : page_t) : leaf_t;
var leaf : leaf_t;
begin
  undefine leaf;
  if host_large then
    leaf.size  := LARGE;
    leaf.epoch := host_epoch;
  else
    leaf.size     := SMALL;
    leaf.page     := p;
    leaf.epoch[p] := host_epoch[p];
  endif;
  return leaf;
end;

procedure check_dma(p : page_t; e : epoch_t);
begin
  if e < safe_from[p] then
    error "DMA under a translation after its invalidation record";
  endif;
end;

procedure clear_ctx(c : ctx_t);
begin
  ctx[c].state := C_IDLE;
  undefine ctx[c].page;
  undefine ctx[c].way;
  undefine ctx[c].epoch;
  undefine ctx[c].size;
end;

procedure release_pin(c : ctx_t);
begin
  if iotlb[set_of(ctx[c].page)][ctx[c].way].pins = 0 then
    error "pin release on an entry with no pins";
  endif;
  iotlb[set_of(ctx[c].page)][ctx[c].way].pins := iotlb[set_of(ctx[c].page)][ctx[c].way].pins - 1;
  if command.state = Q_WAIT then command.snap_ctx[c] := false; endif;
  clear_ctx(c);
end;

procedure kill_entry(i : set_t; w : way_t);
begin
  iotlb[i][w].valid := false;
  undefine iotlb[i][w].gen;
  undefine iotlb[i][w].leaf;
end;

procedure free_tag(t : tag_t);
begin
  tags[t].owner := T_FREE;
  undefine tags[t].page;
  undefine tags[t].epoch;
  undefine tags[t].size;
  undefine tags[t].discard;
  undefine tags[t].snap;
end;

procedure walker_idle();
begin
  undefine walker;
  walker.state := W_IDLE;
end;

procedure walker_begin(p : page_t);
begin
  undefine walker;
  walker.state      := W_START;
  walker.page       := p;
  walker.restart    := false;
  walker.abort      := false;
  walker.skip_cache := false;
  walker.small_only := false;
  walker.foreign    := 0;
end;

procedure walker_retry();
begin
  walker.state      := W_START;
  walker.restart    := false;
  walker.skip_cache := false;
  walker.small_only := false;
  undefine walker.gen;
  undefine walker.tag;
  undefine walker.replied;
  undefine walker.leaf;
end;

-- =============================================================================
-- Start state
-- =============================================================================

ruleset shared : boolean do
startstate "reset"
begin
  shared_set := shared;
  host_large := true;
  for p : page_t do
    host_epoch[p] := 0;
    safe_from[p]  := 0;
  endfor;

  for i : set_t do
    for w : way_t do
      undefine iotlb[i][w];
      iotlb[i][w].valid := false;
      iotlb[i][w].pins  := 0;
    endfor;
  endfor;
  undefine walk_cache;
  walk_cache.valid := false;
  walker_idle();

  undefine command;
  command.state := Q_IDLE;

  gen_cur := 0;
  for g : gen_t do dirty[g] := false; endfor;
  scrubbing := false;
  undefine scrub_gen;
  undefine scrub_set;

  for c : ctx_t do
    undefine ctx[c];
    clear_ctx(c);
  endfor;
  for t : tag_t do
    undefine tags[t];
    free_tag(t);
    owed[t] := 0;
  endfor;
  flr := F_NONE;
end;
end;

-- =============================================================================
-- Host
-- =============================================================================

-- The host remaps page 0 only, and only after its previous remap has been
-- retired by an invalidation record. Page 1 stands for the rest of the 2 MB
-- page, whose translation does not change.
rule "host remaps page 0"
  host_epoch[0] < REMAPS & safe_from[0] = host_epoch[0]
==>
begin
  host_large    := false;
  host_epoch[0] := host_epoch[0] + 1;
end;

ruleset p : page_t do
  rule "host queues single-page invalidation"
    command.state = Q_IDLE
  ==>
  begin
    undefine command;
    command.state        := Q_QUEUED;
    command.whole        := false;
    command.page         := p;
    command.retire[p]    := host_epoch[p];
  end;
end;

rule "host queues whole-function invalidation"
  command.state = Q_IDLE
==>
begin
  undefine command;
  command.state  := Q_QUEUED;
  command.whole  := true;
  command.retire := host_epoch;
end;

rule "host starts function reset"
  flr = F_NONE
==>
begin
  flr := F_QUIESCE;
  for t : tag_t do
    if tags[t].owner = T_READ then tags[t].discard := true; endif;
  endfor;
  if walker.state = W_START then
    walker_idle();
  elsif walker.state != W_IDLE then
    walker.abort := true;
  endif;
end;

rule "host answers walk read"
  walker.state = W_READ & !walker.replied
==>
begin
  walker.leaf    := host_leaf(walker.page);
  walker.replied := true;
end;

-- =============================================================================
-- Requesters
-- =============================================================================

ruleset c : ctx_t; p : page_t do
  rule "context looks up page"
    ctx[c].state = C_IDLE & flr = F_NONE
  ==>
  var hit : boolean;
      way : way_t;
  begin
    hit := false;
    for w : way_t do
      if !hit & iotlb[set_of(p)][w].valid & iotlb[set_of(p)][w].gen = gen_cur
         & covers(iotlb[set_of(p)][w].leaf, p) then
        hit := true;
        way := w;
      endif;
    endfor;

    if hit then
      iotlb[set_of(p)][way].pins := iotlb[set_of(p)][way].pins + 1;
      ctx[c].page  := p;
      ctx[c].way   := way;
      ctx[c].epoch := iotlb[set_of(p)][way].leaf.epoch[p];
      ctx[c].size  := iotlb[set_of(p)][way].leaf.size;
      if PUBLISH_AT_HIT then
        ctx[c].state := C_PINNED;
      else
        ctx[c].state := C_HIT;
      endif;
    elsif walker.state = W_IDLE then
      walker_begin(p);
    endif;
  end;
end;

-- Descriptor prefetch warms the IOTLB without pinning.
ruleset p : page_t do
  rule "queue manager prefetches page"
    flr = F_NONE & walker.state = W_IDLE
    & !exists w : way_t do
         iotlb[set_of(p)][w].valid & iotlb[set_of(p)][w].gen = gen_cur
         & covers(iotlb[set_of(p)][w].leaf, p)
       endexists
  ==>
  begin
    walker_begin(p);
  end;
end;

ruleset c : ctx_t do
  rule "context publishes pin"
    ctx[c].state = C_HIT
  ==>
  begin
    ctx[c].state := C_PINNED;
  end;
end;

-- A context either writes (RX) or reads (TX) under its pin.
ruleset c : ctx_t do
  rule "egress accepts write"
    ctx[c].state = C_PINNED
  ==>
  begin
    if quiesced() then error "TLP of the function after its quiesce point"; endif;
    check_dma(ctx[c].page, ctx[c].epoch);
    release_pin(c);
  end;
end;

ruleset c : ctx_t; t : tag_t; n : 1..SPLITS do
  rule "egress accepts read"
    ctx[c].state = C_PINNED & tags[t].owner = T_FREE
  ==>
  begin
    if quiesced() then error "TLP of the function after its quiesce point"; endif;
    if owed[t] != 0 then error "tag reused before its last completion"; endif;
    check_dma(ctx[c].page, ctx[c].epoch);

    tags[t].owner   := T_READ;
    tags[t].page    := ctx[c].page;
    tags[t].epoch   := ctx[c].epoch;
    tags[t].size    := ctx[c].size;
    tags[t].discard := false;
    tags[t].snap    := TAG_INHERIT & command.state = Q_WAIT
                       & command.snap_ctx[c];
    owed[t] := n;

    release_pin(c);
  end;
end;

ruleset c : ctx_t do
  rule "context aborts for function reset"
    flr = F_QUIESCE & (ctx[c].state = C_HIT | ctx[c].state = C_PINNED)
  ==>
  begin
    release_pin(c);
  end;
end;

-- =============================================================================
-- Completions and tags
-- =============================================================================

ruleset t : tag_t do
  rule "completion arrives"
    owed[t] > 0 & (tags[t].owner != T_WALK | walker.replied)
  ==>
  begin
    owed[t] := owed[t] - 1;
    switch tags[t].owner
    case T_FREE:
      error "completion for a free tag";

    case T_READ:
      if !tags[t].discard & tags[t].epoch < safe_from[tags[t].page] then
        error "completion data consumed after its invalidation record";
      endif;
      cover "completion discarded after function reset" tags[t].discard;
      cover "stale completion consumed before its record"
        !tags[t].discard & tags[t].epoch < host_epoch[tags[t].page];
      if owed[t] = 0 then free_tag(t); endif;

    case T_WALK:
      if walker.state != W_READ | walker.tag != t then
        error "walk completion with no walk waiting";
      endif;
      free_tag(t);
      if walker.abort then
        walker_idle();
      elsif walker.restart then
        walker_retry();
      else
        walker.state := W_FILL;
        undefine walker.tag;
        undefine walker.replied;
      endif;
    endswitch;
  end;
end;

-- A timed-out request is assumed never to complete afterwards, so the tag
-- returns to the pool at once.
ruleset t : tag_t do
  rule "completion timeout"
    owed[t] > 0 & tags[t].owner != T_FREE
  ==>
  begin
    owed[t] := 0;
    if tags[t].owner = T_WALK then walker_idle(); endif;
    free_tag(t);
  end;
end;

-- =============================================================================
-- Walker
-- =============================================================================

rule "walk refills from walk cache"
  walker.state = W_START & walk_cache.valid & walk_cache.gen = gen_cur
==>
begin
  walker.gen   := gen_cur;
  walker.leaf  := walk_cache.leaf;
  walker.state := W_FILL;
  cover "walk refilled from walk cache" true;
end;

ruleset t : tag_t do
  rule "walk issues table read"
    walker.state = W_START & tags[t].owner = T_FREE
    & !(walk_cache.valid & walk_cache.gen = gen_cur)
  ==>
  begin
    if owed[t] != 0 then error "tag reused before its last completion"; endif;
    walker.gen     := gen_cur;
    walker.tag     := t;
    walker.replied := false;
    walker.state   := W_READ;
    tags[t].owner  := T_WALK;
    owed[t]        := 1;
  end;
end;

rule "walk drops its result"
  walker.state = W_FILL & (walker.abort | walker.restart)
==>
begin
  if walker.abort then walker_idle(); else walker_retry(); endif;
end;

ruleset w : way_t do
  rule "walk fills IOTLB"
    walker.state = W_FILL & !walker.abort & !walker.restart
    & iotlb[set_of(walker.page)][w].pins = 0
  ==>
  begin
    if holders(set_of(walker.page), w) != 0 then error "pinned entry evicted"; endif;

    if walker.small_only & walker.leaf.size = LARGE then
      walker.leaf.size := SMALL;
      walker.leaf.page := walker.page;
      for p : page_t do
        if p != walker.page then undefine walker.leaf.epoch[p]; endif;
      endfor;
    endif;

    iotlb[set_of(walker.page)][w].valid := true;
    iotlb[set_of(walker.page)][w].gen   := walker.gen;
    iotlb[set_of(walker.page)][w].leaf  := walker.leaf;

    if walker.leaf.size = LARGE & !walker.skip_cache then
      walk_cache.valid := true;
      walk_cache.gen   := walker.gen;
      walk_cache.leaf  := walker.leaf;
    endif;
    walker_idle();
  end;
end;

-- =============================================================================
-- Invalidation queue and lookup pipeline
-- =============================================================================

rule "pipeline applies invalidation"
  command.state = Q_QUEUED & (!command.whole | !dirty[next_gen(gen_cur)])
==>
var covered : boolean;
begin
  -- kill entries
  if command.whole then
    dirty[gen_cur] := true;
    gen_cur := next_gen(gen_cur);
    walk_cache.valid := false;
    undefine walk_cache.gen;
    undefine walk_cache.leaf;
  else
    for w : way_t do
      if iotlb[set_of(command.page)][w].valid & iotlb[set_of(command.page)][w].gen = gen_cur
         & covers(iotlb[set_of(command.page)][w].leaf, command.page) then
        kill_entry(set_of(command.page), w);
      endif;
    endfor;
    if WALK_CACHE_KILL & walk_cache.valid then
      walk_cache.valid := false;
      undefine walk_cache.gen;
      undefine walk_cache.leaf;
    endif;
  endif;

  -- walks in flight
  if walker.state = W_READ | walker.state = W_FILL then
    covered := command.whole | walker.page = command.page;
    if covered | !RESTART_ONLY_COVERED then
      walker.restart := true;
      if !covered & walker.foreign < 2 then
        walker.foreign := walker.foreign + 1;
      endif;
    else
      walker.skip_cache := true;
      walker.small_only := UNCOVERED_FILL_SMALL;
      cover "uncovered walk narrowed"
        walker.state = W_FILL & walker.leaf.size = LARGE;
    endif;
  endif;

  -- snapshot published pins and reads in flight
  for c : ctx_t do
    command.snap_ctx[c] := ctx[c].state = C_PINNED
                           & in_range(ctx[c].page, ctx[c].size);
  endfor;
  for t : tag_t do
    if tags[t].owner = T_READ then
      tags[t].snap := TAG_SNAPSHOT & in_range(tags[t].page, tags[t].size);
    endif;
  endfor;

  command.state := Q_WAIT;
end;

rule "egress accepts invalidation record"
  command.state = Q_WAIT
  & forall c : ctx_t do !command.snap_ctx[c] endforall
  & forall t : tag_t do tags[t].owner != T_READ | !tags[t].snap endforall
==>
begin
  for p : page_t do
    if command.whole | p = command.page then
      if command.retire[p] > safe_from[p] then
        safe_from[p] := command.retire[p];
      endif;
    endif;
  endfor;
  undefine command;
  command.state := Q_IDLE;
end;

-- =============================================================================
-- Generation scrub
-- =============================================================================

ruleset g : gen_t do
  rule "scrub starts"
    !scrubbing & dirty[g]
  ==>
  begin
    scrubbing := true;
    scrub_gen := g;
    scrub_set := 0;
  end;
end;

rule "scrub clears one set"
  scrubbing
==>
begin
  for w : way_t do
    if iotlb[scrub_set][w].valid & iotlb[scrub_set][w].gen = scrub_gen then
      cover "scrub clears a pinned entry" iotlb[scrub_set][w].pins > 0;
      kill_entry(scrub_set, w);
    endif;
  endfor;
  if scrub_set = PAGES - 1 then
    dirty[scrub_gen] := false;
    scrubbing := false;
    undefine scrub_gen;
    undefine scrub_set;
  else
    scrub_set := scrub_set + 1;
  endif;
end;

-- =============================================================================
-- Function reset
-- =============================================================================

rule "quiesce point"
  flr = F_QUIESCE
  & forall c : ctx_t do ctx[c].state = C_IDLE endforall
==>
begin
  flr := F_DRAIN;
end;

rule "function reads drained"
  flr = F_DRAIN
  & forall t : tag_t do tags[t].owner != T_READ endforall
==>
begin
  flr := F_RESET;
end;

-- The host reuses every page of the function once the reset completes.
rule "function state reset"
  flr = F_RESET & !dirty[next_gen(gen_cur)]
==>
begin
  dirty[gen_cur] := true;
  gen_cur := next_gen(gen_cur);
  walk_cache.valid := false;
  undefine walk_cache.gen;
  undefine walk_cache.leaf;
  safe_from := host_epoch;
  flr := F_NONE;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "pin count matches pin holders"
  forall i : set_t do forall w : way_t do
    iotlb[i][w].pins = holders(i, w)
  endforall endforall;

invariant "walk restarted by commands outside its page"
  walker.state = W_IDLE | walker.foreign < 2;

cover "record waits for a pin"
  command.state = Q_WAIT & exists c : ctx_t do command.snap_ctx[c] endexists;
cover "record waits for a read"
  command.state = Q_WAIT
  & exists t : tag_t do tags[t].owner = T_READ & tags[t].snap endexists;
cover "generation raise waits for scrub"
  command.state = Q_QUEUED & command.whole & dirty[next_gen(gen_cur)];
cover "function reset waits for reads"
  flr = F_DRAIN & exists t : tag_t do tags[t].owner = T_READ endexists;
cover "pinned entry killed"
  exists i : set_t do exists w : way_t do
    !iotlb[i][w].valid & iotlb[i][w].pins > 0
  endexists endexists;
cover "fill waits for a pinned set"
  walker.state = W_FILL & !walker.abort & !walker.restart
  & forall w : way_t do iotlb[set_of(walker.page)][w].pins > 0 endforall;
cover "walk restart pending" walker.state = W_READ & walker.restart;

-- One combined progress property: from every state the model can return to
-- no command, no reset, no walk and no tag in flight.
liveness "protocol returns to quiet"
  command.state = Q_IDLE & flr = F_NONE & walker.state = W_IDLE
  & forall t : tag_t do tags[t].owner = T_FREE endforall;
