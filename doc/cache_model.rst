..
   ============================================================================
   cache_model.rst : texel cache fills of the full-size scenario
   ============================================================================

##############################################
Vignemale-LSR Texel Cache Fill Model
##############################################

1. Description
==============

The fill model counts the tile fills that a texel cache of the specified
organization makes on the full-size performance scenario, next to the fills
of an ideal cache of the same size. It is a C++ program on the transaction
model (``dv/model/vgm_cache_model.cpp`` and
``dv/model/tests/cache_fill_model.cpp``) and has no notion of time. Every output
pixel of every line is mapped by the bit-exact warp model, so the source
coordinates are those that the coordinate generator must produce. The model
was written from the interface specification and Vignemale-LSR Texel Cache
Protocol and reads no RTL. Its set index and line tag are those of the cache
package (``vgm_cache_pkg``), because neither document states them.

``make perf-model`` builds the program, prints the tables of section 4 and
writes every line's figures to ``build/model/cache_fill_model.csv``. It takes
about 70 s from a clean build. ``make test-model`` runs the model's self-test (section 3.2).

2. Model
========

2.1 Workload
------------

The scenario is read from ``dv/tests/cases/top_perf.txt``: 2160 x 2160 output
pixels from a 2700 x 2700 source, clamp mode, W_MIN of 0x1000 and the
chromatic barrel mesh of ``chromatic_mesh`` with 16 texels of red-to-blue
separation at the edge. Two workloads are run. The first holds every band at
0 degrees for one frame. The second follows the head path of the top-level
performance test for two frames and each eye. Its first band turns by 15 to
20 degrees and each later band by at most 0.05 degrees more, with shift and
perspective drifting in proportion, and every eighth band takes a late pose.
The homographies come from ``perspective_homography`` and the line
homographies from ``interpolate_line``, restarting at band 0.

The head path is a new draw of the same random walk, not the draw of a
particular performance run, because that draw depends on every other use of
the testbench's random generator.

2.2 Requests
------------

Each pixel pair makes one request, or two when a channel's footprints do not
fit one aligned 2x2-tile window (Vignemale-LSR Texel Cache Protocol, section
2.1). A channel's tiles are those of the texels (x0, y0) to (x0 + 1, y0 + 1)
of each footprint after clamping, including texels of zero weight. Equal tiles
of the three channels are merged onto the lowest channel, which is charged
with the fill.

2.3 Policies
------------

The four policies are listed in the following table. Each runs on the same
request stream, and the lookahead trace is processed segment by segment just
ahead of the demand pairs of the same segment.

======  ====================  ==================================================================
Policy  Name                  Rule
======  ====================  ==================================================================
(a)     Compulsory            Each tile once per frame, per channel and shared
(b)     Fully associative     4,096 lines, least recently used, no other restriction
(c)     Specified             4 banks by (tx[0], ty[0]), 256 sets of 4 ways, set
                              {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]}, tree pseudo-LRU with an
                              invalid way first, victim excludes ways the request hits or chose,
                              a way is no victim while its last reference generation (128
                              entries) is not older than the head of a 512-entry queue
(d)     Specified, lookahead  (c) plus probes of the trace line 3 lines ahead, 16-pixel
                              segments, probe rules of the interface specification, section 6.4
======  ====================  ==================================================================

In (c) and (d) the queue always holds the last 512 entries, as it does when the
data stage waits on fills. A request that finds no legal way retires the
oldest entries until one is legal, which stands for the tag stage's stall. A
probe allocates like a demand miss, takes no queue entry, keeps the victim's
last reference, enters as most recently used and is dropped when no way is
legal. The trace range of a segment is computed from the exact coordinates at
its end points and widened by one texel. Lines 0 to 2 are probed before line
0, as the warm-up of band 0 at a rollover (Vignemale-LSR Architecture, section
4).

2.4 Limits
----------

