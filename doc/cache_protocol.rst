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

The protocol was model-checked in Murphi at the smallest size at which
requests collide. The two models in ``dv/murphi`` check that every data-stage
read returns the tile it asked for, that no fill is lost or duplicated per
MSHR, that a tile is never allocated twice, that entries leave in order and
that the cache always drains. The rules of sections 2 and 3 were fixed while
writing them, and the cache RTL follows these rules.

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

The architecture leaves the rules below open. Each was fixed to write the
models, and the rules marked with a counterexample fail when relaxed (section
7).

=====  ============================================================  ================
Rule   Decision                                                      Counterexample
=====  ============================================================  ================
P-1    "No fill outstanding" in the victim rule means that the way   CE-1
       is not busy. A way whose fill is complete in the fill buffer
       but not yet moved into all three arrays is not a legal
       victim.
P-2    The fill buffer is read only into the move register, and the  CE-2
       head is forwarded from that register. The message model's
       variant, in which the head takes a DONE line itself, needs
       the interlock that it never takes a line the mover has read.
P-3    The invalidation at a claim clears valid on every way of the  CE-3
       number, busy or not. A move clears busy and never writes
       valid. In the RTL no busy way carries a claimed number
       (section 2.5), so the rule is kept for safety.
P-4    A fill is poisoned when either beat has SLVERR or DECERR.     None
       The poison bit is written with the data into every channel
       array and read from the same place as the data.
P-5    The AXI ID of an MSHR is reused only after the MSHR is free,  None
       so a beat always finds its MSHR in FILL.
P-6    Last references are generations that restart only after       None
       every entry of the generation has left (section 2.3), so a
       stale reference never looks live.
P-7    The tag stage decides on the tag, MSHR and queue state at     None
       the start of its cycle. A way freed or an entry popped in
       the same cycle is seen one cycle later.
P-8    A channel's move waits while the data stage reads that        None
       channel's array of the bank.
P-9    Victim choice among the candidates is free. The models try    None
       every candidate, so the results hold for any replacement
       policy.
P-10   A probe allocates only while more than the reserve of MSHRs   None
       is free after the cycle's demand allocations, takes no queue
       entry and leaves the last reference unchanged.
P-11   The victim of a demand miss excludes every way that a tile    CE-4
       of the same request in the same set hits.
P-12   Equal tiles of one request allocate once. Without merging     None
       the second channel hits the first one's line one cycle
       later, which costs a cycle but stays correct.
P-13   One allocation per bank and cycle. With two per cycle in one  CE-5
       set, the second victim must exclude the first one's way.
P-14   A demand miss with no other candidate takes a pinned way.     CE-6
P-15   A probe never takes a pinned way and never a way that the     None
       demand request in the tag stage hits.
P-16   A probe for a tile that the demand request names is dropped.  None
       The model passes without this rule too, because demand has
       the bank's write port and a probe's candidates are a subset
       of the demand's.
=====  ============================================================  ================

4. Models
=========

4.1 Message Model
-----------------

``vgm_cache_msg.m`` has one rule per message between the tag stage, the MSHRs,
the AXI read master, the fill buffer, the mover and the data stage, for one
bank and one set of two ways, three tiles, two MSHRs, a request queue of three
entries, two-beat fills and two buffer numbers. Rules fire in any order, so
every interleaving of the units is explored. A message that arrives in a state
that does not expect it stops the run with an ``error`` statement. The tag
stage issues demand hits, demand misses and prefetch misses, a flip can take
any buffer number that no queued entry uses, and beats of different IDs
interleave with or without an error response. The message model checks the
poison bit against a ghost copy of the error response and the flip rules
against a ghost image number.

4.2 Pipeline Model
------------------

``vgm_cache_pipe.m`` models the tag stage, the probe slot, the MSHRs, the move
register, the channel arrays and the queue clock by clock, at the size given in
the following table.

=========================  =====  =================================================
Item                       Size   Reason
=========================  =====  =================================================
Banks and sets             1      Collisions happen within one set
Ways                       2      A hit way, a victim and a pinned way collide
Channels per request       2      Two channels can hit and miss in one set
Tiles of the set           3      One more than the ways, to force eviction
MSHRs                      2      Two fills outstanding, moved in either order
Request queue              2      Hits behind a miss and a full queue
Generations                4      The fewest that restart safely with two entries
Pins per set               1      Half the ways, as two of four in the RTL
MSHR reserve               0      Probes need a free MSHR after demand
Beats per fill             1      Beat order is covered by the message model
=========================  =====  =================================================

