-- =============================================================================
-- vgm_cache_pipe.m : texel cache tag, queue and data stage by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and design choices
-- -----------------------------------------------------------------------------
const
  NUM_WAYS    : 2;
  NUM_MSHRS   : 2;
  NUM_TILES   : 3;
  QUEUE_DEPTH : 3;
  SEQ_MOD     : 4;
  NUM_BUFNUMS : 2;
  FILL_BEATS  : 2;

  -- The tag stage sees a free queue slot only from the registered count, so a
  -- pop in the same cycle does not make room.
  PUSH_USES_POP : false;
  -- A fill move into a bank waits while the data stage reads the same macro
  -- row. With false, any data-stage read of the bank blocks the move.
  ROW_IS_WAY    : true;
  -- A flip invalidates a way of the recycled number even while its fill is
  -- outstanding.
  FLIP_CLEARS_PENDING : true;

type
  way_t        : 0..NUM_WAYS-1;
  mshr_t       : 0..NUM_MSHRS-1;
  tile_t       : scalarset(NUM_TILES);
  qidx_t       : 0..QUEUE_DEPTH-1;
  qcount_t     : 0..QUEUE_DEPTH;
  seq_t        : 0..SEQ_MOD-1;
  bufnum_t     : 0..NUM_BUFNUMS-1;
  beat_count_t : 0..FILL_BEATS;

  -- R beat input of one cycle, NUM_MSHRS for none
  beat_input_t : 0..NUM_MSHRS;

  -- Contents of a line. Stale is a ghost bit, set when a flip gives the
  -- buffer number of the data to a new buffer.
  line_data_t : record
    tile     : tile_t;
    bufnum   : bufnum_t;
    stale    : boolean;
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
    lastref : seq_t;
  end;

  mshr_state_t : enum { MSHR_FREE, MSHR_ADDR, MSHR_FILL, MSHR_DONE };

  mshr_entry_t : record
    state    : mshr_state_t;
    way      : way_t;
    tile     : tile_t;
    bufnum   : bufnum_t;
    stale    : boolean;
    beats    : beat_count_t;
    poisoned : boolean;
    data     : line_data_t;
  end;

  queue_entry_t : record
    seq    : seq_t;
    way    : way_t;
    bufnum : bufnum_t;
    tile   : tile_t;
  end;

var
  tags         : array [way_t] of tag_t;
  bank         : array [way_t] of line_data_t;
  mshrs        : array [mshr_t] of mshr_entry_t;
  burst_beat   : array [mshr_t] of beat_count_t;
  queue        : array [qidx_t] of queue_entry_t;
  queue_count  : qcount_t;
  head_seq     : seq_t;
  current      : bufnum_t;
  bufnum_last  : array [bufnum_t] of seq_t;
  request      : record
    valid : boolean;
    tile  : tile_t;
  end;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function seq_live(s : seq_t) : boolean;
begin
  return (s + SEQ_MOD - head_seq) % SEQ_MOD < queue_count;
end;

function legal_victim(w : way_t) : boolean;
begin
  return !tags[w].pending & !seq_live(tags[w].lastref);
end;

function hit_way(t : tile_t; w : way_t) : boolean;
begin
  return tags[w].valid & tags[w].tile = t & tags[w].bufnum = current;
end;

function is_hit(t : tile_t) : boolean;
begin
  return exists w : way_t do hit_way(t, w) endexists;
end;

function any_victim() : boolean;
begin
  return exists w : way_t do legal_victim(w) endexists;
end;

function any_free_mshr() : boolean;
begin
  return exists m : mshr_t do mshrs[m].state = MSHR_FREE endexists;
end;

-- The victim input ranges over the legal ways of a miss and is 0 otherwise.
function victim_choice(w : way_t) : boolean;
begin
  if request.valid & !is_hit(request.tile) & any_victim() then
    return legal_victim(w);
  end;
  return w = 0;
