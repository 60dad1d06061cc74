..
   ============================================================================
   cache_protocol.rst : texel cache lookup, miss, fill and eviction protocol
   ============================================================================

##############################################
Vignemale-LSR Texel Cache Protocol
##############################################

1. Description
==============

The texel cache of each eye takes one request per pixel pair. A request
carries one window per color channel, an aligned 2x2-tile window that holds
that channel's two bilinear footprints. The cache holds 8,192 lines of one 4x4
tile each. Lines sit in four banks by the parity of their tile coordinates,
and each bank has 256 sets of 8 ways, so a window names at most one tile per
bank and a request at most three tiles per bank. Tags, fills and fill slots
are shared by the three channels, while texel data is stored per channel.

The cache is decoupled and works in request order. The tag stage has two
lookup ports. The pair port looks up and allocates one pair per cycle and
pushes an entry for each pair into the request queue. The probe port looks up
prefetch probes of up to four tiles, one per bank, through a tag-RAM copy of
its own. Fills go out under one of 128 read IDs into one of 320 fill slots and
return in any order. The data stage serves the queue in the same order, and a
fill reaches the channel arrays only when the data stage reaches the point in
the order at which its line was allocated. Every entry ahead of that point has
read the old tile, and every entry behind it that names the line expects the
new one. A victim therefore needs no reference count or fill-outstanding bit,
and all line state is kept in the tag rows. A probe takes no queue entry. Its
lines wait in a probe write queue, each marked with the queue position of the
next pair, and become due lines once the data stage has served every pair
ahead of the mark.

The sizes are listed in the following table.

==============================  =================================================
Item                            Size
==============================  =================================================
Banks, sets per bank, ways      4, 256, 8
Channel array                   2,048 lines of 161 bits per channel and bank
Read IDs                        128
Fill slots                      320
Probe reserve                   2 read IDs and 2 fill slots
Flip-probe limit                32 read IDs and 64 fill slots
Request queue                   512 entries
Probe write queue               128 lines
Due-line table                  64 lines
Write queue                     2 lines per bank
Flip-probe pin limit            4 lines of the armed number per set
Output buffer                   2 windows
==============================  =================================================

The request-order protocol was model-checked in Murphi at the smallest size
at which requests collide, before its RTL was written. The two models in
``dv/murphi`` check that every data-stage read returns the tile that its
lookup expected, that every read ID and fill slot has exactly one owner, that
a tile is held by one way, that probe lines and pairs are written and served
in request order and that the cache always drains. The rules of section 3.2
were fixed while writing them, those of the two lookup ports and the due
lines included.

2. Request Processing
=====================

2.1 Channel Windows
-------------------

Pairs enter through an input buffer of two pairs, which accepts nothing in
the first cycle out of reset, and are loaded into the pair register of the
window stage. The window stage clamps each footprint to the buffer and marks
its texels that lie outside in border mode. A footprint takes part in the
lookup when its channel is valid and it is not entirely outside in border
mode. For channel c the footprints of pixel 0 and pixel 1 form the channel's
window as follows.

* When both take part, the window origin is the lowest tile column and the
  lowest tile row of the two. If both footprints fit the 2x2 tiles from that
  origin, the first request serves both. Otherwise the first request serves
  pixel 0 from its own lowest tile and a second request serves pixel 1 from its
  own lowest tile.
* When one takes part, the first request serves it from its own lowest tile.

A pair makes two requests when any channel needs two, and one otherwise.
Channels that need one request have no tiles in the second. The second
request carries ``last``. A footprint that is entirely outside in border mode
makes no lookup and is marked as served, with its outside flags, in the last
request. A channel's selection offsets are counted from its own window origin,
and footprint f = 3 × pixel + channel reads window[channel].

2.2 Tag Lookup
--------------

A tile (tx, ty) of the buffer is placed by the functions of the cache package
listed in the following table.

=============  =========================================================================  =====
Function       Value                                                                      Width
=============  =========================================================================  =====
tile_bank      {ty[0], tx[0]}                                                             2
set_index      {ty[4:1] ^ {tx[8] ^ tx[9], tx[7:5]}, tx[4:1] ^ {ty[8] ^ ty[9], ty[7:5]}}   8
line_tag       {ty[9:5], tx[9:5]}                                                         10
data_addr      {set, way}                                                                 11
=============  =========================================================================  =====

The tiles of a 2x2 window therefore always fall in four banks, and a walk down
one tile column spreads over all sets. Each bank's tag RAM holds one set per
row, with the fields listed in the following table.

===========  ====================  ========================================================
Field        Bits                  Meaning
===========  ====================  ========================================================
valid        1 per way             The way holds a tile
num          2 per way             Buffer number of the tile
ltag         10 per way            Line tag of the tile
pointer      3 per set             Round-robin victim pointer
===========  ====================  ========================================================

A row holds 107 bits. Each bank keeps its RAM in four 1R1W read copies. Pair
lookup position k = 4 × channel + bank reads copy ``channel`` of its bank, and
the probe port reads the fourth copy. The copies are written together, by
allocations of either port and by the scrub, so a hit writes nothing. A lookup
hits a way that is valid and carries both the request's buffer number and the
tile's line tag.

Each port holds one request, the pair port a pair and the probe port a probe.
A port reads its rows in the cycle in which it takes a request and compares
them in the next. A request with no miss left leaves in that cycle, and the
next request is taken in the same cycle, so each port takes one request per
cycle. A request stays in its port while it has more misses in one bank than
it can allocate at once, or while it waits for a read ID, a fill slot, a queue
entry or, for a probe, a probe-write-queue entry. A request that stays reads
all its rows again in every cycle, so its misses are looked up, and its row
write is built, on the newest row. A hit found in one cycle is kept for the
rest of the stay. A RAM read does not return the row written in the previous
cycle, so each bank keeps its last write in a register, whichever port made
it, and a read of the same set by either port takes the row from there
(bypass). A tile allocated in one cycle is thus a hit in the next, in both
ports, and no tile is allocated twice.

A pair is taken into the pair port when the port is free, the reset scrub is
done, no scrub is running under its buffer number, no bank's scrub is starved
(section 2.5) and the request queue has room for its entry, counting the pair
already in the port. A pair therefore never waits in the pair port for a
queue entry, and it stays only for misses in one bank or for read IDs and
fill slots.

2.3 Allocation
--------------

Equal tiles of one request in one bank are merged onto the lowest channel, so
they allocate once and the higher channels take that channel's way. The other
misses of a bank are allocated one per cycle, lowest channel first, and every
bank allocates in the same cycle. A request with more than one miss in a bank
stays one more cycle per extra miss, and its earlier allocations hit through
the bypass in the later cycles.