The placement rules fire independently, so a request and a probe can enter
at the same clock edge, as they do in the RTL when the probe finds a free read
copy. One rule is a clock cycle, whose parameters are the inputs of that cycle: an R
beat, the filter's ready, the complete fill loaded into the move register, the
victim among the candidates, the probe's victim and an unpin pulse. Two more
rules place a new request (any two tiles, equal tiles included) or a new probe
(any tile, pinned or not) into the empty tag-stage registers, as if accepted at
the last clock edge. Within a cycle the data stage, the channel moves, the tag
stage and the probe are evaluated on the state at the start of the cycle, and
the writes are applied at its end. The model holds the tags with valid, tile,
busy, MSHR, refd, lastgen and pin, the MSHRs, the move register with its
pending channel writes, both channel arrays and the queue.

5. Properties
=============

The properties checked by each model are listed in the following table.

====================================  ====================================================  =========
Property                              Check                                                 Models
====================================  ====================================================  =========
Right tile                            Every data-stage read returns the tile its entry      Both
                                      asked for, in the message model with the poison
                                      bit of its fill
Fill not lost or duplicated           Each busy way names one busy MSHR and each busy       Both
                                      MSHR its way, allocation only of a free MSHR, beats
                                      only into an MSHR in FILL
Queued way holds its tile             Every queued entry's ways still hold its tiles        Both
Last reference covers the queue       Every queued entry's ways read as referenced          Pipeline
One way per tile                      No two valid ways hold the same tile                  Pipeline
Pin limit                             No more pinned ways in a set than the limit           Pipeline
In order                              The popped entry is the oldest                        Both
Drains                                From every state a state is reachable with an empty   Both
                                      queue, empty tag-stage registers and every MSHR
                                      free (liveness)
====================================  ====================================================  =========

5.1 Review Findings
-------------------

The architecture review findings on the cache are covered as listed in the
following table.

=====  ===========================================================================
ID     Coverage
=====  ===========================================================================
DR-3   One pool of MSHRs for all banks with a reserve for demand (both models).
       Clocks per pair of full-width cold lines are reported by
       ``cache_perf_rot0`` and ``cache_perf_rot20``. With lookahead prefetch
       over 32 paced lines, ``cache_pf_perf_steady_rot0`` and
       ``cache_pf_perf_steady_rot20`` report them from line 12 on, with the
       demand and probe fills, probe outcomes and MSHR occupancy per line.
DR-4   Every beat has a slot, moves wait only for reads of their own array, and
       the cache drains (both models, ``cache_dr4``).
DR-7   Buffer numbers are recycled only when unused (message model,
       ``cache_dr7``, ``cache_flip_probe``).
DR-9   ``cache_dr9`` streams hits at every queue occupancy.
DR-10  One request per pair with three channel windows (``cache_hit_separation``,
       ``cache_hit_separation_rot20``).
DR-12  Last references and replacement state in flops, three lookups per bank
       per cycle (the same two cases, at 16 and 32 texels).
DR-13  Victim exclusion, allocation in order, lookups that see writes in flight
       and the pinned-way fallback (pipeline model, ``cache_hit_miss_set``,
       ``cache_channel_set``, ``cache_probe_collide``, ``cache_pin_limit``).
DR-15  Channel moves only into arrays not being read, one fill-buffer line per
       cycle (pipeline model, ``cache_dr4``, ``cache_take_during_move``).
=====  ===========================================================================

6. Omissions
============

The models leave out the parts of the cache listed in the following table.

==================================  =========  =====================================================
Left out                            Models     Reason or coverage
==================================  =========  =====================================================
Several banks and sets              Both       Banks share only the MSHR pool and the queue
Third channel                       Pipeline   Two channels collide in one set as three do
Window computation, selection       Both       Datapath, covered by the cache testbench against its
                                               own window rule
Queue halves and pair access        Both       Throughput structure without protocol state,
                                               covered by ``cache_dr9``
Buffer numbers and flips            Pipeline   In the message model. The RTL keeps a number in use
                                               while any fill for it is outstanding
Poison                              Pipeline   In the message model
Two-beat fills                      Pipeline   In the message model
Address backpressure (ARREADY)      Pipeline   Addresses are accepted at once, the message model
                                               accepts them at any later time
Generation width of the RTL         Pipeline   One entry per generation modulo 4, against 128
                                               entries modulo 8 in the RTL; the restart rule is
                                               the same
Reset                               Both       A reset clears every table, outside the protocol
==================================  =========  =====================================================

7. Results
==========

The runs of ``make model`` and ``make model-cex`` gave the results in the
following table, measured with rumur 2025.02.02 on two threads. The verifier
stops at the first error, so a run that finds a counterexample explores only
part of the space, and its state count varies from run to run.

