-- =============================================================================
-- vgm_cache_msg.m : texel cache miss, fill and move messages
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and design choices
-- -----------------------------------------------------------------------------
const
  NUM_WAYS     : 2;
  NUM_MSHRS    : 2;
  NUM_TILES    : 3;
  QUEUE_DEPTH  : 3;
  NUM_BUFNUMS  : 2;
  NUM_IMAGES   : 3;
  FILL_BEATS   : 2;

  -- A way stays out of victim choice until its fill has moved into the bank,
  -- not only until the last beat has arrived.
  VICTIM_AFTER_MOVE   : true;
  -- The data stage never takes a fill-buffer line that the mover has read.
  TAKE_INTERLOCK      : true;
  -- A flip invalidates a way of the recycled number even while its fill is
  -- outstanding.
  FLIP_CLEARS_PENDING : true;

type
  way_t        : scalarset(NUM_WAYS);
  mshr_t       : scalarset(NUM_MSHRS);
  tile_t       : scalarset(NUM_TILES);
  qidx_t       : 0..QUEUE_DEPTH-1;
  qcount_t     : 0..QUEUE_DEPTH;
  bufnum_t     : 0..NUM_BUFNUMS-1;
  image_t      : 0..NUM_IMAGES-1;
  beat_count_t : 0..FILL_BEATS;

  -- Contents of a line. The poisoned bit is the ghost of the fill response and
  -- travels with the data, so a read can check the poison bit against it.
  line_data_t : record
    image : image_t;
    tile  : tile_t;
    poisoned : boolean;
  end;

  tag_t : record
    valid   : boolean;
    tile    : tile_t;
    bufnum  : bufnum_t;
    filled  : boolean;
    pending : boolean;
    mshr    : mshr_t;
    poison  : boolean;
    refs    : qcount_t;
  end;

  mshr_state_t : enum { MSHR_FREE, MSHR_ADDR, MSHR_FILL, MSHR_DONE, MSHR_MOVE };

  mshr_entry_t : record
    state : mshr_state_t;
    way   : way_t;
    tile  : tile_t;
    image : image_t;
    beats : beat_count_t;
    poisoned : boolean;
    data  : line_data_t;
  end;

  burst_t : record
    busy  : boolean;
    beat  : beat_count_t;
    image : image_t;
    tile  : tile_t;
  end;

  mover_t : record
    busy  : boolean;
    mshr  : mshr_t;
    way   : way_t;
    data  : line_data_t;
  end;

  queue_entry_t : record
    way    : way_t;
    bufnum : bufnum_t;
    image  : image_t;
    tile   : tile_t;
  end;

var
  tags        : array [way_t] of tag_t;
  bank        : array [way_t] of line_data_t;
  mshrs       : array [mshr_t] of mshr_entry_t;
  axi         : array [mshr_t] of burst_t;
  mover       : mover_t;
  queue       : array [qidx_t] of queue_entry_t;
  queue_head  : qidx_t;
  queue_count : qcount_t;
  bufnum_uses : array [bufnum_t] of qcount_t;
  bufnum_map  : array [bufnum_t] of image_t;
  current     : bufnum_t;
  next_image  : image_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function legal_victim(w : way_t) : boolean;
begin
  if tags[w].refs != 0 then
    return false;
  end;
  if !tags[w].pending then
    return true;
  end;
  if VICTIM_AFTER_MOVE then
    return false;
  end;
  return mshrs[tags[w].mshr].state = MSHR_DONE;
end;

function hit_way(t : tile_t; w : way_t) : boolean;
begin
  return tags[w].valid & tags[w].tile = t & tags[w].bufnum = current;
end;

function queue_slot(offset : qcount_t) : qidx_t;
begin
  return (queue_head + offset) % QUEUE_DEPTH;
end;

procedure push_entry(w : way_t; t : tile_t);
var slot : qidx_t;
begin
  slot                := queue_slot(queue_count);
  queue[slot].way     := w;
  queue[slot].bufnum  := current;
  queue[slot].image   := bufnum_map[current];
  queue[slot].tile    := t;
  queue_count         := queue_count + 1;
  tags[w].refs        := tags[w].refs + 1;
  bufnum_uses[current] := bufnum_uses[current] + 1;
end;

procedure pop_entry();
begin
  tags[queue[queue_head].way].refs := tags[queue[queue_head].way].refs - 1;
  bufnum_uses[queue[queue_head].bufnum] := bufnum_uses[queue[queue_head].bufnum] - 1;
  undefine queue[queue_head];
  queue_head  := queue_slot(1);
  queue_count := queue_count - 1;
