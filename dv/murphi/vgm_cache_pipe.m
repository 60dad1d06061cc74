-- =============================================================================
-- vgm_cache_pipe.m : texel cache lookup ports and data stage by cycle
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
  DUE_DEPTH    : 2;
  WQ_DEPTH     : 1;
  PIN_LIMIT    : 1;

  -- The victim skips every way that the same request hits or has chosen.
  EXCLUDE_OWN_WAYS      : true;
  -- While a pair stays in the pair port, the probe port skips the ways that
  -- the pair hits or has chosen.
  PROBE_SKIPS_PAIR_WAYS : true;
  -- A probe line allocated in the cycle in which a pair is pushed is marked
  -- behind that pair.
  MARK_BEHIND_PUSH      : true;
  -- The probe port looks its tile up again, and rebuilds its row write, in
  -- every cycle in which it stays.
  PROBE_REREADS_ROW     : true;
  -- The head is not served while a due line names a way that it reads.
  HEAD_WAITS_FOR_DUE    : true;
  -- The head takes an own line of a way that a due line names only after
  -- that due line is written.
  OWN_AFTER_DUE         : true;
  -- Due lines of one way are written in allocation order.
  DUE_IN_ORDER          : true;
  -- The head stops at a mark whose line found the due table full.
  DUE_FULL_STOP         : true;
  -- Flip probes pin their lines. With pins the states grow past the time
  -- limit, so they are checked in a run of their own at a smaller size.
  FLIP_PROBES           : false;
  -- Pinned ways are skipped only where another way is left.
  PIN_SKIP_WHERE_LEFT   : true;
  -- A read of a line still in its array's write queue takes it from there.
  WQ_FORWARD            : true;
  -- An array is written directly only while its write queue is empty.
  WRITE_BEHIND_QUEUE    : true;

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
  didx_t   : 0..DUE_DEPTH-1;
  dcount_t : 0..DUE_DEPTH;
  widx_t   : 0..WQ_DEPTH-1;
  wcount_t : 0..WQ_DEPTH;

  tag_t : record
    valid : boolean;
    tile  : tile_t;
    pin   : boolean;
  end;

  row_t : record
    tags    : array [way_t] of tag_t;
    pointer : way_t;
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

  -- Channel of a pair: the way it hit or chose, and the slot of a fill
  -- that the pair allocated itself and has not yet written
  use_t : record
    done : boolean;
    way  : way_t;
    own  : boolean;
    slot : slot_t;
  end;

  entry_t : record
    tile : array [chan_t] of tile_t;
    use  : array [chan_t] of use_t;
  end;

  pwq_entry_t : record
    way  : way_t;
    slot : slot_t;
    mark : qcount_t;      -- pairs still queued ahead of the mark
  end;

  due_entry_t : record
    way  : way_t;
    slot : slot_t;
  end;

  wq_entry_t : record
    way  : way_t;
    tile : tile_t;
  end;

var
  row         : row_t;
  arrays      : array [chan_t] of array [way_t] of tile_t;
  wq          : array [chan_t] of array [widx_t] of wq_entry_t;
  wq_count    : array [chan_t] of wcount_t;
  ids         : array [id_t] of id_rec_t;
  slots       : array [slot_t] of slot_rec_t;
  queue       : array [qidx_t] of entry_t;
  queue_count : qcount_t;
  pwq         : array [pidx_t] of pwq_entry_t;
  pwq_count   : pcount_t;
  due         : array [didx_t] of due_entry_t;
  due_count   : dcount_t;
  pair        : record
    valid : boolean;
    entry : entry_t;
  end;
  probe       : record
    valid : boolean;
    tile  : tile_t;
    pin   : boolean;
    row   : row_t;        -- row read on entry, used only without the re-read
  end;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function hit_way(r : row_t; t : tile_t; w : way_t) : boolean;
begin
  return r.tags[w].valid & r.tags[w].tile = t;
end;

function is_hit(r : row_t; t : tile_t) : boolean;
begin
  return exists w : way_t do hit_way(r, t, w) endexists;
end;

function entry_way(e : entry_t; w : way_t) : boolean;
begin
  return exists c : chan_t do e.use[c].done & e.use[c].way = w endexists;
end;

function pins() : 0..NUM_WAYS;
var n : 0..NUM_WAYS;
begin
  n := 0;
  for w : way_t do
    if row.tags[w].valid & row.tags[w].pin then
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

