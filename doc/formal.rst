..
   ============================================================================
   formal.rst : SymbiYosys proofs, sizes and results
   ============================================================================

##############################################
Vignemale-LSR Formal Proofs
##############################################

1. Description
==============

Six units carry SymbiYosys proofs of the properties that simulation reaches
least easily: the read-ID and fill-slot file of the texel cache
(``vgm_cache_rid``), the window stage of the texel cache
(``vgm_cache_window``), the rate buffer of the slice encoder
(``vgm_enc_rate_buffer``), the register block (``vgm_regs``), its commit
sequencer (``vgm_regs_bank``) and the AXI read master (``vgm_axi_rd``). Each
proof reads the unchanged unit under a harness in ``dv/formal``. The harness
drives the unit's inputs from free variables, holds the environment rules as
assumptions, keeps its own record of what the unit was given and asserts the
unit's state and outputs against that record.

Every property of the other units is also a concurrent SVA assertion in the
unit's bound checker under ``rtl/checkers``, which runs in every unit and
top-level simulation. The tables of section 2 name the assertion of each
property, and ``make formal-twins`` runs these assertions on the broken copies
of section 6 in Verilator. The window-stage properties (section 2.6) are written
from the interface specification alone and name no checker assertion. The
broken copies of the window stage name assertions of its checker, which state
the stage's own number rules.

The commit sequencer takes the width of a bank as a parameter. Its proof runs
at 3 bits, the small size, and at 189 bits, the width of the register block's
shadowed bank.

The read-ID file and the rate buffer take their sizes from the packages, not
from parameters. A small proof therefore reads a copy of ``vgm_pkg``,
``vgm_cache_pkg`` or ``vgm_enc_pkg`` with a few constants changed, written to
``build/formal`` by ``dv/formal/run.sh`` on every run. The script stops if a
constant it changes is no longer found in the package. The unit source is
always the file under ``rtl``.

Data that does not steer control is cut with Yosys ``cutpoint``, so the
solver picks it freely every cycle. In the read-ID file these are the tile and
buffer number of each queued request, the buffer number of each slot with the
held count per number, and the fill address pipeline. In the rate buffer it is
the word RAM. No property covers the value of a fill address or of a stored
word.

The proofs run with ``make formal``. A proof passes only on a PASS from
SymbiYosys within 3,600 s. FAIL, UNKNOWN, an error or a time-out fails the
target. ``make formal-broken`` runs the same properties on broken copies of the
units (section 6).

2. Properties
=============

2.1 Read-ID and Fill-Slot File
------------------------------

The harness plays the tag stage, the AXI read master and the data stage. It
keeps one record per read ID of whether it is in flight, whether its fill
request was taken, whether its first beat arrived, which slot it fills and
whether a flip probe allocated it, and one record per slot of whether it is
held, whether its fill ended and whether a flip probe allocated it. The
properties and their assertions in ``vgm_cache_rid_checker`` are listed in the
following table.

===============  ====================================================================  ================================================================================================
Property         Assertion                                                             Checker assertion
===============  ====================================================================  ================================================================================================
Offer idle       every read ID and slot offered within its free count is idle          ``a_rid_offer_idle``, ``a_slot_offer_idle``
Offer distinct   the offered read IDs within the free count differ, as do the slots    ``a_rid_offer_distinct``, ``a_slot_offer_distinct``
Complete filled  a slot is complete only while held and after its fill's last beat     ``a_slot_complete_filled``
Fill once        ``cache_axi_fill_valid`` names an in-flight ID not yet requested      ``a_fill_once``, ``a_one_request_per_alloc``
Fill kept        queued and pipelined requests equal the in-flight unrequested IDs     ``a_fill_kept``
Free list exact  each free ring holds exactly the idle read IDs or slots, each once    ``a_rid_ring_unique``, ``a_rid_free_or_flight``, ``a_slot_ring_unique``, ``a_slot_free_or_held``
Order exact      the two request queues and the pipeline hold each unrequested ID      ``a_rid_order_once``, ``a_rid_order_kind``
                 once, no other, each on the path of its kind
Slot state       each in-flight ID keeps its slot, and complete is held and filled     ``a_rid_slot_kept``, ``a_slot_complete_exact``
Flip kind        a fill request is marked flip exactly when a flip probe allocated it  ``a_fill_flip_kind``
Flip counts      the flip counts equal the read IDs and slots that flip probes hold    ``a_flip_rid_count``, ``a_flip_slot_count``
Flip behind      a flip request leaves its queue only while no demand request waits    ``a_flip_after_demand``, ``a_flip_one_in_flight``
                 in the other, and at most one flip request is past the queues
===============  ====================================================================  ================================================================================================

Complete filled, together with the data stage freeing only a complete slot,
means that a slot is freed at most once per allocation and only after both
beats of its fill. Fill once and Fill kept together mean that each allocation
puts exactly one request in order and that none is dropped. Free list exact,
Order exact and Slot state are the invariants that make the k-induction close,
together with the record of the flip mark per read ID and slot. In simulation the
checker's record counts the copies of every ID in the live part of each ring
and of the request order, so that Free list exact also states that every read
ID is either free or in flight, exactly once.

2.2 Rate Buffer
---------------

The harness plays the bit packer and the packer. It records the full and the
coded size of every complete chunk and the words of the buffer in use. The
properties and their assertions in ``vgm_enc_rate_buffer_checker`` are listed
in the following table.

