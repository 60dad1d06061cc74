..
   ============================================================================
   formal.rst : SymbiYosys proofs, sizes and results
   ============================================================================

##############################################
Vignemale-LSR Formal Proofs
##############################################

1. Description
==============

Four units carry SymbiYosys proofs of the properties that simulation reaches
least easily: the MSHR file of the texel cache (``vgm_cache_mshr``), the rate
buffer of the slice encoder (``vgm_enc_rate_buffer``), the register block
(``vgm_regs``) and the AXI read master (``vgm_axi_rd``). Each proof reads the
unchanged unit under a harness in ``dv/formal``. The harness drives the unit's inputs from free variables, holds
the environment rules as assumptions, keeps its own record of what the unit
was given and asserts the unit's state and outputs against that record.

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
SymbiYosys within 120 s. FAIL, UNKNOWN, an error or a time-out fails the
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

The commit and epoch sequencer is not built in this release. A write of 1 to
CTRL.COMMIT only increments EPOCH. Commit atomicity of the epochs is therefore
not proved, because there is no shadow bank or sequencer to prove it on. What
is proved is that EPOCH counts the accepted commits. The harness pairs write
address and data phases in order, as AXI4-Lite requires, and counts a write as
accepted when its response is raised. The properties are listed in the
following table.

=====================  =====================================================================
Property               Assertion
=====================  =====================================================================
Epoch count            EPOCH equals the number of accepted writes to CTRL (0x008) with ``wstrb[0]`` and ``wdata[0]`` set
Response order         a response is raised only for a write whose two phases were both taken
Phase lead             neither phase runs more than two writes ahead of the responses
Epoch read             a read of EPOCH (0x018) returns the count at the cycle the read was taken
=====================  =====================================================================

Epoch count rules out both a missed and an extra increment, and a write to
any other address or without the strobe leaves EPOCH unchanged.

2.4 AXI Read Master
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

=====================  ==========================================================
Target                 Runs
=====================  ==========================================================
``make formal``        every proof of section 5, summary in ``build/formal/summary.txt``
``make formal-broken`` every broken copy of section 6, summary in ``build/formal/broken/summary.txt``
=====================  ==========================================================

SymbiYosys runs one task at a time. Each task directory and log is kept under
``build/formal``. The limit per proof can be changed with ``FORMAL_LIMIT``
(seconds).

5. Results
==========

Every proof below is unbounded. The times are wall clock on a shared 8-core
host. They are listed in the following table.

===============  ===========  ===============================  ====================  ======  ====
Proof            Unit         Size                             Engine                Result  Time
===============  ===========  ===============================  ====================  ======  ====
cache_mshr_4     MSHR file    4 MSHRs, 4 banks                 smtbmc yices, k=4     proved  9 s
cache_mshr_8     MSHR file    8 MSHRs, 4 banks                 smtbmc bitwuzla, k=5  proved  41 s
rate_buffer_8    rate buffer  8 words, 4 chunks of 3 words     smtbmc yices, k=6     proved  2 s
rate_buffer_256  rate buffer  256 words, 4 chunks of 85 words  smtbmc bitwuzla, k=6  proved  16 s
regs_epoch       registers    full size, 2 eyes                abc pdr               proved  76 s
axi_rd           AXI master   full size, 8-bit ARID            smtbmc yices, k=3     proved  3 s
===============  ===========  ===============================  ====================  ======  ====

The whole target took 2 min 27 s. The register proof is the closest to the
limit per proof, and the 8-entry MSHR proof took between 41 s and 63 s over the
runs made.

6. Broken Copies
================

Each row of ``dv/formal/broken.tsv`` changes one line in a copy of a unit under
``build/formal/broken``, and its proof must then fail with a trace. The MSHR,
rate buffer and AXI copies run as bounded searches at the small sizes (depth
14, 24 and 8), because a k-induction on a broken unit can end UNKNOWN before
its base case reaches the bug. These searches read the harness with
``HEADLINE`` defined, which leaves out the induction invariants, so that the
assertion reported is a property of section 2 and not an invariant. The
register copies run the proof itself. The copies and the first assertion each one failed are listed in the
following table.

======================  ==================================================  ==================
Copy                    Change                                              Failed property
======================  ==================================================  ==================
mshr_head_stuck         free list head does not advance on allocation       Offer idle
mshr_one_beat           complete after the low beat alone                   Complete filled
mshr_free_wrong_id      freed MSHR number plus one pushed to the free list  Offer idle
mshr_issue_twice        request order head does not advance                 Fill once
mshr_issue_dropped      address stage drops a request behind a busy stage   Fill kept
mshr_fill_repeat        fill request stays valid after its handshake        Fill once
rate_room_size          room ignores the chunk size                         Occupancy bound
rate_room_count         room ignores a full end-pointer FIFO                Chunk bound
rate_avail_early        avail also raised by a word write                   Avail
rate_end_short          chunk end pointer one word short                    Complete read
regs_commit_no_strobe   commit taken without ``wstrb[0]``                   Epoch count
regs_commit_any_global  commit taken on any global register                 Epoch count
regs_epoch_double       EPOCH steps by two                                  Epoch count
regs_epoch_read         EPOCH reads back one high                           Epoch read
axi_ar_repeat           AR valid held after its handshake                   One burst per ARID
axi_id_no_eye           fill ARID loses its eye bit                         One burst per ARID
======================  ==================================================  ==================

Every broken copy failed. Offer distinct, Free list exact, Order exact, Beat
state, Occupancy match, Room, End pointers, Response order, Phase lead, One
grant and Sent granted have not been shown to fail on a broken copy of their
own.

7. Limitations
==============

The following are not proved.

* Commit atomicity of the epochs, because the commit and epoch sequencer does
  not exist in this release.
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
