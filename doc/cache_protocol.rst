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

The cache is decoupled and works in request order. The tag stage looks up and
allocates one request per cycle and pushes an entry for each pair into the
request queue. Fills go out under one of 64 read IDs into one of 192 fill
slots and return in any order. The data stage serves the queue in the same
order, and a fill reaches the channel arrays only when the data stage reaches
the point in the order at which its line was allocated. Every entry ahead of
that point has read the old tile, and every entry behind it that names the
line expects the new one. A victim therefore needs no reference count or
fill-outstanding bit, and all line state is kept in the tag rows. Prefetch
probes are looked up like pairs but take no queue entry. Their lines wait in a
probe write queue, each marked with the queue position of the next pair.

The sizes are listed in the following table.

==============================  =================================================
Item                            Size
==============================  =================================================
Banks, sets per bank, ways      4, 256, 8
Channel array                   2,048 lines of 161 bits per channel and bank
Read IDs                        64
Fill slots                      192
Probe reserve                   2 read IDs and 2 fill slots
Request queue                   512 entries
Probe write queue               128 lines
Deferred probe lines            64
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
were fixed while writing them.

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

=============  ==========================================  ======================
Function       Value                                       Width
=============  ==========================================  ======================
tile_bank      {ty[0], tx[0]}                              2
set_index      {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]}      8
line_tag       {ty[9:5], tx[9:5]}                          10
data_addr      {set, way}                                  11
=============  ==========================================  ======================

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

A row holds 107 bits. Each bank keeps its RAM in four 1R1W read copies. The
tag stage has two lookup ports, which are listed in the following table.

==========  ============================  ==========================================
Port        Request                       Read copies
==========  ============================  ==========================================
Pair        One pair, three channel       Copies 0 to 2, lookup position
            windows of up to four tiles   k = 4 × channel + bank reads copy
                                          ``channel`` of its bank
Probe       One probe, up to four tiles   Copy 3 (PROBE_COPY) of each bank
            with at most one per bank
==========  ============================  ==========================================

The copies are written together, by allocations and by the scrub, so a hit
writes nothing. A lookup hits a way that is valid and carries both the
request's buffer number and the tile's line tag.

Each port holds one request. Its rows are read in the cycle in which it is
taken and compared in the next. A request with no miss left leaves in that
cycle, and the next request is taken in the same cycle, so each port takes one
request per cycle and the two ports run side by side. A request that stays
reads its rows again in every cycle. A RAM read does not return the row
written in the previous cycle, so each bank keeps its last write in a
register, and a read of the same set takes the row from there (bypass). Each
bank is written at most once per cycle, whichever port or the scrub writes it,
so a tile allocated in one cycle is a hit in the next for both ports, and no
tile is allocated twice.

A pair is taken into the pair port when the port is free, the reset scrub is
done, no scrub is running under its buffer number, no bank's scrub is starved
(section 2.5) and the request queue has room for its entry, counting the pair
already in the port. A pair therefore never waits in the port for a queue
entry.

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

Each bank makes at most one allocation per cycle. The pair port goes first,
and the probe port allocates in a bank only in a cycle in which the pair in
the pair port has no miss to allocate there. The allocations of one cycle take
read IDs and fill slots in bank order over both ports (section 2.6). A pair
allocates in a bank only when the misses of the lower banks in that cycle
leave a free read ID and a free fill slot, so it may allocate in some banks
and wait for the rest. It leaves the pair port, and pushes its queue entry, in
the cycle that allocates its last miss in every bank. A queue entry holds the
fields listed in the following table.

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

A probe (``probe_t``) is one window of up to four tiles, at most one per bank,
where ``tiles.tile[b]`` lies in bank b and ``tiles.need[b]`` marks it. Its
flags are listed in the following table.

============  ==================================================================
Flag          Meaning
============  ==================================================================
next_buffer   The tiles belong to the armed flip buffer, otherwise to the buffer
              of the probe's frame
pin           Flip probe, to which the pin limit applies
============  ==================================================================

