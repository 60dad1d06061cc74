..
   ============================================================================
   design_review.rst : architecture review findings and their coverage
   ============================================================================

###########################
Vignemale-LSR Design Review
###########################

1. Findings
===========

The architecture was reviewed against the requirements before design work
started, by reviewers who had no part in writing it and who worked concrete
cases through it. The cache and prefetch change was reviewed again in the same
way. Each finding below was fixed in the architecture, and each names the test
or run that covers it. Where that test does not exist, or exists and fails, the
table says so.

The findings are listed in the following table. Unit tests are named by their
make target and case, top-level tests by their ``make top-run-<test>`` name.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-0
     - high
     - A 32 KiB cache holds 512 tiles, fewer than the 675 tiles of one source
       tile row, so every output line refetches its row and two eyes exceed the
       read port.
     - 256 KiB cache per eye, 4,096 lines, 4-way, four parity banks of 256
       sets.
     - ``make perf`` reports fills per line and port use. The full-size run
       was not made with this release (see the known issues of the README).
   * - DR-1
     - high
     - Band 0 never takes a new pose, because the frame turned over only at
       band 0's issue and poses sent in blanking were rejected as stale.
     - One frame rollover per eye, at the job issue of the frame's last band.
     - ``make test-pose`` (case ``dr1``), ``make test-timing``,
       ``top-run-pose`` and ``top-run-blanking72``.
   * - DR-2
     - high
     - The flip band interpolated from the old buffer's homography and sampled
       about 28 texels off.
     - Interpolation restarts at the flip band (H_prev = H_b).
     - ``make test-pose`` (interpolation against the exact formula, band 0 and
       the flip band) and ``top-run-flip_random`` (a flip per frame with a
       different render pose per buffer).
   * - DR-3
     - high
     - A line entering a new tile row needs about 675 fills at once, per-bank
       MSHRs gave only 32 usable MSHRs, and fills stopped while the line buffer
       blocked.
     - 64 MSHRs pooled across banks, and lookahead prefetch lookahead_lines
       ahead of demand that runs while the pixel path is blocked.
     - ``make test-cache`` cases ``cache_mshr_exhaust`` and
       ``cache_pf_perf_*`` (clocks per pair with the prefetch engine),
       ``make test-prefetch``. The cold full-width cases still miss the 1.15
       clocks-per-pair target (README known issues).
   * - DR-4
     - high
     - Fill beats waited behind data-stage reads, the staging buffer filled
       and RREADY stalled the shared R channel.
     - One 64-byte fill-buffer slot per MSHR, RREADY high out of reset, moves
       into banks when the macro row is free.
     - ``make test-cache`` case ``cache_dr4`` and the RREADY assertion of the
       AXI read master's checker in every top-level test.
   * - DR-5
     - high
     - A coordinate error budget of 1/1024 texel flips the 8-bit fraction on
       up to half of all positions, 4 LSB per code on a full-swing edge.
     - Correctly rounded 16.8 coordinates by the midpoint sign test.
     - ``make test-coord`` (every coordinate against exact rational
       arithmetic, with interpolated homographies) and the accuracy histogram
       of ``make test-model``.
   * - DR-6
     - high
     - A flip's new buffer starts cold, prefetch warmed under 100 of 675 to 850
       tiles and the flip band's first lines missed.
     - Prefetch probes in every cycle without an accepted demand,
       flip-prefetched lines are pinned for the flip band, flip_lead of two
       band times.
     - ``make test-prefetch`` (cases ``flip``, ``flip_drop``, ``unpin``),
       ``make test-cache`` cases ``cache_flip_probe`` and ``cache_pin_limit``,
       ``top-run-deadline_flip`` and ``top-run-deadline_flip_wide`` (no
       flip-band line missed at 512 and 768 pixels). The full-size run of the
       previous release missed the first four lines of every flip band.
   * - DR-7
     - high
     - One buffer-slot bit cannot tell three live buffers apart, so a second
       flip soon after the first refetched old lines under the new buffer's
       tags.
     - 2-bit buffer number per tag, recycled only after the data stage has
       passed its last entry and no fill for it is outstanding. A line with a
       fill or a queued reference is never a victim.
     - ``make test-cache`` cases ``cache_dr7`` and ``cache_flip_probe``,
       ``make test-timing`` (flips armed in issue cycles and replaced), and
       ``top-run-flip``, ``top-run-flip_random`` and ``top-run-reconfig``.
   * - DR-8
     - medium
     - The mesh base and pending commit were taken at band 0's issue, after
       band 0's rows and prefetch used the old values.
     - The front end takes the next frame's configuration at the frame
       rollover.
     - ``make test-regs-commit``, ``make test-ctrl``, ``top-run-mesh_swap``,
       ``top-run-mesh_tear`` and ``top-run-reconfig``.
   * - DR-9
     - high
     - A request queue of even and odd one-port halves collided whenever its
       occupancy was even, giving 0.5 pairs per cycle.
     - Pair writes and pair reads in alternate cycles through flop buffers,
       with a bypass when nearly empty.
     - ``make test-cache`` case ``cache_dr9`` (hits at one pair per cycle at
       every occupancy, 1.000 clocks per pair).
   * - DR-10
     - high
     - A middle line whose red-to-blue separation grows to 16 texels at the
       edges needs about 1.8 windows per pair with one window per request,
       over the line time even when every access hits.
     - Shared tags, MSHRs and fills, per-channel data arrays, one request per
       pair with three channel windows looked up in one cycle.
     - ``make test-cache`` cases ``cache_hit_separation`` and
       ``cache_hit_separation_rot20`` (0, 4, 16 and 32 texels, 1.000 clocks per
       pair). The full-size run with 16 texels of separation was not made.
   * - DR-11
     - high
     - A prefetch box per mesh cell names about three times the tiles a
       rotated line touches and needs more probe cycles than demand leaves.
     - A trace per short segment and channel, and probes only for the tiles a
       trace line adds to the previous one.
     - ``make test-prefetch`` (probes per line unrotated and at 20 degrees),
       ``make test-coord`` (trace ranges cover every footprint).
   * - DR-12
     - high
     - Three channel tiles in three sets of one bank need three last-reference
       writes to a 1R1W tag RAM in one cycle.
     - Tag RAM copies written only on allocation, last references (a coarse
       generation) and replacement state in flops.
     - ``make test-cache`` cases ``cache_hit_separation`` and
       ``cache_hit_separation_rot20`` at 16 and 32 texels.
   * - DR-13
     - high
     - A victim could be a way that another channel of the same request hits,
       two same-set misses could take one way, a lookup could miss a tag
       written the cycle before, and pins could deadlock a set.
     - Victim excludes the request's own ways, one allocation per bank per
       cycle in order, lookups bypass writes in flight, demand takes a pinned
       way when nothing else is legal.
     - Murphi pipeline model (``make model``, counterexamples CE-4 to CE-6 by
       ``make model-cex``), ``make test-cache`` cases ``cache_hit_miss_set``,
       ``cache_channel_set``, ``cache_probe_collide`` and ``cache_pin_limit``.
   * - DR-14
     - high
     - The flip trace used the old buffer's homography, a few tens of texels
       off, so the flip band's warmed tiles were the wrong ones.
     - The flip trace starts when the first pose for the flip band or later is
       accepted and restarts on a newer one.
     - ``make test-pose`` (flip pose outputs), ``make test-coord`` (flip trace
       start and restart) and ``make test-prefetch`` case ``flip``. The
       full-size run was not made.
   * - DR-15
     - medium
     - A fill taken from the fill buffer was written into every channel array
       in a cycle another channel read one of them, and two fill-buffer lines
       could be needed in one cycle.
     - Moves only into arrays not being read, the rest later with the MSHR
       held, and one fill-buffer line per cycle.
     - Murphi pipeline model, ``make test-cache`` cases ``cache_dr4`` and
       ``cache_take_during_move``.
   * - DR-16
     - medium
     - A packer run of missed lines could cross a frame boundary and lose the
       next frame's start of frame and bit rate, and a long stall overwrote
       configuration that queued chunks still needed.
     - Runs carry their frame's tag, markers and chunk size, a frame start
       opens a new run, and a stall past the runs drops whole frames.
     - ``make test-packer`` (stall cases across bit-rate changes and past the
       bound), ``top-run-stall_queue`` and ``top-run-stall_bound``.

