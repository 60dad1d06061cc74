..
   ============================================================================
   cache_protocol.rst : texel cache miss, fill and eviction protocol
   ============================================================================

##############################################
Vignemale-LSR Texel Cache Protocol
##############################################

1. Description
==============

The texel cache of each eye serves window requests in order while misses are
filled out of order. The tag stage looks up one set per bank. On a miss it
picks a victim way, rewrites the tag at once and allocates an MSHR, whose fill
goes out as a two-beat AXI burst with the MSHR index as its ID. Each MSHR owns
one 64-byte slot of the fill buffer. A complete fill moves from its slot into
its bank, and the MSHR is freed when the move is done. The data stage serves
the request queue in order. Its head waits until every line it names is filled
in its bank or complete in the fill buffer, and it takes a line that is still in
the fill buffer from there.

The protocol was model-checked in Murphi before the cache RTL was final, at
the smallest size at which requests collide. The two models in ``dv/murphi``
check that every data-stage read returns the tile it asked for, that no fill is
lost or duplicated per MSHR, that entries leave in order and that the cache
always drains. Writing them fixed the rules of section 2, and the cache RTL
must follow these rules or the models must be rerun with its choices.

2. Protocol Rules
=================

2.1 Line and MSHR States
------------------------

A way of a set carries the tag fields listed in the following table.

============  =====================================================================
Field         Meaning
============  =====================================================================
valid         The tag names a tile of the buffer given by its buffer number
tile          Tile address
bufnum        Buffer number, 2 bits
pending       An MSHR is busy for this way, from allocation until the move is done
mshr          Index of that MSHR while pending is set
filled        The bank holds the line, set by the move
poison        The fill of the line had an error response on either beat
lastref       Sequence number of the last queue entry that named the way
============  =====================================================================

An MSHR passes through the states below. It is free again only after its fill
has been written into the bank.

==========  =============================================  ===========================
State       Meaning                                        Left by
==========  =============================================  ===========================
FREE        No fill                                        Allocation by the tag stage
ADDR        Address waiting for the AXI read master        Address accepted
FILL        Burst outstanding, beats go into the slot      Second beat
DONE        Both beats in the fill buffer                  Move read or data-stage take
MOVE        Mover has read the slot, bank write pending    Bank write
==========  =============================================  ===========================

2.2 Rules Fixed by the Models
-----------------------------

The architecture leaves the rules below open. Each was fixed to write the
models, and the rules marked with a counterexample fail when relaxed (section
6).

=====  ============================================================  ================
Rule   Decision                                                      Counterexample
=====  ============================================================  ================
P-1    "No fill outstanding" in the victim rule means that the way   CE-1
       has no busy MSHR. A way whose fill is complete in the fill
       buffer but not yet moved is not a legal victim.
P-2    The fill buffer is read one cycle before the bank write, so   CE-2
       the mover marks the MSHR as moving when it reads the slot.
       The data stage takes a line from the fill buffer only while
       its MSHR is DONE. A head that finds it moving waits for the
       bank write and then reads the bank. A design in which only
       the mover reads the slot, and the head is forwarded from the
       move register, meets the rule as well.
P-3    The invalidation at a flip clears valid on every way of the   CE-3
       recycled buffer number, pending or not. The move sets filled
       and clears pending but never writes valid.
P-4    A fill is poisoned when either beat has SLVERR or DECERR.     None
       The poison bit is written by the move or the take, together
       with the data, and cleared at allocation. A read returns the
       poison bit from the same place as the data.
P-5    The AXI ID of an MSHR is reused only after the MSHR is free,  None
       so a beat always finds its MSHR in FILL. A beat in any other
       state is a protocol error.
P-6    The last reference is a sequence number modulo 2^k with the   None
       queue depth below 2^k. A way is referenced while
       (lastref − head) mod 2^k is less than the queue count. A
       stale value, including the reset value, can look live again
       after the count wraps, which only delays the eviction.