The buffer of the probe's frame is the one the window stage keeps for the
probe's frame tag (``prefetch_tag_probe_frame``, section 2.5).
``tag_prefetch_probe_ready`` is high when the probe port is free or its probe
leaves in that cycle, the reset scrub is done, no bank's scrub is starved and
the probe's number is neither being scrubbed nor claimed in that cycle. Pairs
never hold it low, so probes run at up to one per cycle beside a hit stream at
one pair per cycle. A probe for a buffer without a number is taken and
dropped. That is a probe with next_buffer while no flip is armed or the armed
buffer has no number yet, or a probe of a frame whose buffer has no number
yet.

A probe's hits change nothing. A missing tile of a flip probe in a set that
already holds four pinned lines is dropped, and counted in ``limit_drop``.
Every other miss allocates a line with the victim rule of section 2.3, at most
one per bank per cycle, and each line takes one entry of the probe write
queue, which has a lane per bank. While a pair is in the pair port, the
victim rule also excludes every way that the pair hits in the probe's set.
Those include the ways the pair allocated in earlier cycles. A probe uses one
way of a set and a pair at most three, so a victim still remains.

A probe allocation in a bank needs the conditions listed in the following
table, in which n is the number of banks in which the pair port has a miss to
allocate in that cycle and r the number of the probe's allocations in lower
banks in that cycle.

=====================  =============================================================
Resource               Condition
=====================  =============================================================
Bank                   The pair port has no miss to allocate in the bank
Read IDs               Free read IDs > n + r + 2 (RID_RESERVE)
Fill slots             Free fill slots > n + r + 2 (SLOT_RESERVE)
Probe write queue      At most 124 entries held, room for a whole row
Flip quota             For a flip probe only, read IDs held by flip probes + r < 32
                       (FLIP_RID_MAX) and fill slots held by them + r < 64
                       (FLIP_SLOT_MAX)
=====================  =============================================================

A probe that lacks any of them waits in the probe port, reading its open
tiles again in every cycle, and drops nothing. It leaves in the cycle in
which each of its tiles has hit, been allocated or been dropped at the pin
limit.

Each probe line is pushed into the probe write queue with its bank, set, way
and fill slot and a mark, the queue position of the next pair to be pushed. A
probe line allocated in the cycle in which a pair is pushed is marked one
position later, behind that pair, because that pair was looked up against the
row before the probe's write. Marks never decrease. The probe write queue
holds 128 lines in four bank lanes with one shared order, and takes up to four
lines per cycle. Its entries are visible to the data stage in the cycle after
the push, as a pair pushed into an empty request queue is. Because probes take
no queue entry, a full request queue does not stop prefetch.

Lines of the armed buffer number are pinned while the armed buffer has a
number, and until the prefetch engine's unpin pulse (``prefetch_tag_unpin``)
after the flip band's first line has passed the data stage. A line is pinned
when it is valid and carries the armed number, whichever flip probe, lookahead
probe or pair allocated it, and every such line counts toward the limit of
four.

The prefetch engine walks each channel's added tiles in aligned 2x2-tile
blocks, one block per channel and cycle, which gives the probe its windows.
Lookahead probes go first. The flip walker steps only while no lookahead
segment is queued, in a stage of the engine or being walked, so a flip never
delays the lookahead. Flip probes stop once the flip band has issued or the
flip is withdrawn.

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
  number until the stage takes the number of that buffer, if one is held, or
  claims a free one, in the first cycle in which no pair is loaded.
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

While ``timing_flip_valid`` is high the stage claims a number for
``timing_flip_src`` in the first cycle in which neither a pair nor a rollover
claims one. The flip never takes the number of the last pair loaded or a
number kept for a frame, and the armed buffer's number is kept from every
other claim. The armed number reaches the tag stage one cycle after the table
holds it. A number is in use, and cannot be claimed, while any of the
following holds:

* a pair with it is in the pair register or between the window stage and
  the request queue, the pair port included;
* a probe with it is in the probe port;
* the request queue holds the last entry that used it;
* a fill slot allocated under it is held.

The last condition keeps the number's base and pitch fixed until its fills
have issued, because the fill address is formed from them at issue.

