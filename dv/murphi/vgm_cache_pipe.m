-- =============================================================================
-- vgm_cache_pipe.m : texel cache tag stage, probes, moves and queue by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and design choices
-- -----------------------------------------------------------------------------
const
  NUM_WAYS     : 2;
  NUM_CHANNELS : 2;
  NUM_MSHRS    : 2;
  NUM_TILES    : 3;
  QUEUE_DEPTH  : 2;
  GEN_MOD      : 4;
  FILL_BEATS   : 1;
  PIN_MAX      : 1;
  MSHR_RESERVE : 0;

  -- The victim excludes every way that the same request hits.
  EXCLUDE_OWN_WAYS : true;
  -- Equal tiles of one request allocate once.
  MERGE_TILES      : true;
  -- A demand miss with no other legal way takes a pinned one.
  PIN_FALLBACK     : true;
  -- A probe for a tile that the demand request in the tag stage names is
  -- dropped.
  PROBE_DROP_DUP   : true;
  -- Allocations per set and cycle, 1 as built or 2. The second allocation of
  -- a cycle excludes the first one's way when SECOND_EXCLUDES_FIRST is set.
  ALLOCS_PER_CYCLE      : 1;
  SECOND_EXCLUDES_FIRST : true;

type
  way_t        : 0..NUM_WAYS-1;
  way_in_t     : 0..NUM_WAYS;     -- NUM_WAYS for none
  -- Victim of a second allocation in the cycle, 0 only with one allocation
  second_t     : 0..(ALLOCS_PER_CYCLE - 1) * (NUM_WAYS - 1);
  mshr_t       : 0..NUM_MSHRS-1;
  mshr_in_t    : 0..NUM_MSHRS;    -- NUM_MSHRS for none
  chan_t       : 0..NUM_CHANNELS-1;
  tile_t       : scalarset(NUM_TILES);
  qidx_t       : 0..QUEUE_DEPTH-1;
  qcount_t     : 0..QUEUE_DEPTH;
  gen_t        : 0..GEN_MOD-1;
  beat_count_t : 0..FILL_BEATS;

  line_data_t : record
    tile : tile_t;
  end;

  tag_t : record
    valid   : boolean;
    tile    : tile_t;
    busy    : boolean;   -- fill outstanding or not yet moved
    mshr    : mshr_t;
    refd    : boolean;
    lastgen : gen_t;
    pin     : boolean;
  end;

  mshr_state_t : enum { MSHR_FREE, MSHR_ADDR, MSHR_FILL, MSHR_DONE };

  mshr_entry_t : record
    state    : mshr_state_t;
    way      : way_t;
    tile     : tile_t;
    beats    : beat_count_t;
  end;

  queue_entry_t : record
    gen  : gen_t;
    way  : array [chan_t] of way_t;
    tile : array [chan_t] of tile_t;
  end;

var
  tags        : array [way_t] of tag_t;
  bank        : array [chan_t] of array [way_t] of line_data_t;
  mshrs       : array [mshr_t] of mshr_entry_t;
  queue       : array [qidx_t] of queue_entry_t;
  queue_count : qcount_t;
  head_gen    : gen_t;
  request     : record
    valid : boolean;
    tile  : array [chan_t] of tile_t;
  end;
  probe       : record
    valid : boolean;
    tile  : tile_t;
    pin   : boolean;
  end;
  mover       : record
    valid   : boolean;
    mshr    : mshr_t;
    pending : array [chan_t] of boolean;
  end;

-- -----------------------------------------------------------------------------
-- Helpers on the state at the start of the cycle
-- -----------------------------------------------------------------------------
function gen_live(w : way_t) : boolean;
begin
  return tags[w].refd & queue_count > 0
         & (tags[w].lastgen + GEN_MOD - head_gen) % GEN_MOD
           <= (queue_count - 1);
end;

function legal(w : way_t) : boolean;
begin
  return !tags[w].busy & !gen_live(w);
end;

function hits(t : tile_t; w : way_t) : boolean;
begin
  return tags[w].valid & tags[w].tile = t;
end;