The model leaves out everything that depends on time: fill latency, the 64
MSHRs and their probe reserve, busy lines, tag-stage probe cycles and lines cut
at their deadlines, which only ``--pairs`` imitates. Flips, pins and poisoned
tiles are not modeled, although the performance run flips once per frame and
eye. A
lookahead line is traced with its own line homography, where the design uses
the newest accepted pose for a band not yet issued. The pseudo-LRU choice when
the pointed-to way is not a candidate is the model's own, because rule P-9 of
Vignemale-LSR Texel Cache Protocol leaves victim choice free.

3. Running
==========

3.1 Options
-----------

``make perf-model`` passes ``FILL_MODEL_ARGS`` to the program. Its options
are listed in the following table.

=====================  ==============================================================
Option                 Effect
=====================  ==============================================================
``--case FILE``        Scenario file, ``dv/tests/cases/top_perf.txt`` by default
``--csv FILE``         Figures of every line, per channel and shared
``--eyes N``           Head paths modeled, 2 by default
``--frames N``         Frames of the head path, the scenario's count by default
``--lines N``          First N lines of one frame only
``--first-lines N``    Lines of frame 0 printed one by one, 32 by default
``--queue N``          Queue entries whose lines stay referenced, 512 by default
``--index NAME``       Set index: folded (specified), plain {ty[..:1], tx[..:1]} or hashed
``--sets N``           Sets per bank, 256 by default
``--ways N``           Ways per set, 4 by default
``--cold``             No probes before line 0
``--pairs FILE``       Rows of a line and its pair count, one file per eye, comma list
``--start-sign S``     Sign of the head path's first turn, +1 or -1
``--start-degrees D``  First turn of each eye's head path, a comma list
``--lookahead N``      Trace distance in lines, the scenario's or 3 by default
=====================  ==============================================================

3.2 Self-Test
-------------

``model_cache_test`` runs in ``make test-model`` and checks the model against
cases worked by hand and against invariants that hold by construction. It is
listed below.

==============================  ==========================================================
Group                           Checks
==============================  ==========================================================
Index                           Set and bank of a worked tile, folded and plain, and a tile
                                column that reaches every set
Replacement                     Pseudo-LRU victims of A B C D E A B C in one set, a fully
                                associative cache of 4 lines on the same stream, 8 ways
                                filled in order, exclusion of a way the request hits,
                                merged channel tiles
Queue                           A referenced way is no victim, a generation of 4 entries
                                leaves as a whole, a probe without a legal way is dropped,
                                a probed tile hits on demand
Pairs                           One window, a split pair, clamped and invalid footprints
Trace                           Widening and limits of a range, probe choice on a restart
                                line, after a previous line and with the neighbour rule
20 degrees, 256 x 256           Compulsory fills at most those of (b), (c) and (d), channel
                                fills adding up, every footprint inside its trace range,
                                no queued line evicted, each tile once and in its own set,
                                fills equal to evictions plus resident lines
32 x 32-tile source             Every tile has its own set, so (b) and (c) fetch each tile
                                exactly once
==============================  ==========================================================

The check that (b) fetches no more than (c) is a property of the 20-degree
case, not a theorem, because a set-associative cache can beat LRU on some
streams. Six changes to a copy of the model (no generation check, no way
exclusion, fills charged to red, a narrower trace range, a wrong fold and a
wrong pseudo-LRU update) were each caught by at least one check.

4. Results
==========

4.1 Fills per Line
------------------

The shared figures per line, averaged over each frame, are listed in the
following table. Touched counts the distinct tiles of a line, and (d) counts
demand and probe fills together.

===========================  =======  =====  =====  =====  =====
Workload                     Touched  (a)    (b)    (c)    (d)
===========================  =======  =====  =====  =====  =====
0 degrees                    1,975.7  210.9  215.0  547.6  830.2
Head path, eye 0, frame 0    1,939.2  193.6  193.6  362.6  582.3
Head path, eye 0, frame 1    1,939.1  193.7  193.7  364.9  583.5
Head path, eye 1, frame 0    1,946.6  197.6  197.6  393.5  612.1
Head path, eye 1, frame 1    1,946.0  197.2  197.2  395.1  615.1
===========================  =======  =====  =====  =====  =====