A number is dirty once a line has been allocated under it. Every claim of a
dirty number, for a pair, a rollover or a flip, starts a scrub pass, which
clears the valid bit of every way that carries the number in all 256 sets of
every bank and leaves the pointers. A claim during a pass adds its number and
restarts the pass at set 0. Each bank reads a set through any of its four read
copies that neither port uses in that cycle and writes the row back in the
next cycle, unless an allocation writes the bank then, in which case it reads
the set again. A pass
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

The fill buffer is built from three 1R1W RAMs of 128 × 256 bits. Beat h of a
slot s is held in RAM (s[7:6] + h) mod 3 at row {h, s[5:0]}, so the two beats
of a slot are in different RAMs, and one beat is written and one whole line
read in every cycle.

2.7 Data Stage
--------------

Each channel array of a bank is a one-port RAM of 2,048 lines of 160 texel
bits and the line's poison bit, at address {set, way}. The data stage serves
the request queue in order and reads up to twelve arrays per cycle, one per
channel and bank. Its windows go through an output buffer of two windows to
the filter, and each window that leaves is reported to the prefetch engine.

The head entry is served in a cycle in which all of the following hold:

* the output buffer has room for its window;
* no probe line is due at the head's position (below);
* none of its lines is a deferred probe line (below);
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

The head of the probe write queue is due when its mark equals the head's
position. A due line is written at once when its fill is complete, its bank's
write queue has room and no deferred line holds its bank, set and way.
Otherwise it is deferred, and in either case the head is not served in that
cycle. A probe line whose mark is the position after the head is taken in the
head's serving cycle, written when the head reads no own fill in that cycle
and the line is ready, and deferred otherwise. Only the probe lines beyond the
first at one mark therefore cost a data-stage cycle each. A probe line at the
place of a deferred line is never deferred. It stays in its queue, and the
pair at its mark waits, until that line is written. The same holds for every
probe line while 64 lines are deferred.

A deferred line is written as soon as its fill is complete, its bank's write
queue has room and the fill-buffer port is free, which it is unless a due
probe line is written or the head reads its own fill in its serving cycle.
Deferred lines go ahead of own fills read beforehand. No two deferred lines
share a place, so they are written in any order as their fills complete. An entry that names the bank, set and way of a deferred line is not
served, and its own fill of that line is not read, until the deferred line is
written. Every entry that can observe a deferred line thus still sees the
order of the tag stage. The architecture writes a probe line before the pair
at its mark is served. Deferral departs from it because a probe fill that
returns late would otherwise stall every pair behind its mark, although most
of them never read its way.

The poison bit of a line is written with the data into each channel array and
read with it. A footprint is poisoned when it is served, its channel is valid
and one of its texels that does not lie outside in border mode lies in a
poisoned tile. ``cache_regs_poisoned_pixels`` gives the number of pixels of a
pair (0 to 2) with a poisoned footprint in any of its windows, in the cycle
after the pair's last window leaves, and is zero otherwise.

The data stage has no notion of a raster line dropped after a missed
deadline. The entries of such a line are served like any other, make their
writes, read their arrays and send their windows, and the line buffer
discards them by line number. The architecture has these entries read and
filter nothing. The RTL serves them in full because later entries rely on
their writes, the data stage has no input that marks a dropped line, and
skipping the reads would save no cycle, since an entry takes its serving
cycle either way.

2.8 Statistics
--------------

The statistics outputs of ``vgm_texel_cache`` are listed in the following
table. They are meant for the performance run and are not registers.

===============================  =====  ===================================================
Port                             Width  Meaning
===============================  =====  ===================================================
cache_stats_fill_issued          1      A fill address accepted by the AXI read master
cache_stats_probe_issued         1      A probe accepted by the tag stage, dropped ones
                                        included
cache_stats_probe_fill           3      Lines allocated by the probe port
cache_stats_probe_busy           1      The probe port holds a probe
cache_stats_rid_busy             7      Read IDs allocated and not yet freed by their last
                                        beat
cache_stats_slot_busy            8      Fill slots held
cache_stats_slot_wait            1      A miss in either port waits for a fill slot
                                        while read IDs are free
cache_stats_pair_offered         1      A pair offered and the output not held by the
                                        filter, the clocks-per-pair cycle count
