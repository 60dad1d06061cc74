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
that channel's two bilinear footprints. Tags, MSHRs and fills are shared by the
three channels, while texel data is stored per channel. Tiles sit in four banks
by the parity of their tile coordinates, so each window names at most one tile
per bank and a request at most three tiles per bank.

The tag stage looks up the three windows in one cycle. On a miss it picks a
victim way, rewrites the tag at once and allocates an MSHR, whose fill goes out
as a two-beat AXI burst with the MSHR index as its ID. Each MSHR owns one
64-byte slot of the fill buffer. A complete fill moves from its slot into the
red, green and blue arrays of its bank, and the MSHR is freed when all three
moves are done. The data stage serves the request queue in order. Its head
waits until every line it names is in its channel arrays or held in the move
register, which it then reads in place of the array.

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

The window stage clamps each footprint to the buffer and marks its texels that
lie outside in border mode. A footprint takes part in the lookup when its
channel is valid and it is not entirely outside in border mode. For channel c
the footprints of pixel 0 and pixel 1 form the channel's window as follows.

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

A tile (tx, ty) of the buffer lies in bank {ty[0], tx[0]}. Within the bank its
set is {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]} and its line tag is
{ty[9:5], tx[9:5]}, so the tiles of a 2x2 window always fall in four banks.
The tag RAM of each bank has three read copies, one per channel, written
together. A row holds the line tags and MSHR indices of the four ways of one
set. The copies are read when a request enters the tag stage and written only
when a line is allocated, at most once per bank and cycle. The state that
changes on every lookup is kept in flops per set, as listed in the following
table.

==========  ========  ===================================================================
Field       Bits      Meaning
==========  ========  ===================================================================
valid       1 / way   The tag names a tile of the buffer given by num
busy        1 / way   A fill is outstanding or not yet moved into all three arrays
num         2 / way   Buffer number
pin         1 / way   Kept from victim choice by flip prefetch
refd        1 / way   lastgen names a generation that may still be queued
lastgen     3 / way   Generation of the last queue entry that named the way
plru        3 / set   Tree pseudo-LRU state
==========  ========  ===================================================================

A request sits in the tag stage until every tile it names hits or has been
allocated. The stage keeps its own copy of the rows and set state of its tiles
and applies every write of each cycle to them, and a request entering in the
cycle of a tag write takes the written row. A tile allocated in one cycle
therefore hits in the next cycle, whichever request or probe looks it up.

2.3 Allocation
--------------

Equal tiles of one request (the same bank and tile) are merged onto the lowest
channel, so they allocate once. The remaining misses of a bank are allocated
one per cycle in channel order. A request with more than one such miss in a
bank therefore stays in the tag stage for one more cycle per extra miss, and
its earlier allocations read as hits in the later cycles. A request leaves the
stage, and pushes its queue entry, in the cycle that allocates its last miss
in every bank. The MSHRs of one cycle's allocations, at most one per bank, are
taken from the free list in bank order.

A way is a legal victim only when it is not busy and its last reference is not
in the queue. The last reference is kept as a generation of 128 queue entries,
the upper three bits of the entry's sequence number. A way is referenced while
refd is set and lastgen lies between the generations of the queue head and of
the newest entry. When the tail enters a generation, refd is cleared on every
way that still holds that generation. Its entries left the queue at least 896
entries earlier, so a stale generation never looks live again. A way whose
last entry has left but shares its generation with the head waits at most one
generation.

The victim of a demand miss is chosen among the legal ways that no tile of the
same request in the same set hits and that are not pinned. When that leaves
no way, a pinned way that is otherwise legal is taken, and its pin cleared.
Among the candidates an invalid way goes first, then the pseudo-LRU choice.
When no way is a candidate, the request waits in the tag stage. Every way that
a queued entry names becomes legal once the data stage passes that entry, and
a busy way once its fill has moved, so the wait ends.

Each queue entry holds, per channel and bank, the need bit, set, way and MSHR,
with the selection offsets and fractions of every footprint. Every way it
names takes the entry's generation as lastgen, and the pseudo-LRU state of
each set is updated for its ways in channel order.

