-- =============================================================================
-- vgm_cache_pipe.m : texel cache tag stage, probes and data stage by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and design choices
-- -----------------------------------------------------------------------------
const
  NUM_WAYS     : 2;
  NUM_CHANNELS : 2;
  NUM_TILES    : 3;
  NUM_IDS      : 2;
  NUM_SLOTS    : 2;
  QUEUE_DEPTH  : 2;
  PWQ_DEPTH    : 1;
  WQ_DEPTH     : 1;
  PIN_LIMIT    : 1;

  -- The victim skips every way that the same request hits or has chosen.
  EXCLUDE_OWN_WAYS        : true;
  -- A probe in a cycle in which a demand request waits in the tag stage skips
  -- the ways that request hits or has chosen.
  PROBE_SKIPS_DEMAND_WAYS : true;
  -- Pinned ways are skipped only where another way is left.
  PIN_SKIP_WHERE_LEFT     : true;
  -- A read of a line still in its array's write queue takes it from there.
  WQ_FORWARD              : true;
  -- An array is written directly only while its write queue is empty.
  WRITE_BEHIND_QUEUE      : true;
  -- The pair at a probe line's mark takes its own fills only after that
  -- line is written, not merely before it reads.
  OWN_AFTER_PROBE_LINES   : true;

type
  way_t    : 0..NUM_WAYS-1;
  chan_t   : 0..NUM_CHANNELS-1;
  tile_t   : scalarset(NUM_TILES);
  id_t     : scalarset(NUM_IDS);
  slot_t   : scalarset(NUM_SLOTS);
  qidx_t   : 0..QUEUE_DEPTH-1;
  qcount_t : 0..QUEUE_DEPTH;
  pidx_t   : 0..PWQ_DEPTH-1;
  pcount_t : 0..PWQ_DEPTH;
  widx_t   : 0..WQ_DEPTH-1;
  wcount_t : 0..WQ_DEPTH;

  tag_t : record
    valid : boolean;
    tile  : tile_t;
    pin   : boolean;
  end;

  slot_rec_t : record
    reserved : boolean;
    full     : boolean;
    tile     : tile_t;
  end;

  id_rec_t : record
    busy : boolean;
    slot : slot_t;
  end;

  -- Channel of a request or queue entry: its way, and the slot of the fill
  -- that it allocated itself
  use_t : record
    done    : boolean;   -- looked up, hit or allocated
    way     : way_t;
    own     : boolean;
    slot    : slot_t;
    written : boolean;   -- own fill taken from the fill buffer
  end;

  entry_t : record
    tile : array [chan_t] of tile_t;
    use  : array [chan_t] of use_t;
  end;

  pwq_entry_t : record
    way  : way_t;
    slot : slot_t;
    mark : qcount_t;
  end;

  wq_entry_t : record
    way  : way_t;
    tile : tile_t;
  end;

var
  tags        : array [way_t] of tag_t;
  pointer     : way_t;
  arrays      : array [chan_t] of array [way_t] of tile_t;
  wq          : array [chan_t] of array [widx_t] of wq_entry_t;
  wq_count    : array [chan_t] of wcount_t;
  ids         : array [id_t] of id_rec_t;
  slots       : array [slot_t] of slot_rec_t;
  queue       : array [qidx_t] of entry_t;
  queue_count : qcount_t;
  pwq         : array [pidx_t] of pwq_entry_t;
  pwq_count   : pcount_t;
  request     : record
    valid : boolean;
    entry : entry_t;
  end;
  probe       : record
    valid : boolean;
    tile  : tile_t;
    pin   : boolean;
  end;

-- -----------------------------------------------------------------------------
-- Helpers on the state at the start of the cycle
-- -----------------------------------------------------------------------------
function hit_way(t : tile_t; w : way_t) : boolean;
begin
  return tags[w].valid & tags[w].tile = t;
end;

function is_hit(t : tile_t) : boolean;
begin
  return exists w : way_t do hit_way(t, w) endexists;
end;

-- A way that the waiting request hits or has chosen
function request_way(w : way_t) : boolean;
begin
  return request.valid
         & exists c : chan_t do request.entry.use[c].done & request.entry.use[c].way = w endexists;
