-- =============================================================================
-- vgm_cache_msg.m : texel cache messages under the request-order rule
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and design choices
-- -----------------------------------------------------------------------------
const
  NUM_WAYS        : 2;
  NUM_TILES       : 3;
  NUM_CHANNELS    : 1;
  NUM_IDS         : 2;
  NUM_SLOTS       : 2;
  QUEUE_DEPTH     : 2;
  PWQ_DEPTH       : 1;
  FILL_BEATS      : 1;
  NUM_NUMS        : 2;
  NUM_IMAGES      : 3;
  PIN_LIMIT       : 1;
  FLIP_LINE_PAIRS : 2;

  -- Flips, pins and scrubs take place.
  FLIPS               : true;
  -- Every lookup under a number being scrubbed waits for the scrub.
  SCRUB_WAIT          : true;
  -- The head pair waits for a due probe line only if it names that line's
  -- way, and due lines of one way are written in allocation order.
  HEAD_WAITS_FOR_DUE  : true;
  -- A fill slot is freed by the data stage's writes, not by the last beat.
  SLOT_FREE_AT_WRITE  : true;
  -- Pinned ways are skipped only where another way is left.
  PIN_SKIP_WHERE_LEFT : true;

type
  way_t      : 0..NUM_WAYS-1;
  tile_t     : scalarset(NUM_TILES);
  chan_t     : 0..NUM_CHANNELS-1;
  id_t       : scalarset(NUM_IDS);
  slot_t     : scalarset(NUM_SLOTS);
  qidx_t     : 0..QUEUE_DEPTH-1;
  qcount_t   : 0..QUEUE_DEPTH;
  pidx_t     : 0..PWQ_DEPTH-1;
  pcount_t   : 0..PWQ_DEPTH;
  beat_t     : 0..FILL_BEATS;
  num_t      : 0..NUM_NUMS-1;
  num_in_t   : 0..NUM_NUMS;      -- NUM_NUMS for none
  image_t    : scalarset(NUM_IMAGES);
  flip_cnt_t : 0..FLIP_LINE_PAIRS;

  -- Ghost contents of a line: the tile and the image of its buffer at issue
  line_t : record
    tile  : tile_t;
    image : image_t;
  end;

  tag_t : record
    valid : boolean;
    tile  : tile_t;
    num   : num_t;
  end;

  slot_rec_t : record
    reserved : boolean;
    full     : boolean;
    data     : line_t;
  end;

  id_rec_t : record
    busy  : boolean;
    slot  : slot_t;
    beats : beat_t;
  end;

  entry_t : record
    way    : way_t;
    num    : num_t;
    own    : boolean;
    slot   : slot_t;
    expect : line_t;
    flip   : boolean;
  end;

  pwq_entry_t : record
    way  : way_t;
    slot : slot_t;
    mark : qcount_t;      -- pairs ahead of the mark still queued
  end;

var
  tags        : array [way_t] of tag_t;
  pointer     : way_t;
  arrays      : array [chan_t] of array [way_t] of line_t;
  ids         : array [id_t] of id_rec_t;
  slots       : array [slot_t] of slot_rec_t;
  queue       : array [qidx_t] of entry_t;
  queue_count : qcount_t;
  pwq         : array [pidx_t] of pwq_entry_t;
  pwq_count   : pcount_t;
  request     : record
    valid : boolean;
    tile  : tile_t;
    num   : num_t;
  end;
  current     : num_t;
  armed       : num_in_t;
  scrubbing   : num_in_t;
  pin_num     : num_in_t;
  flip_taken  : boolean;
  flip_served : flip_cnt_t;
  image       : array [num_t] of image_t;
  uses        : array [num_t] of qcount_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function hit_way(t : tile_t; n : num_t; w : way_t) : boolean;
begin
  return tags[w].valid & tags[w].tile = t & tags[w].num = n;
end;

function is_hit(t : tile_t; n : num_t) : boolean;
begin
  return exists w : way_t do hit_way(t, n, w) endexists;
end;

function pinned(w : way_t) : boolean;
begin
  return pin_num != NUM_NUMS & tags[w].valid & tags[w].num = pin_num;
end;

function candidate(w : way_t) : boolean;
begin
  if !pinned(w) then
    return true;
  end;
  return PIN_SKIP_WHERE_LEFT & forall v : way_t do pinned(v) endforall;