function is_hit(t : tile_t) : boolean;
begin
  return exists w : way_t do hits(t, w) endexists;
end;

function duplicate(c : chan_t) : boolean;
begin
  return MERGE_TILES
         & exists d : chan_t do d < c & request.tile[d] = request.tile[c] endexists;
end;

function demand_miss(c : chan_t) : boolean;
begin
  return request.valid & !is_hit(request.tile[c]) & !duplicate(c);
end;

-- A way the demand request hits, kept from every victim choice
function request_way(w : way_t) : boolean;
begin
  return request.valid & EXCLUDE_OWN_WAYS
         & exists c : chan_t do hits(request.tile[c], w) endexists;
end;

function demand_candidate(w : way_t; taken : way_in_t) : boolean;
begin
  if w = taken then
    return false;
  end;
  if legal(w) & !request_way(w) & !tags[w].pin then
    return true;
  end;
  return PIN_FALLBACK & legal(w) & !request_way(w)
         & !exists v : way_t do
              v != taken & legal(v) & !request_way(v) & !tags[v].pin
            endexists;
end;

function any_demand_candidate(taken : way_in_t) : boolean;
begin
  return exists w : way_t do demand_candidate(w, taken) endexists;
end;

function probe_candidate(w : way_t) : boolean;
begin
  return legal(w) & !tags[w].pin
         & !(request.valid & exists c : chan_t do hits(request.tile[c], w) endexists);
end;

function free_mshrs() : 0..NUM_MSHRS;
var n : 0..NUM_MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if mshrs[m].state = MSHR_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function demand_misses() : 0..NUM_CHANNELS;
var n : 0..NUM_CHANNELS;
begin
  n := 0;
  for c : chan_t do
    if demand_miss(c) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Lines the head reads from the move register instead of its array
function forwarded(w : way_t) : boolean;
begin
  return mover.valid & tags[w].busy & tags[w].mshr = mover.mshr;
end;

function head_ready() : boolean;
begin
  return queue_count > 0
         & forall c : chan_t do
             !tags[queue[0].way[c]].busy | forwarded(queue[0].way[c])
           endforall;
end;

function mover_done(read : array [chan_t] of boolean) : boolean;
begin
  return mover.valid
         & forall c : chan_t do !mover.pending[c] | !read[c] endforall;
end;

procedure check_read(t : tile_t; data : line_data_t);
begin
  if data.tile != t then
    error "data stage read a tile other than the one it asked for";
  end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- Inputs: an R beat, filter ready, the fill the move register loads, the
-- victim of each allocation among the legal ways (any replacement policy),
-- the probe's victim and an unpin pulse.
procedure clock(beat : mshr_in_t; filter_ready : boolean;
                load : mshr_in_t; victim_a : way_t; victim_b : second_t;
                probe_victim : way_t; unpin : boolean);