end;

function pins() : 0..NUM_WAYS;
var n : 0..NUM_WAYS;
begin
  n := 0;
  for w : way_t do
    if tags[w].valid & tags[w].pin then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_id_exists() : boolean;
begin
  return exists i : id_t do !ids[i].busy endexists;
end;

function free_slot_exists() : boolean;
begin
  return exists s : slot_t do !slots[s].reserved endexists;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- Inputs: the read ID whose fill returns (none when beat is false), the
-- filter's ready and an unpin pulse. Every unit works on the state at the
-- start of the cycle.
procedure clock(beat : boolean; beat_id : id_t; filter_ready : boolean; unpin : boolean);
var head      : entry_t;
var served    : boolean;
var port      : boolean;      -- fill-buffer read port taken
var read      : array [chan_t] of boolean;
var line_way  : way_t;
var line_tile : tile_t;
var line_slot : slot_t;
var line      : boolean;
var probe_out : boolean;
var own_c     : chan_t;
var own_found : boolean;
var got       : tile_t;
var hit       : boolean;
var busy_tag  : boolean;      -- the tag stage allocated or pushed
var alloc_c   : chan_t;
var alloc     : boolean;
var w         : way_t;
var found     : boolean;
var i_new     : id_t;
var s_new     : slot_t;
var legal     : array [way_t] of boolean;
var unpinned  : boolean;
var room      : boolean;
begin
  served    := false;
  port      := false;
  line      := false;
  probe_out := false;
  busy_tag  := false;
  alloc     := false;
  undefine head;
  undefine line_way;
  undefine line_tile;
  undefine line_slot;
  undefine own_c;
  undefine alloc_c;
  for c : chan_t do
    read[c] := false;
  end;

  -- data stage: the head's own fills, one line per cycle from the fill buffer
  if queue_count > 0 then
    head      := queue[0];
    own_found := false;
    for c : chan_t do
      if !own_found & head.use[c].own & !head.use[c].written then
        own_found := true;
        own_c     := c;
      end;
    end;
    if own_found & !(OWN_AFTER_PROBE_LINES & pwq_count > 0 & pwq[0].mark = 0) then
      if slots[head.use[own_c].slot].full then
        port      := true;
        line      := true;
        line_way  := head.use[own_c].way;
        line_tile := slots[head.use[own_c].slot].tile;
        line_slot := head.use[own_c].slot;
      end;
    end;

    -- served once every own fill is taken, after the probe lines of its mark
    if filter_ready & !(pwq_count > 0 & pwq[0].mark = 0)
       & forall c : chan_t do
           !head.use[c].own | head.use[c].written | (line & own_c = c)
         endforall then
      served := true;
      for c : chan_t do
        read[c] := true;
      end;
    end;
  end;

  -- a probe line at its mark, or in the cycle serving the pair before its
  -- mark when the port is free
  if !port & pwq_count > 0 then
    if (pwq[0].mark = 0 | (pwq[0].mark = 1 & served)) & slots[pwq[0].slot].full then
      port      := true;
      line      := true;
      probe_out := true;
      line_way  := pwq[0].way;
      line_tile := slots[pwq[0].slot].tile;
      line_slot := pwq[0].slot;
    end;
  end;

  -- a line needs a write-queue place in every array read in this cycle; one
  -- that finds none stays in the fill buffer, with the head if it is its own
  room := true;
  if line then
    for c : chan_t do
      if read[c] & wq_count[c] = WQ_DEPTH then
        room := false;
      end;
    end;
  end;
  if line & !room then
    if !probe_out then
      served := false;
      for c : chan_t do
        read[c] := false;
      end;
    end;
    line      := false;
    probe_out := false;
  end;
  if line & !probe_out then
    head.use[own_c].written := true;
  end;

  -- reads, with the head's own line of this cycle visible through its queue
  if served then
    for c : chan_t do
      hit := false;
      undefine got;
      if WQ_FORWARD then
        for q : widx_t do
          if q < wq_count[c] then
            if wq[c][q].way = head.use[c].way then
              got := wq[c][q].tile;
              hit := true;
            end;
          end;
        end;
      end;
      if line & !probe_out & line_way = head.use[c].way then
        got := line_tile;
        hit := true;
      end;
      if !hit then
        if isundefined(arrays[c][head.use[c].way]) then
          error "read of a line never written";
        end;
        got := arrays[c][head.use[c].way];
      end;
      if got != head.tile[c] then
        error "data stage read a tile other than the one its lookup expected";
      end;
    end;
  end;

  -- tag stage: lookups of the waiting request on the row as it stands
  if request.valid then
    for c : chan_t do
      if !request.entry.use[c].done then
        for v : way_t do
          if hit_way(request.entry.tile[c], v) then
            request.entry.use[c].done := true;
            request.entry.use[c].way  := v;
            request.entry.use[c].own  := false;
          end;
        end;
      end;
    end;
    -- equal tiles follow the lowest channel
    for c : chan_t do
      for d : chan_t do
        if d < c & !request.entry.use[c].done & request.entry.use[d].done
           & request.entry.tile[d] = request.entry.tile[c] then
          request.entry.use[c].done := true;
          request.entry.use[c].way  := request.entry.use[d].way;
          request.entry.use[c].own  := false;
        end;
      end;
    end;

    -- one allocation per cycle, in channel order, when a read ID, a slot and
    -- a queue entry are free
    found := false;
    for c : chan_t do
      if !found & !request.entry.use[c].done then
        found   := true;
        alloc_c := c;
      end;
    end;
    if found & free_id_exists() & free_slot_exists() & queue_count < QUEUE_DEPTH then
      unpinned  := false;
      for v : way_t do
        legal[v] := !(EXCLUDE_OWN_WAYS & request_way(v));
        unpinned  := unpinned | (legal[v] & !tags[v].pin);
      end;
      for v : way_t do
        if tags[v].pin & (unpinned | !PIN_SKIP_WHERE_LEFT) then
          legal[v] := false;
        end;
      end;
      found := false;
      for step : way_t do
        if !found & legal[(pointer + step) % NUM_WAYS] then
          w     := (pointer + step) % NUM_WAYS;
          found := true;
        end;
      end;
      if found then
        alloc    := true;
        busy_tag := true;
      end;
    end;

    -- push once every channel has its way
    if !busy_tag & queue_count < QUEUE_DEPTH
       & forall c : chan_t do request.entry.use[c].done endforall then
      busy_tag := true;
    end;
  end;

  -- R beat: the fill is complete in its slot and the read ID is free
  if beat then
    if !ids[beat_id].busy then
      error "beat for a read ID that expects none";
    end;
    if !slots[ids[beat_id].slot].reserved | slots[ids[beat_id].slot].full then
      error "beat for a fill slot that expects none";
    end;
    slots[ids[beat_id].slot].full := true;
    undefine ids[beat_id];
    ids[beat_id].busy := false;
  end;

  -- array writes: a line goes directly into an idle array, behind its write
  -- queue if that holds anything, and into the queue when the array is read
  for c : chan_t do
    if line & !read[c] & !(WRITE_BEHIND_QUEUE & wq_count[c] > 0) then
      arrays[c][line_way] := line_tile;
    else
      if !read[c] & wq_count[c] > 0 then
        arrays[c][wq[c][0].way] := wq[c][0].tile;
        for q : widx_t do
          if q + 1 < wq_count[c] then
            wq[c][q] := wq[c][q + 1];
          end;
        end;
        wq_count[c] := wq_count[c] - 1;
        undefine wq[c][wq_count[c]];
      end;
      if line then
        if wq_count[c] = WQ_DEPTH then
          error "write into a full write queue";
        end;
        wq[c][wq_count[c]].way  := line_way;
        wq[c][wq_count[c]].tile := line_tile;
        wq_count[c] := wq_count[c] + 1;
      end;
    end;
  end;

  -- the slot is free once the line is in every array or write queue
  if line then
    undefine slots[line_slot];
    slots[line_slot].reserved := false;
    slots[line_slot].full     := false;
  end;
  if probe_out then
    for p : pidx_t do
      if p + 1 < pwq_count then
        pwq[p] := pwq[p + 1];
      end;
    end;
    pwq_count := pwq_count - 1;
    undefine pwq[pwq_count];
  end;

  -- queue pop
  if served then
    for q : qidx_t do
      if q + 1 < queue_count then
        queue[q] := queue[q + 1];
      end;
    end;
    queue_count := queue_count - 1;
    undefine queue[queue_count];
    for p : pidx_t do
      if p < pwq_count & pwq[p].mark > 0 then
        pwq[p].mark := pwq[p].mark - 1;
      end;
    end;
  elsif queue_count > 0 then
    queue[0] := head;
  end;

  -- probe in a cycle without a demand allocation or push: dropped on a hit,
  -- a set at the pin limit or no way left
  if probe.valid & !busy_tag then
    if is_hit(probe.tile) | (probe.pin & pins() >= PIN_LIMIT) then
      undefine probe;
      probe.valid := false;
    elsif free_id_exists() & free_slot_exists() & pwq_count < PWQ_DEPTH then
      unpinned := false;
      for v : way_t do
        legal[v] := !(PROBE_SKIPS_DEMAND_WAYS & request_way(v));
        unpinned := unpinned | (legal[v] & !tags[v].pin);
      end;
      for v : way_t do
        if tags[v].pin & (unpinned | !PIN_SKIP_WHERE_LEFT) then
          legal[v] := false;
        end;
      end;
      found := false;
      for step : way_t do
        if !found & legal[(pointer + step) % NUM_WAYS] then
          w     := (pointer + step) % NUM_WAYS;
          found := true;
        end;
      end;
      if found then
        -- read ID and slot, lowest free
        found := false;
        for i : id_t do
          if !found & !ids[i].busy then
            i_new := i;
            found := true;
          end;
        end;
        found := false;
        for s : slot_t do
          if !found & !slots[s].reserved then
            s_new := s;
            found := true;
          end;
        end;
        tags[w].valid := true;
        tags[w].tile  := probe.tile;
        tags[w].pin   := probe.pin;
        pointer       := (w + 1) % NUM_WAYS;
        ids[i_new].busy           := true;
        ids[i_new].slot           := s_new;
        slots[s_new].reserved     := true;
        slots[s_new].full         := false;
        slots[s_new].tile         := probe.tile;
        pwq[pwq_count].way  := w;
        pwq[pwq_count].slot := s_new;
        pwq[pwq_count].mark := queue_count;
        pwq_count := pwq_count + 1;
      end;
      undefine probe;
      probe.valid := false;
    end;
  end;

  -- demand allocation
  if alloc then
    found := false;
    for i : id_t do
      if !found & !ids[i].busy then
        i_new := i;
        found := true;
      end;
    end;
    found := false;
    for s : slot_t do
      if !found & !slots[s].reserved then
        s_new := s;
        found := true;
      end;
    end;
    tags[w].valid := true;
    tags[w].tile  := request.entry.tile[alloc_c];
    tags[w].pin   := false;
    pointer       := (w + 1) % NUM_WAYS;
    ids[i_new].busy       := true;
    ids[i_new].slot       := s_new;
    slots[s_new].reserved := true;
    slots[s_new].full     := false;
    slots[s_new].tile     := request.entry.tile[alloc_c];
    request.entry.use[alloc_c].done    := true;
    request.entry.use[alloc_c].way     := w;
    request.entry.use[alloc_c].own     := true;
    request.entry.use[alloc_c].slot    := s_new;
    request.entry.use[alloc_c].written := false;
  elsif busy_tag then
    -- push
    queue[queue_count] := request.entry;
    queue_count := queue_count + 1;
    undefine request;
    request.valid := false;
  end;

  if unpin then
    for v : way_t do
      tags[v].pin := false;
    end;
  end;