end;

function any_candidate() : boolean;
begin
  return exists w : way_t do candidate(w) endexists;
end;

-- First candidate from the pointer on
function victim() : way_t;
var w     : way_t;
var found : boolean;
begin
  w     := pointer;
  found := false;
  for step : way_t do
    if !found & candidate((pointer + step) % NUM_WAYS) then
      w     := (pointer + step) % NUM_WAYS;
      found := true;
    end;
  end;
  return w;
end;

function armed_lines() : 0..NUM_WAYS;
var n : 0..NUM_WAYS;
begin
  n := 0;
  for w : way_t do
    if pinned(w) then
      n := n + 1;
    end;
  end;
  return n;
end;

function waits_for_scrub(n : num_t) : boolean;
begin
  return SCRUB_WAIT & scrubbing = n;
end;

function in_use(n : num_t) : boolean;
begin
  return uses[n] != 0 | (request.valid & request.num = n);
end;

-- Allocation of way w to tile t under number n, with read ID i and slot s
procedure allocate(w : way_t; t : tile_t; n : num_t; i : id_t; s : slot_t);
begin
  if ids[i].busy | slots[s].reserved then
    error "allocation of a busy read ID or fill slot";
  end;
  tags[w].valid := true;
  tags[w].tile  := t;
  tags[w].num   := n;
  pointer       := (w + 1) % NUM_WAYS;
  ids[i].busy       := true;
  ids[i].slot       := s;
  ids[i].beats      := 0;
  slots[s].reserved := true;
  slots[s].full     := false;
  slots[s].data.tile  := t;
  slots[s].data.image := image[n];
end;

procedure push_entry(w : way_t; n : num_t; t : tile_t);
begin
  if queue_count = QUEUE_DEPTH then
    error "push into a full request queue";
  end;
  queue[queue_count].way          := w;
  queue[queue_count].num          := n;
  queue[queue_count].own          := false;
  queue[queue_count].expect.tile  := t;
  queue[queue_count].expect.image := image[n];
  queue[queue_count].flip         := flip_taken & n = pin_num;
  queue_count := queue_count + 1;
  uses[n]     := uses[n] + 1;
end;

-- A line is written into every channel's array, which frees its slot.
procedure write_line(w : way_t; s : slot_t);
begin
  if !slots[s].full then
    error "write of a fill that is not complete";
  end;
  for c : chan_t do
    arrays[c][w] := slots[s].data;
  end;
  if SLOT_FREE_AT_WRITE then
    undefine slots[s];
    slots[s].reserved := false;
    slots[s].full     := false;
  end;
end;

function read_line(c : chan_t; w : way_t) : line_t;
begin
  if isundefined(arrays[c][w].tile) then
    error "read of a line never written";
  end;
  return arrays[c][w];
end;

-- -----------------------------------------------------------------------------
-- Tag stage
-- -----------------------------------------------------------------------------
ruleset t : tile_t do
  rule "pair enters the tag stage"
    !request.valid
  ==>
  begin
    request.valid := true;
    request.tile  := t;
    request.num   := current;
  end;
end;

rule "pair hits"
  request.valid & queue_count < QUEUE_DEPTH & !waits_for_scrub(request.num)
  & is_hit(request.tile, request.num)
==>
var w : way_t;
begin
  w := 0;
  for v : way_t do
    if hit_way(request.tile, request.num, v) then
      w := v;
    end;
  end;
  push_entry(w, request.num, request.tile);
  undefine request;
  request.valid := false;
end;

ruleset i : id_t; s : slot_t do
  rule "pair misses"
    request.valid & queue_count < QUEUE_DEPTH & !waits_for_scrub(request.num)
    & !is_hit(request.tile, request.num)
    & !ids[i].busy & !slots[s].reserved & any_candidate()
  ==>
  var w : way_t;
  begin
    w := victim();
    allocate(w, request.tile, request.num, i, s);
    push_entry(w, request.num, request.tile);
    queue[queue_count - 1].own  := true;
    queue[queue_count - 1].slot := s;
    undefine request;
    request.valid := false;
  end;
end;