end;

function head_ready() : boolean;
var w : way_t;
begin
  if queue_count = 0 then
    return false;
  end;
  w := queue[0].way;
  return tags[w].filled
         | (tags[w].pending & mshrs[tags[w].mshr].state = MSHR_DONE);
end;

procedure free_mshr(m : mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].state := MSHR_FREE;
end;

procedure check_read(e : queue_entry_t; data : line_data_t; poison : boolean);
begin
  if data.tile != e.tile | data.bufnum != e.bufnum | data.stale then
    error "data stage read a tile other than the one it asked for";
  end;
  if poison != data.poisoned then
    error "poison bit does not match the fill response";
  end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- Inputs: an R beat with its response, filter ready, a flip, the victim way
-- among the legal ones (any replacement policy) and a new request. An input
-- that cannot change the cycle is fixed, so no transition is taken twice.
function flip_possible() : boolean;
begin
  return exists n : bufnum_t do
    n != current
    & (bufnum_last[n] + SEQ_MOD - head_seq) % SEQ_MOD >= queue_count
  endexists;
end;

function inputs_legal(beat_mshr : beat_input_t; response_error : boolean;
                      filter_ready : boolean; flip : boolean;
                      victim : way_t) : boolean;
begin
  return (beat_mshr = NUM_MSHRS | mshrs[beat_mshr].state = MSHR_FILL)
         & (beat_mshr != NUM_MSHRS | !response_error)
         & (!filter_ready | head_ready())
         & (!flip | flip_possible())
         & victim_choice(victim);
end;

-- The request register is free at the end of the cycle.
function request_taken(filter_ready : boolean) : boolean;
begin
  if !request.valid then
    return true;
  end;
  if queue_count = QUEUE_DEPTH & !(PUSH_USES_POP & filter_ready & head_ready()) then
    return false;
  end;
  return is_hit(request.tile) | (any_victim() & any_free_mshr());
end;

procedure clock(beat_mshr : beat_input_t; response_error : boolean;
                filter_ready : boolean; flip : boolean; victim : way_t);