function due_names(w : way_t) : boolean;
begin
  return exists d : didx_t do d < due_count & due[d].way = w endexists;
end;

-- A probe line at the head's position that found the due table full. The
-- head cannot be checked against it until it is in the table.
function line_at_mark() : boolean;
begin
  return pwq_count > 0 & pwq[0].mark = 0;
end;

-- First legal way from the row's pointer. Pinned ways are skipped where
-- another legal way is left.
procedure pick_victim(r : row_t; skip : array [way_t] of boolean; var w : way_t; var found : boolean);
var legal    : array [way_t] of boolean;
var unpinned : boolean;
begin
  unpinned := false;
  for v : way_t do
    legal[v] := !skip[v];
    unpinned := unpinned | (legal[v] & !(r.tags[v].valid & r.tags[v].pin));
  end;
  for v : way_t do
    if r.tags[v].valid & r.tags[v].pin & (unpinned | !PIN_SKIP_WHERE_LEFT) then
      legal[v] := false;
    end;
  end;
  found := false;
  for step : way_t do
    if !found & legal[(r.pointer + step) % NUM_WAYS] then
      w     := (r.pointer + step) % NUM_WAYS;
      found := true;
    end;
  end;
end;

-- Lowest free read ID and fill slot
procedure take_id_slot(var i_new : id_t; var s_new : slot_t);
var found       : boolean;
begin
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
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- Inputs: the read ID whose fill returns (none when beat is false), the
-- filter's ready and an unpin pulse. Every unit decides on the state at the
-- start of the cycle, and the writes are applied at its end.
procedure clock(beat : boolean; beat_id : id_t; filter_ready : boolean; unpin : boolean);
var head        : entry_t;
var served      : boolean;
var port        : boolean;
var read        : array [chan_t] of boolean;
var line        : boolean;
var line_way    : way_t;
var line_tile   : tile_t;
var line_slot   : slot_t;
var due_out     : boolean;
var due_index   : didx_t;
var promote     : boolean;
var own_c       : chan_t;
var own_found   : boolean;
var stop        : boolean;
var room        : boolean;
var got         : tile_t;
var hit         : boolean;
var found       : boolean;
var entry       : entry_t;
var pair_alloc  : boolean;
var pair_push   : boolean;
var pair_stays  : boolean;
var alloc_c     : chan_t;
var pair_way    : way_t;
var probe_alloc : boolean;
var probe_leave : boolean;
var probe_way   : way_t;
var probe_row   : row_t;
var skip        : array [way_t] of boolean;
var i_new       : id_t;
var s_new       : slot_t;
var probe_mark  : qcount_t;
begin
  served      := false;
  port        := false;
  line        := false;
  due_out     := false;
  promote     := false;
  pair_alloc  := false;
  pair_push   := false;
  pair_stays  := false;
  probe_alloc := false;
  probe_leave := false;
  undefine head;
  undefine line_way;
  undefine line_tile;
  undefine line_slot;
  undefine due_index;
  undefine own_c;
  undefine entry;
  undefine alloc_c;
  undefine pair_way;
  undefine probe_way;
  undefine probe_row;
  undefine got;
  for c : chan_t do
    read[c] := false;
  end;

  -- Data stage: the head
  if queue_count > 0 then
    head := queue[0];

    -- The queue stops at a mark while the due table is full, and at an entry
    -- that names a due line.
    stop := DUE_FULL_STOP & line_at_mark();
    if HEAD_WAITS_FOR_DUE & exists c : chan_t do due_names(head.use[c].way) endexists then
      stop := true;
    end;

    own_found := false;
    for c : chan_t do
      if !own_found & head.use[c].own & !(DUE_FULL_STOP & line_at_mark())
         & !(OWN_AFTER_DUE & due_names(head.use[c].way)) then
        own_found := true;
        own_c     := c;
      end;
    end;
    if own_found then
      if slots[head.use[own_c].slot].full then
        port      := true;
        line      := true;
        line_way  := head.use[own_c].way;
        line_tile := slots[head.use[own_c].slot].tile;
        line_slot := head.use[own_c].slot;
      end;
    end;

    if filter_ready & !stop
       & forall c : chan_t do
           !head.use[c].own | (line & own_c = c)
         endforall then
      served := true;
      for c : chan_t do
        read[c] := true;
      end;
    end;
  end;

  -- Data stage: a due line in a cycle that leaves the fill-buffer port free
  if !port then
    for d : didx_t do
      if !due_out & d < due_count then
        if slots[due[d].slot].full
           & !(DUE_IN_ORDER & exists e : didx_t do e < d & due[e].way = due[d].way endexists) then
          due_out   := true;
          due_index := d;
        end;
      end;
    end;
    if due_out then
      port      := true;
      line      := true;
      line_way  := due[due_index].way;
      line_tile := slots[due[due_index].slot].tile;
      line_slot := due[due_index].slot;
    end;
  end;

  -- A line needs a write-queue place in every array read in this cycle. One
  -- that finds none stays in the fill buffer, with the head if it is its own.
  room := true;
  if line then
    for c : chan_t do
      if read[c] & wq_count[c] = WQ_DEPTH then
        room := false;
      end;
    end;
  end;
  if line & !room then
    if !due_out then
      served := false;
      for c : chan_t do
        read[c] := false;
      end;
    end;
    line    := false;
    due_out := false;
  end;
  if line & !due_out then
    head.use[own_c].own := false;
    undefine head.use[own_c].slot;
  end;

  -- Reads, with the head's own line of this cycle visible through its queue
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
      if line & !due_out & line_way = head.use[c].way then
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

  -- A probe line enters the due table when the last pair ahead of its mark
  -- is served, or later when the table has room again.
  promote := pwq_count > 0 & due_count < DUE_DEPTH
             & (pwq[0].mark = 0 | (pwq[0].mark = 1 & served));

  -- Pair port: lookups of the open channels on the row as it stands
  if pair.valid then
    entry := pair.entry;
    for c : chan_t do
      if !entry.use[c].done then
        for v : way_t do
          if hit_way(row, entry.tile[c], v) then
            entry.use[c].done := true;
            entry.use[c].way  := v;
            entry.use[c].own  := false;
          end;
        end;
      end;
    end;

    -- One allocation per cycle, in channel order, with a read ID, a slot and
    -- a queue entry free
    found := false;
    for c : chan_t do
      if !found & !entry.use[c].done then
        found   := true;
        alloc_c := c;
      end;
    end;
    if found & free_id_exists() & free_slot_exists() & queue_count < QUEUE_DEPTH then
      for v : way_t do
        skip[v] := EXCLUDE_OWN_WAYS & entry_way(entry, v);
      end;
      pick_victim(row, skip, pair_way, pair_alloc);
    end;
    if pair_alloc then
      take_id_slot(i_new, s_new);
      entry.use[alloc_c].done := true;
      entry.use[alloc_c].way  := pair_way;
      entry.use[alloc_c].own  := true;
      entry.use[alloc_c].slot := s_new;
      -- equal tiles take the way of the lowest channel
      for c : chan_t do
        if !entry.use[c].done & entry.tile[c] = entry.tile[alloc_c] then
          entry.use[c].done := true;
          entry.use[c].way  := pair_way;
          entry.use[c].own  := false;
        end;
      end;
    end;

    pair_push  := queue_count < QUEUE_DEPTH
                  & forall c : chan_t do entry.use[c].done endforall;
    pair_stays := !pair_push;
  end;

  -- Probe port: the bank goes to the pair port when that allocates.
  if probe.valid then
    if PROBE_REREADS_ROW then
      probe_row := row;
    else
      probe_row := probe.row;
    end;
    if is_hit(probe_row, probe.tile) | (probe.pin & pins() >= PIN_LIMIT) then
      probe_leave := true;
    elsif !pair_alloc & free_id_exists() & free_slot_exists() & pwq_count < PWQ_DEPTH then
      for v : way_t do
        skip[v] := false;
        if PROBE_SKIPS_PAIR_WAYS & pair_stays then
          skip[v] := entry_way(entry, v);
        end;
      end;
      pick_victim(probe_row, skip, probe_way, probe_alloc);
      probe_leave := probe_alloc;
    end;
  end;

  -- R beat: the fill is complete in its slot and the read ID is free.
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

  -- Array writes: a line goes directly into an idle array, behind its write
  -- queue if that holds anything, and into the queue when the array is read.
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

  -- The slot is free once the line is in every array or write queue.
  if line then
    undefine slots[line_slot];
    slots[line_slot].reserved := false;
    slots[line_slot].full     := false;
  end;

  -- Due table
  if due_out then
    for d : didx_t do
      if d >= due_index & d + 1 < due_count then
        due[d] := due[d + 1];
      end;
    end;
    due_count := due_count - 1;
    undefine due[due_count];
  end;
  if promote then
    due[due_count].way  := pwq[0].way;
    due[due_count].slot := pwq[0].slot;
    due_count := due_count + 1;
    for p : pidx_t do
      if p + 1 < pwq_count then
        pwq[p] := pwq[p + 1];
      end;
    end;
    pwq_count := pwq_count - 1;
    undefine pwq[pwq_count];
  end;

  -- Queue pop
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

  -- Pair allocation and push
  if pair_alloc then
    row.tags[pair_way].valid := true;
    row.tags[pair_way].tile  := entry.tile[alloc_c];
    row.tags[pair_way].pin   := false;
    row.pointer              := (pair_way + 1) % NUM_WAYS;

    ids[i_new].busy       := true;
    ids[i_new].slot       := s_new;
    slots[s_new].reserved := true;
    slots[s_new].full     := false;
    slots[s_new].tile     := entry.tile[alloc_c];
  end;
  if pair_push then
    queue[queue_count] := entry;
    queue_count := queue_count + 1;
    undefine pair;
    pair.valid := false;
  elsif pair.valid then
    pair.entry := entry;
  end;

  -- Probe allocation. The whole row is written back, so a row read on entry
  -- would undo any allocation made since.
  if probe_alloc then
    take_id_slot(i_new, s_new);
    row := probe_row;
    row.tags[probe_way].valid := true;
    row.tags[probe_way].tile  := probe.tile;
    row.tags[probe_way].pin   := probe.pin;
    row.pointer               := (probe_way + 1) % NUM_WAYS;

    ids[i_new].busy       := true;
    ids[i_new].slot       := s_new;
    slots[s_new].reserved := true;
    slots[s_new].full     := false;
    slots[s_new].tile     := probe.tile;

    probe_mark := queue_count;
    if !MARK_BEHIND_PUSH & pair_push then
      probe_mark := queue_count - 1;
    end;
    pwq[pwq_count].way  := probe_way;
    pwq[pwq_count].slot := s_new;
    pwq[pwq_count].mark := probe_mark;
    pwq_count := pwq_count + 1;
  end;
  if probe_leave then
    undefine probe;
    probe.valid := false;
  end;

  if unpin then
    for v : way_t do
      row.tags[v].pin := false;
    end;
  end;
