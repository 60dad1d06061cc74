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
cases through it. The cache and prefetch change and the request-order cache
change were each reviewed again in the same way. Each finding below was fixed
in the architecture, and each names the test or run that covers it. Where that
test does not exist, or exists and fails, the table says so. A fix that a later
finding replaced says so in its row.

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
       sets. Replaced by 8,192 lines in 8 ways (DR-17).
     - ``make perf-model`` (fills per line of the specified organization) and
       ``make perf`` (fills per line and port use). The full-size run was not
       made with this release (README known issues).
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
     - 64 outstanding fills pooled across banks (now 64 read IDs), and
       lookahead prefetch lookahead_lines ahead of demand that runs while the
       pixel path is blocked.
     - ``make test-cache`` cases ``cache_mshr_exhaust`` (every read ID in
       flight) and ``cache_pf_perf_*`` (clocks per pair with the prefetch
       engine), ``make test-prefetch``. The cold full-width cases still miss
       the 1.15 clocks-per-pair target (README known issues).
   * - DR-4
     - high
     - Fill beats waited behind data-stage reads, the staging buffer filled
       and RREADY stalled the shared R channel.
     - A reserved 64-byte fill-buffer slot for every fill in flight (now 192
       fill slots), RREADY high out of reset.
     - ``make test-cache`` cases ``cache_dr4`` and ``cache_slot_exhaust`` and
       the RREADY assertion of the AXI read master's checker in every
       top-level test.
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
       flip-prefetched lines are pinned for the flip band. The default lead of
       two band times was later set to zero (DR-21), and a warm flip needs a
       programmed lead of three band times.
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
       passed its last entry and no fill slot for it is held. Under the
       request-order rule any way may be a victim (DR-19 to DR-23).
     - ``make test-cache`` cases ``cache_dr7``, ``cache_flip_probe`` and
       ``cache_dr21_flip_recycle``, ``make test-timing`` (flips armed in issue
       cycles and replaced), and ``top-run-flip``, ``top-run-flip_random``,
       ``top-run-flip_recycle`` and ``top-run-reconfig``.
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
     - Tag RAM copies written only on allocation. Last references and
       replacement state were first kept in flops; the request-order rule
       removed the last references and put a round-robin pointer in the tag
       row (DR-17).
     - ``make test-cache`` cases ``cache_hit_separation`` and
       ``cache_hit_separation_rot20`` at 16 and 32 texels.
   * - DR-13
     - high
     - A victim could be a way that another channel of the same request hits,
       two same-set misses could take one way, a lookup could miss a tag
       written the cycle before, and pins could deadlock a set.
     - Victim excludes the request's own ways, one allocation per bank per
       cycle in order, lookups bypass writes in flight, a pinned way is
       skipped only where another way is left (DR-20).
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
     - One fill-buffer line per cycle, and a write that meets a read waits in
       a write queue per array, from which later reads of the line take it.
     - Murphi pipeline model, ``make test-cache`` cases ``cache_dr4``,
       ``cache_take_during_move`` and ``cache_write_behind_read``.
   * - DR-16
     - medium
     - A packer run of missed lines could cross a frame boundary and lose the
       next frame's start of frame and bit rate, and a long stall overwrote
       configuration that queued chunks still needed.
     - Runs carry their frame's tag, markers and chunk size, a frame start
       opens a new run, and a stall past the runs drops whole frames.
     - ``make test-packer`` (stall cases across bit-rate changes and past the
       bound), ``top-run-stall_queue`` and ``top-run-stall_bound``.
   * - DR-17
     - high
     - The cache of 4,096 lines in 4 ways fetches 363 to 548 lines per output
       line on the full-size scenario from set conflicts, 582 to 830 with
       lookahead, against 305 fills per line time. No organization of 4,096
       lines with sets met the budget in the fill model.
     - 8,192 lines in 8 ways with the folded set index, data arrays written
       in request order so that all line state lives in the tag rows, and a
       round-robin pointer per set.
     - ``make perf-model`` and ``make perf-model-replacement`` (round-robin
       against pseudo-LRU on both workloads, with and without lookahead).
       The full-size run on this organization was not made (README known
       issues).
   * - DR-18
     - medium
     - A flip's first traced line held the trace for about 6.5 line times,
       so lookahead lines behind it were probed late or skipped, and the
       engine idled between segments.
     - The trace serves the lookahead line before a flip trace and the engine
       issues lookahead probes before flip probes, each probe three windows
       of up to four tiles.
     - ``make test-prefetch-ref`` (eight cases, in ``make test``).
   * - DR-19
     - high
     - Probes that allocated needed a request-queue entry, so a warp ahead of
       its deadline filled the queue during its line-buffer hold and prefetch
       fetched almost nothing.
     - A probe takes no queue entry. Its lines go into a probe write queue of
       128 entries, each marked with the queue position of the next pair.
     - ``make test-cache`` cases ``cache_dr19_hold`` and
       ``cache_pf_lb_hold_rot0`` and ``cache_pf_lb_hold_rot20``.
   * - DR-20
     - high
     - Demand of the flip band's first line could fill a set with pinned ways,
       and a second miss in that set found no victim and hung the eye.
     - Pinned ways are skipped only where another way is left. Every
       allocation under the armed number counts toward four per set, and a
       flip probe for a set at the limit is dropped.
     - ``make test-cache`` cases ``cache_dr20_flip_limit_miss`` and
       ``cache_pin_limit``.
   * - DR-21
     - medium
     - A recycled buffer number was scrubbed while only flip probes waited, so
       with a short lead the flip band hit a withdrawn buffer's tiles, and a
       default lead of three bands kept the old buffer too long.
     - Every lookup under a number being scrubbed waits. FLIP_LEAD resets to
       zero, and the interface specification states the three band times a
       warm flip needs at full size.
     - ``make test-cache`` case ``cache_dr21_flip_recycle``,
       ``top-run-flip_recycle`` and ``top-run-flip_lead_default``.
   * - DR-22
     - medium
     - After a reset in mid-traffic a new miss reused a read ID whose old
       burst was still returning, and a wrong tile was cached.
     - A reset of the block resets the interconnect's read path with it, so
       no beat of a read issued before the reset returns after it.
     - ``make test-cache`` case ``cache_dr22_reset_first_cycle``,
       ``top-run-reset_fills`` and ``top-run-reset_first``.
   * - DR-23
     - medium
     - Each probe line held the data stage for a cycle, so with most fills
       made by probes a line took 1.20 to 1.32 clocks per pair, and the slot
       count did not follow from its own basis.
     - The first probe line at a mark uses the fill-buffer port of the pair
       before it. Fill slots are 192.
     - ``make test-cache`` cases ``cache_dr23_probe_marks`` and
       ``cache_slot_exhaust``. The full-size run, which reports data-stage
       cycles per line, was not made.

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