var popped       : boolean;
var read         : array [chan_t] of boolean;
var head         : queue_entry_t;
var done         : boolean;
var done_mshr    : mshr_t;
var allocs       : 0..2;
var alloc_chan   : array [0..1] of chan_t;
var alloc_way    : array [0..1] of way_t;
var alloc_mshr   : array [0..1] of mshr_t;
var first_way    : way_in_t;
var advance      : boolean;
var push_way     : array [chan_t] of way_t;
var probe_done   : boolean;
var probe_alloc  : boolean;
var probe_mshr   : mshr_t;
var probe_pinned : boolean;
var free_left    : 0..NUM_MSHRS;
var pins         : 0..NUM_WAYS;
var tail_gen     : gen_t;
var found        : boolean;
var issued       : boolean;
var fill_data    : line_data_t;
begin
  undefine head;
  undefine fill_data;
  undefine done_mshr;
  undefine alloc_chan;
  undefine alloc_way;
  undefine alloc_mshr;
  undefine push_way;
  undefine probe_mshr;
  popped       := false;
  done         := false;
  allocs       := 0;
  first_way    := NUM_WAYS;
  advance      := false;
  probe_done   := false;
  probe_alloc  := false;
  probe_pinned := false;
  issued       := false;
  tail_gen     := (head_gen + queue_count) % GEN_MOD;
  for c : chan_t do
    read[c] := false;
  end;

  -- data stage
  if filter_ready & head_ready() then
    head := queue[0];
    if head.gen != head_gen then
      error "entry left the queue out of order";
    end;
    for c : chan_t do
      if forwarded(head.way[c]) then
        fill_data.tile     := mshrs[mover.mshr].tile;
        check_read(head.tile[c], fill_data);
      else
        read[c] := true;
        check_read(head.tile[c], bank[c][head.way[c]]);
      end;
    end;
    popped := true;
  end;

  -- move register: each channel goes into its array when not read
  if mover.valid then
    done      := mover_done(read);
    done_mshr := mover.mshr;
  end;

  -- demand allocation, in channel order, one per cycle as built
  if request.valid then
    for c : chan_t do
      if demand_miss(c) & allocs < ALLOCS_PER_CYCLE then
        if allocs = 0 then
          if any_demand_candidate(NUM_WAYS) & free_mshrs() > 0 then
            alloc_chan[0] := c;
            alloc_way[0]  := victim_a;
            first_way     := victim_a;
            allocs        := 1;
          end;
        elsif SECOND_EXCLUDES_FIRST then
          if any_demand_candidate(first_way) & free_mshrs() > 1 then
            alloc_chan[1] := c;
            alloc_way[1]  := victim_b;
            allocs        := 2;
          end;
        else
          if any_demand_candidate(NUM_WAYS) & free_mshrs() > 1 then
            alloc_chan[1] := c;
            alloc_way[1]  := victim_b;
            allocs        := 2;
          end;
        end;
      end;
    end;
    advance := queue_count < QUEUE_DEPTH & demand_misses() = allocs;
  end;

  -- probe: dropped on a hit, a tile the demand names or no unpinned legal
  -- way; waits while demand allocates or the MSHR reserve is short
  if probe.valid then
    if is_hit(probe.tile)
       | (PROBE_DROP_DUP & request.valid
          & exists c : chan_t do request.tile[c] = probe.tile endexists)
       | !exists w : way_t do probe_candidate(w) endexists then
      probe_done := true;
    elsif allocs = 0 & free_mshrs() > MSHR_RESERVE then
      probe_done  := true;
      probe_alloc := true;
      pins := 0;
      for w : way_t do
        if tags[w].pin then
          pins := pins + 1;
        end;
      end;
      probe_pinned := probe.pin & pins < PIN_MAX;
    end;
  end;

  -- MSHRs for this cycle's allocations, lowest free first
  found := false;
  for i := 0 to 1 do
    if i < allocs then
      found := false;
      for m : mshr_t do
        if !found & mshrs[m].state = MSHR_FREE
           & !(i = 1 & alloc_mshr[0] = m) then
          alloc_mshr[i] := m;
          found         := true;
        end;
      end;
    end;
  end;
  if probe_alloc then
    found := false;
    for m : mshr_t do
      if !found & mshrs[m].state = MSHR_FREE then
        probe_mshr := m;
        found      := true;
      end;
    end;
  end;

  -- address issue, one per cycle
  for m : mshr_t do
    if !issued & mshrs[m].state = MSHR_ADDR then
      issued         := true;
      mshrs[m].state := MSHR_FILL;
    end;
  end;

  -- R beat into the fill buffer
  if beat != NUM_MSHRS then
    if mshrs[beat].state != MSHR_FILL then
      error "beat for an MSHR that expects none";
    end;
    mshrs[beat].beats    := mshrs[beat].beats + 1;
    if mshrs[beat].beats = FILL_BEATS then
      mshrs[beat].state := MSHR_DONE;
    end;
  end;

  -- channel moves
  if mover.valid then
    for c : chan_t do
      if mover.pending[c] & !read[c] then
        bank[c][mshrs[mover.mshr].way].tile     := mshrs[mover.mshr].tile;
        mover.pending[c] := false;
      end;
    end;
  end;
  if done then
    if !tags[mshrs[done_mshr].way].busy | tags[mshrs[done_mshr].way].mshr != done_mshr then
      error "move into a way that waits for another fill";
    end;
    tags[mshrs[done_mshr].way].busy := false;
    undefine tags[mshrs[done_mshr].way].mshr;
    undefine mshrs[done_mshr];
    mshrs[done_mshr].state := MSHR_FREE;
    undefine mover;
    mover.valid := false;
  end;

  -- queue pop
  if popped then
    for i : qidx_t do
      if i + 1 < QUEUE_DEPTH then
        queue[i] := queue[i + 1];
      end;
    end;
    undefine queue[QUEUE_DEPTH - 1];
    queue_count := queue_count - 1;
    head_gen    := (head_gen + 1) % GEN_MOD;
  end;

  -- unpin, before this cycle's pins
  if unpin then
    for w : way_t do
      tags[w].pin := false;
    end;
  end;

  -- tag writes
  for i := 0 to 1 do
    if i < allocs then
      if mshrs[alloc_mshr[i]].state != MSHR_FREE then
        error "allocation of a busy MSHR";
      end;
      if tags[alloc_way[i]].busy then
        error "victim has a fill outstanding";
      end;
      tags[alloc_way[i]].valid := true;
      tags[alloc_way[i]].tile  := request.tile[alloc_chan[i]];
      tags[alloc_way[i]].busy  := true;
      tags[alloc_way[i]].mshr  := alloc_mshr[i];
      tags[alloc_way[i]].pin   := false;
      mshrs[alloc_mshr[i]].state    := MSHR_ADDR;
      mshrs[alloc_mshr[i]].way      := alloc_way[i];
      mshrs[alloc_mshr[i]].tile     := request.tile[alloc_chan[i]];
      mshrs[alloc_mshr[i]].beats    := 0;
      for c : chan_t do
        undefine bank[c][alloc_way[i]];
      end;
    end;
  end;
  if probe_alloc then
    tags[probe_victim].valid := true;
    tags[probe_victim].tile  := probe.tile;
    tags[probe_victim].busy  := true;
    tags[probe_victim].mshr  := probe_mshr;
    tags[probe_victim].pin   := probe_pinned;
    mshrs[probe_mshr].state    := MSHR_ADDR;
    mshrs[probe_mshr].way      := probe_victim;
    mshrs[probe_mshr].tile     := probe.tile;
    mshrs[probe_mshr].beats    := 0;
    for c : chan_t do
      undefine bank[c][probe_victim];
    end;
  end;

  -- queue push: each channel names its hit way or this cycle's allocation
  if advance then
    for c : chan_t do
      found := false;
      for w : way_t do
        if !found & tags[w].valid & tags[w].tile = request.tile[c] then
          push_way[c] := w;
          found       := true;
        end;
      end;
      if !found then
        error "pushed channel names no way";
      end;
      tags[push_way[c]].refd    := true;
      tags[push_way[c]].lastgen := tail_gen;
    end;
    -- The next generation restarts, so lines still marked with it are cleared
    for w : way_t do
      if tags[w].refd & tags[w].lastgen = (tail_gen + 1) % GEN_MOD then
        tags[w].refd := false;
        undefine tags[w].lastgen;
      end;
    end;
    for c : chan_t do
      queue[queue_count].way[c]  := push_way[c];
      queue[queue_count].tile[c] := request.tile[c];
    end;
    queue[queue_count].gen := tail_gen;
    queue_count := queue_count + 1;
    undefine request;
    request.valid := false;
  end;

  if probe_done then
    undefine probe;
    probe.valid := false;
  end;

  -- move register load, from any complete fill
  if load != NUM_MSHRS & !mover.valid then
    if mshrs[load].state = MSHR_DONE then
      mover.valid := true;
      mover.mshr  := load;
      for c : chan_t do
        mover.pending[c] := true;
      end;
    end;
  end;