2. Second Review Cases
======================

A second reading of the plan worked six further cases through it. The cases
that held for the plan, and how each is handled, are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 30 30

   * - Case
     - Failing case
     - Handling
     - Test or run
   * - R-1
     - A live bit-rate or border-color change taken at a rollover reached the
       frame still being encoded, because units kept one configuration per
       epoch and the epoch does not advance without a commit.
     - A 2-bit frame tag advances at every rollover. Per-frame values travel
       with the band jobs and encode slots of their own frame.
     - ``make test-timing`` (old-frame slots keep the old bit rate),
       ``make test-ctrl``, ``top-run-live_rate``.
   * - R-2
     - A full pose table held the shared pose port, for good when its eye was
       disabled.
     - A new entry removes its eye's entries with the same or a later band,
       ready is low only when nothing is removed, and a disabled eye's
       transfers are taken and dropped.
     - ``make test-pose``, ``top-run-disabled_pose`` and
       ``top-run-blanking72``.
   * - R-3
     - One texel window per pair cannot keep up with ordinary chromatic
       correction.
     - Three channel windows per request (DR-10).
     - As DR-10.
   * - R-4
     - Prefetch boxes per mesh cell exceed the tag cycles, the cache and the
       flip warm-up time at 20 degrees.
     - Segment trace and additions only (DR-11). A flip's first traced line
       still costs 1,843 to 3,899 probes at 20 degrees, above the 700 to 1,400
       of the architecture's budget (README known issues).
     - As DR-11.
   * - R-5
     - A rollover between the two words of a mesh-base write took a torn
       address.
     - The low word of a 40-bit address is held until the upper word is
       written.
     - ``make test-regs-commit``, ``make test-ctrl``, ``top-run-mesh_tear``.
   * - R-6
     - After a reset the first pose could be rejected for seconds when the
       source's sequence number was far from zero.
     - The first transfer after reset or eye enable is accepted whatever its
       sequence number.
     - ``make test-pose`` and ``top-run-reset_seq``.