===============  =====================================================================================================  ========================================
Property         Assertion                                                                                              Checker assertion
===============  =====================================================================================================  ========================================
Occupancy bound  words in use never exceed ``RATE_DEPTH``, and a word is written only below it                          ``a_used_bound``, ``a_no_overflow``
Occupancy match  ``write_ptr_q - release_ptr_q`` equals the recorded words in use                                       ``a_used_match``
Room             ``rate_ctl_room`` equals, one cycle late, room for a whole chunk and a free end-pointer slot           ``a_room_matches``
Chunk bound      complete chunks never exceed ``CHUNK_FIFO_N`` and equal ``chunk_count_q``                              ``a_count_bound``, ``a_chunk_count``
Avail            ``enc_pack_chunk_avail`` is high exactly while a complete chunk waits and the RAM port is not writing  ``a_avail_matches``
Complete read    a read happens only with a complete chunk waiting, inside the oldest one                               ``a_no_underflow``, ``a_read_available``
End pointers     every waiting chunk's end pointer equals the release pointer plus the sizes up to it                   ``a_end_pointers``
===============  =====================================================================================================  ========================================

Occupancy bound is the overflow check. Complete read, with the release pointer
advancing by whole chunks, is the underflow check and shows that the packer
reads only complete chunks. For Occupancy match and End pointers the checker
keeps its own record of the full size of every waiting chunk, taken from
``bitpack_rate_chunk_words`` at chunk done, and of the words written to the
chunk in progress. The proof also compares the coded words of every waiting
chunk, which no concurrent assertion does.

2.3 Register Block
------------------

The proof covers the whole register block at full size, with both eyes'
rollovers free in every cycle. The harness pairs write address and data
phases in order, as AXI4-Lite requires, counts a write as accepted when its
response is raised and counts the COMMIT writes answered OKAY. The checker
pairs the phases at the unit's ports in the same way, so ``a_epoch_accepted``
does not rely on the unit's own decode of a COMMIT. The properties and their
assertions in ``vgm_regs_checker`` are listed in the following table.

==============  ==========================================================================================================================  ====================
Property        Assertion                                                                                                                   Checker assertion
==============  ==========================================================================================================================  ====================
Epoch count     EPOCH plus COMMIT_PENDING equals the writes to CTRL (0x008) with ``wstrb[0]`` and ``wdata[0]`` set that were answered OKAY  ``a_epoch_accepted``
Response order  a response is raised only for a write whose two phases were both taken                                                      ``a_response_order``
Phase lead      neither phase runs more than two writes ahead of the responses                                                              ``a_phase_lead``
Epoch read      a read of EPOCH (0x018) returns the count at the cycle the read was taken                                                   ``a_epoch_read``
==============  ==========================================================================================================================  ====================

Epoch count rules out both a missed and an extra increment, shows that a
COMMIT refused with SLVERR changes neither EPOCH nor the pending state, and
shows that a write to any other address or without the strobe leaves both
unchanged. The k-induction closes with invariants that tie the record to the
unit's holding registers (the oldest record entry is the held phase or, in
the response cycle, the write that fired) and to the commit decision of the
firing cycle. They are left out of the broken-copy runs (section 6).

2.4 Commit Atomicity
--------------------

The harness drives the commit sequencer with a free shadow bank per eye, a free
COMMIT request and free rollovers of both eyes. It keeps its own record of the
commits written from the rules of the interface specification, section 8.5: the
bank of the last accepted COMMIT, the eyes that have taken it, each eye's
active bank and the number of commits both eyes have taken. A COMMIT is
accepted when none is pending. A disabled eye takes it in its own cycle, and an
enabled eye at its first rollover after that cycle. The properties and their
assertions in ``vgm_regs_checker``, which keeps the same record, are listed in
the following table.

===========  =====================================================================================================================  ==========================================
Property     Assertion                                                                                                              Checker assertion
===========  =====================================================================================================================  ==========================================
Active bank  every eye's active bank equals the recorded bank of the last commit it took                                            ``a_active_bank``
Next bank    the bank offered for an eye's next rollover is the pending bank until the eye takes it, and its active bank otherwise  ``a_next_bank``
Epoch count  EPOCH equals the number of commits both eyes have taken                                                                ``a_epoch_applied``
Epoch tag    the epoch tag offered to the eyes is the low 4 bits of that count plus the pending commit                              ``a_epoch_tag``
Applied      the commit-done pulse is high exactly in the cycle the second eye takes the bank                                       ``a_applied``
Pending      COMMIT_PENDING equals the record, and a COMMIT is refused exactly while one is pending                                 ``a_pending_record``, ``a_reject_pending``
===========  =====================================================================================================================  ==========================================

Active bank is the atomicity property. No eye ever runs with a bank that mixes
two commits, takes a bank twice or skips one, and no eye takes a commit in the
cycle of the COMMIT itself unless it is disabled. Two induction invariants
equal the unit's taken flags and pending bank to the record.

2.5 AXI Read Master
-------------------

The harness plays the two eyes' fill and mesh requesters and the
interconnect. It derives the ARID of every request it hands over and records
each ARID as granted at the requester handshake, sent at the AR handshake and
closed at its last beat. The properties and their assertions in
``vgm_axi_rd_checker`` are listed in the following table.

==================  ===================================================================  =====================================
Property            Assertion                                                            Checker assertion
==================  ===================================================================  =====================================
One grant           at most one requester handshake is taken per cycle                   ``a_one_grant``
One burst per ARID  ``m_axi_arvalid`` carries an ARID that was granted and not yet sent  ``a_ar_granted``, ``a_ar_one_per_id``
Sent granted        every sent ARID is also granted                                      ``a_sent_granted``
Flip last           a flip-prefetch fill is taken only while no mesh request and no      ``a_flip_behind_demand``
                    other fill request of either eye waits