var head        : queue_entry_t;
var read_way    : way_t;
var bank_read   : boolean;
var taken       : boolean;
var taken_mshr  : mshr_t;
var popped      : boolean;
var moved       : boolean;
var move_mshr   : mshr_t;
var pushed      : boolean;
var push_way    : way_t;
var alloc       : boolean;
var alloc_mshr  : mshr_t;
var issued      : boolean;
var slot        : qidx_t;
var tail_seq    : seq_t;
var start_count : qcount_t;
var start_head  : seq_t;
var free_number : boolean;
var flip_number : bufnum_t;
begin
  undefine head;
  undefine read_way;
  undefine taken_mshr;
  undefine move_mshr;
  undefine push_way;
  undefine alloc_mshr;
  bank_read   := false;
  taken       := false;
  popped      := false;
  moved       := false;
  pushed      := false;
  alloc       := false;
  issued      := false;
  tail_seq    := (head_seq + queue_count) % SEQ_MOD;
  start_count := queue_count;
  start_head  := head_seq;
  free_number := false;
  undefine flip_number;

  -- data stage
  if filter_ready & head_ready() then
    head     := queue[0];
    if head.seq != head_seq then
      error "entry left the queue out of order";
    end;
    read_way := head.way;
    if tags[read_way].filled then
      bank_read := true;
      check_read(head, bank[read_way], tags[read_way].poison);
    else
      taken      := true;
      taken_mshr := tags[read_way].mshr;
      check_read(head, mshrs[taken_mshr].data, mshrs[taken_mshr].poisoned);
    end;
    popped := true;
  end;

  -- fill move, one per cycle, never into a row the data stage reads
  for m : mshr_t do
    if !moved & mshrs[m].state = MSHR_DONE
       & !(taken & taken_mshr = m)
       & !(bank_read & (!ROW_IS_WAY | mshrs[m].way = read_way)) then
      moved     := true;
      move_mshr := m;
    end;
  end;

  -- tag stage, on the state at the start of the cycle
  if request.valid then
    if queue_count = QUEUE_DEPTH & !(PUSH_USES_POP & popped) then
      -- queue full
    elsif is_hit(request.tile) then
      for w : way_t do
        if hit_way(request.tile, w) then
          push_way := w;
        end;
      end;
      pushed := true;
    elsif !any_victim() | !any_free_mshr() then
      -- no legal victim or no MSHR
    else
      for m : mshr_t do
        if !alloc & mshrs[m].state = MSHR_FREE then
          alloc      := true;
          alloc_mshr := m;
        end;
      end;
      push_way := victim;
      pushed   := true;
    end;
  end;

  -- address issue, one per cycle
  for m : mshr_t do
    if !issued & mshrs[m].state = MSHR_ADDR then
      issued         := true;
      mshrs[m].state := MSHR_FILL;
      burst_beat[m]  := 0;
    end;
  end;

  -- read beat into the fill buffer
  if beat_mshr != NUM_MSHRS then
    if mshrs[beat_mshr].state != MSHR_FILL then
      error "beat for an MSHR that expects none";
    end;
    if mshrs[beat_mshr].beats = 0 then
      mshrs[beat_mshr].data.tile   := mshrs[beat_mshr].tile;
      mshrs[beat_mshr].data.bufnum := mshrs[beat_mshr].bufnum;
    end;
    mshrs[beat_mshr].poisoned      := mshrs[beat_mshr].poisoned | response_error;
    mshrs[beat_mshr].data.poisoned := mshrs[beat_mshr].poisoned;
    mshrs[beat_mshr].data.stale    := mshrs[beat_mshr].stale;
    mshrs[beat_mshr].beats         := mshrs[beat_mshr].beats + 1;
    burst_beat[beat_mshr]          := burst_beat[beat_mshr] + 1;
    if mshrs[beat_mshr].beats = FILL_BEATS then
      mshrs[beat_mshr].state := MSHR_DONE;
      undefine burst_beat[beat_mshr];
    end;
  end;

  -- data-stage take writes the line into its bank
  if taken then
    bank[read_way]           := mshrs[taken_mshr].data;
    tags[read_way].filled    := true;
    tags[read_way].pending   := false;
    tags[read_way].poison    := mshrs[taken_mshr].poisoned;
    undefine tags[read_way].mshr;
    free_mshr(taken_mshr);
  end;

  -- fill move
  if moved then
    if !tags[mshrs[move_mshr].way].pending
       | tags[mshrs[move_mshr].way].mshr != move_mshr then
      error "move into a way that waits for another fill";
    end;
    bank[mshrs[move_mshr].way]         := mshrs[move_mshr].data;
    tags[mshrs[move_mshr].way].filled  := true;
    tags[mshrs[move_mshr].way].pending := false;
    tags[mshrs[move_mshr].way].poison  := mshrs[move_mshr].poisoned;
    undefine tags[mshrs[move_mshr].way].mshr;
    free_mshr(move_mshr);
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
    head_seq    := (head_seq + 1) % SEQ_MOD;
  end;

  -- tag write and queue push
  if pushed then
    if alloc then
      if mshrs[alloc_mshr].state != MSHR_FREE then
        error "allocation of a busy MSHR";
      end;
      tags[push_way].valid   := true;
      tags[push_way].tile    := request.tile;
      tags[push_way].bufnum  := current;
      tags[push_way].filled  := false;
      tags[push_way].pending := true;
      tags[push_way].mshr    := alloc_mshr;
      tags[push_way].poison  := false;
      undefine bank[push_way];
      mshrs[alloc_mshr].state    := MSHR_ADDR;
      mshrs[alloc_mshr].way      := push_way;
      mshrs[alloc_mshr].tile     := request.tile;
      mshrs[alloc_mshr].bufnum   := current;
      mshrs[alloc_mshr].stale    := false;
      mshrs[alloc_mshr].beats    := 0;
      mshrs[alloc_mshr].poisoned := false;
    end;
    tags[push_way].lastref := tail_seq;
    slot                   := queue_count;
    queue[slot].seq        := tail_seq;
    queue[slot].way        := push_way;
    queue[slot].bufnum     := current;
    queue[slot].tile       := request.tile;
    bufnum_last[current]   := tail_seq;
    queue_count            := queue_count + 1;
    undefine request;
    request.valid := false;
  end;

  -- flip, to a number whose last entry had left the queue at the start of
  -- the cycle
  if flip then
    for n : bufnum_t do
      if !free_number & n != current
         & (bufnum_last[n] + SEQ_MOD - start_head) % SEQ_MOD >= start_count then
        free_number := true;
        flip_number := n;
      end;
    end;
    if free_number then
      for w : way_t do
        if tags[w].valid & tags[w].bufnum = flip_number
         & (FLIP_CLEARS_PENDING | !tags[w].pending) then
          tags[w].valid := false;
          undefine tags[w].tile;
          undefine tags[w].bufnum;
          if !tags[w].pending then
            undefine bank[w];
            tags[w].filled := false;
          end;
        end;
      end;
      for m : mshr_t do
        if mshrs[m].state != MSHR_FREE & mshrs[m].bufnum = flip_number then
          mshrs[m].stale := true;
          if mshrs[m].beats > 0 then
            mshrs[m].data.stale := true;
          end;
        end;
      end;
      current := flip_number;
    end;
  end;