end;

-- An unpin is offered only while no request waits in the tag stage, because
-- the pins fall once the flip band's first line has passed the data stage,
-- which can depend on that request.
ruleset beat : boolean; beat_id : id_t; filter_ready : boolean; unpin : boolean do
  rule "cycle"
    (beat -> ids[beat_id].busy)
    & (!unpin | ((exists v : way_t do tags[v].pin endexists) & !request.valid))
  ==>
  begin
    clock(beat, beat_id, filter_ready, unpin);
  end;
end;

-- A request or probe enters its tag-stage register when that is empty, as
-- if accepted at the last clock edge.
ruleset t0 : tile_t; t1 : tile_t do
  rule "request"
    !request.valid
  ==>
  begin
    undefine request;
    request.valid := true;
    request.entry.tile[0] := t0;
    request.entry.tile[1] := t1;
    for c : chan_t do
      request.entry.use[c].done    := false;
      request.entry.use[c].own     := false;
      request.entry.use[c].written := false;
    end;
  end;
end;

ruleset t : tile_t; pin : boolean do
  rule "probe"
    !probe.valid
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
-- The reset scrub has cleared every line.
startstate
begin
  for v : way_t do
    undefine tags[v];
    tags[v].valid := false;
    tags[v].pin   := false;
  end;
  pointer := 0;
  undefine arrays;
  undefine wq;
  for c : chan_t do
    wq_count[c] := 0;
  end;
  for i : id_t do
    undefine ids[i];
    ids[i].busy := false;
  end;
  for s : slot_t do
    undefine slots[s];
    slots[s].reserved := false;
    slots[s].full     := false;
  end;
  undefine queue;
  queue_count := 0;
  undefine pwq;
  pwq_count := 0;
  undefine request;
  request.valid := false;
  undefine probe;
  probe.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "a tile is held by one way"
  forall v : way_t do forall w : way_t do
    (v != w & tags[v].valid & tags[w].valid) -> tags[v].tile != tags[w].tile
  endforall endforall;