==================  ===================================================================  =====================================

One burst per ARID means that every request goes out exactly once, under the
ARID of its own eye and read ID or mesh tag, and never while a burst of that
ARID is open. The flip mark of every fill request is a free input of the
proof.

2.6 Window-Stage Buffer Numbers
-------------------------------

The harness plays the timing unit, the coordinate generator and the tag stage
around the window stage and checks the buffer-number rule of the interface
specification, section 6.5, at the stage's ports. It uses three buffers, of
which buffers 0 and 2 share a base and differ in pitch, so that a number must
tell buffers apart by both. The buffer a number names is the base and pitch on
``window_rid_num_base`` and ``window_rid_num_pitch``, from which its fills are
read.

The timing model issues bands, rollovers, raster starts and flip arms in any
order that sections 8.1, 8.2 and 8.4 of the interface specification allow.
Bands issue in order, each with its index in the frame, and the issue of a
frame's last band is the rollover, after which the index starts again at 0.
A frame has at most 255 bands. The frame tag advances at every rollover, a
raster start included. The flip band issues at the earliest in the cycle after
the arming cycle and takes the armed buffer. Its issue raises
``timing_flip_taken`` with the band's frame tag and index. The flip signals
fall in the next cycle, except that a flip armed in the issue cycle keeps them
high with the new buffer.

Every rollover names the buffer that the next frame's band 0 will read. That
is the flip's buffer when a pending flip has band 0 of the next frame as its
flip band, and the next band is then that flip band unless the flip is
replaced first. A flip pending across a rollover that names another buffer
does not take band 0. A flip armed in the rollover cycle may take band 0 with
either buffer named, because the interface specification does not say
whether the rollover sees that arm. A commit at a rollover may change the
next frame's pitch, which moves the next frame's bands from buffer 0 to
buffer 2 or back. This is not combined with a flip at band 0. An eye starts at
either buffer at the base of the last armed flip or of a flip armed in the
start cycle, and at any buffer before the first arm.

A buffer is withdrawn at the job issue of a flip band to another buffer and at
every raster start. The renderer may also write a buffer while no buffer at
its base is armed, current or read by a run of bands or a pair below, so such
a buffer counts as withdrawn and as possibly written. The interface
specification, section 6.5, names only the first two cases as withdrawals, and
the third follows from its rule on what the renderer may write. It includes a
replaced flip whose buffer no band reads. Buffers 0 and 2 share their memory,
so neither can be written while the other is in use. Arming a withdrawn
buffer, by a flip or as the buffer of a raster start, begins a new generation
of it, and so does a pitch change at a rollover that names a buffer possibly
written since its generation began. The harness records for every number and
buffer whether the number has been claimed since that buffer's present
generation began.

The harness keeps up to four runs of bands, each of one buffer and frame,
together with the bands of each run from which pairs may still come. A pair
takes its buffer and frame tag from a run and its line from one of the run's
bands, 16 lines to a band, at the earliest two cycles after that band's issue.
The coordinate generator is given a band's first line only in the fourth cycle
after its issue (interface specification, section 9.3), so the harness allows
earlier pairs than the system sends. Pairs come in band order. A pair may skip bands and runs, as it does for lines that were
all missed, and a pair of a later run ends every earlier one. A pair belongs to
one of the two frames in flight, the frame whose bands issue or the one
before. The harness counts the band rollovers since each run's first band and
takes pairs only from runs that have seen at most one, because the 2-bit frame
tag alone would let a pair of a run four rollovers old pass as current. A
raster start is not counted. It follows the rollover of a stop, which prepared
a frame that never runs, so pairs of the frame before a stop can still come
after the start. The oldest run may also end without a further pair while a
later run waits, as it does when the lines of its last bands are all missed. Each
pair carries twice its arrival order in its x field and stays in the stage
until the request that carries last leaves. Coordinates, channel flags and the
other fields are free. The tag stage takes requests at will, and raises
``tag_window_num_busy`` for a number only after that number has been sent
since its last claim, on a request or as the flip or lookahead number.

The properties are listed in the following table.

=============  =========================================================================================
Property       Assertion
=============  =========================================================================================
Flip number    while ``window_tag_flip_valid`` is high, ``window_tag_flip_num`` names the buffer armed
               in this cycle or the one before and was claimed in or after the cycle in which that
               buffer's present generation began
Pair number    a request that names a tile leaves with a number that names its pair's buffer and was
               claimed in or after the cycle in which the generation of the pair's band began
Claim free     no number is claimed while its busy input is high or while a request that carries it
               waits at the output
Claim names    a number's base and pitch change only in the cycle of its claim or in the cycle after
Request order  every request belongs to the oldest pair in the stage
=============  =========================================================================================

Flip number and Pair number state that a buffer armed again after it was
withdrawn is looked up only under a number claimed after the arm, so its lines
were scrubbed after the buffer was written. A pair of a band issued before its
buffer was armed again may use the old number or the new one. Claim free and
Claim names keep a number's buffer fixed while any request or fill uses it.

The cover statements, which show that the search reaches the cases the
properties guard, are listed in the following table.

=========================  ================================================================================
Cover                      Reached when
=========================  ================================================================================
``c_rearm_early``          a flip number that names the armed buffer is sent after that buffer, while it
                           held a number, was left by a flip band and armed again before that band's first
                           pair