-- A lookahead probe uses the current number, a flip probe the armed one and
-- is dropped at the set's limit. A probe takes no queue entry, and its line
-- goes into the probe write queue marked with the next pair's position.
ruleset t : tile_t; i : id_t; s : slot_t; flip : boolean do
  rule "probe allocates"
    pwq_count < PWQ_DEPTH & !ids[i].busy & !slots[s].reserved & any_candidate()
    & (flip -> (armed != NUM_NUMS & !waits_for_scrub(armed) & !is_hit(t, armed)
                & armed_lines() < PIN_LIMIT))
    & (!flip -> (!waits_for_scrub(current) & !is_hit(t, current)))
  ==>
  var w : way_t;
  var n : num_t;
  begin
    if flip then
      n := armed;
    else
      n := current;
    end;
    w := victim();
    allocate(w, t, n, i, s);
    pwq[pwq_count].way  := w;
    pwq[pwq_count].slot := s;
    pwq[pwq_count].mark := queue_count;
    pwq_count := pwq_count + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Buffer numbers
-- -----------------------------------------------------------------------------
-- A number is armed once no pair uses it, and its lines are scrubbed before
-- any lookup under it. The new buffer's image is any that no number holds.
ruleset n : num_t; m : image_t do
  rule "flip armed"
    FLIPS & armed = NUM_NUMS & pin_num = NUM_NUMS & scrubbing = NUM_NUMS
    & n != current & !in_use(n)
    & forall k : num_t do image[k] != m endforall
  ==>
  begin
    armed       := n;
    pin_num     := n;
    scrubbing   := n;
    image[n]    := m;
    flip_taken  := false;
    flip_served := 0;
  end;
end;

-- The data of a scrubbed line that no queued pair names is dropped from the
-- state, so that a read of it before a new fill is written stops the run.
rule "scrub"
  scrubbing != NUM_NUMS
==>
begin
  for w : way_t do
    if tags[w].valid & tags[w].num = scrubbing then
      undefine tags[w];
      tags[w].valid := false;
      if !exists q : qidx_t do q < queue_count & queue[q].way = w endexists then
        for c : chan_t do
          undefine arrays[c][w];
        end;
      end;
    end;
  end;
  scrubbing := NUM_NUMS;
end;

rule "flip band issues"
  armed != NUM_NUMS
==>
begin
  current    := armed;
  armed      := NUM_NUMS;
  flip_taken := true;
end;

rule "flip band's first line passed"
  pin_num != NUM_NUMS & flip_taken & flip_served = FLIP_LINE_PAIRS
==>
begin
  pin_num     := NUM_NUMS;
  flip_taken  := false;
  flip_served := 0;
end;

-- -----------------------------------------------------------------------------
-- AXI read master
-- -----------------------------------------------------------------------------
-- Beats of one ID arrive in order, those of different IDs in any order. The
-- last beat frees the read ID.
ruleset i : id_t do
  rule "read beat"
    ids[i].busy
  ==>
  var s : slot_t;
  begin
    s := ids[i].slot;
    if !slots[s].reserved | slots[s].full then
      error "beat for a fill slot that expects none";
    end;
    ids[i].beats := ids[i].beats + 1;
    if ids[i].beats = FILL_BEATS then
      slots[s].full := true;
      if !SLOT_FREE_AT_WRITE then
        slots[s].reserved := false;
      end;
      undefine ids[i];
      ids[i].busy := false;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Data stage
-- -----------------------------------------------------------------------------
-- A probe line is due once every pair ahead of its mark has been served.
function due_names(w : way_t) : boolean;
begin
  return exists p : pidx_t do p < pwq_count & pwq[p].mark = 0 & pwq[p].way = w endexists;
end;

ruleset d : pidx_t do
  rule "due line written"
    d < pwq_count & pwq[d].mark = 0 & slots[pwq[d].slot].full
    & !exists p : pidx_t do p < d & pwq[p].way = pwq[d].way endexists
  ==>
  begin
    write_line(pwq[d].way, pwq[d].slot);
    for p : pidx_t do
      if p >= d & p + 1 < pwq_count then
        pwq[p] := pwq[p + 1];
      end;
    end;
    pwq_count := pwq_count - 1;
    undefine pwq[pwq_count];
  end;
end;