The Murphi models of the request-order cache (``make model``) found the
counterexamples described with their rules in the texel cache protocol
document, section 8, each with one rule of the protocol relaxed (``make
model-cex``). They are listed in the following table with the tests that cover
them.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Failing case
     - Test or run
   * - CE-1
     - A lookup under a recycled buffer number before its scrub has ended.
     - ``make test-cache`` cases ``cache_ce1_scrub`` and
       ``cache_dr21_flip_recycle``.
   * - CE-2
     - A pair served ahead of the probe line at its mark.
     - ``make test-cache`` case ``cache_ce2_slow_probe``.
   * - CE-3
     - A fill slot freed by the last beat, before its line is written.
     - ``make test-cache`` cases ``cache_ce3_hold_misses`` and
       ``cache_slot_exhaust``.
   * - CE-4
     - A set of pinned lines after a flip with no way for a second miss.
     - ``make test-cache`` cases ``cache_ce4_pinned_set`` and
       ``cache_dr20_flip_limit_miss``.
   * - CE-5
     - A victim that another tile of the same request hits.
     - ``make test-cache`` case ``cache_hit_miss_set``.
   * - CE-6
     - A probe takes a way that a pair waiting in the tag stage hits.
     - ``make test-cache`` case ``cache_ce6_waiting_pair``. The tag stage
       takes no probe while a pair waits in it, so the event cannot arise and
       the case, which requires it, fails (README known issues). It runs in
       ``make test-cache-open``, outside ``make test``.
   * - CE-7
     - A pair's own line written before the probe line at its mark, where the
       pair reallocated the probe's way.
     - ``make test-cache`` case ``cache_ce7_probe_realloc``.
   * - CE-8
     - A read of a line still in its write queue.
     - ``make test-cache`` cases ``cache_ce8_queue_read`` and
       ``cache_write_behind_read``.
   * - CE-9
     - A write that overtakes an older write to the same array.
     - ``make test-cache`` case ``cache_ce9_requeue``.
   * - CE-10
     - Pinned ways that block a miss.
     - ``make test-cache`` case ``cache_ce10_six_pinned``.

4. Findings after the Build
===========================