``c_rearm_in_issue``       a flip number that names the armed buffer is sent after that buffer, while it
                           held a number, was armed again in the issue cycle of the flip band that left it
``c_rearm_replaced``       a flip number that names the armed buffer is sent after that buffer, while it
                           held a number, was armed again 1 to 4 cycles after its flip was replaced
``c_rearm_start_pair``     a flip number that names the armed buffer is sent after a flip armed that buffer
                           again following a raster start, once a pair of that buffer from a band issued
                           before the start had been taken in the start cycle or later
``c_rearm_old_claim``      a flip number that names the armed buffer is sent after that buffer was armed
                           again, once a pair from before a flip band that withdrew it had been taken after
                           the withdrawal with a claim, in its cycle or the next, of a number for that buffer
``c_rearm_take_left``      a flip number that names the armed buffer is sent after that buffer was armed
                           again, once a flip band had withdrawn it after a rollover named it, with a pair
                           taken in every cycle from the rollover to that issue, so that the stage had not
                           taken the rollover's buffer yet
``c_rearmed_flip``         a flip number that names a buffer in its second or a later generation is sent
``c_rearmed_pair``         a request of a band issued after its buffer was armed again names a tile
``c_old_pair``             a request of a band issued before its buffer was armed again names a tile
``c_old_pair_beside_new``  a request of a band issued before a flip band left its buffer, with no raster
                           start since, names a tile under a number of the buffer's earlier generation,
                           while another number claimed in its present generation names the same buffer
``c_claim_beside_busy``    a number is claimed while some number is busy
``c_recycle``              a number that names a buffer and has been sent is claimed again
=========================  ================================================================================

3. Environment Assumptions
==========================

Each harness constrains its inputs as shown in the following table. Every
proof also holds reset for its first cycle only.

============  =================================================================================================
Unit          Assumption
============  =================================================================================================
Read-ID file  the tag stage allocates at most both free counts, bank by bank, taking the offered slots in order
Read-ID file  two beats, low then last, arrive only for an in-flight read ID whose fill was taken
Read-ID file  the data stage frees only a held slot shown complete
Read-ID file  flip allocations keep the read IDs and slots that flip probes hold within ``FLIP_RID_MAX`` and ``FLIP_SLOT_MAX``
Rate buffer   chunks are written one at a time and all have the same size, at most ``CHUNK_WORDS_MAX`` words
Rate buffer   a chunk starts only on room, and not in the cycle of a chunk done or the cycle after it
Rate buffer   the packer starts a chunk on avail, reads its words in order and pops it after the last one
Registers     no valid is raised in reset
Commit        none, because shadow banks, COMMIT requests and rollovers are free in every cycle
AXI master    a requester reuses a read ID or mesh tag only after the last beat of its burst
AXI master    the interconnect returns beats only for a sent ARID
Window stage  bands issue in order only while the raster runs, a raster start only while it is stopped, and no flip band in its arming cycle
Window stage  a flip pending across a rollover takes band 0 only if that rollover named its buffer, and then does so unless replaced first
Window stage  a pitch change comes only with a band's rollover, moves buffer 0 to 2 or back, and never names a flip taking band 0
Window stage  an eye starts at the base of the last flip armed before the start or in the start cycle
Window stage  at most four runs of bands wait for pairs, and at most four pairs are in the stage
Window stage  a pair comes at the earliest two cycles after its band's issue, from a run that has seen at most one band rollover
Window stage  a pair offer holds its payload until it is taken
Window stage  a number is busy only after it has been sent since its last claim
============  =================================================================================================

The read-ID file writes every beat it is given into the fill buffer without a
check. A beat for a read ID that is not waiting would be accepted silently, so
the proof takes the second read-ID assumption from the read master. The
assertions ``a_beat_issued`` and ``a_last_beat_follows`` of
``vgm_cache_rid_checker`` check the same rule in simulation.

4. Running
==========

The targets are listed in the following table.

======================  ==================================================================================
Target                  Runs
======================  ==================================================================================
``make formal``         every proof of section 5 run by that target, summary in ``build/formal/summary.txt``
``make formal-broken``  every broken copy of section 6.1, summary in ``build/formal/broken/summary.txt``
``make formal-twins``   every broken copy of section 6.2 in Verilator, summary in ``build/formal/twins/summary.txt``
======================  ==================================================================================

SymbiYosys runs one task at a time. Each task directory and log is kept under
``build/formal``. The limit per proof can be changed with ``FORMAL_LIMIT``
(seconds). ``TWIN_CYCLES`` sets the length of each Verilator run (20,000 cycles
by default), and ``TWIN_ROWS``, a regular expression on the copy name, limits
``make formal-twins`` to some copies.

5. Results
==========

Every proof below except that of the window stage is unbounded, by
k-induction at the depth given. The window stage is searched to a bounded
depth (task ``bmc``) in ``make formal``. Its covers (task ``cover``) and its
unbounded proof (task ``prove``, engine ``abc pdr``) run by hand from the
repository root, for example with
``sby -f -d build/formal/cache_window_cover dv/formal/cache_window.sby cover``.
The unbounded proof ran for 40 minutes on an earlier version of the harness
without a result, so it is not a result. The times are wall clock
on a shared 8-core host, measured beside other jobs at a load average of 20 to
30. The results are listed in the following table.