-- The head writes its own fill, then reads its line in every channel.
rule "pair served"
  queue_count > 0
  & !(HEAD_WAITS_FOR_DUE & due_names(queue[0].way))
  & (!queue[0].own | slots[queue[0].slot].full)
==>
var e    : entry_t;
var data : line_t;
begin
  e := queue[0];
  if e.own then
    write_line(e.way, e.slot);
  end;
  for c : chan_t do
    data := read_line(c, e.way);
    if data.tile != e.expect.tile | data.image != e.expect.image then
      error "data stage read a tile other than the one its lookup expected";
    end;
  end;

  for q : qidx_t do
    if q + 1 < queue_count then
      queue[q] := queue[q + 1];
    end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
  uses[e.num] := uses[e.num] - 1;
  for p : pidx_t do
    if p < pwq_count & pwq[p].mark > 0 then
      pwq[p].mark := pwq[p].mark - 1;
    end;
  end;
  if e.flip & flip_served < FLIP_LINE_PAIRS then
    flip_served := flip_served + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------
-- The reset scrub has cleared every line.
startstate
begin
  for w : way_t do
    undefine tags[w];
    tags[w].valid := false;
  end;
  pointer := 0;
  undefine arrays;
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
  current     := 0;
  armed       := NUM_NUMS;
  scrubbing   := NUM_NUMS;
  pin_num     := NUM_NUMS;
  flip_taken  := false;
  flip_served := 0;
  undefine image;
  for n : num_t do
    uses[n] := 0;
  end;
  for m : image_t do
    for n : num_t do
      if isundefined(image[n]) then
        if forall k : num_t do isundefined(image[k]) | image[k] != m endforall then
          image[n] := m;
        end;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "a tile is held by one way"
  forall v : way_t do forall w : way_t do
    (v != w & tags[v].valid & tags[w].valid)
      -> !(tags[v].tile = tags[w].tile & tags[v].num = tags[w].num)
  endforall endforall;

invariant "a busy read ID fills a reserved slot of its own"
  forall i : id_t do
    ids[i].busy ->
      (slots[ids[i].slot].reserved & !slots[ids[i].slot].full
       & forall j : id_t do (j != i & ids[j].busy) -> ids[j].slot != ids[i].slot endforall)
  endforall;

invariant "a reserved slot has exactly one consumer"
  forall s : slot_t do
    slots[s].reserved =
      ((exists q : qidx_t do q < queue_count & queue[q].own & queue[q].slot = s endexists)
       | (exists p : pidx_t do p < pwq_count & pwq[p].slot = s endexists))
    & !exists q : qidx_t do exists p : pidx_t do
        q < queue_count & queue[q].own & queue[q].slot = s & p < pwq_count & pwq[p].slot = s
      endexists endexists
    & !exists q : qidx_t do exists r : qidx_t do
        q < r & r < queue_count & queue[q].own & queue[r].own & queue[q].slot = s & queue[r].slot = s
      endexists endexists
  endforall;

invariant "probe marks in order and within the queue"
  forall p : pidx_t do
    p < pwq_count ->
      (pwq[p].mark <= queue_count & (p > 0 -> pwq[p - 1].mark <= pwq[p].mark))
  endforall;

liveness "queue, probe writes and fills drain"
  queue_count = 0 & pwq_count = 0 & !request.valid
  & (forall i : id_t do !ids[i].busy endforall)
  & (forall s : slot_t do !slots[s].reserved endforall);

-- Collisions the size must reach
function pending_writes(w : way_t) : 0..QUEUE_DEPTH + PWQ_DEPTH;
var n : 0..QUEUE_DEPTH + PWQ_DEPTH;
begin
  n := 0;
  for q : qidx_t do
    if q < queue_count then
      if queue[q].own & queue[q].way = w then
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

cover "pair waits for a due line of its way"
  queue_count > 0 & due_names(queue[0].way);

cover "pair passes a due line of another way"
  queue_count > 0 & pwq_count > 0 & pwq[0].mark = 0 & !due_names(queue[0].way);

cover "lookup waits for the scrub"
  request.valid & scrubbing = request.num;

cover "every way pinned"
  forall w : way_t do pinned(w) endforall;

cover "request queue and probe write queue full"
  queue_count = QUEUE_DEPTH & pwq_count = PWQ_DEPTH;