end;

-- An unpin is offered only while no pair waits in the pair port, because the
-- pins fall once the flip band's first line has passed the data stage, which
-- can depend on that pair.
ruleset beat : boolean; beat_id : id_t; filter_ready : boolean; unpin : boolean do
  rule "cycle"
    (beat -> ids[beat_id].busy)
    & (!unpin | ((exists v : way_t do row.tags[v].valid & row.tags[v].pin endexists) & !pair.valid))
  ==>
  begin
    clock(beat, beat_id, filter_ready, unpin);
  end;
end;

-- A pair or probe enters its port register when that is empty, as if
-- accepted at the last clock edge.
ruleset t0 : tile_t; t1 : tile_t do
  rule "pair"
    !pair.valid
  ==>
  begin
    undefine pair;
    pair.valid := true;
    pair.entry.tile[0] := t0;
    pair.entry.tile[1] := t1;
    for c : chan_t do
      pair.entry.use[c].done := false;
      pair.entry.use[c].own  := false;
    end;
  end;
end;

ruleset t : tile_t; pin : boolean do
  rule "probe"
    !probe.valid & (pin -> FLIP_PROBES)
  ==>
  begin
    undefine probe;
    probe.valid := true;
    probe.tile  := t;
    probe.pin   := pin;
    if !PROBE_REREADS_ROW then
      probe.row := row;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------