================================  ================  ===============================  ===============  =====  ======  =====  ===============
Property                          Unit              Size                             Engine           Depth  Result  Time   Target
================================  ================  ===============================  ===============  =====  ======  =====  ===============
No fill lost or duplicated (2.1)  read-ID file      4 read IDs (4 flip), 6 slots     smtbmc bitwuzla  k=2    proved  36 s   ``make formal``
No fill lost or duplicated (2.1)  read-ID file      8 read IDs (4 flip), 5 slots     smtbmc bitwuzla  k=1    proved  164 s  ``make formal``
Rate-buffer bounds (2.2)          rate buffer       8 words, 4 chunks of 3 words     smtbmc yices     k=6    proved  7 s    ``make formal``
Rate-buffer bounds (2.2)          rate buffer       256 words, 4 chunks of 85 words  smtbmc bitwuzla  k=6    proved  30 s   ``make formal``
EPOCH count and read (2.3)        registers         full size, 2 eyes                smtbmc yices     k=3    proved  3 s    ``make formal``
Commit atomicity (2.4)            commit sequencer  2 eyes, 3-bit banks              smtbmc yices     k=2    proved  1 s    ``make formal``
Commit atomicity (2.4)            commit sequencer  2 eyes, 189-bit banks            smtbmc yices     k=2    proved  9 s    ``make formal``
One burst per ARID (2.5)          AXI master        full size, 9-bit ARID            smtbmc yices     k=3    proved  13 s   ``make formal``
Buffer numbers (2.6)              window stage      3 buffers, 4 pairs, 4 runs       smtbmc bitwuzla  16     passed  1015 s ``make formal``
Buffer numbers (2.6)              window stage      3 buffers, 4 pairs, 8 runs       smtbmc bitwuzla  14     passed  256 s  by hand
Covers (2.6)                      window stage      3 buffers, 4 pairs, 4 runs       smtbmc bitwuzla  12     12/12   37 s   by hand
================================  ================  ===============================  ===============  =====  ======  =====  ===============

No counterexample to the buffer-number properties exists within these depths.
The 8-run search widens the harness to eight runs of bands and a 3-bit run
offset and is otherwise the same. Of the engines tried on the window harness,
smtbmc with bitwuzla was the fastest at depth 12 (86 s, against 132 s for abc
bmc3, 175 s for bitwuzla after synthesis and 796 s for btormc), and boolector
and yices did not reach depth 12 within 600 s. The window-stage times were
measured at a load average of 3 to 7.

The whole target took 4 min 24 s of wall clock. The read-ID proofs run with
4 of their read IDs allowed to flip probes (``FLIP_RID_MAX``), so the flip
queue is as deep as the demand queue at 4 read IDs and half of it at 8. The
8-ID read-ID file is the closest to the limit per proof, and it took 324 s in
an earlier run at a load average of about 30.

6. Broken Copies
================

Each row of ``dv/formal/broken.tsv`` changes one line in a copy of a unit and
names the concurrent assertions that must fail on it in Verilator. A row that
also names a proof file runs in ``make formal-broken`` (section 6.1), and every
row runs in ``make formal-twins`` (section 6.2).

6.1 Proofs
----------

A copy is written under ``build/formal/broken``, and its proof must then fail
with a trace. These runs
are bounded searches at the small sizes, because a k-induction on a broken
unit can end UNKNOWN before its base case reaches the bug. They read the
harness with ``HEADLINE`` defined, which leaves out the induction invariants,
so that the assertion reported is a property of section 2 and not an
invariant. The depths are listed in the following table.

===========  ======  ============================  ============  ==========
Proof file   Task    Size                          Engine        BMC depth
===========  ======  ============================  ============  ==========
cache_rid    find4   4 read IDs, 6 slots           smtbmc yices  14
rate_buffer  find8w  8 words, 4 chunks of 3 words  abc bmc3      24
regs_epoch   find    full size                     smtbmc yices  10
regs_commit  find3   3-bit banks                   smtbmc yices  12
axi_rd       find    full size                     smtbmc yices  8
cache_window bmc     3 buffers, 4 pairs, 4 runs    smtbmc        16
                                                   bitwuzla
===========  ======  ============================  ============  ==========

The copies, the first property each one failed and its time are listed in the
following table.

==============================  ========================================================================  ==================  ==========
Copy                            Change                                                                    Failed property     Time
==============================  ========================================================================  ==================  ==========
ring_head_stuck                 a free ring's head does not advance on allocation                         Offer idle          2 s
rid_complete_first_beat         read ID released and slot completed by the first beat                     Offer idle          8 s
ring_push_wrong_id              returned read ID or slot number plus one pushed to its ring               Offer idle          13 s
rid_issue_twice                 request queue head does not advance                                       Fill once           3 s
rid_issue_dropped               address stage drops a request behind a busy stage                         Fill kept           2 s
rid_fill_repeat                 demand request stays valid after its handshake                            Fill once           5 s
rid_flip_unreleased             a flip read ID's last beat leaves the flip read-ID count                  Flip counts         19 s
rid_flip_before_demand          a flip request leaves its queue while demand requests wait                Flip behind         3 s
rid_flip_kind_lost              fill requests lose their flip mark                                        Flip kind           3 s
rate_room_size                  room ignores the chunk size                                               Occupancy bound     2 s
rate_room_count                 room ignores a full end-pointer FIFO                                      Chunk bound         45 s
rate_avail_early                avail also raised by a word write                                         Avail               2 s
rate_end_short                  chunk end pointer one word short                                          Complete read       3 s
regs_commit_no_strobe           commit taken without ``wstrb[0]``                                         Epoch count         4 s
regs_commit_any_global          commit taken on any global register                                       Epoch count         4 s
regs_epoch_double               EPOCH steps by two                                                        Epoch count         3 s
regs_epoch_read                 EPOCH reads back one high                                                 Epoch read          3 s
axi_ar_repeat                   AR valid held after its handshake                                         One burst per ARID  4 s
axi_id_no_eye                   fill ARID loses its eye bit                                               One burst per ARID  4 s
regs_bank_take_in_commit_cycle  an enabled eye takes a COMMIT at a rollover in the COMMIT's own cycle     Applied             2 s
regs_bank_active_from_shadow    an eye takes the shadow bank at its rollover instead of the pending bank  Active bank         2 s
regs_bank_epoch_first_eye       the commit counts as applied when the first eye takes it                  Applied             1 s
regs_bank_accept_while_pending  a COMMIT is accepted while one is pending                                 Epoch tag           1 s
axi_flip_as_demand              flip fills contend like demand fills                                      Flip last           2 s
window_flip_issue_keeps_all     a flip band's issue withdraws no entry                                    Flip number         2 s
window_start_claim_current      a claim in a raster start's cycle stays current                           Flip number         6 s
window_older_claim_current      a claim of a pair older than the latest withdrawal stays current          Flip number         12 s
window_late_flip_num_held       the armed number of the cycle before keeps its entry live                 Flip number         3 s
==============================  ========================================================================  ==================  ==========