end;

-- Inputs that cannot change the cycle are fixed, so no transition is taken twice
function inputs_legal(beat : mshr_in_t; filter_ready : boolean;
                      load : mshr_in_t; victim_a : way_t; victim_b : second_t;
                      probe_victim : way_t) : boolean;
begin
  return (beat = NUM_MSHRS | mshrs[beat].state = MSHR_FILL)
         & (!filter_ready | head_ready())
         & (load = NUM_MSHRS | (mshrs[load].state = MSHR_DONE
                                & !(mover.valid & mover.mshr = load)))
         & (demand_candidate(victim_a, NUM_WAYS) | (victim_a = 0 & !any_demand_candidate(NUM_WAYS)))
         & (ALLOCS_PER_CYCLE = 1 & victim_b = 0
            | ALLOCS_PER_CYCLE = 2
              & (demand_candidate(victim_b, SECOND_EXCLUDES_FIRST ? victim_a : NUM_WAYS)
                 | victim_b = 0))
         & (probe_candidate(probe_victim)
            | (probe_victim = 0 & !exists w : way_t do probe_candidate(w) endexists));
end;

-- The engine releases pins once the flip band's first line has passed the
-- data stage, which can wait for the request in the tag stage, so an unpin
-- is offered only while no request waits there.
ruleset beat : mshr_in_t; filter_ready : boolean; load : mshr_in_t;
        victim_a : way_t; victim_b : second_t; probe_victim : way_t; unpin : boolean do
  rule "cycle"
    inputs_legal(beat, filter_ready, load, victim_a, victim_b, probe_victim)
    & (!unpin | (exists w : way_t do tags[w].pin endexists) & !request.valid)
  ==>
  begin
    clock(beat, filter_ready, load, victim_a, victim_b, probe_victim, unpin);
  end;
