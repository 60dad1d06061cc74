..
   ============================================================================
   formal.rst : SymbiYosys proofs, sizes and results
   ============================================================================

##############################################
Vignemale-LSR Formal Proofs
##############################################

1. Description
==============

Five units carry SymbiYosys proofs of the properties that simulation reaches
least easily: the read-ID and fill-slot file of the texel cache
(``vgm_cache_rid``), the rate buffer of the slice encoder
(``vgm_enc_rate_buffer``), the register block (``vgm_regs``), its commit
sequencer (``vgm_regs_bank``) and the AXI read master (``vgm_axi_rd``). Each
proof reads the unchanged unit under a harness in ``dv/formal``. The harness
drives the unit's inputs from free variables, holds the environment rules as
assumptions, keeps its own record of what the unit was given and asserts the
unit's state and outputs against that record.

Every property is also a concurrent SVA assertion in the unit's bound checker
under ``rtl/checkers``, which runs in every unit and top-level simulation. The
tables of section 2 name the assertion of each property.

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
SymbiYosys within 600 s. FAIL, UNKNOWN, an error or a time-out fails the
target. ``make formal-broken`` runs the same properties on broken copies of the
units (section 6).

2. Properties
=============

2.1 Read-ID and Fill-Slot File
------------------------------

The harness plays the tag stage, the AXI read master and the data stage. It
keeps one record per read ID of whether it is in flight, whether its fill
request was taken, whether its first beat arrived and which slot it fills, and
one record per slot of whether it is held and whether its fill ended. The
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
Order exact      the issue queue and pipeline hold each unrequested ID once, no other  ``a_rid_order_once``
Slot state       each in-flight ID keeps its slot, and complete is held and filled     ``a_rid_slot_kept``, ``a_slot_complete_exact``
===============  ====================================================================  ================================================================================================

Complete filled, together with the data stage freeing only a complete slot,
means that a slot is freed at most once per allocation and only after both
beats of its fill. Fill once and Fill kept together mean that each allocation
puts exactly one request in order and that none is dropped. The last three
rows are the invariants that make the k-induction close. In simulation the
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
Occupancy match  ``write_ptr_q - release_ptr_q`` equals the recorded words in use                                       none
Room             ``rate_ctl_room`` equals, one cycle late, room for a whole chunk and a free end-pointer slot           ``a_room_matches``
Chunk bound      complete chunks never exceed ``CHUNK_FIFO_N`` and equal ``chunk_count_q``                              ``a_count_bound``, ``a_chunk_count``
Avail            ``enc_pack_chunk_avail`` is high exactly while a complete chunk waits and the RAM port is not writing  ``a_avail_matches``
Complete read    a read happens only with a complete chunk waiting, inside the oldest one                               ``a_no_underflow``, ``a_read_available``
End pointers     every waiting chunk's end pointer equals the release pointer plus the sizes up to it                   none
===============  =====================================================================================================  ========================================

Occupancy bound is the overflow check. Complete read, with the release pointer
advancing by whole chunks, is the underflow check and shows that the packer
reads only complete chunks. Occupancy match and End pointers have no
concurrent assertion. Both need the line size and coded words of every waiting
chunk, which the checker does not see at the unit's ports.

2.3 Register Block
------------------

The proof covers the whole register block at full size, with both eyes'
rollovers free in every cycle. The harness pairs write address and data
phases in order, as AXI4-Lite requires, counts a write as accepted when its
response is raised and counts the COMMIT writes answered OKAY. The properties
and their assertions in ``vgm_regs_checker`` are listed in the following table.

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
==================  ===================================================================  =====================================

One burst per ARID means that every request goes out exactly once, under the
ARID of its own eye and read ID or mesh tag, and never while a burst of that
ARID is open.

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
Rate buffer   chunks are written one at a time and all have the same size, at most ``CHUNK_WORDS_MAX`` words
Rate buffer   a chunk starts only on room, and not in the cycle of a chunk done or the cycle after it
Rate buffer   the packer starts a chunk on avail, reads its words in order and pops it after the last one
Registers     no valid is raised in reset
Commit        none, because shadow banks, COMMIT requests and rollovers are free in every cycle
AXI master    a requester reuses a read ID or mesh tag only after the last beat of its burst
AXI master    the interconnect returns beats only for a sent ARID
============  =================================================================================================