Every copy failed its proof. The whole target took 2 min 31 s of wall clock,
run beside other jobs at a load average of 20 to 30, and ``rate_room_count``
took 45 s of it. Offer distinct, Complete filled, Free list
exact, Order exact, Slot state, Occupancy match, Room, End pointers, Response
order, Phase lead, One grant, Sent granted, Next bank, Pending and the Epoch
count of the commit sequencer have not been shown to fail on a broken copy of
their own in a proof. Their concurrent assertions have (section 6.2).

6.2 Concurrent Assertions
-------------------------

``make formal-twins`` builds every copy in Verilator under a harness in
``dv/formal/twins`` with the unit's bound checker. The harness drives the
unit's inputs from ``$urandom`` and keeps the environment rules of section 3 by
construction. The read-ID file and the rate buffer run with the reduced
packages of the small proofs (4 read IDs, all of them open to flip probes, and
6 slots, 8 words and chunks of at most 3 words), so that the rings wrap and
the buffer fills early in a run.
Every run lasts 20,000 cycles from seed 1 and goes on past a failure, so that
every assertion named for a copy can be seen. A copy passes only if each of
its assertions reports a failure. Each harness first runs on the unchanged
unit, where no assertion may fail. The harnesses and their clean runs are
listed in the following table.

============  ================================================================  ========================================
Unit          Harness                                                           Clean run
============  ================================================================  ========================================
Read-ID file  each bank allocates one cycle in two within both free counts,     7,039 allocations (1,789 by flip
              one allocation in four by a flip probe within the flip limits,    probes), 7,034 slots freed, 12,582
              requests are taken three cycles in four, beats come for any       cycles with a free list empty
              requested read ID in any order, and complete slots are freed at
              random
Rate buffer   chunks of 1 to 3 words are written in part or in full, the line   1,049 chunks read, 220 of them padded,
              size changes only while the buffer is empty, and the packer       1,659 cycles with 4 chunks waiting
              stalls in spells of some tens of cycles
Registers     write phases run apart, mostly to CTRL with and without the       1,376 COMMIT writes, 489 refused, 887
              COMMIT bit and its strobe and to the eyes' enable bits, reads     applied
              are mostly of EPOCH, and rollovers come at random
AXI master    two read IDs and two mesh tags per eye are reused after their     3,407 fills (842 flip fills), 3,318
              last beat, a quarter of the fills are flip fills, AR is taken     mesh requests, 6,718 bursts closed
              three cycles in four, and beats of the open bursts are
              interleaved
Window stage  three buffers as in the proof, bands, rollovers, stops and        8,270 pairs (101 in a raster start's
              raster starts, flip arms in bursts and around starts and issue    cycle), 540 flip bands, 734 re-arms,
              cycles, replacements, pairs of the two frames in flight from      163 raster starts, 11 claims of older
              two cycles after their band's issue, and a tag stage that        pairs, 1,428 withdrawn entries hit
              raises busy only for numbers sent since their last claim, with
              rates that change every 1,024 cycles
============  ================================================================  ========================================

The copies that run only in Verilator are listed in the following table.

===========================  ===================================================================================
Copy                         Change
===========================  ===================================================================================
ring_offer_same              the second ID offered by a free ring repeats the first
ring_push_uncounted          a returned read ID or slot is written to its ring but not counted
slot_complete_kept           freeing a slot leaves it complete
slot_complete_never          the last beat does not set its slot complete
rid_slot_by_bank             a read ID records the slot offered at its bank number instead of its rank
ring_push_behind             a returned read ID or slot is written one place short of its ring's tail
rid_flip_slot_unreleased     freeing a flip slot leaves the flip slot count
rid_flip_two_in_flight       a second flip request enters the pipeline while one waits at the output
rate_count_done_pop          a chunk done in the cycle of a pop still counts up
rate_pad_unused              the write pointer is not moved past the unwritten words of a chunk at done
rate_read_step               the read pointer steps by two words
regs_response_one_phase      a write fires with either phase
regs_aw_ready_held           AW ready stays high while an address phase is held
regs_bank_next_from_shadow   a waiting eye is offered the shadow bank instead of the pending bank
regs_bank_pending_set        a COMMIT leaves pending set even when both eyes take it at once
regs_bank_reject_on_apply    a COMMIT in the cycle the pending one is applied is neither refused nor taken
regs_bank_epoch_tag_pending  the epoch tag leaves out the pending commit
axi_fill_beside_mesh         an eye's fill request is taken beside its own mesh request
axi_mesh_id_pad              mesh ARIDs carry a one in the bits between the eye and the tag
===========================  ===================================================================================