The cache unit tests of the request-order cache found two faults of the
changed plan itself. Both are fixed in the RTL and described in the texel cache
protocol document, but the architecture has not been reviewed again for them.
They are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 26 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-24
     - high
     - A probe line must be written before the pair at its mark, so with a
       short request queue a pair offered right after a probe waits for that
       probe's whole fill latency. An unrotated raster start gave 1.54 clocks
       per pair.
     - A probe line whose fill is late at its mark is deferred, up to 64, and
       only entries that name its bank, set and way wait for its write.
       Replaced by the due lines of DR-27.
     - ``make test-cache`` cases ``cache_deferred_probes``,
       ``cache_ce2_slow_probe`` and ``cache_ce7_probe_realloc``.
   * - DR-25
     - high
     - Unrotated, every pair hits and the input offers a pair in every cycle,
       so probes ran only in the end-of-line gap, where 64 read IDs allow about
       135 probe fills against about 210 new tiles per line. The trace fell
       behind and each new tile row missed on demand (1.58 clocks per pair).
     - A probe allocates one line per bank per cycle through a probe write
       queue with a lane per bank, and a waiting probe takes one tag-stage
       cycle after every four accepted pairs while enough read IDs and fill
       slots are free. This went beyond the architecture's rule for probe
       cycles. Replaced by the probe lookup port of section 6, with its own
       tag-RAM copy, and the probe turns are gone.
     - ``make test-cache`` cases ``cache_pf_raster_start_rot0``,
       ``cache_pf_frame_start_rot0`` and ``cache_pf_lb_hold_rot0``, and the
       hit streams with a probe offered in every cycle
       (``cache_dual_probe_rate_rot0`` and ``_rot20``).

5. Review of the Cache Departures
=================================

The departures of the built cache from the architecture (the probe turns, no
probe behind a waiting pair, deferred probe lines and dropped lines served in
full, section 4 and the texel cache protocol document) were reviewed by a
reviewer who read the requirements, the architecture, this table and the
protocol document but no RTL. The reviewer worked concrete cases through the
plan with two small cycle and geometry models written from the documents. The
figures below come from those models, not from the RTL, and none of the
findings is fixed yet. DR-26, DR-27 and DR-29 hold for the architecture as
written as well. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 26 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-26
     - high
     - A warm flip with a lead of three band times at 20 degrees needs 3,078
       to 4,048 flip lines by the architecture's own warm-up figures, 3.0 to
       4.0 per set, against the limit of four pinned lines per set. The
       geometry model drops 163 to 536 flip tiles at the limit, up to 196 of
       them read by the flip band's first line. With two or three ways of
       every set pinned the old buffer needs 232 to 324 fills per line, so the
       spare fills of the warm-up budget are gone.
     - Flip prefetch traces only the first line of the flip band. The fill
       model's flip mode found no pin limit that both drops no tile of that
       line and keeps the old buffer's fills within 5% on the present tag
       rows, so the limit stays at four (known issue).
     - ``make perf-model-flip``: at the limit of four the architecture's rule
       drops 299 to 388 flip tiles at band 64, 47 to 61 of them read by the
       first line, and the first line alone drops 0 to 7. Flip figures of the
       full-size runs (``make perf PERF_STATS=1``).
   * - DR-27
     - medium
     - With the request queue full when a line-buffer hold starts, every probe
       of the hold shares one mark, and each probe line beyond the first costs
       the head a data-stage cycle in which a pair is offered. Clocks per pair
       then equal data-stage cycles per line over 1,080, and the model reaches
       1,265 cycles (1.17) at 20 degrees with three separated channels.
     - Every probe line becomes a due line at its mark and waits in a table
       of 64. Only entries that name its bank, set and way wait for it, and
       it is written in a cycle in which the head takes no own fill.
     - ``make test-cache`` cases ``cache_pf_lb_hold_*`` and the full-size
       runs' data-stage cycles per line (``make perf PERF_STATS=1``).
   * - DR-28
     - medium
     - A probe that cannot allocate for want of read IDs, fill slots or probe
       write queue room drops its remaining tiles when a pair waits to enter,
       and the trace never names them again, so each becomes a demand fill
       three lines later. The model drops 15 to 16% of probe lines, about 35
       demand fills per line unrotated.
     - A probe that lacks a read ID, fill slot or probe-write-queue entry
       waits at the probe port and drops nothing, which the tag-stage
       checker asserts. Before the probe port, handing the remaining tiles
       back to the probe port was built and measured. In the first 256 lines of the unrotated full-size run it cut
       the dropped probe tiles from 4.1 and 4.8 per line to 0.1 and the missed
       lines from 135 and 125 to 127 and 122, but ``cache_pf_lb_hold_rot0``
       then missed two lines, so it is not in this release. Taking a probe only
       when it fits raised the unrotated raster and frame starts above 1.15.
     - ``make test-cache`` cases ``cache_dual_probe_rid_wait`` and
       ``cache_dual_due_lines_full``. The drop counts of the trial came from
       a statistic of that build (``make perf PERF_STATS=1
       PERF_CASE=perf_rot0 PERF_LINES=256``).
   * - DR-29
     - low
     - A line missed with the request queue full leaves up to 512 entries that
       each take a data-stage cycle, so the next line has at most 1,153 cycles
       for its 1,080 to 1,250 and can miss with warm tiles.
     - The interface specification, section 9.1, states the bound: at most
       520 entries of a missed line remain, each takes one data-stage cycle
       plus one per further fill line, so the next line keeps at least 1,145
       of its 1,665 cycles.
     - ``make test-cache`` case ``cache_dr29_recovery`` (520 cycles lost
       behind 519 entries) and ``make top-run-miss_recovery``.
   * - DR-30
     - low
     - Entries of a dropped line are served in full, so poisoned tiles read by
       them count poisoned pixels that never reach the panel, where the
       architecture counts none.
     - Fixed as DR-35.
     - ``make top-run-poison_missed``.