The victim of a miss is chosen in three steps.

1. Every way that a tile of the same request hits in the same set is
   excluded. These include the ways that the request allocated in earlier
   cycles.
2. Pinned ways (section 2.4) are excluded as well, unless no other way is
   left.
3. The first remaining way at or after the set's pointer is taken, and the
   pointer moves to the way after it.

Invalid ways are not preferred. A request uses at most three ways of a set,
so a victim always exists and a pin never stalls the stage. The row write sets
valid, the request's number and the line tag on the victim, together with the
new pointer. A way may be reallocated while its earlier line is still being
fetched or waits for the data stage, because the data stage writes both lines
in request order. The tile it held may then be fetched again.

Each bank makes at most one allocation per cycle over both ports, and the
pair port goes first, so a probe allocates in a bank only in a cycle in which
the pair port does not. The allocations of one cycle take read IDs and fill
slots in bank order, those of the pair port ahead of those of the probe port
(section 2.6). A pair allocates in a bank only when the misses of the lower
banks in that cycle leave a free read ID and a free fill slot, so it may
allocate in some banks and wait for the rest. It leaves the pair port, and
pushes its queue entry, in the cycle that allocates its last miss in every
bank. A queue entry holds the fields listed in the following table.

==========  =================  ===================================================
Field       Per                Meaning
==========  =================  ===================================================
need        Channel and bank   The channel reads a tile of the bank
alloc       Channel and bank   This entry allocated the line, set only on the
                               lowest of merged channels
set, way    Channel and bank   Line address in the bank
slot        Channel and bank   Fill slot of the line, valid with alloc
meta        Entry              Pair tag, last, channel valid flags, border color,
                               selection offsets and fractions of every
                               footprint, window origin parity per channel
==========  =================  ===================================================

2.4 Prefetch Probes
-------------------

A probe holds up to four tiles, at most one per bank, with the flags listed
in the following table.

============  ==================================================================
Flag          Meaning
============  ==================================================================
next_buffer   The tiles belong to the armed flip buffer, otherwise to the buffer
              of the probe's frame
pin           Flip probe, to which the pin limit applies
============  ==================================================================

The buffer of the probe's frame is the one the window stage keeps for the
probe's frame tag (``prefetch_tag_probe_frame``, section 2.5). The probe port
takes a probe when it is free, the reset scrub is done, no bank's scrub is
starved and the probe's number is neither being scrubbed nor claimed in that
cycle. It reads its own tag-RAM copy, so pairs never lose a cycle to probes
and a hit stream runs at one pair per clock whatever the prefetch does. A
probe for a buffer without a number is taken and dropped. That is a probe
with next_buffer while no flip is armed or the armed buffer has no number
yet, or a probe of a frame whose buffer has no number yet.

A probe's hits change nothing. A missing tile of a flip probe in a set that
already holds four pinned lines is dropped. Every other miss allocates a line
with the victim rule of section 2.3, in a cycle in which the pair port makes
no allocation in that bank. While a pair stays in the pair port, the probe
port also skips every way that the pair hits or has chosen (rule P-4). A pair
uses at most three ways of a set and a probe one, so a victim remains. A probe
allocation needs more than two free read IDs, more than two free fill slots
and room in the probe write queue. A flip probe also needs the eye's flip
probes to hold fewer than 32 read IDs and fewer than 64 fill slots. A probe
that lacks any of them waits in the probe port, reads its rows again in every
cycle and drops nothing.

Each probe line is pushed into the probe write queue with its bank, set, way
and fill slot and a mark, the queue position that the next pair will take. A
probe line allocated in the cycle in which a pair is pushed is marked behind
that pair, because that pair was looked up against the old row and must read
the line that the probe replaces (rule P-15). Marks never decrease. The probe
write queue holds 128 lines in four bank lanes with one shared order, and
takes up to four lines per cycle. Because probes take no queue entry, a full
request queue does not stop prefetch.

Lines of the armed buffer number are pinned while the armed buffer has a
number, and until the prefetch engine's unpin pulse (``prefetch_tag_unpin``)
after the flip band's first line has passed the data stage. A line is pinned
when it is valid and carries the armed number, whichever flip probe, lookahead
probe or pair allocated it, and every such line counts toward the limit of
four.

The prefetch engine packs the tiles of each trace segment's ranges into
probes of up to four tiles, one per bank. When lookahead and flip probes both
wait, the probe port takes them in turn, and the trace alternates in the same
way between the lookahead line and the flip band's first line. Flip probes
stop once the flip band has issued or the flip is withdrawn.

2.5 Buffer Numbers and Scrub
----------------------------

Tags carry a 2-bit buffer number. A buffer is named by its base and pitch, and
the window stage keeps a table of the four numbers. A pair takes the number of
its buffer, or claims a free number for a new buffer. Claims have the priority
pair, rollover, flip.

The stage also keeps one buffer number for each of the two frames in flight,
selected by bit 0 of the frame tag. A lookahead probe takes the number kept
for its own frame tag, so the first lines of the next frame, probed in the
blanking while the last band of the current frame still reads the cache, are
looked up under the next frame's buffer. A frame's number is set as follows.

* At a rollover (``timing_rollover``, which a raster start also raises) the
  stage takes the buffer of the next frame's band 0 (``timing_frame_src``,
  base and pitch) with its frame tag (``timing_frame_tag``). The frame has no
  number until the stage takes the number of that buffer, if the buffer has a
  live entry, or claims a free one, in the first cycle in which no pair is
  loaded.
* A pair sets its own frame's number to the number it takes, which also
  settles a rollover whose buffer has no number yet. It clears the number
  kept for the frame before its own.

A probe whose frame has no number is taken and dropped. A probe of a frame
tag for which neither a rollover nor a pair has been seen takes the number of
the last pair loaded, or after a raster start the start's buffer until a pair
arrives. A commit that changes SRC_PITCH at a rollover therefore gives the
next frame a new number, and its lookahead probes fetch tiles at the new
pitch while pairs of the old frame still use the old number.

A rollover claim never takes the number of the current frame or of the last
pair loaded, and a pair never takes the number kept for the frame after its
own. A raster start keeps none of the earlier numbers.