cache_stats_pair_accepted        1      A pair accepted
cache_stats_data_cycle           1      The data stage serves an entry or reads a probe,
                                        deferred or own fill line from the fill buffer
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
Deferred           Probe line past its mark, fill outstanding   Write once its fill is complete
                   or complete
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
P-2    The pair at a probe line's mark is served only after that     CE-2
       line is written or deferred, and an entry that names the
       way of a deferred line only after that line is written.
P-3    The pair at a probe line's mark also takes its own fill       CE-7
       lines from the fill buffer only after that probe line is
       written or deferred, and a line of a deferred line's way
       only after that line is written. The pair may have
       reallocated the probe's way, and a head that writes its own
       lines while it waits for its other fills would have them
       overwritten by the probe line.
P-4    A request that waits in the tag stage (for a read ID or a     CE-6
       fill slot) keeps the ways its channels hit or chose. A probe
       handled in such a cycle skips those ways as well as pinned
       ones, and is dropped when no way is left. Otherwise the
       probe's line, written at the waiting pair's mark, replaces a
       line that the pair reads. In the RTL a pair uses at most
       three ways of a set, so a way is always left.
P-5    A waiting request looks up all its tiles again in every       None
       cycle, on the row as it stands, so a tile allocated
       meanwhile is a hit.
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
P-11   A probe line uses the fill-buffer port in the cycle that      None
       serves the pair before its mark only when that pair takes no
       line of its own, and it is written after that pair's reads.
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
=====  ============================================================  ================

Rules P-1, P-2, P-6, P-9, P-12 and P-13 restate Vignemale-LSR Architecture,
section 6, where P-1 adds the write queues, P-2 the deferred lines and P-12
the lines allocated after the flip. Rules P-3, P-4 and P-8 are missing from
it. The cache RTL needs P-3, P-4 and P-8.

Where the models check a rule in another form than the RTL implements, the
model's form is listed in the following table. The deferred probe lines are
not modeled (section 6).

=====  ===================================================================
Rule   Model
=====  ===================================================================
P-1    The slot is freed once the line is in every channel array or its
       write queue, earlier than in the RTL.
P-2    A probe line is never deferred. The pair at its mark waits until it
       is written.
P-4    A probe is handled in every cycle in which the tag stage neither
       allocates nor pushes a pair (pipeline model).
P-8    A line is written into an idle array directly while the array's
       write queue is empty. Each array has its own write queue.
P-10   A line that meets a read of an array whose write queue is full
       stays in the fill buffer for a cycle.
P-14   A number can be armed while probe lines and fills of its old buffer
       are outstanding.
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
allocates, beats return for any busy read ID, the data stage writes a probe
line or serves the head pair, and the flip rules arm a free number, scrub it,
issue the flip band and release the pins once the flip band's first line has
passed. Each line carries a ghost copy of its tile and of the image of its
buffer at issue, and each entry the tile and image that its lookup expected.
The size is listed in the following table.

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

``vgm_cache_pipe.m`` models the tag stage, the probe register, the read IDs and
fill slots, the probe write queue, the request queue, the fill-buffer port and
the two channel arrays with their write queues clock by clock, at the size in
the following table.

========================  =====  =================================================
Item                      Size   Reason
========================  =====  =================================================
Sets and ways             1, 2   Collisions happen within one set
Channels per request      2      Two channels hit and miss in one set
Tiles                     3      One more than the ways
Read IDs and fill slots   2, 2   Fills of a pair and of a probe outstanding together
Request queue             2      A pair at the head and one behind it
Probe write queue         1      One probe line and its mark
Array write queues        1      One line waiting per array
Pin limit                 1      Half the ways
========================  =====  =================================================

One rule is a clock cycle, whose parameters are the inputs of that cycle: an R
beat and its read ID, the filter's ready and an unpin pulse. Two more rules
place a new pair (any two tiles, equal tiles included) or a new probe (any
tile, flip or lookahead) into the empty tag-stage registers, as if accepted at
the last clock edge. Within a cycle every unit works on the state at the start
of the cycle, and the writes are applied at its end. In a cycle the data stage
takes at most one line from the fill buffer, the head's own line or a probe
line, writes it into both arrays, directly or through their write queues, and
serves the head pair. The tag stage makes at most one allocation, or pushes the
pair once each channel has its way, and a probe is handled in every cycle in
which it does neither. Victims follow the round-robin pointer. An unpin is
offered only while no pair waits in the tag stage, because the pins fall once
the flip band's first line has passed the data stage, which can depend on that
pair.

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
Slot ownership                        A reserved slot has exactly one consumer, a queued    Message
                                      pair or a probe line