end;

ruleset beat_mshr : beat_input_t; response_error : boolean;
        filter_ready : boolean; flip : boolean; victim : way_t do
  rule "cycle"
    inputs_legal(beat_mshr, response_error, filter_ready, flip, victim)
  ==>
  begin
    clock(beat_mshr, response_error, filter_ready, flip, victim);
  end;

  ruleset new_tile : tile_t do
    rule "cycle with request"
      inputs_legal(beat_mshr, response_error, filter_ready, flip, victim)
      & request_taken(filter_ready)
    ==>
    begin
      clock(beat_mshr, response_error, filter_ready, flip, victim);
      if request.valid then
        error "request register still full";
      end;
      request.valid := true;
      request.tile  := new_tile;
    end;
  end;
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
    tags[w].lastref := 0;
    undefine bank[w];
  end;
  for m : mshr_t do
    free_mshr(m);
    undefine burst_beat[m];
  end;
  undefine queue;
  queue_count := 0;
  head_seq    := 0;
  current     := 0;
  for n : bufnum_t do
    bufnum_last[n] := 0;
  end;
  undefine request;
  request.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "queued way holds its tile"
  forall i : qidx_t do
    i < queue_count ->
      (tags[queue[i].way].tile = queue[i].tile
       & tags[queue[i].way].bufnum = queue[i].bufnum
       & (tags[queue[i].way].pending
          | tags[queue[i].way].filled))
  endforall;

invariant "last reference covers every queued entry"
  forall i : qidx_t do
    i < queue_count -> seq_live(tags[queue[i].way].lastref)
  endforall;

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

invariant "beats counted once"
  forall m : mshr_t do
    (mshrs[m].state = MSHR_FILL -> burst_beat[m] = mshrs[m].beats)
    & (mshrs[m].state = MSHR_DONE -> mshrs[m].beats = FILL_BEATS)
  endforall;

invariant "an idle cache always takes a request"
  (request.valid & queue_count = 0
   & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall)
  -> (is_hit(request.tile) | any_victim());

liveness "pipeline drains"
  queue_count = 0 & !request.valid
  & forall m : mshr_t do mshrs[m].state = MSHR_FREE endforall;