The job issue of a flip band (``timing_flip_taken``, with the band's frame tag
and band number) withdraws every valid entry except the one that the flip hits
or claims in that cycle. The band becomes the boundary of each entry it
withdraws, and an entry withdrawn again keeps its first boundary. A pair is
older than a boundary if its frame tag is one behind the boundary's, or the
same with a lower band (line / 16). A withdrawn entry is never live. It is
taken only by an older pair, which prefers it to any other entry of its
buffer, and it is dropped as soon as a pair at or after the boundary waits at
the stage's input, or in the cycle after the rollover to the second frame after
the boundary's. It is kept from every claim, except that a pair with no other free
number claims it, because the pairs that would drop it may be waiting behind
that pair.

The stage keeps the latest withdrawal, which is the job issue of a flip band
together with the flip's buffer, or a raster start. A raster start keeps no
buffer, and its boundary is band 0 of the frame that the stop's rollover
prepared and that never ran. A pair older than the latest withdrawal that
claims a number for a buffer other than that flip's gets a withdrawn entry with
the latest withdrawal as its boundary, so that a later arming of its buffer
claims a number of its own. The latest withdrawal lapses as withdrawn entries
do. Pairs of the frame before a stop can still come after the raster start, two
frame tags behind it, and until the first rollover after the start they count
as older than every boundary.

Any other entry is live while its number is held by the last pair loaded, by a
frame in flight, by the armed flip's present buffer, or by an issued flip until
its band's first pair is loaded, and a pair loaded with it makes it live. The
armed number that reaches the tag stage a cycle late does not hold it. A pair
older than the latest withdrawal whose buffer is not that flip's holds
nothing, because its band may end without a later pair and the renderer may
then write its buffer. Such a pair also leaves the last-pair number, the frame numbers and a
waiting raster start as they are. A frame number that a rollover took holds
its entry only while the armed flip names the same entry, because a replaced
flip's buffer is read by no band. The current buffer's entry is held by its
own pairs. A number that
is only in use (below) does not hold its entry live. A raster start holds its
number from the cycle in which it takes it. A flip or rollover whose buffer has no live entry claims a
new number, and drops the buffer's entry if it is neither live nor withdrawn.
A withdrawn buffer that is armed again is therefore scrubbed and fetched anew,
and its withdrawn entry stays beside the new one for the older pairs. A
replaced flip's entry that no frame in flight and not the last pair loaded
names stops being live in the cycle after the replacement, so the buffer armed
again is scrubbed. Any other pair takes the entry of its buffer that is not
withdrawn, whether it is live or not. A raster start drops every entry,
because the buffer may have been written while the eye was stopped, and
numbers still in use stay unclaimable until the pairs and fills from before
the start are done with them. An entry claimed in the start cycle is
withdrawn, since only a pair from before the start or a flip that the start
ends can claim then.

A flip band whose job issues while a raster start or rollover waits for its
number is band 0 or a later band of that frame, so the waiting buffer becomes
the flip's.

While ``timing_flip_valid`` is high and ``timing_flip_src`` has no live
entry, the stage claims a number for it in the first cycle in which neither a
pair nor a rollover claims one. The flip never takes the number of the last
pair loaded, a number kept for a frame or the number that a waiting raster
start or rollover hits. The armed buffer's number, the
number of an issued flip and the number that the waiting pair hits are kept
from every other claim. The armed number reaches the tag stage one cycle
after the table holds it. A number is in use, and cannot be claimed, while
any of the following holds:

* a request with it is in the pair register or between the window stage and
  the request queue, the tag stage included;
* the request queue holds the last entry that used it;
* a fill slot allocated under it is held.

The last condition keeps the number's base and pitch fixed until its fills
have issued, because the fill address is formed from them at issue.

A number is dirty once a line has been allocated under it. Every claim of a
dirty number, for a pair, a rollover or a flip, starts a scrub pass, which
clears the valid bit of every way that carries the number in all 256 sets of
every bank and leaves the pointers. A claim during a pass adds its number and
restarts the pass at set 0. Each bank reads a set through a read copy that no
lookup uses in that cycle and writes the row back in the next cycle, unless an
allocation writes the bank then, in which case it reads the set again. A pass
takes at least 256 cycles. Every lookup under a number being scrubbed waits
(rule P-13), a pair before the tag stage and a probe at its port. When a
bank's pass has made no write for 15 cycles, no request or probe is taken
until that bank has written its next set, so a dense request stream cannot
stall a pass.

After reset the scrub writes every row of every bank empty, without reading
it, in 256 cycles, because RAM contents are never relied on. No pair or probe
is taken until it is done, while the input buffer may still accept pairs.

The architecture scrubs before a recycled number is given to an armed buffer
and recycles a number once the data stage has passed its last entry. In the
RTL a pair or a rollover can also claim a recycled number, so every claim
of a dirty number is scrubbed, and a number also stays in use while fill
slots allocated under it are held, for the fill address above.

2.6 Read IDs and Fill Slots
---------------------------

Free read IDs and free fill slots are kept in two rings. The r-th allocation
of a cycle, in bank order, takes the r-th free read ID and the r-th free fill
slot. Both are reserved at allocation, so every returning beat has its place
and R beats are always accepted. Fill requests are issued in allocation order
through a three-stage address pipeline. The address is base + ty × pitch + tx
in 64-byte lines of the number's buffer, and the AXI ID is {0, eye, read ID}.

Each beat is written into the fill slot of its read ID. The second beat of a
fill frees the read ID in its own cycle and marks the slot complete in the
next, with the OR of the error responses of both beats as the line's poison
bit. ``cache_regs_fill_error`` pulses once for each fill with an error
response. A slot is freed once its line has been written into all three
channel arrays, at most one slot per cycle with the banks taking turns. A
probe line and a pair's own line are handled alike.

The fill buffer holds 320 slots of 512 bits in 1R1W RAMs. The two beats of a
slot are held in different RAMs, so one beat is written and one whole line
read in every cycle. The fill-buffer read port is the one port through which
every line, a pair's own line or a due probe line, reaches the arrays.

2.7 Data Stage
--------------

Each channel array of a bank is a one-port RAM of 2,048 lines of 160 texel
bits and the line's poison bit, at address {set, way}. The data stage serves
the request queue in order and reads up to twelve arrays per cycle, one per
channel and bank. Its windows go through an output buffer of two windows to
the filter, and each window that leaves is reported to the prefetch engine.

The head entry is served in a cycle in which all of the following hold:

* the output buffer has room for its window;
* no due line names the bank, set and way of any line it reads (below);
* the due table has room, or no probe line has its mark at the head's
  position (below);
* at most one of its own fills is left to read, and that fill is complete and
  its bank's write queue has room for it.

The head's other own fills are read from the fill buffer one per cycle
beforehand, also while the filter holds the output, so an entry with k own
fills takes k cycles, and at least one. The fill read in the serving cycle
goes to the channels that name its line, which leave their arrays unread.
Every other channel reads its array.