One way per tile                      No two valid ways hold the same tile and number       Both
Order                                 Probe marks lie within the queue and in order. The    Both
                                      order of writes and reads is checked through the
                                      data property.
Pin limit                             No more flip-pinned ways in a set than the limit      Pipeline
Deadlock                              No state without an enabled rule (message model),     Both
                                      and from every state a state is reachable with the
                                      queues, write queues and tag-stage registers empty
                                      and every read ID and slot free (liveness)
Collisions reached                    Cover properties, each of which fails the run when    Both
                                      no state reaches it: a way reallocated while an
                                      earlier line of it waits, a pair waiting for the
                                      probe line at its mark, a lookup waiting for the
                                      scrub, every way pinned, both queues full (message
                                      model), a probe offered while a pair waits with a
                                      way, a write queue holding a line that a queued pair
                                      names and a pinned way beside one the waiting pair
                                      hits (pipeline model)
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
DR-19  Probes take no queue entry and their lines are written at their marks
       (both models, CE-2, CE-7).
DR-20  Pins skipped only where another way is left, with lookahead and demand
       allocations under the pinned number (message model, CE-4).
DR-21  Lookups under a number being scrubbed wait (message model, CE-1).
DR-23  A probe line shares the fill-buffer port of the pair before its mark
       (pipeline model, rule P-11).
=====  ===========================================================================

6. Omissions
============

The models leave out the parts of the cache listed in the following table.

==================================  =========  =====================================================
Left out                            Models     Reason or coverage
==================================  =========  =====================================================
Several banks and sets              Both       Banks share only the read IDs, slots and queues
Third channel                       Pipeline   Two channels collide in one set as three do
Channel arrays and write queues     Message    In the pipeline model
Buffer numbers, flips and scrub     Pipeline   In the message model. Flip probes pin their line,
                                               up to the limit, and the pipeline model has no
                                               other pinned lines
Scrub walking the sets              Message    One set is scrubbed in one step. The wait of
                                               lookups under the number is modeled.
Probe reserve of IDs and slots      Both       A reserve only delays probes
Two-beat fills, AXI address         Both       The last beat frees the read ID, earlier beats and
backpressure                                   the address channel change no protocol state
Request-queue halves                Both       Throughput structure without protocol state
Window computation, filter          Both       Datapath, checked by the cache testbench
Poison                              Both       A bit that travels with the line
Reset                               Both       A reset clears every table, the tag rows through
                                               the scrub of section 2.5, and the read path
                                               (DR-22), outside the protocol
Deferred probe lines                Both       The data-stage checker asserts that no entry is
                                               served, and no own fill read, at the place of a
                                               deferred line
Queue and probe write queue depth   Both       2 and 1 entries against 512 and 128. A full queue
                                               and a full probe write queue are reached
==================================  =========  =====================================================

With two channels, flips and write queues in one model, the message model ran
past five minutes (more than 17 million states without an end). It was therefore
cut to one channel without write queues, and the pipeline model was given no
buffer numbers.

7. Results
==========

The runs of ``make model`` and ``make model-cex`` gave the results in the
following table, measured with rumur 2025.02.02 on two threads. The verifier
stops at the first error, so a run that finds a counterexample explores only
part of the space, and its state count can vary from run to run.

=========================================  ==========  ============  =========  ===============================
Run                                        States      Rules fired   Time       Result
=========================================  ==========  ============  =========  ===============================
Message model                              2,513,279   7,701,119     94 s       No error, liveness proved,
                                                                                every cover reached
Pipeline model                             1,313,848   9,431,169     128 s      No error, liveness proved,
                                                                                every cover reached