P-7    The tag stage decides on the tag, MSHR and queue state at     None
       the start of its cycle. A way freed or an entry popped in
       the same cycle is seen one cycle later.
P-8    A fill move waits while the data stage reads the same macro   None
       row of the bank. The row is taken as the way, because the
       line address within a bank is way × 256 + set. Blocking the
       move on any read of the bank also passes.
P-9    Victim choice among legal ways is free. The models try every  None
       legal way, so the results hold for any replacement policy.
P-10   A prefetch allocates only while the demand reserve of MSHRs   None
       is free, takes no queue entry and leaves lastref unchanged.
=====  ============================================================  ================

The interface specification says that a fill move waits for a data-stage read
of the same bank. Rule P-8 narrows this to the macro row, and both versions
passed the pipeline model.

3. Models
=========

3.1 Size
--------

Both models use the smallest cache at which requests collide. It is listed in
the following table.

=========================  =====  =================================================
Item                       Size   Reason
=========================  =====  =================================================
Banks                      1      The banks share only the MSHR pool and the queue
Sets                       1      Collisions happen within one set
Ways                       2      Two live lines and a victim choice
Tiles of the set           3      One more than the ways, to force eviction
MSHRs                      2      Two fills outstanding, returning in either order
Request queue              3      Hits behind a miss and a full queue
Beats per fill             2      As on the AXI port
Buffer numbers             2      A flip always recycles a number
=========================  =====  =================================================

One bank is enough because a window request names at most one line per bank
and the banks never exchange lines. A request that touches several banks waits
for the slowest of its lines, which the single-bank head already does for its
one line. The pool of MSHRs and the queue, which the banks share, are modeled
in full.

Tile contents are tracked by identity. In the message model the data of a line
is the pair (image, tile), where the image is a ghost number that changes at
every flip. The pipeline model carries the tile and buffer number with the data
and a ghost stale bit, which a flip sets on every copy of data whose buffer
number it recycles. In both models a ghost copy of the error response travels
with the data, so the poison bit can be checked against it. Tiles are a
scalarset, and both models run with symmetry reduction over them. The message
model also treats ways and MSHRs as symmetric.

3.2 Message Model
-----------------

``vgm_cache_msg.m`` has one rule per message between the tag stage, the MSHRs,
the AXI read master, the fill buffer, the mover and the data stage. Rules fire
in any order, so every interleaving of the units is explored. A message that
arrives in a state that does not expect it stops the run with an ``error``
statement. The messages are listed in the following table.

===================  ==============================  ====================================
Message              From, to                        Unexpected when
===================  ==============================  ====================================
Allocate             Tag stage, MSHR                 MSHR not FREE
Address              MSHR, AXI read master           A burst on the ID is outstanding
Read beat            AXI read master, fill buffer    MSHR not in FILL
Move read            Mover, fill buffer              Never, the rule fires only in DONE
Move write           Mover, bank and MSHR            MSHR not in MOVE, or the way waits
                                                     for another MSHR
Take                 Data stage, fill buffer         Never, the rule fires only in DONE
Read                 Data stage, filter              Tile or poison differs from the
                                                     request
===================  ==============================  ====================================

The tag stage issues demand hits, demand misses and prefetch misses for any of
the three tiles, and a flip can take any buffer number that no queued entry
uses. Beats of one ID arrive in order and beats of different IDs interleave,
each with or without an error response. Whether a way is still referenced is
kept as an exact count of queued entries in this model.

3.3 Pipeline Model
------------------

``vgm_cache_pipe.m`` has one rule, a clock cycle, whose parameters are the
inputs of that cycle: a new request for one of the tiles or none, an R beat
for one of the MSHRs with or without an error, the filter's ready, a flip and
the victim way. Within the cycle the data stage, the mover, the tag stage, the
address issue and the beat are evaluated on the state at the start of the
cycle, and the writes are applied at its end. The model holds every table of
the cache: the tags with valid, tile, buffer number, pending MSHR, filled bit,
poison bit and last-reference sequence number, the MSHR table with its
fill-buffer slots, the request queue with the way, buffer number and sequence
number of each entry, and the last sequence number of each buffer number. A
flip input recycles a buffer number whose last entry has left the queue, by
the same comparison as for ways, and invalidates its ways.