Every line read from the fill buffer enters its bank's write queue in the
next cycle. A write queue holds two lines, and each channel writes its oldest
unwritten line into its array in every cycle in which the data stage does not
read that array. A line is read from the fill buffer only when its bank's
queue has room for it behind any line still on its way, so a queue never
overflows. A read of an address that the queue holds takes the youngest such
line, the line entering in that cycle included, and a line already written
into the array still forwards. A line leaves its queue, and its slot is freed,
once all three channels have written it.

A probe line becomes due once every pair ahead of its mark has been served.
It then leaves the probe write queue for the due table, in the cycle in which
the last of those pairs is served. The table holds 64 lines of bank, set, way
and fill slot in allocation order. A due line is written when its fill is
complete, its bank's write queue has room and the fill-buffer port is free.
The port is free in a cycle in which the head reads no own fill, because a
pair's own fills take the port first. Due lines of one bank, set and way are
written in the order of their allocation (rule P-16), and due lines of
different places in any order as their fills complete.

The head waits for a due line only if it names that line's bank, set and way
(rule P-2), and it reads no own fill of such a place until the due line is
written (rule P-3). Every other entry passes, so a late probe fill, or the
many probe lines of one mark, hold only the entries that read their lines.
When the table is full, a line whose mark is reached stays in the probe write
queue. The queue then stops at the next entry that names a due line or at
that mark, whichever comes first, and the head at the mark reads no own fill
until the line has entered the table (rule P-17). Every entry that can
observe a probe line thus still sees the order of the tag stage.

The poison bit of a line is written with the data into each channel array and
read with it. A footprint is poisoned when it is served, its channel is valid
and one of its texels that does not lie outside in border mode lies in a
poisoned tile. ``cache_regs_poisoned_pixels`` gives the number of pixels of a
pair (0 to 2) with a poisoned footprint in any of its windows, in the cycle
after the pair's last window leaves, and is zero otherwise.

The data stage has no notion of a raster line dropped after a missed
deadline. The entries of such a line are served like any other, make their
writes, read their arrays and send their windows, and the line buffer
discards them by line number. Later entries rely on their writes, and
skipping the reads would save no cycle, since an entry takes its serving
cycle either way.

2.8 Statistics
--------------

The statistics outputs of ``vgm_texel_cache`` are listed in the following
table. They are meant for the performance run, and each gives its count for
the present cycle except the probe statistics. ``cache_stats_probe_issued``
and the probe and probe_wait fields of ``cache_stats_flip`` are registered and
are asserted in the cycle after the probe handshake that they count, because
the probe port's ready arrives late in the cycle.

===============================  =====  ===================================================
Port                             Width  Meaning
===============================  =====  ===================================================
cache_stats_fill_issued          1      A fill address accepted by the AXI read master
cache_stats_probe_issued         1      A probe accepted by the tag stage, dropped ones
                                        included
cache_stats_probe_fill           1      A probe line allocated
cache_stats_rid_busy             8      Read IDs allocated and not yet freed by their last
                                        beat
cache_stats_slot_busy            9      Fill slots held
cache_stats_slot_wait            1      A miss in the tag stage waits for a fill slot
                                        while read IDs are free
cache_stats_pair_offered         1      A pair offered and the output not held by the
                                        filter, the clocks-per-pair cycle count
cache_stats_pair_accepted        1      A pair accepted
cache_stats_data_cycle           1      The data stage serves an entry or reads a due or
                                        own fill line from the fill buffer
===============================  =====  ===================================================

The flip prefetch has a statistics output of its own, ``cache_stats_flip``
(``flip_stats_t``), whose fields are listed in the following table. Each field
counts the events of one cycle.

===============  =====  =========================================================
Field            Width  Meaning
===============  =====  =========================================================
segment          1      A flip trace segment accepted
line_done        1      The last segment of a flip line accepted
run_start        1      Segment 0 of a flip line with restart accepted
probe            1      A flip probe accepted by the tag stage
probe_wait       1      A flip probe offered and not accepted
probe_fill       3      Lines allocated by a flip probe
limit_drop       4      Flip tiles dropped at the pin limit
===============  =====  =========================================================

3. Protocol Rules
=================

3.1 Line States
---------------

A line is one way of one set of a bank. The first three states below are tag
states, which decide what a lookup finds, and the others are the states of a
line allocated into the way on its path to the channel arrays. A way is in one
tag state, and may have several allocated lines in the later states at once,
because it can be reallocated before its earlier line is written. The states
are listed in the following table.

=================  ===========================================  ==========================================
State              Held in                                      Left by
=================  ===========================================  ==========================================
Invalid            valid clear in the tag row                   Allocation
Valid              valid, num and ltag in the tag row           Reallocation, scrub of its number
Pinned             Valid, with num equal to the armed number    Unpin pulse, or reallocation when no other
                                                                way is left
Fill outstanding   Read ID and fill slot held, address in the   Second beat
                   issue queue or burst in flight
Fill complete      Fill slot marked complete                    Read from the fill buffer at the line's
                                                                point in the request order
Due                Probe line whose mark the data stage has     Write once its fill is complete and the
                   reached, in the due table                    fill-buffer port is free, after every
                                                                older due line of its place
In write queue     Bank's write queue, fill slot held, reads    Last of the three channel writes, which
                   forward from it                              frees the slot
Written            Channel arrays                               Next line written into the way
=================  ===========================================  ==========================================

3.2 Rules Fixed by the Models
-----------------------------

The architecture leaves the rules below open or states them only in part. Each
was fixed to write the models, and each rule marked with a counterexample
fails when it is relaxed (section 8).

=====  ============================================================  ================
Rule   Decision                                                      Counterexample
=====  ============================================================  ================
P-1    The read ID is freed by the fill's last beat. The fill slot   CE-3
       is freed when the line has been written into all three
       channel arrays. A slot freed at the last beat can be
       reserved again while its line still waits for its point in
       the request order.
P-2    The head is served only when no due line names the bank,      CE-2
       set and way of a line it reads. Every other entry passes a
       due line.
P-3    The head reads an own fill of a place that a due line names   CE-7
       from the fill buffer only after that due line is written.
       The head may have reallocated the probe's way, and its own
       line written first would be overwritten by the probe line.
P-4    While a pair stays in the pair port, the probe port skips     CE-6
       every way that the pair hits or has chosen. A probe line in
       such a way is marked with the pair's position, so it is
       written before the pair is served and replaces a line that
       the pair reads (DR-31).