=========================================  ==========  ============  =========  ===============================
Run                                        States      Rules fired   Time       Result
=========================================  ==========  ============  =========  ===============================
Message model                              181,628     768,698       12 s       No error, liveness proved
Pipeline model                             593,801     2,306,172     205 s      No error, liveness proved
Message model, P-1 relaxed                 459         974           below 1 s  CE-1
Message model, P-2 relaxed                 771         1,716         below 1 s  CE-2
Message model, P-3 relaxed                 5,807       14,731        below 1 s  CE-3
Pipeline model, P-11 relaxed               1,981       3,874         below 1 s  CE-4
Pipeline model, P-13 relaxed               11          37            1 s        CE-5
Pipeline model, P-14 relaxed               593,801     2,306,172     173 s      CE-6, liveness violated
=========================================  ==========  ============  =========  ===============================

Rules P-12 and P-16 were also relaxed once each with ``run_model.sh``. Both
runs pass, as section 3.2 says, with 578,753 states in 139 s and 610,937
states in 141 s. The pipeline model offers an unpin only while
no request waits in the tag stage, because the engine releases pins after the
flip band's first line has passed the data stage, which can depend on that
request. With unpin offered at any time, P-14 relaxed passes, since the unpin
ends the wait.

8. Counterexamples
==================

Each counterexample is a stimulus for the cache testbench, whose expected
outcome is the one that the rules give.

8.1 CE-1, Victim Before the Move
--------------------------------

A prefetch allocates tile A to way 0 with MSHR 0. Both beats return, and the
move is held off because the data stage keeps reading the arrays. A demand
miss to tile B of the same set picks way 0, because its fill is no longer
outstanding on the AXI port, and MSHR 0's move later writes tile A over tile
B's line. Tests ``cache_victim_before_move`` and ``cache_probe_collide``:
misses and probes on eight tiles of one set and bank with a ready filter, every
pair reading its own tiles.

8.2 CE-2, Take During the Move
------------------------------

The head takes a complete line from the fill buffer in the cycle in which the
mover reads it, writes it and frees the MSHR, and the mover's later write lands
on a free or reallocated MSHR's way. Test ``cache_take_during_move``: misses
whose fills return while their entries wait at the head.

8.3 CE-3, Claim over a Pending Prefetch
---------------------------------------

A prefetch allocates tile A under buffer number 1 and its fill stays
outstanding. The number is claimed for a new buffer, the invalidation skips the
busy way, and a request for tile A of the new buffer hits it and reads the old
buffer. Test ``cache_flip_probe``: probes into an armed flip that is replaced
while their fills are outstanding, then probes and pairs of the new buffer at
the same tiles, which must read the new buffer without a further fill. Only a
tile whose probe was dropped for want of a legal way (rule 4 of section 2.4)
may be fetched again by demand.

8.4 CE-4, Victim Hit by the Same Request
----------------------------------------

Channel 0 hits tile A in way 0, the least recently used way, and channel 1
misses tile B of the same set. Way 0 is legal because the request has not yet
written its last reference. Without P-11 tile B replaces tile A and channel 0
reads tile B. Test ``cache_hit_miss_set``: red and green hit a set's
replacement choice while blue misses in the set, and the reverse, with one fill
for the missing tile and none for the hit one.

8.5 CE-5, Two Allocations in One Cycle
--------------------------------------

With two allocations per set and cycle, two channels missing tiles A and B of
one set both pick the only candidate way, and tile B's tag overwrites tile A's
while both MSHRs are busy. The RTL makes one allocation per bank and cycle, and
``cache_channel_set`` sends requests whose channels miss different tiles of one
set.

8.6 CE-6, Pinned Ways Block a Miss
----------------------------------

One way is pinned and the other is hit by the request itself, whose second
channel misses. Without P-14 no way is ever a candidate, and the tag stage
waits forever. Test ``cache_pin_limit``: pins at the limit of two of four ways,
demand thrashing the unpinned ways, a request with three misses in the set, a
third pin that is not kept and an unpin that releases the others.

9. Running the Models
=====================

``make model`` generates, builds and runs both models and fails on any error,
a time-out of five minutes or a missing result. ``make model-cex`` runs each
model with one rule relaxed and passes only if each run still finds its
counterexample. The script ``dv/murphi/run_model.sh`` sets a design-choice
constant in a copy of the model, for example ``dv/murphi/run_model.sh
dv/murphi/vgm_cache_pipe.m build/murphi expect-error EXCLUDE_OWN_WAYS=false``.
Traces are written to ``build/murphi``. Neither target is part of CI.