end;

procedure free_mshr(m : mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].state := MSHR_FREE;
end;

procedure check_read(data : line_data_t; poison : boolean);
var e : queue_entry_t;
begin
  e := queue[queue_head];
  if data.image != e.image | data.tile != e.tile then
    error "data stage read a tile other than the one it asked for";
  end;
  if poison != data.poisoned then
    error "poison bit does not match the fill response";
  end;
end;

-- Allocation of way w and MSHR m for tile t.
procedure allocate(w : way_t; m : mshr_t; t : tile_t);
begin
  if mshrs[m].state != MSHR_FREE then
    error "allocation of a busy MSHR";
  end;
  tags[w].valid   := true;
  tags[w].tile    := t;
  tags[w].bufnum  := current;
  tags[w].filled  := false;
  tags[w].pending := true;
  tags[w].mshr    := m;
  tags[w].poison  := false;
  undefine bank[w];
  mshrs[m].state  := MSHR_ADDR;
  mshrs[m].way    := w;
  mshrs[m].tile   := t;
  mshrs[m].image  := bufnum_map[current];
  mshrs[m].beats  := 0;
  mshrs[m].poisoned  := false;
end;

-- -----------------------------------------------------------------------------
-- Tag stage
-- -----------------------------------------------------------------------------
ruleset t : tile_t do
  rule "demand hit"
    queue_count < QUEUE_DEPTH & exists w : way_t do hit_way(t, w) endexists
  ==>
  begin
    for w : way_t do
      if hit_way(t, w) then
        push_entry(w, t);
      end;
    end;
  end;
end;

ruleset t : tile_t; w : way_t; m : mshr_t do
  rule "demand miss"
    queue_count < QUEUE_DEPTH
    & !(exists v : way_t do hit_way(t, v) endexists)
    & legal_victim(w)
    & mshrs[m].state = MSHR_FREE
  ==>
  begin
    allocate(w, m, t);
    push_entry(w, t);
  end;

  -- One MSHR stays in reserve for demand.
  rule "prefetch miss"
    !(exists v : way_t do hit_way(t, v) endexists)
    & legal_victim(w)
    & (forall n : mshr_t do mshrs[n].state = MSHR_FREE endforall)
  ==>
  begin
    allocate(w, m, t);
  end;
end;

-- A flip takes a buffer number that no queued entry uses any more.
ruleset n : bufnum_t do
  rule "flip"
    n != current & bufnum_uses[n] = 0
  ==>
  begin
    for w : way_t do
      if tags[w].valid & tags[w].bufnum = n
         & (FLIP_CLEARS_PENDING | !tags[w].pending) then
        tags[w].valid := false;
        undefine tags[w].tile;
        undefine tags[w].bufnum;
      end;
    end;
    bufnum_map[n] := next_image;
    next_image    := (next_image + 1) % NUM_IMAGES;
    current       := n;
  end;
end;

-- -----------------------------------------------------------------------------
-- AXI read master and memory
-- -----------------------------------------------------------------------------
ruleset m : mshr_t do
  rule "address accepted"
    mshrs[m].state = MSHR_ADDR
  ==>
  begin
    if axi[m].busy then
      error "second burst on one ID";
    end;
    axi[m].busy    := true;
    axi[m].beat    := 0;
    axi[m].image   := mshrs[m].image;
    axi[m].tile    := mshrs[m].tile;
    mshrs[m].state := MSHR_FILL;
  end;
end;

-- Beats of one ID arrive in order, and beats of different IDs in any order.
ruleset m : mshr_t; response_error : boolean do
  rule "read beat"
    axi[m].busy
  ==>
  var beat : line_data_t;
  begin
    beat.image := axi[m].image;
    beat.tile  := axi[m].tile;
    beat.poisoned := response_error;
    if axi[m].beat = FILL_BEATS - 1 then
      undefine axi[m];
      axi[m].busy := false;
    else
      axi[m].beat := axi[m].beat + 1;
    end;

    -- fill buffer slot
    if mshrs[m].state != MSHR_FILL then
      error "beat for an MSHR that expects none";
    end;
    if mshrs[m].beats = 0 then
      mshrs[m].data := beat;
    elsif mshrs[m].data.image != beat.image | mshrs[m].data.tile != beat.tile then
      error "beats of one fill from two tiles";
    end;
    mshrs[m].poisoned      := mshrs[m].poisoned | response_error;
    mshrs[m].data.poisoned := mshrs[m].poisoned;
    mshrs[m].beats      := mshrs[m].beats + 1;
    if mshrs[m].beats = FILL_BEATS then
      mshrs[m].state := MSHR_DONE;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Fill move, two steps because the fill buffer read is synchronous