P-5    A request that stays looks up its open tiles, and builds its  CE-11
       row write, on the newest row in every cycle, with the bypass
       of both ports' writes. A hit found in an earlier cycle is
       kept for the rest of the stay. A probe that writes back the
       row it read on entry undoes a pair's allocation made since.
P-6    The victim skips every way that the same request hits or has  CE-5
       chosen.
P-7    The round-robin pointer moves to the way after the one        None
       taken, so a way skipped for one request is the first
       candidate of the next allocation.
P-8    Every line is written into the arrays through its bank's      CE-9
       write queue, in queue order, so two writes of one way (a way
       reallocated while its earlier line waits in the queue) land
       in request order.
P-9    A read takes the newest entry of its line from the write      CE-8
       queue.
P-10   A line is read from the fill buffer only when its bank's      None
       write queue has room for it, and a head pair that needs it
       waits with it.
P-11   A due line uses the fill-buffer port only in a cycle in       None
       which the head reads no own fill.
P-12   Pinned lines are the valid lines of the set that carry the    CE-4, CE-10
       armed number, from arming until the flip band's first line
       has passed the data stage. Lookahead and demand allocations
       under that number after the flip are pinned too, and the
       limit counts all of them. Pinned ways are skipped only where
       another way is left.
P-13   Every lookup under a number being scrubbed waits, demand and  CE-1
       probe.
P-14   A number is claimed only when no request between the window   None
       stage and the queue and no queued pair uses it, and no fill
       slot allocated under it is held. Lines of its old buffer
       cannot be overwritten by a later allocation, because they
       are written in request order ahead of it.
P-15   A probe line allocated in the cycle in which a pair is        CE-12
       pushed is marked behind that pair. That pair was looked up
       on the old row and reads the line that the probe replaces.
P-16   Due lines of one bank, set and way are written in the order   CE-13
       of their allocation.
P-17   A probe line enters the due table in the cycle in which the   CE-14
       last pair ahead of its mark is served, or later once the
       table has room. While a line at the head's position is still
       outside the table, the head is not served and reads no own
       fill, because it can be checked only against lines in the
       table.
P-18   Each bank makes one allocation per cycle, the pair port       None
       first. A probe allocates in a bank only in a cycle in which
       the pair port allocates in no set of it.
P-19   A probe that lacks a read ID, a fill slot or a probe write    None
       queue entry, or finds no legal way, waits in the probe port
       and drops nothing. At full size a way is always left.
=====  ============================================================  ================

Rules P-1, P-2, P-4, P-5, P-6, P-9, P-11, P-12, P-13, P-15, P-16, P-17,
P-18 and P-19 restate Vignemale-LSR Architecture, section 6, where P-1 adds
the write queues, P-5 keeps the hits of earlier cycles, P-12 adds the lines
allocated after the flip and P-17 fixes when a line enters the due table.
Rules P-3 and P-8 are missing from it.

The two lookup ports and the due lines left the following points open, and
the models fix them as stated:

* The probe port skips a pair's ways only in cycles in which the pair stays.
  In the cycle in which the pair is pushed, the mark of P-15 keeps a probe
  line in one of its ways behind it, so the skip is not needed there. The
  RTL skips them in the push cycle as well, because the pair is still in the
  port in that cycle and its push is decided late in the cycle. That is safe,
  but a probe then never takes a way of the pair being pushed, so P-15 is
  never exercised in the RTL (``cache_ce12_push_cycle``, a known issue).
* A hit that a staying request found in an earlier cycle is kept. Only its
  open tiles are looked up again, and only the probe port's skip keeps the
  kept hits valid.
* A pair's own fills take the fill-buffer port ahead of due lines, and a
  head that waits for a due line still reads its own fills of other places.
* The head can be checked only against lines in the due table, so a line
  whose mark is reached while the table is full stops the head at that mark.
* A probe that finds no legal way waits like one that lacks a read ID. At
  full size this cannot happen, and at the models' two ways a staying pair
  can hold both.

Where the models check a rule in another form than the cache implements, the
model's form is listed in the following table.

=====  ===================================================================
Rule   Model
=====  ===================================================================
P-1    The slot is freed once the line is in every channel array or its
       write queue.
P-4    The pair stays in its port while it waits for a queue entry (one
       bank). A stay for misses in another bank leaves the bank's row to
       the probe port in the same way.
P-8    A line is written into an idle array directly while the array's
       write queue is empty. Each array has its own write queue.
P-10   A line that meets a read of an array whose write queue is full
       stays in the fill buffer for a cycle.
P-14   A number can be armed while probe lines and fills of its old buffer
       are outstanding.
P-17   One line enters the due table per cycle, and the room is counted
       at the start of the cycle.
=====  ===================================================================

4. Models
=========

4.1 Message Model
-----------------

``vgm_cache_msg.m`` has one rule per message between the tag stage, the AXI
read master, the fill slots, the probe write queue and the data stage, for one
set of two ways. Rules fire in any order, so every interleaving of the units is
explored. A message that arrives in a state that does not expect it stops the
run with an ``error`` statement. A pair enters the tag stage with the current
buffer number and then hits or misses, a lookahead probe or a flip probe
allocates, beats return for any busy read ID, the data stage writes a due
line or serves the head pair, which waits only for a due line of its own way,
and the flip rules arm a free number, scrub it,
issue the flip band and release the pins once the flip band's first line has
passed. Each line carries a ghost copy of its tile and of the image of its
buffer at issue, and each entry the tile and image that its lookup expected.
A pair's lookup and push are one rule, so the message model has no pair that
stays in its port. The size is listed in the following table.

========================  =====  =================================================
Item                      Size   Reason
========================  =====  =================================================
Sets and ways             1, 2   A hit way and a victim collide in one set
Tiles                     3      One more than the ways, to force eviction
Channels                  1      Channel arrays and their write queues are in the
                                 pipeline model
Read IDs and fill slots   2, 2   Two fills of one way outstanding at once
Request queue             2      A pair ahead of a probe's mark and one at it
Probe write queue         1      One probe line and its mark
Buffer numbers, images    2, 3   Current and armed numbers, and a new image for
                                 a recycled number
Pin limit                 1      Half the ways, as four of eight in the RTL
Pairs of the first line   2      A miss of the flip band's first line behind one
                                 that allocated a pinned way
Beats per fill            1      Beat order does not change the protocol
========================  =====  =================================================

4.2 Pipeline Model
------------------

