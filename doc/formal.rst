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
least easily: the MSHR file of the texel cache (``vgm_cache_mshr``), the rate
buffer of the slice encoder (``vgm_enc_rate_buffer``), the register block
(``vgm_regs``), its commit sequencer (``vgm_regs_bank``) and the AXI read
master (``vgm_axi_rd``). Each proof reads the unchanged unit under a harness in
``dv/formal``. The harness drives the unit's inputs from free variables, holds
the environment rules as assumptions, keeps its own record of what the unit
was given and asserts the unit's state and outputs against that record.

The commit sequencer takes the width of a bank as a parameter. Its proof runs
at 3 bits, the small size, and at 189 bits, the width of the register block's
shadowed bank.

The MSHR file and the rate buffer take their sizes from the packages, not from
parameters. A small proof therefore reads a copy of ``vgm_pkg``,
``vgm_cache_pkg`` or ``vgm_enc_pkg`` with a few constants changed, written to
``build/formal`` by ``dv/formal/run.sh`` on every run. The script stops if a
constant it changes is no longer found in the package. The unit source is
always the file under ``rtl``.

Data that does not steer control is cut with Yosys ``cutpoint``, so the
solver picks it freely every cycle. In the MSHR file these are the stored MSHR
descriptors and the fill address pipeline. In the rate buffer it is the word
RAM. No property covers
the value of a fill address or of a stored word.

The proofs run with ``make formal``. A proof passes only on a PASS from
SymbiYosys within 600 s. FAIL, UNKNOWN, an error or a time-out fails the
target. ``make formal-broken`` runs the same properties on broken copies of the
units (section 6).

2. Properties
=============

2.1 MSHR File
-------------

The harness plays the tag stage, the AXI read master and the data stage. It
keeps one record per MSHR of whether it is allocated, whether its fill request
was taken and which beats have arrived since the allocation. The properties
are listed in the following table.

=====================  =====================================================================
Property               Assertion
=====================  =====================================================================
Offer idle             every MSHR offered on ``mshr_tag_free_id`` within the free count is unallocated
Offer distinct         the offered MSHRs within the free count differ
Complete filled        ``mshr_data_complete`` is raised only for an allocated MSHR whose fill was requested and whose two beats arrived after this allocation
Fill once              ``cache_axi_fill_valid`` names an allocated MSHR whose fill was not yet taken
Fill kept              requests in the order ring plus valid pipeline stages equal the allocated MSHRs not yet requested
Free list exact        the free count equals the unallocated MSHRs, and the ring entries within it are unallocated and distinct
Order exact            the order ring and the three pipeline stages hold distinct, allocated, unrequested MSHRs
Beat state             ``mshr_busy_q`` and ``mshr_beats_q`` equal the record
=====================  =====================================================================

Complete filled, together with the data stage freeing only a complete MSHR,
means that an MSHR is freed at most once per allocation and only after both
beats of its fill. Fill once and Fill kept together mean that each allocation
puts exactly one request in order and that none is dropped. The last three
rows are the invariants that make the k-induction close.

2.2 Rate Buffer
---------------

The harness plays the bit packer and the packer. It records the size of every
complete chunk and the words of the buffer in use. The properties are listed
in the following table.

=====================  =====================================================================
Property               Assertion
=====================  =====================================================================
Occupancy bound        words in use never exceed ``RATE_DEPTH``, and a word is written only below it
Occupancy match        ``write_ptr_q - release_ptr_q`` equals the recorded words in use
Room                   ``rate_ctl_room`` equals, one cycle late, room for a whole chunk and a free end-pointer slot
Chunk bound            complete chunks never exceed ``CHUNK_FIFO_N`` and equal ``chunk_count_q``
Avail                  ``enc_pack_chunk_avail`` is high exactly while a complete chunk waits
Complete read          a read happens only with a complete chunk waiting, at the next word of the oldest one
End pointers           every waiting chunk's end pointer equals the release pointer plus the sizes up to it
=====================  =====================================================================

Occupancy bound is the overflow check. Complete read, with the release pointer
advancing by whole chunks, is the underflow check and shows that the packer
reads only complete chunks.

2.3 Register Block
------------------

The proof covers the whole register block at full size, with both eyes'
rollovers free in every cycle. The harness pairs write address and data
phases in order, as AXI4-Lite requires, counts a write as accepted when its
response is raised and counts the COMMIT writes answered OKAY. The properties
are listed in the following table.

=====================  =====================================================================
Property               Assertion
=====================  =====================================================================
Epoch count            EPOCH plus COMMIT_PENDING equals the number of writes to CTRL (0x008) with ``wstrb[0]`` and ``wdata[0]`` set that were answered OKAY
Response order         a response is raised only for a write whose two phases were both taken
Phase lead             neither phase runs more than two writes ahead of the responses
Epoch read             a read of EPOCH (0x018) returns the count at the cycle the read was taken
=====================  =====================================================================