-- The reset scrub has cleared every line.
startstate
begin
  undefine row;
  for v : way_t do
    row.tags[v].valid := false;
    row.tags[v].pin   := false;
  end;
  row.pointer := 0;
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
  undefine due;
  due_count := 0;
  undefine pair;
  pair.valid := false;
  undefine probe;
  probe.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "a tile is held by one way"
  forall v : way_t do forall w : way_t do
    (v != w & row.tags[v].valid & row.tags[w].valid) -> row.tags[v].tile != row.tags[w].tile
  endforall endforall;

invariant "a busy read ID fills a reserved slot of its own"
  forall i : id_t do
    ids[i].busy ->
      (slots[ids[i].slot].reserved & !slots[ids[i].slot].full
       & forall j : id_t do (j != i & ids[j].busy) -> ids[j].slot != ids[i].slot endforall)
  endforall;

-- Consumers of a slot: an own line of a queued or waiting pair not yet
-- written, a probe line in the probe write queue or in the due table
function slot_users(s : slot_t) : 0..QUEUE_DEPTH * NUM_CHANNELS + NUM_CHANNELS + PWQ_DEPTH + DUE_DEPTH;
var n : 0..QUEUE_DEPTH * NUM_CHANNELS + NUM_CHANNELS + PWQ_DEPTH + DUE_DEPTH;
begin
  n := 0;
  for q : qidx_t do
    for c : chan_t do
      if q < queue_count then
        if queue[q].use[c].own & queue[q].use[c].slot = s then
          n := n + 1;
        end;
      end;
    end;
  end;
  for c : chan_t do
    if pair.valid then
      if pair.entry.use[c].done & pair.entry.use[c].own & pair.entry.use[c].slot = s then
        n := n + 1;
      end;
    end;
  end;
  for p : pidx_t do
    if p < pwq_count then
      if pwq[p].slot = s then
        n := n + 1;
      end;
    end;
  end;
  for d : didx_t do
    if d < due_count then
      if due[d].slot = s then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "a reserved slot has exactly one consumer"
  forall s : slot_t do
    (slots[s].reserved -> slot_users(s) = 1) & (!slots[s].reserved -> slot_users(s) = 0)
  endforall;