3. Protocol Model Findings
==========================

The Murphi models of the texel cache (``make model``) found the
counterexamples described with their rules in the texel cache protocol
document. They are listed in the following table with the tests that cover
them.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Failing case
     - Test or run
   * - CE-1
     - A victim is chosen while a completed fill still waits to move into the
       same way.
     - ``make test-cache`` case ``cache_victim_before_move``.
   * - CE-2
     - The head entry and the fill mover take the same fill-buffer slot in one
       cycle and free its MSHR twice.
     - ``make test-cache`` case ``cache_take_during_move``.
   * - CE-3
     - A replaced flip recycles a buffer number while a prefetch fill for it is
       pending.
     - ``make test-cache`` case ``cache_flip_probe``. The RTL keeps a number
       in use while any fill for it is outstanding.
   * - CE-4
     - A victim that another tile of the same request hits.
     - ``make test-cache`` case ``cache_hit_miss_set``.
   * - CE-5
     - Two allocations in one set in one cycle take the same way.
     - ``make test-cache`` case ``cache_channel_set``.
   * - CE-6
     - Pinned ways with no fallback for demand stop the cache (liveness).
     - ``make test-cache`` case ``cache_pin_limit``.

4. Open Findings
================

The following findings were made after the design was built, by the texel
cache fill model (``make perf-model``, Vignemale-LSR Texel Cache Fill Model)
and by the independent prefetch reference (``make test-prefetch-ref``). They
are not fixed in the architecture or the RTL of this release. Each is on the
README's known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 26 26

   * - ID
     - Severity
     - Failing case
     - Proposed fix
     - Evidence
   * - DR-17
     - high
     - The specified cache of 4,096 lines in 4 ways fetches 363 to 548 lines
       per output line on the full-size scenario, 1.9 to 2.6 times the
       compulsory 194 to 211, and 582 to 830 with lookahead. Four consecutive
       lines touch about 2,700 distinct tiles of the three channels, which
       overflow 10 to 17% of the sets. A fully associative cache of the same
       size fetches only the compulsory tiles. The architecture's budget of
       211 to 250 fills per line with lookahead and 305 per line time cannot
       be met by this organization, and no organization of 4,096 lines met it
       in the model.
     - A skewed 4-way cache of 8,192 lines per eye (512 sets per bank, one
       index hash per way, a 4-bit last-use stamp per line), which gave 238.4
       fills per line at 0 degrees and at most 222.4 on the head path with
       lookahead. It doubles the channel arrays to 480 KiB per eye and needs
       per-way tag arrays, so it needs its own review of sections 6, 12 and 13
       of the architecture.
     - ``make perf-model``, ``make perf-model-organizations`` and ``make
       perf-model-sizes``. The design's first 32 lines of the full-size run
       fetched within 3.5% of the model of the specified organization.
   * - DR-18
     - medium
     - A flip's first traced line is probed in full, about 4,200 probes at
       full width, and holds the trace for about 6.5 line times. Lookahead
       lines behind it are skipped or probed after the pixel path has reached
       them. The engine also offers no probe for 2.3 to 3.3 cycles per segment
       while it owes probes.
     - Interleave the flip line's probes with lookahead segments, or bound the
       flip trace per line time, and remove the idle cycles between segments.
     - ``make test-prefetch-ref`` cases ``prefetch_ref_flip`` and
       ``prefetch_ref_reset`` fail on 376 and 328 late segments.