The assertions each copy must fail, the cycle of their first failure and the
first assertion to fail on the copy are listed in the following table. Cycles
are counted from the start of the run, whose first two cycles are in reset.

==============================  ===================================================================  ==============================
Copy                            Named assertions, first failure                                      First failure of any assertion
==============================  ===================================================================  ==============================
ring_head_stuck                 ``a_rid_offer_idle`` 3, ``a_slot_offer_idle`` 3                      ``a_rid_free_or_flight`` 3
rid_complete_first_beat         ``a_slot_complete_filled`` 9, ``a_rid_ring_unique`` 12               ``a_rid_count`` 9
ring_push_wrong_id              ``a_slot_free_or_held`` 12                                           ``a_rid_free_or_flight`` 10
rid_issue_twice                 ``a_rid_order_once`` 4                                               ``a_rid_order_once`` 4
rid_issue_dropped               ``a_fill_kept`` 6                                                    ``a_rid_order_once`` 6
rate_room_size                  ``a_room_matches`` 113, ``a_no_overflow`` 151, ``a_used_bound`` 152  ``a_room_matches`` 113
rate_room_count                 ``a_room_matches`` 1065, ``a_count_bound`` 3413                      ``a_room_needs_slot`` 1065
rate_avail_early                ``a_avail_matches`` 21                                               ``a_avail_matches`` 21
rate_end_short                  ``a_end_pointers`` 9                                                 ``a_end_pointers`` 9
regs_commit_no_strobe           ``a_epoch_accepted`` 29                                              ``a_epoch_accepted`` 29
regs_commit_any_global          ``a_epoch_accepted`` 36                                              ``a_epoch_accepted`` 36
regs_epoch_double               ``a_epoch_accepted`` 41, ``a_epoch_applied`` 41                      ``a_epoch_applied`` 41
rid_fill_repeat                 ``a_fill_once`` 9, ``a_one_request_per_alloc`` 10                    ``a_rid_order_once`` 9
regs_epoch_read                 ``a_epoch_read`` 7                                                   ``a_epoch_read`` 7
axi_ar_repeat                   ``a_ar_granted`` 16, ``a_ar_one_per_id`` 16                          ``a_ar_one_per_id`` 16
axi_id_no_eye                   ``a_ar_granted`` 4                                                   ``a_ar_granted`` 4
regs_bank_take_in_commit_cycle  ``a_applied`` 105                                                    ``a_applied`` 105
regs_bank_active_from_shadow    ``a_active_bank`` 184                                                ``a_active_bank`` 184
regs_bank_epoch_first_eye       ``a_applied`` 106                                                    ``a_applied`` 106
regs_bank_accept_while_pending  ``a_next_bank`` 271, ``a_epoch_tag`` 501                             ``a_next_bank`` 271
ring_offer_same                 ``a_rid_offer_distinct`` 2, ``a_slot_offer_distinct`` 2              ``a_rid_offer_distinct`` 2
ring_push_uncounted             ``a_rid_free_or_flight`` 10, ``a_slot_free_or_held`` 12              ``a_rid_count`` 10
slot_complete_kept              ``a_slot_complete_filled`` 12                                        ``a_slot_complete_filled`` 12
slot_complete_never             ``a_slot_complete_exact`` 10                                         ``a_slot_complete_exact`` 10
rid_slot_by_bank                ``a_rid_slot_kept`` 3                                                ``a_rid_slot_kept`` 3
rate_count_done_pop             ``a_chunk_count`` 502                                                ``a_chunk_count`` 502
rate_pad_unused                 ``a_used_match`` 15                                                  ``a_used_match`` 15
rate_read_step                  ``a_no_underflow`` 12                                                ``a_no_underflow`` 12
regs_response_one_phase         ``a_response_order`` 6                                               ``a_response_order`` 6
regs_aw_ready_held              ``a_phase_lead`` 20                                                  ``a_aw_ready_hold`` 10
regs_bank_next_from_shadow      ``a_next_bank`` 179                                                  ``a_next_bank`` 179
regs_bank_pending_set           ``a_pending_record`` 41                                              ``a_epoch_accepted`` 41
regs_bank_reject_on_apply       ``a_reject_pending`` 500                                             ``a_reject_pending`` 500
axi_fill_beside_mesh            ``a_one_grant`` 7                                                    ``a_one_grant`` 7
regs_bank_epoch_tag_pending     ``a_epoch_tag`` 106                                                  ``a_epoch_tag`` 106
ring_push_behind                ``a_slot_free_or_held`` 12                                           ``a_rid_free_or_flight`` 12
rid_flip_unreleased             ``a_flip_rid_count`` 18                                              ``a_flip_rid_count`` 18
rid_flip_before_demand          ``a_flip_after_demand`` 4                                            ``a_flip_after_demand`` 4
rid_flip_kind_lost              ``a_fill_flip_kind`` 9                                               ``a_fill_flip_kind`` 9
axi_flip_as_demand              ``a_flip_behind_demand`` 115                                         ``a_flip_behind_demand`` 115
rid_flip_slot_unreleased        ``a_flip_slot_count`` 12                                             ``a_flip_slot_count`` 12
rid_flip_two_in_flight          ``a_flip_one_in_flight`` 312                                         ``a_flip_one_in_flight`` 312
axi_mesh_id_pad                 ``a_ar_granted`` 7, ``a_sent_granted`` 8, ``a_ar_mesh_shape`` 7      ``a_ar_granted`` 7
==============================  ===================================================================  ==============================