invariant "a busy read ID fills a reserved slot of its own"
  forall i : id_t do
    ids[i].busy ->
      (slots[ids[i].slot].reserved & !slots[ids[i].slot].full
       & forall j : id_t do (j != i & ids[j].busy) -> ids[j].slot != ids[i].slot endforall)
  endforall;

invariant "pins within the limit"
  pins() <= PIN_LIMIT;

invariant "probe marks within the queue"
  forall p : pidx_t do p < pwq_count -> pwq[p].mark <= queue_count endforall;

liveness "pipeline drains"
  queue_count = 0 & pwq_count = 0 & !request.valid & !probe.valid
  & (forall i : id_t do !ids[i].busy endforall)
  & (forall s : slot_t do !slots[s].reserved endforall)
  & (forall c : chan_t do wq_count[c] = 0 endforall);

-- Collisions the size must reach
function pending_writes(w : way_t) : 0..2 * QUEUE_DEPTH + PWQ_DEPTH + 2;
var n : 0..2 * QUEUE_DEPTH + PWQ_DEPTH + 2;
begin
  n := 0;
  for q : qidx_t do
    for c : chan_t do
      if q < queue_count then
        if queue[q].use[c].own & !queue[q].use[c].written & queue[q].use[c].way = w then
          n := n + 1;
        end;
      end;
    end;
  end;
  for c : chan_t do
    if request.valid then
      if request.entry.use[c].done & request.entry.use[c].own & request.entry.use[c].way = w then
        n := n + 1;
      end;
    end;
  end;
  for p : pidx_t do
    if p < pwq_count then
      if pwq[p].way = w then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

cover "way reallocated while its earlier line waits"
  exists w : way_t do pending_writes(w) >= 2 endexists;

cover "probe offered while a pair waits in the tag stage with a way"
  probe.valid & request.valid
  & (exists c : chan_t do request.entry.use[c].done endexists)
  & !(forall c : chan_t do request.entry.use[c].done endforall);

cover "head waits for the probe line at its mark"
  queue_count > 0 & pwq_count > 0 & pwq[0].mark = 0;

cover "write queue holds a line of a way that the queue names"
  exists c : chan_t do exists q : qidx_t do
    wq_count[c] > 0 & q < queue_count & queue[q].use[c].way = wq[c][0].way
  endexists endexists;

cover "a way pinned and the other hit by a waiting pair"
  request.valid & exists v : way_t do tags[v].valid & tags[v].pin & !request_way(v)
    & forall w : way_t do w != v -> request_way(w) endforall endexists;