It contains only the stalls and bypasses that the architecture states. The tag
stage stalls when the queue is full, when no way is a legal victim and when no
MSHR is free. The head waits until its line is filled or complete in the fill
buffer, and takes a complete line from the fill buffer while writing it into
the bank. One move per cycle goes into the bank, and never into a row that the
data stage reads in that cycle. Sequence numbers are taken modulo 4, so they
wrap after four entries against a queue of three.

4. Properties
=============

The properties checked by each model are listed in the following table.

====================================  ====================================================  =========
Property                              Check                                                 Models
====================================  ====================================================  =========
Right tile                            Every data-stage read returns the tile of the buffer  Both
                                      its entry asked for, with the poison bit of its fill
Fill not lost or duplicated           Each pending way names one busy MSHR and each busy    Both
                                      MSHR its way, beats are counted once, allocation
                                      only of a free MSHR, move only of a moving MSHR
Queued way holds its tile             Every queued entry's way still holds its tile and is  Both
                                      pending or filled
Last reference covers the queue       Every queued entry's way reads as referenced          Pipeline
In order                              The popped entry carries the head sequence number     Pipeline
No deadlock                           No state without an enabled rule, which holds         Both
                                      trivially in the pipeline model
Drains                                From every state a state is reachable with an empty   Both
                                      queue and every MSHR free (liveness)
Idle cache takes a request            With an empty queue and no busy MSHR a request hits   Pipeline
                                      or has a legal victim
====================================  ====================================================  =========

4.1 Review Findings
-------------------

The architecture review findings on the cache are covered by the models as
listed in the following table.

=====  ===========================================================================
ID     Coverage
=====  ===========================================================================
DR-0   Not covered. The cache size is a capacity question, and the models use the
       smallest size at which requests collide.
DR-3   The MSHRs form one pool shared by every request, and prefetch keeps a
       reserve for demand (message model).
DR-4   Every beat finds a slot in its MSHR's state FILL, so the fill buffer never
       refuses a beat. Moves wait for the macro row and the cache still drains
       (both models).
DR-7   Two buffer numbers are recycled by flips. A way with a busy MSHR or a
       queued reference is never a victim (P-1, CE-1), and the flip invalidation
       covers pending ways (P-3, CE-3).
DR-9   Not covered. The paired queue halves are left out (section 5).
=====  ===========================================================================

5. Omissions
============

The models leave out the parts of the cache listed in the following table.

==================================  =========  =====================================================
Left out                            Models     Reason or coverage
==================================  =========  =====================================================
Several banks and sets              Both       Section 3.1
Window computation, selection       Both       Datapath, covered by the cache testbench
Queue halves and pair access        Both       Throughput structure without protocol state,
                                               covered by the cache testbench case ``cache_dr9``
Prefetch                            Pipeline   In the message model. Not built in this release.
Two-cycle move                      Pipeline   In the message model, where CE-2 was found
Flip-prefetch pinning               Both       Not built in this release
Address backpressure (ARREADY)      Pipeline   Addresses are accepted at once, the message model
                                               accepts them at any later time
Reset                               Both       A reset clears every table, outside the protocol
Sequence number width of the RTL    Pipeline   Checked at modulo 4 against a queue of 3, the rule
                                               P-6 is the same at any width
==================================  =========  =====================================================

6. Results
==========

The runs of ``make model`` gave the results in the following table. They were
measured with rumur 2025.02.02 on two threads. The verifier stops at the first
error, so a run that finds a counterexample explores only part of the space.