Epoch count rules out both a missed and an extra increment, shows that a
COMMIT refused with SLVERR changes neither EPOCH nor the pending state, and
shows that a write to any other address or without the strobe leaves both
unchanged. The k-induction closes with invariants that tie the record to the
unit's holding registers (the oldest record entry is the held phase or, in
the response cycle, the write that fired) and to the commit decision of the
firing cycle. They are left out of the broken-copy runs (section 6). Epoch
count is also the concurrent assertion ``a_epoch_accepted`` of
``vgm_regs_checker``, which counts the accepted COMMIT writes.

2.4 Commit Atomicity
--------------------

The harness drives the commit sequencer with a free shadow bank per eye, a free
COMMIT request and free rollovers of both eyes. It keeps its own record of the
commits written from the rules of the interface specification, section 8.5: the
bank of the last accepted COMMIT, the eyes that have taken it, each eye's
active bank and the number of commits both eyes have taken. A COMMIT is
accepted when none is pending. A disabled eye takes it in its own cycle, and an
enabled eye at its first rollover after that cycle. The properties are listed
in the following table.

=====================  =====================================================================
Property               Assertion
=====================  =====================================================================
Active bank            every eye's active bank equals the recorded bank of the last commit it took
Next bank              the bank offered to each eye for its next rollover is the pending bank while it has not taken it, and its active bank otherwise
Epoch count            EPOCH equals the number of commits both eyes have taken
Epoch tag              the epoch tag offered to the eyes is the low 4 bits of that count plus the pending commit
Applied                the commit-done pulse is high exactly in the cycle the second eye takes the bank
Pending                COMMIT_PENDING equals the record, and a COMMIT is refused exactly while one is pending
=====================  =====================================================================

Active bank is the atomicity property: no eye ever runs with a bank that mixes
two commits, takes a bank twice or skips one, and no eye takes a commit in the
cycle of the COMMIT itself unless it is disabled. Two induction invariants
equal the unit's taken flags and pending bank to the record.

The same record and the Active bank, Next bank, Epoch count and Pending
properties are concurrent assertions of ``vgm_regs_checker``, run in every
simulation of the register block.

2.5 AXI Read Master
-------------------

The harness plays the two eyes' fill and mesh requesters and the
interconnect. It derives the ARID of every request it hands over and records
each ARID as granted at the requester handshake, sent at the AR handshake and
closed at its last beat. The properties are listed in the following table.

=====================  =====================================================================
Property               Assertion
=====================  =====================================================================
One grant              at most one requester handshake is taken per cycle
One burst per ARID     ``m_axi_arvalid`` carries an ARID that was granted and not yet sent
Sent granted           every sent ARID is also granted
=====================  =====================================================================

One burst per ARID means that every request goes out exactly once, under the
ARID of its own eye and MSHR or tag, and never while a burst of that ARID is
open.

3. Environment Assumptions
==========================

Each harness constrains its inputs as shown in the following table. Every
proof also holds reset for its first cycle only.

============  ===============================================================================
Unit          Assumption
============  ===============================================================================
MSHR file     the tag stage allocates at most the free count, bank by bank from the offered MSHRs in order
MSHR file     a beat arrives only for an allocated MSHR whose fill was taken and which lacks that half
MSHR file     the data stage frees only an MSHR shown complete
Rate buffer   chunks are written one at a time and all have the same size, at most ``CHUNK_WORDS_MAX`` words
Rate buffer   a chunk starts only on room, and not in the cycle of a chunk done or the cycle after it
Rate buffer   the packer starts a chunk on avail, reads its words in order and pops it after the last one
Registers     no valid is raised in reset
Commit        none; shadow banks, COMMIT requests and rollovers are free in every cycle
AXI master    a requester reuses an MSHR or tag only after the last beat of its burst
AXI master    the interconnect returns beats only for a sent ARID
============  ===============================================================================

The MSHR file writes every beat it is given into the fill buffer without a
check. A beat for an MSHR that is not waiting would be accepted silently, so
the proof takes the second MSHR assumption from the read master. The
assertion ``a_beat_owner`` of ``vgm_cache_mshr_checker`` checks the same rule in
simulation.

4. Running
==========

The targets are listed in the following table.

======================  ==========================================================
Target                  Runs
======================  ==========================================================
``make formal``         every proof of section 5, summary in ``build/formal/summary.txt``
``make formal-broken``  every broken copy of section 6, summary in ``build/formal/broken/summary.txt``
======================  ==========================================================

SymbiYosys runs one task at a time. Each task directory and log is kept under
``build/formal``. The limit per proof can be changed with ``FORMAL_LIMIT``
(seconds).

5. Results
==========

Every proof below is unbounded. The times are wall clock on a shared 8-core
host. They are listed in the following table.