-- -----------------------------------------------------------------------------
ruleset m : mshr_t do
  rule "move read"
    !mover.busy & mshrs[m].state = MSHR_DONE
  ==>
  begin
    mover.busy     := true;
    mover.mshr     := m;
    mover.way      := mshrs[m].way;
    mover.data     := mshrs[m].data;
    mshrs[m].state := MSHR_MOVE;
  end;
end;

rule "move write"
  mover.busy
==>
begin
  if mshrs[mover.mshr].state != MSHR_MOVE then
    error "move write for an MSHR that is not moving";
  end;
  if !tags[mover.way].pending | tags[mover.way].mshr != mover.mshr then
    error "move write into a way that waits for another fill";
  end;
  bank[mover.way]           := mover.data;
  tags[mover.way].filled    := true;
  tags[mover.way].pending   := false;
  tags[mover.way].poison    := mover.data.poisoned;
  undefine tags[mover.way].mshr;
  free_mshr(mover.mshr);
  undefine mover;
  mover.busy := false;
end;

-- -----------------------------------------------------------------------------
-- Data stage
-- -----------------------------------------------------------------------------
rule "head from bank"
  queue_count > 0 & tags[queue[queue_head].way].filled
==>
begin
  check_read(bank[queue[queue_head].way], tags[queue[queue_head].way].poison);
  pop_entry();
end;

-- The head takes a complete fill from the fill buffer and writes it into its
-- bank in the same cycle, which frees the MSHR.
rule "head from fill buffer"
  queue_count > 0
  & tags[queue[queue_head].way].pending
  & (mshrs[tags[queue[queue_head].way].mshr].state = MSHR_DONE
     | (!TAKE_INTERLOCK
        & mshrs[tags[queue[queue_head].way].mshr].state = MSHR_MOVE))
==>
var w : way_t;
var m : mshr_t;
begin
  w := queue[queue_head].way;
  m := tags[w].mshr;
  check_read(mshrs[m].data, mshrs[m].poisoned);
  bank[w]         := mshrs[m].data;
  tags[w].filled  := true;
  tags[w].pending := false;
  tags[w].poison  := mshrs[m].poisoned;
  undefine tags[w].mshr;
  free_mshr(m);
  pop_entry();
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------
startstate
begin
  for w : way_t do
    undefine tags[w];
    tags[w].valid   := false;
    tags[w].filled  := false;
    tags[w].pending := false;
    tags[w].refs    := 0;
    undefine bank[w];
  end;
  for m : mshr_t do
    free_mshr(m);
    undefine axi[m];
    axi[m].busy := false;
  end;
  undefine mover;
  mover.busy := false;
  undefine queue;
  queue_head  := 0;
  queue_count := 0;
  for n : bufnum_t do
    bufnum_uses[n] := 0;
    bufnum_map[n]  := n;
  end;
  current    := 0;
  next_image := NUM_BUFNUMS % NUM_IMAGES;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "one MSHR per pending way"
  forall w : way_t do
    tags[w].pending ->
      (mshrs[tags[w].mshr].state != MSHR_FREE & mshrs[tags[w].mshr].way = w)
  endforall;

invariant "every busy MSHR is named by its way"
  forall m : mshr_t do
    mshrs[m].state != MSHR_FREE ->
      (tags[mshrs[m].way].pending & tags[mshrs[m].way].mshr = m)
  endforall;

invariant "burst outstanding exactly while filling"
  forall m : mshr_t do
    axi[m].busy = (mshrs[m].state = MSHR_FILL)
  endforall;

invariant "beats counted once"
  forall m : mshr_t do
    (mshrs[m].state = MSHR_FILL -> axi[m].beat = mshrs[m].beats)
    & ((mshrs[m].state = MSHR_DONE | mshrs[m].state = MSHR_MOVE)
       -> mshrs[m].beats = FILL_BEATS)
  endforall;

invariant "queued way is allocated to its tile"
  forall i : qidx_t do
    i < queue_count ->
      (tags[queue[queue_slot(i)].way].tile = queue[queue_slot(i)].tile
       & (tags[queue[queue_slot(i)].way].pending
          | tags[queue[queue_slot(i)].way].filled))
  endforall;

liveness "queue and MSHRs drain"
  queue_count = 0 & !mover.busy
  & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall;