2.4 Prefetch Probes
-------------------

The prefetch engine offers one tile per probe with two flags, listed in the
following table.

============  ==================================================================
Flag          Meaning
============  ==================================================================
next_buffer   The tile belongs to the armed flip buffer, otherwise to the buffer of
              the newest pixel pair
pin           Keep the line from victim choice
============  ==================================================================

``tag_prefetch_probe_ready`` is high in every cycle in which a read copy of
the probe's bank is free, provided that the probe slot is free or frees in
that cycle and more than 2 MSHRs (the reserve) are free. Copy c of a bank is
free when the tag stage accepts no demand request in that cycle, or when
channel c of the accepted request names no tile in the bank. The probe reads
the lowest free copy, so probes also use the cycles of a pixel path that
streams at one pair per cycle. A probe is decided in the next cycle as
follows.

1. A probe for a buffer without a number is dropped: next_buffer while no
   flip is armed or no number is claimed for it, or the current buffer before
   the first pixel pair or raster start after reset.
2. A probe that hits changes nothing, neither the replacement state nor the
   pin.
3. A probe for a tile that the demand request in the tag stage also names is
   dropped, because that request allocates it.
4. A probe with no candidate is dropped. Its candidates are the legal ways that
   are not pinned and that no tile of the demand request in the same set hits.
   A probe never takes a pinned way.
5. A probe waits while the demand request allocates in the probe's bank in
   that cycle, or while the free MSHRs would not exceed the reserve after that
   cycle's demand allocations. The probe slot stays full and the port is not
   ready while it waits.
6. Otherwise the probe allocates the line and an MSHR like a demand miss. It
   takes no queue entry, leaves refd and lastgen of the way unchanged and
   updates the pseudo-LRU state as most recently used.

A probe with the pin flag pins its line if the set has fewer than two pinned
ways, and allocates it unpinned otherwise. ``prefetch_tag_unpin`` clears every
pin in the cycle it is high. A pin written in the same cycle stays.

2.5 Buffer Numbers
------------------

Tags carry a 2-bit buffer number. A buffer is named by its base and pitch. The
window stage gives a pixel pair the number of its buffer, or claims a free
number for a new buffer, which invalidates every way that carries it. The
current buffer, which lookahead probes use, is the buffer of the newest pair.

At a raster start (``timing_frame_start``) the buffer that the first band will
read (``timing_frame_src``) becomes the current buffer before any pair of the
new frame arrives. The stage takes the number of that buffer if one is held
and otherwise claims a free one in the first cycle in which no pair claims
one. A pair that arrives first decides instead. Lookahead probes made between
the start and the first pair are therefore allocated, not dropped.

While ``timing_flip_valid`` is high the stage also claims a number for
``timing_flip_src``, in the first cycle in which neither a pair nor a raster
start claims one, and keeps that number from being claimed for anything else.
The flip never takes the number of the current buffer. A number is in use, and
cannot be claimed, while a request with it is between the window stage and the
queue, while the queue holds the last entry that used it, and while any MSHR
allocated under it is busy. The last condition keeps the fill address, which
is formed from the number's base when the fill issues, fixed for the whole
fill.

2.6 Data Stage
--------------

Each channel array of a bank holds 1,024 lines of 160 texel bits and the
line's poison bit, addressed by set and way. The data stage reads up to twelve
arrays per cycle, one per channel and bank. A complete fill is read from the
fill buffer into the move register, one line per cycle at most, with the head's
own fills first and otherwise the lowest complete MSHR. Each channel of the
held line is written into its array in the first cycle in which the data stage
does not read that array, so the three writes may take different cycles. When
the last one is done, the way's busy bit clears and the MSHR is freed in the
same cycle. A head that needs a busy line reads it from the move register when
the register holds it and waits otherwise. A head that needs two lines still
in the fill buffer waits for the first move to finish, so the fill buffer is
never read twice in a cycle.

The poison bit of a line is the OR of the error responses of its fill's two
beats. It is written with the data and read with it. A footprint is poisoned
when one of its texels that does not read as the border color lies in a
poisoned tile. ``cache_regs_poisoned_pixels`` is high, in the cycle after the
last window of a pair leaves, for each pixel that has a poisoned footprint in
any window of the pair.