The same figures per pixel pair (1,080 per line) are listed in the following
table.

===========================  =====  =====  =====  =====
Workload                     (a)    (b)    (c)    (d)
===========================  =====  =====  =====  =====
0 degrees                    0.195  0.199  0.507  0.769
Head path, eye 0, frame 0    0.179  0.179  0.336  0.539
Head path, eye 1, frame 0    0.183  0.183  0.364  0.567
===========================  =====  =====  =====  =====

The per-channel figures are listed in the following table for 0 degrees and
for frame 0 of eye 0 on the head path. A channel counts a tile once per line,
and a fill is charged to the lowest channel that names the tile in its
request, so green, lying between red and blue, is charged few fills.

=================  ==================  ==================
Figure per line    0 degrees, R/G/B    Head path, R/G/B
=================  ==================  ==================
Tiles touched      904 / 904 / 902     953 / 955 / 959
(a) new tiles      211 / 211 / 211     191 / 192 / 194
(b) fills          103 / 6 / 106       94 / 4 / 96
(c) fills          208 / 114 / 225     148 / 57 / 157
(d) demand fills   199 / 149 / 216     125 / 76 / 135
=================  ==================  ==================

With lookahead the model probes 381 tiles per line at 0 degrees and 361 on the
head path, of which 266 and 246 allocate a line. These exceed the new tiles
because a segment's range is a widened box. Demand fills stay close to those
of (c) at every lookahead distance, as the following table of frame 0, eye 0
shows (``--lookahead``). A probe names only the tiles that a trace line adds
to the previous one, so a tile that a set conflict evicts between two uses is
never probed again and comes back as a demand fill.

=========  ====================================  ====================================
LOOKAHEAD  0 degrees, demand + probe fills       Head path, demand + probe fills
=========  ====================================  ====================================
0          480.3 + 251.8 = 732.2                 268.0 + 227.3 = 495.3
1          527.7 + 259.7 = 787.4                 297.3 + 233.1 = 530.4
2          550.9 + 262.1 = 813.0                 318.4 + 238.5 = 556.9
3          563.9 + 266.3 = 830.2                 335.9 + 246.4 = 582.3
=========  ====================================  ====================================

4.2 Conflicts
-------------

A fully associative cache of 4,096 lines fetches every tile once per frame,
so the excess of (c) comes from set conflicts. The following table counts the
distinct tiles of lines y − 3 to y per bank and set, averaged over every line.

=======================  =====================  =====================  ====================
Workload                 Tiles in 4 lines       Sets above 4 ways      Tiles beyond the ways
=======================  =====================  =====================  ====================
0 degrees                2,773.9                178.0 of 1,024         309.0
Head path, eye 0         2,640.5                100.5 of 1,024         137.1
Head path, eye 1         2,670.8                110.7 of 1,024         169.7
=======================  =====================  =====================  ====================

Neither the last-reference rule nor the index fold causes the excess, because
without them the fills stay as high or rise. The following table gives the
(c) fills per line of frame 0, eye 0, with other settings
(``FILL_MODEL_ARGS``).

===============================  =========  =========
Setting, frame 0                 0 degrees  Head path
===============================  =========  =========
Specified, queue of 512 entries  547.6      362.6
Queue of 64 entries              548.3      363.0
Queue of 1 entry                 548.3      363.0
Plain index {ty[4:1], tx[4:1]}   654.3      360.1
===============================  =========  =========

4.3 Comparison with the Design
------------------------------

The full-size run (``make perf PERF_STATS=1 PERF_LINES=32``) missed all of its
first 32 lines and coded 366 to 953 of the 1,080 pairs of each. Its cache line
reports give the pairs, demand fills and probe fills per line, and its trace
reports give the green tile range of a middle segment of some lines. That
segment was taken to be segment 67, the only one for which one angle matched
every line tried. The model was run over the same lines from an empty cache, with each
line cut to the run's pair count (``--cold --lines 48 --pairs``) and the head
path's first turn set to the angle whose middle-segment ranges match the run's
(``--start-degrees``). That angle is −17.24 degrees for eye 0, matching all 7
lines tried, and −16.78 degrees for eye 1, matching 14 of 16. The head path
barely moves within two bands, so the model then sees nearly the run's
coordinates. The sums over lines 0 to 31 are listed in the following table.