The read-ID file writes every beat it is given into the fill buffer without a
check. A beat for a read ID that is not waiting would be accepted silently, so
the proof takes the second read-ID assumption from the read master. The
assertions ``a_beat_issued`` and ``a_last_beat_follows`` of
``vgm_cache_rid_checker`` check the same rule in simulation.

4. Running
==========

The targets are listed in the following table.

======================  ==============================================================================
Target                  Runs
======================  ==============================================================================
``make formal``         every proof of section 5, summary in ``build/formal/summary.txt``
``make formal-broken``  every broken copy of section 6, summary in ``build/formal/broken/summary.txt``
======================  ==============================================================================

SymbiYosys runs one task at a time. Each task directory and log is kept under
``build/formal``. The limit per proof can be changed with ``FORMAL_LIMIT``
(seconds).

5. Results
==========

Every proof below is unbounded, by k-induction at the depth given. The times
are wall clock on a shared 8-core host under other load. The results are
listed in the following table.

================================  ================  ===============================  ===============  =====  ======  ====  ===============
Property                          Unit              Size                             Engine           Depth  Result  Time  Target
================================  ================  ===============================  ===============  =====  ======  ====  ===============
No fill lost or duplicated (2.1)  read-ID file      4 read IDs, 6 slots, 4 banks     smtbmc bitwuzla  k=2    proved  7 s   ``make formal``
No fill lost or duplicated (2.1)  read-ID file      8 read IDs, 5 slots, 4 banks     smtbmc bitwuzla  k=1    proved  32 s  ``make formal``
Rate-buffer bounds (2.2)          rate buffer       8 words, 4 chunks of 3 words     smtbmc yices     k=6    proved  7 s   ``make formal``
Rate-buffer bounds (2.2)          rate buffer       256 words, 4 chunks of 85 words  smtbmc bitwuzla  k=6    proved  41 s  ``make formal``
EPOCH count and read (2.3)        registers         full size, 2 eyes                smtbmc yices     k=3    proved  2 s   ``make formal``
Commit atomicity (2.4)            commit sequencer  2 eyes, 3-bit banks              smtbmc yices     k=2    proved  1 s   ``make formal``
Commit atomicity (2.4)            commit sequencer  2 eyes, 189-bit banks            smtbmc yices     k=2    proved  15 s  ``make formal``
One burst per ARID (2.5)          AXI master        full size, 8-bit ARID            smtbmc yices     k=3    proved  3 s   ``make formal``
================================  ================  ===============================  ===============  =====  ======  ====  ===============

The whole target took about 1 min 50 s, the sum of the proofs above. The 256-word rate buffer and the 8-ID read-ID file are the closest to the limit per proof.

6. Broken Copies
================

Each row of ``dv/formal/broken.tsv`` changes one line in a copy of a unit under
``build/formal/broken``, and its proof must then fail with a trace. These runs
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
===========  ======  ============================  ============  ==========

The copies, the first property each one failed and its time are listed in the
following table.

