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
cases through it. Each finding below was fixed in the architecture, and each
names the test or run that covers it. Where that test does not exist yet, or
exists and fails, the table says so.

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
     - ``make perf`` reports fills per line and port use. It runs 48 lines at
       full size and fails, because every line misses its deadline (see the
       known issues of the README).
   * - DR-1
     - high
     - Band 0 never takes a new pose, because the frame turned over only at
       band 0's issue and poses sent in blanking were rejected as stale.
     - One frame rollover per eye, at the job issue of the frame's last band.
     - ``make test-pose-dr1`` (pose unit) and ``top-run-pose``.
   * - DR-2
     - high
     - The flip band interpolated from the old buffer's homography and sampled
       about 28 texels off.
     - Interpolation restarts at the flip band (H_prev = H_b).
     - Not covered. Per-line interpolation is not built, so every band uses
       H_b alone. ``top-run-flip`` checks the flip band and its lines against
       the model without interpolation.
   * - DR-3
     - high
     - A line entering a new tile row needs about 675 fills at once, per-bank
       MSHRs gave only 32 usable MSHRs, and fills stopped while the line buffer
       blocked.
     - 64 MSHRs pooled across banks, and lookahead prefetch lookahead_lines
       ahead of demand that runs while the pixel path is blocked.
     - Pooled MSHRs: ``make test-cache`` case ``cache_mshr_exhaust``. Lookahead
       prefetch is not built. The full-size runs at 0 and 20 degrees fail
       (``make perf``).
   * - DR-4
     - high
     - Fill beats waited behind data-stage reads, the staging buffer filled
       and RREADY stalled the shared R channel.
     - One 64-byte fill-buffer slot per MSHR, RREADY high out of reset, moves
       into banks when the macro row is free.
     - ``make test-cache`` case ``cache_dr4``, and the RREADY
       assertion of the AXI read master's checker in ``make test-frontctl``
       and every top-level test.
   * - DR-5
     - high
     - A coordinate error budget of 1/1024 texel flips the 8-bit fraction on
       up to half of all positions, 4 LSB per code on a full-swing edge.
     - Correctly rounded 16.8 coordinates by the midpoint sign test.
     - ``make test-coord`` (every coordinate against exact rational
       arithmetic) and the accuracy histogram of ``make test-model``.
   * - DR-6
     - high
     - A flip's new buffer starts cold, prefetch warmed under 100 of 675 to 850
       tiles and the flip band's first lines missed.
     - Prefetch probes in every cycle without an accepted demand,
       flip-prefetched lines are kept for the flip band, flip_lead of two band
       times.
     - Not covered. Flip prefetch is not built and the full-size flip run
       does not exist yet.
   * - DR-7
     - high
     - One buffer-slot bit cannot tell three live buffers apart, so a second
       flip soon after the first refetched old lines under the new buffer's
       tags.
     - 2-bit buffer number per tag, recycled only after the data stage has
       passed its last entry. A line with a fill or a queued reference is never
       a victim.
     - ``make test-cache`` case ``cache_dr7`` (back-to-back base
       changes) and ``top-run-flip`` (a replaced flip and a flip on the last
       band). Random back-to-back flips at the top level do not exist yet.
   * - DR-8
     - medium
     - The mesh base and pending commit were taken at band 0's issue, after
       band 0's rows and prefetch used the old values.
     - The front end takes the next frame's configuration at the frame
       rollover.
     - ``top-run-mesh_swap``. A commit changing the buffer size or pitch is not
       covered, because the commit sequencer is not built.
   * - DR-9
     - high
     - A request queue of even and odd one-port halves collided whenever its
       occupancy was even, giving 0.5 pairs per cycle.
     - Pair writes and pair reads in alternate cycles through flop buffers,
       with a bypass when nearly empty.
     - ``make test-cache`` case ``cache_dr9`` (hits at one pair per
       cycle at every occupancy, clocks per pair reported).

2. Protocol Model Findings
==========================

The Murphi models of the texel cache's fill protocol (``make model``) found
three counterexamples, which are described with the rules they led to in the
texel cache protocol document. They are listed in the following table with the
tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Failing case
     - Test or run
   * - CE-1
     - A victim is chosen while a completed fill still waits to move into the
       same way.
     - ``make test-cache`` case ``cache_victim_before_move``. The prefetch path
       that makes it likely is not built.
   * - CE-2
     - The head entry and the fill mover take the same fill-buffer slot in one
       cycle and free its MSHR twice.
     - ``make test-cache`` case ``cache_take_during_move``.
   * - CE-3
     - A replaced flip recycles a buffer number while a prefetch fill for it is
       pending.
     - Not covered. Flip prefetch is not built.