The reviewer found no fault in the probe turns beyond DR-28, in keeping probes
out of the tag stage while a pair waits, in the deferral table when it is full
or at a reset, or in the scrub and buffer-number rules under flips. Deferred
probe lines are in neither protocol model, and the protocol document does not
state that queue positions and marks carry a wrap bit.

6. Review of the Probe Port Change
==================================

The full-size runs of the request-order cache missed the unrotated barrel
bands, where the first set index paired the two ends of every tile row and 64
read IDs ran at their limit, and the flip bands, where the flip trace never
ran. The architecture was changed to a probe lookup port with its own tag-RAM
copy, 128 read IDs and 320 fill slots, a set index chosen with the fill model,
due probe lines that hold only the entries that name them, and flip prefetch
of the flip band's first line alone. One reviewer who had no part in the
change worked cases through it. Every fix below is in the architecture and
built in the RTL. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 26 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-31
     - high
     - A pair hits bank 0, set 37, way 2 and stays in the pair port for two
       more cycles with two misses in bank 1. A probe misses in the same set,
       whose pointer names way 2, takes that way and is marked with the next
       pair, the staying one. Its line is written before the pair is served,
       and the pair filters the probe's tile. A probe that waits with an old
       row likewise writes old tags over ways that pairs allocated meanwhile.
     - Each port re-reads its rows in every cycle in which it stays, and
       both bypass the row writes in flight. While a pair stays in the pair
       port, the probe port skips the ways that the pair hits or has chosen.
     - ``make test-cache`` cases ``cache_dr31_pair_misses``,
       ``cache_dr31_pair_rid_wait``, ``cache_ce6_staying_pair`` and
       ``cache_ce11_old_row``, the tag-stage checker's
       ``a_probe_skips_pair``, and the relaxed rules of the pipeline model
       (``make model-cex``).
   * - DR-32
     - high
     - Flip probes allowed half of the read IDs starve the barrel bands, where
       demand and lookahead need about 62 read IDs, and both eyes' flips
       together ask for 1,204 beats per line time on top of the peak demand
       of 1,172, against 1,665.
     - Flip probes hold at most 32 read IDs and 64 fill slots of an eye, and
       the read master issues a flip read only when no other read of either
       eye waits.
     - ``make test-axi-rd`` flip phases, the read master proof
       (``make formal``) and the flip bands of the full-size runs
       (``make perf PERF_STATS=1``, with and without ``PERF_CASE=perf_rot0``).
   * - DR-33
     - medium
     - The flip's first line pins 2.2 to 3.2 lines per set for up to 48
       lines, and the rule asks both that no tile of it is dropped and that
       the old buffer's fills rise by at most 5%. The earlier rule of four
       pinned lines raised them by up to 39%.
     - Flip prefetch traces the first line only, and the pin limit comes from
       the fill model's flip mode. On the present tag rows no limit meets
       both conditions, so the limit stays at four (known issue).
     - ``make perf-model-pins`` and the flip figures of the full-size runs.
   * - DR-34
     - medium
     - 256 fill slots came from 128 reads plus 0.18 fills per cycle, the rate
       of 64 read IDs. A slot is held about 900 cycles with the queue full, so
       demand and lookahead of the barrel bands hold about 160 and a flip at
       64 read IDs about 137 more.
     - 320 fill slots per eye, of which flips hold at most 64.
     - ``make test-cache`` cases ``cache_dr34_slot_hold`` and
       ``cache_ce3_hold_misses``, and the peak slots of the full-size runs.
   * - DR-35
     - low
     - Poisoned pixels counted as the line buffer accepts them are still
       counted for a line that then misses its deadline and goes out as
       copy-above chunks.
     - Poisoned pixels are counted per line half and added to the counter at
       the deadline only if the line is sent.
     - ``make top-run-poison_missed`` and the line-buffer checker.