Every named assertion failed, and every clean run passed. The whole target
took 3 min 11 s of wall clock on the shared host. The two free rings of the
read-ID file are one module, so each ring copy breaks both rings. Since the
flip marks were added to the AXI harness, ``axi_id_no_eye`` no longer makes
``a_sent_granted`` fail within the run. The mutated eye stops after its two
read IDs, which leaves two chances for that failure, and neither arose.
``axi_mesh_id_pad`` names it instead, and every mesh burst makes it fail.
Every assertion of section 2 failed on at least one copy, named or not, except
``a_read_available``. It checks that the packer reads only while
``enc_pack_chunk_avail`` is high, a rule on the rate buffer's own input, so no
change to the rate buffer can make it fail under a harness that keeps the
rule. It would need a broken packer, which was not run.

``a_epoch_accepted`` pairs the write phases at the ports as the proof does
(section 2.3). A count of the unit's own COMMIT decision would pass on
``regs_commit_no_strobe`` and ``regs_commit_any_global``, whose change is in
that decision.

The rate-buffer and register checkers with ``a_used_match``,
``a_end_pointers`` and this ``a_epoch_accepted`` pass ``make test-enc``,
``make test-regs``, ``make test-regs-commit`` and every one of the 34
top-level tests of ``make test-top``, each run on its own through
``make top-run-<test>``. ``make test``, with its coverage builds, was not run
with them.

7. Limitations
==============

The following are not proved.

* That the eyes' timing units use the bank they are offered at a rollover and
  carry its epoch on their jobs and slots. The proofs end at the register
  block's outputs, and the timing unit test covers the rest in simulation.
* The read-ID file at its real 128 read IDs, 320 slots and 32 flip read IDs.
  No run at full size was made. The logic does not depend on the counts
  beyond the ring and queue widths and the ring wrap, and the proofs at 4 and
  8 read IDs wrap both rings and both request queues. Their slot rings are 8
  long, so a ring wrap at a length that is not a power of two, as at 320, is
  covered only in simulation (``make test-cache``).
* The flip limits. The read-ID proof assumes that the tag stage keeps the
  read IDs and slots of flip allocations within ``FLIP_RID_MAX`` and
  ``FLIP_SLOT_MAX``, and the flip request queue relies on the first. The tag
  stage does not mark flip allocations yet, so nothing enforces them.
* That every fill request is eventually issued. The proof is of safety only,
  because issue waits on ``axi_cache_fill_ready``.
* The held count per buffer number (``rid_tag_num_held``) and the fill error
  flags. The count is cut, and no property covers either.
* The fill buffer (``vgm_cache_fill_buffer``). It is two RAMs written from the
  read-ID file's beat outputs, and no property covers the data it returns.
* Fill addresses and stored data, which are cut as described in section 1.
* The rate buffer with a chunk size that changes between lines. The slice
  encoder updates ``chunk_words_q`` when a line is accepted, so room for a
  line is judged with the previous line's size. At a slice width of 512
  pixels, three waiting 8 bpp chunks of 64 words leave room for a fourth of
  64 words, and a 10 bpp line of 80 words would then overflow by 16 words.
  This was found by reading and has not been run.
* The packer itself. Its reading order is an assumption of the rate buffer
  proof.
* The pacing of chunks by the slice encoder. One chunk in flight and the idle
  cycle after a chunk done are assumptions of the rate buffer proof and are
  not proved on ``vgm_slice_enc``.
* The AXI burst length against the beats returned. The interconnect model
  closes a burst on any last beat, and ``a_r_last`` of
  ``vgm_axi_rd_checker`` covers the count in simulation.
* The window stage beyond its buffer numbers. No property covers the
  footprint clamp, the tiles and selection fields of a request, the number
  offered to lookahead probes (``window_tag_newest_num``) or that a pair or
  flip is ever given a number. The scrub that a claim starts belongs to the
  tag stage and is not part of the proof.
* The window stage at other buffer descriptors. The three buffers are
  constants, because symbolic ones made the search more than ten times
  slower.
* The window stage without a bound. Its search stops at depth 16 with four
  runs of bands and at depth 14 with eight, and the unbounded proof did not
  finish.
* The window stage's rules that no checker assertion states. A flip never
  claims the number that a waiting rollover hits, and a flip band that issues
  while a rollover waits redirects it. Both are caught by the bounded search
  on broken copies but have no row in ``dv/formal/broken.tsv``, because each
  row must name an assertion. The window twin does not play pairs from before
  a raster start after its cycle, rollovers that name the armed flip's buffer,
  pitch changes or runs that end without a pair.
* A flip replaced by a flip to the same buffer. The interface specification
  does not say whether the buffer may have been written in between, so the
  harness does not count it as a withdrawal.
* The flip band's place. The harness takes any band issued after the arming
  cycle as the flip band, except that a flip whose band is the next frame's
  band 0 is named by the rollover, and it does not model ``FLIP_LEAD`` or the
  band index that the timing unit fixes at the arm.
* Pairs of a run that has seen two or more band rollovers, and bands beyond
  255 in a frame. The harness excludes both.
* A buffer written while the eye is stopped. The harness keeps the current
  buffer from the renderer until the raster start, which withdraws it.
* The armed buffer's descriptor while no flip is armed, which the harness
  holds, and a pitch change of the armed flip, which the harness models as a
  replacement.