===============  ================  ===============================  ====================  ======  ====
Proof            Unit              Size                             Engine                Result  Time
===============  ================  ===============================  ====================  ======  ====
cache_mshr_4     MSHR file         4 MSHRs, 4 banks                 smtbmc yices, k=4     proved  8 s
cache_mshr_8     MSHR file         8 MSHRs, 4 banks                 smtbmc bitwuzla, k=5  proved  55 s
rate_buffer_8    rate buffer       8 words, 4 chunks of 3 words     smtbmc yices, k=6     proved  3 s
rate_buffer_256  rate buffer       256 words, 4 chunks of 85 words  smtbmc bitwuzla, k=6  proved  18 s
regs_epoch       registers         full size, 2 eyes                smtbmc yices, k=3     proved  3 s
regs_commit_3    commit sequencer  2 eyes, 3-bit banks              smtbmc yices, k=2     proved  2 s
regs_commit_189  commit sequencer  2 eyes, 189-bit banks            smtbmc yices, k=2     proved  16 s
axi_rd           AXI master        full size, 8-bit ARID            smtbmc yices, k=3     proved  3 s
===============  ================  ===============================  ====================  ======  ====

The whole target took 1 min 50 s. The 8-entry MSHR proof is the closest to the
limit per proof and took between 41 s and 63 s over earlier runs. The register
proof ran with ``abc pdr`` in 76 s before the commit sequencer was added and
reached the limit with it, so it now runs by k-induction with the invariants
of section 2.3.

6. Broken Copies
================

Each row of ``dv/formal/broken.tsv`` changes one line in a copy of a unit under
``build/formal/broken``, and its proof must then fail with a trace. The MSHR,
rate buffer and AXI copies run as bounded searches at the small sizes (depth
14, 24 and 8), because a k-induction on a broken unit can end UNKNOWN before
its base case reaches the bug. These searches read the harness with
``HEADLINE`` defined, which leaves out the induction invariants, so that the
assertion reported is a property of section 2 and not an invariant. The
register copies run the same way at depth 10, and the commit sequencer copies
at depth 12 with 3-bit banks. The copies and the first assertion each one
failed are listed in the following table.

==============================  ========================================================================  ==================
Copy                            Change                                                                    Failed property
==============================  ========================================================================  ==================
mshr_head_stuck                 free list head does not advance on allocation                             Offer idle
mshr_one_beat                   complete after the low beat alone                                         Complete filled
mshr_free_wrong_id              freed MSHR number plus one pushed to the free list                        Offer idle
mshr_issue_twice                request order head does not advance                                       Fill once
mshr_issue_dropped              address stage drops a request behind a busy stage                         Fill kept
mshr_fill_repeat                fill request stays valid after its handshake                              Fill once
rate_room_size                  room ignores the chunk size                                               Occupancy bound
rate_room_count                 room ignores a full end-pointer FIFO                                      Chunk bound
rate_avail_early                avail also raised by a word write                                         Avail
rate_end_short                  chunk end pointer one word short                                          Complete read
regs_commit_no_strobe           commit taken without ``wstrb[0]``                                         Epoch count
regs_commit_any_global          commit taken on any global register                                       Epoch count
regs_epoch_double               EPOCH steps by two                                                        Epoch count
regs_epoch_read                 EPOCH reads back one high                                                 Epoch read
axi_ar_repeat                   AR valid held after its handshake                                         One burst per ARID
axi_id_no_eye                   fill ARID loses its eye bit                                               One burst per ARID
regs_bank_take_in_commit_cycle  an enabled eye takes a COMMIT at a rollover in the COMMIT's own cycle     Applied
regs_bank_active_from_shadow    an eye takes the shadow bank at its rollover instead of the pending bank  Active bank
regs_bank_epoch_first_eye       the commit counts as applied when the first eye takes it                  Applied
regs_bank_accept_while_pending  a COMMIT is accepted while one is pending                                 Epoch tag
==============================  ========================================================================  ==================

Every broken copy failed. Offer distinct, Free list exact, Order exact, Beat
state, Occupancy match, Room, End pointers, Response order, Phase lead, One
grant, Sent granted, Next bank, Epoch count and Pending of the commit
sequencer have not been shown to fail on a broken copy of their own.

7. Limitations
==============

The following are not proved.

* That the eyes' timing units use the bank they are offered at a rollover and
  carry its epoch on their jobs and slots. The proofs end at the register
  block's outputs, and the timing unit test covers the rest in simulation.
* The MSHR file at its real 64 entries. A bounded run at 64 entries got no
  deeper than 9 cycles in five minutes, which is short of one pass around the
  free list, and a k-induction at 64 entries did not end within two minutes.
  Neither is part of the target. The logic does not depend on the count
  beyond the ring widths, and the proofs at 4 and 8 entries wrap both rings.
* That every fill request is eventually issued. The proof is of safety only,
  because issue waits on ``axi_cache_fill_ready``.
* The fill buffer (``vgm_cache_fill_buffer``). It is two RAMs written from the
  MSHR file's beat outputs, and no property covers the data it returns.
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