==============================  ========================================================================  ==================  ==========
Copy                            Change                                                                    Failed property     Time
==============================  ========================================================================  ==================  ==========
rid_head_stuck                  free read-ID head does not advance on allocation                          Offer idle          2 s
rid_complete_first_beat         read ID released and slot completed by the first beat                     Offer idle          3 s
slot_free_wrong_id              freed slot number plus one pushed to the slot ring                        Offer idle          8 s
rid_issue_twice                 issue queue head does not advance                                         Fill once           3 s
rid_issue_dropped               address stage drops a request behind a busy stage                         Fill kept           3 s
rid_fill_repeat                 fill request stays valid after its handshake                              Fill kept           4 s
rate_room_size                  room ignores the chunk size                                               Occupancy bound     6 s
rate_room_count                 room ignores a full end-pointer FIFO                                      none, time-out      120 s
rate_avail_early                avail also raised by a word write                                         Avail               3 s
rate_end_short                  chunk end pointer one word short                                          Complete read       3 s
regs_commit_no_strobe           commit taken without ``wstrb[0]``                                         Epoch count         4 s
regs_commit_any_global          commit taken on any global register                                       Epoch count         4 s
regs_epoch_double               EPOCH steps by two                                                        Epoch count         4 s
regs_epoch_read                 EPOCH reads back one high                                                 Epoch read          5 s
axi_ar_repeat                   AR valid held after its handshake                                         One burst per ARID  3 s
axi_id_no_eye                   fill ARID loses its eye bit                                               One burst per ARID  3 s
regs_bank_take_in_commit_cycle  an enabled eye takes a COMMIT at a rollover in the COMMIT's own cycle     Applied             1 s
regs_bank_active_from_shadow    an eye takes the shadow bank at its rollover instead of the pending bank  Active bank         1 s
regs_bank_epoch_first_eye       the commit counts as applied when the first eye takes it                  Applied             2 s
regs_bank_accept_while_pending  a COMMIT is accepted while one is pending                                 Epoch tag           2 s
==============================  ========================================================================  ==================  ==========

The whole target took 3 min 15 s and failed, because the search on ``rate_room_count`` reached the 120 s limit without a trace. Every other copy failed its proof. Offer distinct, Complete filled, Free list exact, Order exact, Slot state, Occupancy match, Room, Chunk bound, End pointers, Response order, Phase lead, One grant, Sent granted, Next bank, Epoch count and Pending of the commit sequencer have not been shown to fail on a broken copy of their own.

The same one-line changes were applied to a scratch copy of the source tree
and run against one unit test, to show that the concurrent assertions fail in
simulation. The first assertion reported for each copy is listed in the
following table.

=======================  ======================  ==========================================================
Copy                     Test case               First failure
=======================  ======================  ==========================================================
rid_head_stuck           ``cache_mshr_exhaust``  ``a_rid_offer_idle``
rid_complete_first_beat  ``cache_mshr_exhaust``  ``a_rid_count``
slot_free_wrong_id       ``cache_mshr_exhaust``  ``a_slot_free_or_held``
rid_issue_twice          ``cache_mshr_exhaust``  ``a_rid_order_once``
rid_issue_dropped        ``cache_mshr_exhaust``  ``a_fill_kept``
rid_fill_repeat          ``cache_mshr_exhaust``  the testbench's own check of a second request on a read ID
=======================  ======================  ==========================================================

Every copy failed the test. The new assertions ``a_rid_offer_idle``, ``a_slot_free_or_held``, ``a_rid_order_once`` and ``a_fill_kept`` were each seen to fail first. ``a_slot_offer_idle``, the offer distinct pair, ``a_rid_ring_unique``, ``a_slot_ring_unique``, ``a_rid_free_or_flight``, ``a_slot_complete_filled``, ``a_slot_complete_exact``, ``a_rid_slot_kept`` and ``a_fill_once`` were not the first failure on any copy. The new assertions of the rate buffer, register and AXI checkers (``a_room_matches``, ``a_chunk_count``, ``a_response_order``, ``a_phase_lead``, ``a_epoch_read``, ``a_applied``, ``a_epoch_tag``, ``a_one_grant``, ``a_sent_granted`` and ``a_ar_granted``) pass in their unit tests but were not run on a broken copy.

7. Limitations
==============

The following are not proved.

* That the eyes' timing units use the bank they are offered at a rollover and
  carry its epoch on their jobs and slots. The proofs end at the register
  block's outputs, and the timing unit test covers the rest in simulation.
* The read-ID file at its real 64 read IDs and 192 slots. No run at full size
  was made. The logic does not depend on the counts beyond the ring widths
  and the slot ring's wrap at ``SLOT_NUM``, and the proofs at 4 and 8 read IDs
  wrap both rings, the slot ring at a count that is not a power of two.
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