====================================  ========  ========  ============
Figure, lines 0 to 31                 Eye 0     Eye 1     Per pair 0/1
====================================  ========  ========  ============
Pairs coded by the run                20,368    19,324
Run, demand fills                     7,848     7,702
Run, probe fills                      1,148     1,324
Run, all fills                        8,996     9,026     0.44, 0.47
Model, new tiles (a)                  6,239     6,126
Model, specified organization (c)     8,696     8,712     0.43, 0.45
Model, demand fills of (d)            5,733     5,505
Model, probe fills of (d)             7,648     7,771
Model, all fills of (d)               13,381    13,276    0.66, 0.69
====================================  ========  ========  ============

The run fetches 3.5% more than the model of the specified organization
without prefetch, and line by line the two agree within 64 fills from
line 3 on, where the cache is no longer empty. The model's probes are limited
neither by MSHRs nor by tag-stage cycles, so its (d) is an upper bound that the
run, with every MSHR busy on demand, does not approach. The design therefore
does not fetch more than the specified organization needs, and no case of
excess fills can be given. The run's two-frame figure of 280 fills per line is
taken over lines that were mostly cut short, and its 0.4 fills per pair lies
between the model's (c) and (d) on whole lines.

4.4 Other Organizations
-----------------------

Other organizations were run on frame 0 of each workload (eye 0) with
``--sets``, ``--ways`` and ``--index``, keeping the four parity banks, the
queue rule and lookahead of 3 lines. None of them is specified. The hashed
index is the model's own, the top set bits of the 32-bit product of
1024 (ty >> 1) + (tx >> 1) and 0x9E3779B1, to show the effect of an even
spread. The fills per line are
listed in the following table, whose first row is the specified organization.

============================  =============  =============  =============  =============
Organization per eye          (c) 0 degrees  (c) head path  (d) 0 degrees  (d) head path
============================  =============  =============  =============  =============
4,096 lines, 4 ways, folded   547.6          362.6          830.2          582.3
4,096 lines, 4 ways, hashed   423.7          562.3          658.0          785.9
4,096 lines, 8 ways, plain    398.1          337.4          657.8          530.6
4,096 lines, 8 ways, hashed   320.6          398.4          550.9          603.9
4,096 lines, 16 ways, hashed  278.7          237.0          491.7          417.1
8,192 lines, 4 ways, hashed   236.4          239.2          286.0          299.3
============================  =============  =============  =============  =============

4.5 Conclusion
--------------

The specified organization itself needs 363 to 395 fills per line on the head
path and 548 at 0 degrees, 1.9 to 2.6 times the compulsory fills, and 582 to
830 with lookahead as specified. The compulsory fills (194 to 211 per line)
agree with the row "New tiles per line per eye" of Vignemale-LSR Architecture,
section 13, so the scenario is not harder than budgeted. The budget is wrong
where it takes those tiles as the fills of a 4-way cache of 4,096 lines, which
only a fully associative cache of that size achieves here. The rows that
disagree are "Fills per line with lookahead" (211 to 250, where the model
gives 582 to 830) and "Cache capacity needed" (4,096 lines). With or without
lookahead the fills exceed the row "Fill capacity per eye", 305 fills per line
time for 64 MSHRs at a mean latency of 350 cycles. Section 6 of the same
document gives about 1,100 tiles touched per line at 20 degrees, where the
model gives about 955 per channel and 1,940 for the three channels together.
Over the first 32 lines of the full-size run the design fetched within 3.5%
of the model's (c) on the same pairs (section 4.3), so the excess over the
budget lies in the organization and not in the RTL. Of the organizations of
section 4.4, only the one of 8,192 lines came near the budget, with 286 and 299
fills per line including lookahead.