invariant "pins within the limit"
  pins() <= PIN_LIMIT;

invariant "probe marks in order and within the queue"
  forall p : pidx_t do
    p < pwq_count -> (pwq[p].mark <= queue_count & (p > 0 -> pwq[p - 1].mark <= pwq[p].mark))
  endforall;

liveness "pipeline drains"
  queue_count = 0 & pwq_count = 0 & due_count = 0 & !pair.valid & !probe.valid
  & (forall i : id_t do !ids[i].busy endforall)
  & (forall s : slot_t do !slots[s].reserved endforall)
  & (forall c : chan_t do wq_count[c] = 0 endforall);

-- -----------------------------------------------------------------------------
-- Collisions the size must reach
-- -----------------------------------------------------------------------------
function pending_writes(w : way_t) : 0..QUEUE_DEPTH * NUM_CHANNELS + NUM_CHANNELS + PWQ_DEPTH + DUE_DEPTH;
var n : 0..QUEUE_DEPTH * NUM_CHANNELS + NUM_CHANNELS + PWQ_DEPTH + DUE_DEPTH;
begin
  n := 0;
  for q : qidx_t do
    for c : chan_t do
      if q < queue_count then
        if queue[q].use[c].own & queue[q].use[c].way = w then
          n := n + 1;
        end;
      end;
    end;
  end;
  for c : chan_t do
    if pair.valid then
      if pair.entry.use[c].done & pair.entry.use[c].own & pair.entry.use[c].way = w then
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
  for d : didx_t do
    if d < due_count then
      if due[d].way = w then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

cover "way reallocated while its earlier line waits"
  exists w : way_t do pending_writes(w) >= 2 endexists;

cover "probe waits beside a pair that stays with a way"
  probe.valid & pair.valid
  & (exists c : chan_t do pair.entry.use[c].done endexists)
  & (queue_count = QUEUE_DEPTH | !(forall c : chan_t do pair.entry.use[c].done endforall));

cover "head waits for a due line it names"
  queue_count > 0 & due_count > 0
  & exists c : chan_t do exists d : didx_t do d < due_count & due[d].way = queue[0].use[c].way endexists endexists;

cover "head passes a due line of another way"
  queue_count > 0 & due_count > 0
  & !exists c : chan_t do exists d : didx_t do d < due_count & due[d].way = queue[0].use[c].way endexists endexists;

cover "two due lines of one way"
  due_count = 2 & due[0].way = due[1].way;

cover "due table full with a line at its mark"
  due_count = DUE_DEPTH & pwq_count > 0 & pwq[0].mark = 0 & queue_count > 0;

cover "write queue holds a line of a way that the queue names"
  exists c : chan_t do exists q : qidx_t do
    wq_count[c] > 0 & q < queue_count & queue[q].use[c].way = wq[c][0].way
  endexists endexists;

cover "a way pinned and the other hit by a waiting pair"
  pair.valid & exists v : way_t do row.tags[v].valid & row.tags[v].pin & !entry_way(pair.entry, v)
    & forall w : way_t do w != v -> entry_way(pair.entry, w) endforall endexists;