``vgm_cache_pipe.m`` models the pair port, the probe port, the read IDs and
fill slots, the probe write queue, the due table, the request queue, the
fill-buffer port and the two channel arrays with their write queues clock by
clock. One rule is a clock cycle, whose parameters are the inputs of that
cycle: an R beat and its read ID, the filter's ready and an unpin pulse. Two
more rules place a new pair (any two tiles, equal tiles included) or a new
probe (any tile, flip or lookahead) into an empty port register, as if
accepted at the last clock edge. Within a cycle every unit decides on the
state at the start of the cycle, and the writes are applied at its end, so a
row written in one cycle is seen by both ports in the next, as through the
bypass.

In a cycle the pair port looks up the pair's open channels, makes at most one
allocation and pushes the pair in the cycle in which its last channel has a
way and the queue has room. The probe port looks up its tile, leaves on a
hit or at the pin limit, and otherwise allocates when the pair port made no
allocation, a read ID, a fill slot and a probe write queue entry are free and
a legal way is left. It waits otherwise. The data stage takes at most one line
from the fill buffer, the head's own line or else the oldest writable due
line, writes it into both arrays, directly or through their write queues,
and serves the head. A probe line at its mark enters the due table at the end
of the cycle. Victims follow the round-robin pointer. An unpin is offered
only while no pair waits in the pair port, because the pins fall once the
flip band's first line has passed the data stage, which can depend on that
pair.

With flip probes and pins the states grow past the time limit, so the model
runs at two sizes, listed in the following table. The ports run has no flip probes.
The pins run has flip probes, a due table of one line and a request queue of
one entry.

========================  ======  ======  =========================================
Item                      Ports   Pins    Reason
========================  ======  ======  =========================================
Banks, sets, ways         1, 1,   1, 1,   Collisions happen within one set
                          2       2
Channels per pair         2       2       Two channels hit and miss in one set
Tiles                     3       3       One more than the ways
Read IDs, fill slots      2, 2    2, 2    Fills of a pair and of a probe
                                          outstanding together
Request queue             2       1       A pair at the head and one behind it
Probe write queue         1       1       One probe line and its mark
Due table                 2       1       Two due lines of one way (ports), a
                                          full table at a mark (pins)
Array write queues        1       1       One line waiting per array
Flip probes, pin limit    none    1       Half the ways
========================  ======  ======  =========================================

5. Properties
=============

The properties checked by each model are listed in the following table.

====================================  ====================================================  =========
Property                              Check                                                 Models
====================================  ====================================================  =========
Data                                  Every read returns the tile (and in the message       Both
                                      model the image) that its lookup expected, and never
                                      a line that was never written
Read ID ownership                     A busy read ID fills a reserved slot that no other    Both
                                      busy ID fills, and a beat arrives only for a busy ID
Slot ownership                        A reserved slot has exactly one consumer: an own      Both
                                      line of a queued or waiting pair, a probe line or a
                                      due line
One way per tile                      No two valid ways hold the same tile and number       Both
Order                                 Probe marks lie within the queue and in order. The    Both
                                      order of writes and reads is checked through the
                                      data property.
Pin limit                             No more flip-pinned ways in a set than the limit      Pipeline
Deadlock                              No state without an enabled rule (message model),     Both
                                      and from every state a state is reachable with the
                                      queues, the due table, the write queues and both
                                      port registers empty and every read ID and slot free
                                      (liveness)
Collisions reached                    Cover properties, each of which fails the run when    Both
                                      no state reaches it: a way reallocated while an
                                      earlier line of it waits, a pair waiting for a due
                                      line of its way and a pair passing one of another
                                      way, a lookup waiting for the scrub, every way
                                      pinned, both queues full (message model), a probe
                                      waiting beside a pair that stays with a way, the
                                      head waiting for a due line it names and passing one
                                      of another way, two due lines of one way (ports
                                      run), a full due table with a line at its mark (pins
                                      run), a write queue holding a line that a queued
                                      pair names (ports run) and a pinned way beside one
                                      the waiting pair hits (pins run)
====================================  ====================================================  =========

5.1 Review Findings
-------------------

The models cover the review findings of Vignemale-LSR Design Review as listed
in the following table.

=====  ===========================================================================
ID     Coverage
=====  ===========================================================================
DR-13  Victim exclusion, one allocation per cycle in channel order and a pin that
       never stalls the tag stage (pipeline model, CE-5, CE-10).
DR-19  Probes take no queue entry and their lines become due at their marks
       (both models, CE-2, CE-7).
DR-20  Pins skipped only where another way is left, with lookahead and demand
       allocations under the pinned number (message model, CE-4).
DR-21  Lookups under a number being scrubbed wait (message model, CE-1).
DR-23  Due lines use the fill-buffer port in cycles that the head leaves free
       (pipeline model, rule P-11).
DR-31  Both ports re-read their rows while they stay, and the probe port skips the
       ways of a pair that stays (pipeline model, CE-6, CE-11). A probe line
       allocated in the cycle of a push is marked behind that pair (CE-12). Due
       lines hold only the entries that name them, in allocation order per place
       (both models, CE-2, CE-7, CE-13).
=====  ===========================================================================

Findings DR-32 to DR-35 concern read-ID and fill-slot limits of flip probes,
the pin limit, the number of fill slots and the poison counter. None of them
changes a protocol rule, and the models do not check them.

6. Omissions
============

The models leave out the parts of the cache listed in the following table.

==================================  =========  =====================================================
Left out                            Models     Reason or coverage
==================================  =========  =====================================================
Several banks and sets              Both       Banks share only the read IDs, slots and queues.
                                               A pair that stays for misses in another bank is
                                               modeled by a pair that waits for a queue entry
Third channel                       Pipeline   Two channels collide in one set as three do
Probes of several tiles             Pipeline   One bank leaves one tile per probe
Channel arrays and write queues     Message    In the pipeline model
Buffer numbers, flips and scrub     Pipeline   In the message model. Flip probes pin their line,
                                               up to the limit, and the pipeline model has no
                                               other pinned lines
Flip probes with a due table of     Pipeline   Checked separately, flip probes at a due table of
two lines and a queue of two                   one line and a queue of one entry (pins run), two
                                               due lines and two queue entries without flip probes
                                               (ports run)
Scrub walking the sets              Message    One set is scrubbed in one step. The wait of
                                               lookups under the number is modeled.
Probe reserve of IDs and slots,     Both       A reserve or a cap only delays probes
flip-probe caps
Lookahead and flip probe turns      Both       An arbitration that only orders probes
Two-beat fills, AXI address         Both       The last beat frees the read ID, earlier beats and
backpressure                                   the address channel change no protocol state
Request-queue halves                Both       Throughput structure without protocol state
Window computation, filter          Both       Datapath, checked by the cache testbench
Poison                              Both       A bit that travels with the line
Reset                               Both       A reset clears every table, the tag rows through
                                               the scrub of section 2.5, and the read path
                                               (DR-22), outside the protocol