Message model, P-13 relaxed                252,925     695,366       4 s        CE-1
Message model, P-2 relaxed                 51          167           below 1 s  CE-2
Message model, P-1 relaxed                 9           38            below 1 s  CE-3
Message model, P-12 relaxed                1,241       2,992         below 1 s  CE-4, deadlock
Pipeline model, P-6 relaxed                17,247      54,942        below 1 s  CE-5
Pipeline model, P-4 relaxed                38,345      130,440       1 s        CE-6
Pipeline model, P-3 relaxed                40,001      128,055       1 s        CE-7
Pipeline model, P-9 relaxed                1,183       3,507         below 1 s  CE-8
Pipeline model, P-8 relaxed                42,714      146,541       1 s        CE-9
Pipeline model, P-12 relaxed               1,314,842   9,436,641     158 s      CE-10, liveness violated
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

8.2 CE-2, Pair Served ahead of Its Mark
---------------------------------------

A probe allocates tile B into a way, and its line waits for its fill. The next
pair hits tile B and is served before the probe line is written, so it reads
the line that the way held before. Test: a probe of tile B with a long fill
latency, followed at once by a pair that uses tile B, while the data stage is
idle. Expected: the pair waits for the probe line and reads tile B.

8.3 CE-3, Slot Freed by the Last Beat
-------------------------------------

A probe's fill completes in its slot. With the slot freed at the last beat,
the slot is free while the probe line still waits for its mark, and the next
allocation's beats overwrite it before it is written. Test: the data stage
held (filter not ready, or a line-buffer hold) while more than 64 misses are
made, so that read IDs are reused while their lines wait. Expected: allocation
waits only when all 192 slots are reserved, no slot is reserved while its line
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

8.6 CE-6, Probe Takes a Waiting Pair's Way
------------------------------------------

A pair in the tag stage hits tile A in way w with channel 0 and misses tile B
with channel 1, and it waits because no fill slot (or read ID, or queue entry)
is free. In a cycle of that wait the probe of tile C misses in the same set,
the pointer names way w, and the probe takes it. Its line is marked with the
waiting pair's position and written before the pair is served, so channel 0
reads tile C. With rule P-4 the probe skips way w. Test: every fill slot
reserved and the data stage held, a pair whose channels hit and miss in one
set, and lookahead probes of other tiles of that set during the wait, the set's
pointer naming the hit way. Expected: no probe takes a way the waiting pair
hits or has chosen, and the pair reads tiles A and B. In the RTL no probe is
accepted while the pair waits in the tag stage.

8.7 CE-7, Own Line Written before the Probe Line
------------------------------------------------

A probe allocates tile C into way 1 behind a pair at the head. The next pair
hits tile A in way 0 and misses tile B, and its victim is way 1, the only way
it has not used. When the first pair leaves, the second pair is at the probe's
mark. It takes its own line B from the fill buffer and writes it into way 1,
then the probe line C is written into way 1 at its mark, and the pair reads
tile C for tile B. With rule P-3 the probe line is written first. Test: in one
set, a probe whose fill returns late, then allocations that bring the set's
pointer round to the probe's way, then a pair that reallocates that way while
the probe line waits. Expected: the pair reads its own tile, and the tile of
the probe is fetched again if a later pair needs it.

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
a candidate, and the tag stage would wait for an unpin that waits for the
request. The pipeline model finds this as a liveness failure. In the RTL a
request uses at most three ways, so the case needs more pinned lines than the
limit of four, which lookahead and demand allocations under the flip buffer's
number make after the flip (CE-4). Test: after a flip, a set holding six lines
of the flip buffer before its first line has passed, the other two ways hit by
a request whose third channel misses in the set. Expected: no stall, and the
miss takes a pinned way.

9. Running the Models
=====================

``make model`` generates, builds and runs both models and fails on any error,
a time-out of five minutes or a missing result. ``make model-cex`` runs each
model with one rule relaxed and passes only if each run still finds its
counterexample. The script ``dv/murphi/run_model.sh`` sets a design-choice
constant in a copy of the model, for example ``dv/murphi/run_model.sh
dv/murphi/vgm_cache_pipe.m build/murphi expect-error PROBE_SKIPS_DEMAND_WAYS=false``.
Traces are written to ``build/murphi``. Neither target is part of CI.