=====================================  ==========  ============  =========  ==========================
Run                                    States      Rules fired   Time       Result
=====================================  ==========  ============  =========  ==========================
Message model                          181,628     768,698       9 s        No error, liveness proved
Pipeline model                         450,644     4,476,488     170 s      No error, liveness proved
Pipeline model, P-3 relaxed            450,644     4,476,488     171 s      No error
Message model, P-1 relaxed             439         883           below 1 s  CE-1
Message model, P-2 relaxed             364         783           below 1 s  CE-2
Message model, P-3 relaxed             9,224       25,910        below 1 s  CE-3
=====================================  ==========  ============  =========  ==========================

The three relaxed runs of the message model are repeated by ``make
model-cex``, which passes only if each still finds its counterexample. Their
state counts vary from run to run, because two threads search in parallel and
the run stops at the first error found. The pipeline run with P-3 relaxed was
made once with ``run_model.sh`` and is not part of either target. It passes
because the pipeline model has no prefetch. A demand fill always moves before
the data stage passes its entry, so no pending way carries a buffer number that
a flip recycles.

Two earlier forms of the models ran without symmetry reduction. The message
model took 2,574,944 states and 146 s. The pipeline model, with the request
queue as a ring and the flips tracked by ghost image numbers, had passed 1.6
million states in 240 s with its search queue still growing, and was recast in
the form described here.

7. Counterexamples
==================

Each counterexample below is a stimulus for the cache testbench. The expected
outcome is the one that rules P-1 to P-3 give. CE-1 and CE-3 need a line
allocated without a queue entry, which only prefetch makes, so they apply once
prefetch is built. CE-2 applies to the demand path of this release.

7.1 CE-1, Victim Before the Move
--------------------------------

A prefetch allocates tile A to way 0 with MSHR 0. Both beats return, and the
move is held off because the data stage reads the macro row of way 0 in every
cycle. A demand miss to tile B of the same set then picks way 0 as its victim
and allocates MSHR 1, because the fill of way 0 is no longer outstanding on
the AXI port. MSHR 0 still holds way 0, and its move will write tile A over the
line that tile B's entry reads.

Test ``cache_victim_before_move``: prefetch tile A of set S, return its fill,
keep the macro row of its way busy with a stream of hits to other sets in the
same way, then send demand misses to two more tiles of set S. Every pair must
read its own tiles, and the tag stage must stall until the move is done.

7.2 CE-2, Take During the Move
------------------------------

A demand miss on tile A allocates way 1 with MSHR 1, and its entry reaches the
head of the queue. Both beats return. In the same cycle the mover reads the
slot of MSHR 1 and the head takes the line from the fill buffer, writes it into
the bank and frees MSHR 1. The mover's bank write then arrives for an MSHR that
is free, or already allocated to another miss, whose fill is lost.

Test ``cache_take_during_move``: misses whose fills return while their entries
wait at the head, with the line buffer ready, so the head and the mover reach
the slot in the same cycle. Run it with random latency and check that every
MSHR is allocated and freed once per fill and every pair reads its tiles.

7.3 CE-3, Flip over a Pending Prefetch
--------------------------------------

A prefetch allocates tile A under buffer number 1 and its fill stays
outstanding. Two flips follow, the second of which recycles number 1 for a new
buffer. The invalidation skips the way because its fill is pending. The fill
lands, and a demand request for tile A of the new buffer hits the way and
reads the texels of the old buffer.

Test ``cache_flip_pending_prefetch``: prefetch tiles of the armed buffer with
long fill latency, replace the flip before it is taken so that its buffer
number is recycled, and request the same tile addresses from the new buffer.
Every pair must read the new buffer.

8. Running the Models
=====================

``make model`` generates, builds and runs both models and fails on any error,
a time-out of five minutes or a missing result. ``make model-cex`` runs the
message model with each of the rules P-1 to P-3 relaxed. The script
``dv/murphi/run_model.sh`` sets a design-choice constant in a copy of the
model, for example ``dv/murphi/run_model.sh dv/murphi/vgm_cache_msg.m
build/murphi expect-error TAKE_INTERLOCK=false``. Traces are written to
``build/murphi``. Neither target is part of CI.