Queue, probe write queue and due    Both       2, 1 and 2 entries against 512, 128 and 64. A full
table depth                                    queue, a full probe write queue and a full due
                                               table are reached
==================================  =========  =====================================================

With two channels, flips and write queues in one model, the message model ran
past five minutes (more than 17 million states without an end). It was therefore
cut to one channel without write queues, and the pipeline model was given no
buffer numbers. With flip probes at a due table of two lines and a queue of
two entries, the pipeline model had explored 2.4 million states without an end
at five minutes. Without flip probes but with three fill slots, which a full
due table with a line at its mark needs, it explored 1.7 million states and
its liveness check was unfinished at five minutes. It therefore runs at the
two sizes of section 4.2.

7. Results
==========

The runs of ``make model`` and ``make model-cex`` gave the results in the
following table, measured with rumur 2025.02.02 on two threads of a shared,
heavily loaded machine, so the times vary with the load. Each pipeline run
leaves out the two covers that its size cannot reach (section 4.2). The
verifier stops at the first error, so a run that finds a counterexample
explores only part of the space, and its state count can vary from run to
run. A liveness failure is found only after the whole space is explored.

=========================================  ==========  ============  =========  ===============================
Run                                        States      Rules fired   Time       Result
=========================================  ==========  ============  =========  ===============================
Message model                              3,323,917   10,842,357    149 s      No error, liveness proved,
                                                                                every cover reached
Pipeline model, ports run                  519,386     3,705,705     69 s       No error, liveness proved,
                                                                                every cover of the run reached
Pipeline model, pins run                   300,106     2,190,792     38 s       No error, liveness proved,
                                                                                every cover of the run reached
Message model, P-13 relaxed                253,062     704,617       6 s        CE-1
Message model, P-2 relaxed                 144         350           below 1 s  CE-2
Message model, P-1 relaxed                 9           38            below 1 s  CE-3
Message model, P-12 relaxed                6,196       16,557        1 s        CE-4, deadlock
Pipeline model, P-6 relaxed                18,829      64,839        below 1 s  CE-5
Pipeline model, P-4 relaxed                46,975      182,671       1 s        CE-6
Pipeline model, P-2 relaxed                974         2,408         below 1 s  CE-2
Pipeline model, P-3 relaxed                108,557     477,789       4 s        CE-7
Pipeline model, P-9 relaxed                131         372           below 1 s  CE-8
Pipeline model, P-8 relaxed                21,217      70,904        below 1 s  CE-9
Pipeline model pins run, P-12 relaxed      300,106     2,190,792     41 s       CE-10, liveness violated
Pipeline model, P-5 relaxed                287,615     1,175,953     10 s       CE-11
Pipeline model, P-15 relaxed               23,622      80,697        1 s        CE-12
Pipeline model, P-16 relaxed               290,769     1,717,029     16 s       CE-13
Pipeline model pins run, P-17 relaxed      18,973      71,908        1 s        CE-14
=========================================  ==========  ============  =========  ===============================

The constants that relax each rule are listed in ``mk/model_murphi.mk``.

8. Counterexamples
==================

Each counterexample is a case for the cache testbench. Its stimulus is given
for the RTL, the expected outcome is the one that the rules give, and the
observed outcome is the model's with the rule relaxed.

8.1 CE-1, Lookup before the Scrub
---------------------------------

A lookahead probe brings tile A of buffer number 0 into a way. Two flips later
number 0 is armed again for a new image, and the flip band issues before the
scrub has reached the set. A pair of the flip band looks up tile A under number
0, hits the line of the withdrawn buffer and reads the old image. With rule
P-13 the pair waits until the scrub is done, misses and fetches the new tile.
Test: back-to-back flips that recycle a number with FLIP_LEAD of zero, the
flip band issuing while the scrub runs, tiles of the recycled buffer resident
in sets that the scrub reaches last. Expected: every pair of the flip band
waits until the scrub is done and reads the new buffer, and the frames match
the reference model.

8.2 CE-2, Head Passes a Due Line It Names
-----------------------------------------

A probe allocates tile B into way 0 while the queue is empty, so its line is
due at once, and its fill is still outstanding. A pair then hits tile B in
way 0 and reaches the head. Without rule P-2 it is served before the due line
is written and reads a line that was never written (both models). Test: a
probe of tile B in set S with its fill held back by the memory model, then
pairs using tiles of other sets, then a pair using tile B. Expected: the pairs
of other sets are served while B's fill is outstanding, and the pair using B
waits until B's line is written and reads B.

8.3 CE-3, Slot Freed by the Last Beat
-------------------------------------

A probe's fill completes in its slot. With the slot freed at the last beat,
the slot is free while the probe line still waits for its mark, and the next
allocation's beats overwrite it before it is written. Test: the data stage
held (filter not ready, or a line-buffer hold) while more than 128 misses are
made, so that read IDs are reused while their lines wait. Expected: allocation
waits only when all 320 slots are reserved, no slot is reserved while its line
waits, and every pair reads its tiles after the hold.

8.4 CE-4, Pinned Set after the Flip
-----------------------------------

After the flip band issues, lookahead probes under the flip buffer's number,
which is the pinned number, fill both ways of a set. A miss of the flip band's
first line in that set finds only pinned ways. If pinned ways were always
skipped, it would wait for the unpin, which waits for that line, and the eye
would hang. With rule P-12 the miss takes a pinned way. Test: a flip whose
band's first line misses twice in one set that already holds the limit of
flip-prefetched lines and lookahead lines of the flip buffer in every other
way. Expected: no stall, the texels match the reference model and the pins are
released after the first line.

8.5 CE-5, Victim Hit by the Same Request
----------------------------------------

Channel 0 of a pair hits tile A in the way that the round-robin pointer names,
and channel 1 misses tile C in the same set. Without rule P-6 tile C replaces
tile A, and channel 0 reads tile C. Test: pairs whose channels use tiles of one
set (red and blue footprints 64 texels apart), with the pointer of that set
naming the way that one channel hits. Expected: one fill for the missing tile
and none for the hit one, every channel reading its own tile.

8.6 CE-6, Probe Takes the Way of a Pair That Stays
--------------------------------------------------