2.7 Statistics
--------------

The statistics outputs of ``vgm_texel_cache`` are listed in the following
table. They are meant for the performance run and are not registers.

===============================  =====  ===================================================
Port                             Width  Meaning
===============================  =====  ===================================================
cache_stats_fill_issued          1      A fill address accepted by the AXI read master
cache_stats_probe_issued         1      A probe accepted by the tag stage
cache_stats_probe_fill           1      A probe that allocated a line and an MSHR
cache_stats_mshr_busy            7      MSHRs in use
cache_stats_pair_offered         1      A pair offered and the output not held by the
                                        filter, the clocks-per-pair cycle count
cache_stats_pair_accepted        1      A pair accepted
===============================  =====  ===================================================

3. Protocol Rules
=================

3.1 Line and MSHR States
------------------------

An MSHR passes through the states below. It is free again only after its fill
has been written into all three channel arrays.

==========  ==================================================  ===========================
State       Meaning                                             Left by
==========  ==================================================  ===========================
FREE        No fill                                             Allocation by the tag stage
ADDR        Address waiting for the AXI read master             Address accepted
FILL        Burst outstanding, beats go into the slot           Second beat
DONE        Both beats in the fill buffer                       Read into the move register
MOVE        In the move register, channel writes pending        Last channel write
==========  ==================================================  ===========================

3.2 Rules Fixed by the Models
-----------------------------

The architecture leaves the rules below open or states them only in part. Each
was fixed to write the models, and each rule marked with a counterexample
fails when it is relaxed (section 8).

=====  ============================================================  ================
Rule   Decision                                                      Counterexample
=====  ============================================================  ================
P-1    The read ID is freed by the fill's last beat. The fill slot   CE-3
       is freed when the data stage has put the line into every
       channel array or its write queue, which holds the data. A
       slot freed at the last beat can be reserved again while its
       line still waits for its point in the request order.
P-2    The pair at a probe line's mark is served only after that     CE-2
       line is written.
P-3    The pair at a probe line's mark also takes its own fill       CE-7
       lines from the fill buffer only after that probe line is
       written. The pair may have reallocated the probe's way, and
       a head that writes its own lines while it waits for its
       other fills would have them overwritten by the probe line.
P-4    A request that waits in the tag stage (for a read ID, a fill  CE-6
       slot or a queue entry) keeps the ways its channels hit or
       chose. A probe handled in such a cycle skips those ways as
       well as pinned ones, and is dropped when no way is left.
       Otherwise the probe's line, written at the waiting pair's
       mark, replaces a line that the pair reads.
P-5    A waiting request looks up again in every cycle only the      None
       channels still without a way, on the row as it stands, so a
       tile that a probe allocated meanwhile is a hit.
P-6    The victim skips every way that the same request hits or has  CE-5
       chosen.
P-7    The round-robin pointer moves to the way after the one        None
       taken, so a way skipped for one request is the first
       candidate of the next allocation.
P-8    A line is written into an idle array directly only while the  CE-9
       array's write queue is empty, and otherwise behind the
       queue, so two writes of one way (a way reallocated while its
       earlier line waits in the queue) land in request order.
P-9    A read takes the newest entry of its line from the array's    CE-8
       write queue.
P-10   A line that meets a read of an array whose write queue is     None
       full stays in the fill buffer for a cycle, and a head pair
       that needs it waits with it.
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
P-14   A number is armed once no queued pair and no pair in the tag  None
       stage uses it. Probe lines and fills of its old buffer may
       still be outstanding, because they are written in request
       order ahead of every later allocation of their ways.
=====  ============================================================  ================

Rules P-1, P-2, P-6, P-9, P-12 and P-13 restate Vignemale-LSR Architecture,
section 6, where P-1 adds the write queues and P-12 the lines allocated after
the flip. Rules P-3, P-4 and P-8 are missing from it, and the cache RTL needs
all three.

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
Reset                               Both       A reset clears every table and the read path
                                               (DR-22), outside the protocol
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
hits or has chosen, and the pair reads tiles A and B.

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