end;

-- A request or probe enters the tag stage's register when it is empty, as
-- if accepted at the last clock edge. Probes also need the MSHR reserve.
ruleset t0 : tile_t; t1 : tile_t do
  rule "request"
    !request.valid
  ==>
  begin
    request.valid   := true;
    request.tile[0] := t0;
    request.tile[1] := t1;
  end;
end;

ruleset t : tile_t; pin : boolean do
  rule "probe"
    !probe.valid & free_mshrs() > MSHR_RESERVE
  ==>
  begin
    probe.valid := true;
    probe.tile  := t;
    probe.pin   := pin;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------
startstate
begin
  for w : way_t do
    undefine tags[w];
    tags[w].valid := false;
    tags[w].busy  := false;
    tags[w].refd  := false;
    tags[w].pin   := false;
  end;
  undefine bank;
  for m : mshr_t do
    undefine mshrs[m];
    mshrs[m].state := MSHR_FREE;
  end;
  undefine queue;
  queue_count := 0;
  head_gen    := 0;
  undefine request;
  request.valid := false;
  undefine probe;
  probe.valid := false;
  undefine mover;
  mover.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "queued way holds its tile"
  forall i : qidx_t do
    i < queue_count ->
      forall c : chan_t do
        tags[queue[i].way[c]].valid & tags[queue[i].way[c]].tile = queue[i].tile[c]
      endforall
  endforall;

invariant "last reference covers every queued entry"
  forall i : qidx_t do
    i < queue_count -> forall c : chan_t do gen_live(queue[i].way[c]) endforall
  endforall;

invariant "a tile is held by one way"
  forall v : way_t do forall w : way_t do
    (v != w & tags[v].valid & tags[w].valid) -> tags[v].tile != tags[w].tile
  endforall endforall;

invariant "one MSHR per busy way"
  forall w : way_t do
    tags[w].busy -> (mshrs[tags[w].mshr].state != MSHR_FREE & mshrs[tags[w].mshr].way = w)
  endforall;

invariant "every busy MSHR is named by its way"
  forall m : mshr_t do
    mshrs[m].state != MSHR_FREE -> (tags[mshrs[m].way].busy & tags[mshrs[m].way].mshr = m)
  endforall;

invariant "pins within the limit"
  (exists w : way_t do tags[w].pin endexists) ->
    !exists v : way_t do exists w : way_t do v != w & tags[v].pin & tags[w].pin endexists endexists
  | PIN_MAX > 1;

liveness "pipeline drains"
  queue_count = 0 & !request.valid & !probe.valid
  & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall;