Pair P1 allocates tile A into way 0 and tile B into way 1 and is pushed, which
brings the set's pointer back to way 0. Pair P2 hits tile A and is pushed, so
the queue is full. Pair P3 hits tile A in way 0 and stays in the pair port for
a queue entry. In the cycle in which P1 is served, a probe misses tile C in
the set and, without rule P-4, takes way 0. Its line is marked behind P2 and
therefore ahead of P3, it is written before P3 is served, and P3 reads tile C
for tile A. With rule P-4 the probe takes way 1. Test (DR-31): in bank 0,
set 37, a pair that hits way 2 and stays in the pair port, once because it
has two misses in bank 1 and once because every read ID is busy and a second
miss waits, with the pointer of bank 0, set 37 naming way 2, and a probe of a
new tile of that set offered in every cycle of the stay. Expected: the probe
allocates a way other than 2 and other than any way the pair chose, and the
pair reads its own tiles in every channel.

8.7 CE-7, Own Line Written before a Due Line
--------------------------------------------

Pair P1 allocates tile A into way 0. A probe then allocates tile C into way 1
behind P1, with a late fill. Pair P2 hits tile A and misses tile D, and its
victim is way 1, the only way it does not use. When P1 is served, C's line is
due and P2 is at the head. P2 waits for C because it names way 1, but without
rule P-3 it takes its own line D from the fill buffer and writes it into
way 1 first. C is then written over it, and P2 reads tile C for tile D. Test:
in one set, a probe whose fill is held back, then allocations that bring the
set's pointer round to the probe's way, then a pair that reallocates that way
while the probe's line is due. Expected: the pair reads its own tile, written
after the probe's line, and the probe's tile is fetched again if a later pair
needs it.

8.8 CE-8, Read Past the Write Queue
-----------------------------------

A pair misses tile A. In the cycle it is served its line meets the pair's own
reads and goes into the write queues. The next pair hits tile A and is served
in the following cycle, which reads the arrays again, so the queue has not
drained and the array still holds the way's old contents. Test: a stream of
pairs on one tile at one pair per cycle after a miss, with the filter ready in
every cycle. Expected: every read returns the tile, taken from the write queue
until the queue has drained.

8.9 CE-9, Write Overtakes the Write Queue
-----------------------------------------

A pair's own line B for way 1 goes into the write queues because the pair
reads the arrays in that cycle. The next pair reallocated way 1 to tile C, and
in the next cycle, with the arrays idle, its line C is written directly while
line B still waits in the queue. The queue then writes B over C, and the
second pair reads tile B. With rule P-8 line C goes behind B. Test: a way
reallocated by the pair right behind the one whose fill it held, both fills
complete, the filter ready on alternate cycles. Expected: each pair reads its
own tile.

8.10 CE-10, Pinned Ways Block a Miss
------------------------------------

One way is pinned by a flip probe and the other is hit by the request itself,
whose second channel misses. If pinned ways were always skipped no way would be
a candidate, and the pair port would wait for an unpin that waits for the
request. The pipeline model finds this as a liveness failure. At full size a
request uses at most three ways, so the case needs more pinned lines than the
limit of four, which lookahead and demand allocations under the flip buffer's
number make after the flip (CE-4). Test: after a flip, a set holding six lines
of the flip buffer before its first line has passed, the other two ways hit by
a request whose third channel misses in the set. Expected: no stall, and the
miss takes a pinned way.

8.11 CE-11, Probe Writes Back an Old Row
----------------------------------------

A probe of tile B reads the set's row (way 0 holding tile A, pointer at
way 1) and waits, because the pair port allocates in the bank in the next two
cycles. That pair allocates tile B into way 1 and tile C into way 0. Without
rule P-5 the probe then misses B on its old row, allocates way 1 from the old
pointer and writes the old row back, so way 0 is tagged with tile A again
while the pair's line C is written into it. A later pair that hits tile A
reads tile C. Test: a probe of tile B in set S offered while a pair with
misses B and C in set S (two channels) holds the bank for two cycles.
Expected: the probe finds B as a hit and makes no fill, the row keeps the
pair's tags, and later pairs using A, B and C read their own tiles.

8.12 CE-12, Probe Line Marked Ahead of a Pushed Pair
----------------------------------------------------

Pair P3 hits tile A in way 0 and is pushed in the same cycle in which a probe
misses tile T in that set and takes way 0, the way the pointer names. P3 was
looked up on the row before the probe's write. Without rule P-15 the probe
line is marked at P3's position, written before P3 is served, and P3 reads
tile T for tile A. Test: a set whose pointer names the way of tile A, an
otherwise empty pair port, and a probe of a new tile of that set offered in
the cycle in which a pair using A enters and leaves the pair port. Expected:
the probe line is written after that pair is served, and the pair reads A.

8.13 CE-13, Due Lines of One Way out of Order
---------------------------------------------

A probe allocates tile A into way 0, and its fill is held back. A pair using
tile B in way 1 is served past the due line, which it does not name. A second
probe allocates tile C into way 0 again, and its line is due at once. C's fill
returns first. Without rule P-16 C is written before A, A is written over it,
and a pair that hits tile C reads tile A. Test: in set S, a probe of tile A
with its fill held back, allocations that bring the pointer round to A's way
(seven at eight ways), then a probe of tile C into that way whose fill
returns before A's, then a pair using C. Expected: A is written before C, and
the pair reads C.

8.14 CE-14, Head Passes a Mark That Found the Due Table Full
------------------------------------------------------------

A probe allocates tile A into way 0 with the queue empty. Its line enters the
due table, which holds one line at the model's size, and its fill is held
back. A second probe allocates tile C into way 1, and its line finds the table
full and stays in the probe write queue at its mark. A pair then hits tile C
and reaches the head at that mark. Without rule P-17 the head is checked only
against the table, is served, and reads way 1 before C's line is written
(a line never written, or the tile that way 1 held before).
Test: 64 probe lines in distinct places, due with their fills held back, so
that the due table is full, then a probe of tile C, then a pair using C, with
C's fill returned at once. Expected: the pair waits until one of the held
fills returns, its line is written, C's line enters the table and is written,
and then reads C.

9. Running the Models
=====================

``make model`` generates, builds and runs the message model and the two runs
of the pipeline model, and fails on any error, a time-out of five minutes, a
cover that is not reached or a missing result. ``make model-cex`` runs each
model with one rule relaxed and passes only if each run still finds its
counterexample. The script ``dv/murphi/run_model.sh`` sets a constant in a
copy of the model and removes from the copy each cover named with
``skip-cover``, which it reports in its result line, for example
``dv/murphi/run_model.sh dv/murphi/vgm_cache_pipe.m build/murphi expect-error
PROBE_SKIPS_PAIR_WAYS=false``. The sizes of the two pipeline runs and the
covers that each leaves out are set in ``mk/model_murphi.mk``. Traces are
written to ``build/murphi``. Neither target is part of CI.
