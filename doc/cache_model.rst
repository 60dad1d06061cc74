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
of an ideal cache. The specified organization is that of Vignemale-LSR
Architecture, section 6: 8,192 lines per eye in four parity banks of 256 sets
and 8 ways, the folded set index, round-robin replacement and the request-order
rule, under which any way may be a victim. It is a C++ program on the transaction
model (``dv/model/vgm_cache_model.cpp`` and
``dv/model/tests/cache_fill_model.cpp``) and has no notion of time. Every output
pixel of every line is mapped by the bit-exact warp model, so the source
coordinates are those that the coordinate generator must produce. The model
was written from the interface specification and Vignemale-LSR Texel Cache
Protocol and reads no RTL. Its set index and line tag are those of the cache
package (``vgm_cache_pkg``), and the self-test compares the model's index with
them bit by bit over every tile.

``make perf-model`` builds the program and runs it on the cases named by
``FILL_MODEL_CASE``, by default ``perf`` and ``perf_rot0``, which select
``dv/tests/cases/top_<case>.txt`` as ``PERF_CASE`` does for ``make perf``. It
prints the fill tables of the specified organization for each case and writes
every line's and every band's figures to ``<case>.csv`` and
``<case>_bands.csv`` in ``build/model/perf-model/``.
Sections 4.4 to 4.9 give the choice of the set index against a fully
associative cache with lookahead (``make perf-model-folds``), replacement on
the folds and the flip pin limit (``make perf-model-pins``). Sections 5 and 6
give the results of the first plan's organization of 4,096 lines, which led
to the present one. ``make test-model`` runs the model's self-test (section 3.2).

2. Model
========

2.1 Workload
------------

The scenario is read from the case file of the full-size run: 2160 x 2160
output pixels from a 2700 x 2700 source, clamp mode, W_MIN of 0x1000 and the
chromatic barrel mesh of ``chromatic_mesh`` with 16 texels of red-to-blue
separation at the edge. Two workloads are run. The first holds every band at
0 degrees, without shift or perspective, for one frame. The second follows the
head path of the top-level performance test for the case's frames and each
eye, built as that test builds it. Its first band turns by three quarters to
all of ``max_degrees`` and each later band by at most ``max_degrees_per_band``
more, within ``max_degrees``. Shift and perspective drift per band by up to
``drift_per_band`` of their ranges, which defaults to the turn's share
(``max_degrees_per_band`` over ``max_degrees``) and to no drift when
``max_degrees`` is 0. Every eighth band takes a late pose. In
``top_perf.txt`` the head path turns by up to 20 degrees, and in
``top_perf_rot0.txt`` it stays at 0 degrees and only drifts, by at most 0.02
texels of shift per band. The homographies come from ``shifted_homography``
and the line homographies from ``interpolate_line``, restarting at band 0 and
at a flip band.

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

The five policies are listed in the following table. Each runs on the same
request stream, and the lookahead trace is processed segment by segment just
ahead of the demand pairs of the same segment.

======  ====================  ==================================================================
Policy  Name                  Rule
======  ====================  ==================================================================
(a)     Compulsory            Each tile once per frame, per channel and shared
(b)     Fully associative     4,096 lines, least recently used, no other restriction
(c)     Specified             4 banks by (tx[0], ty[0]), 256 sets of 8 ways, set
                              {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]}, round-robin pointer per
                              set, victim excludes ways the request hits or chose
(d)     Specified, lookahead  (c) plus probes of the trace line 3 lines ahead, 16-pixel
                              segments, probe rules of the interface specification, section 6.4
(e)     Fully associative,    8,192 lines, least recently used, the demand requests and probes
        lookahead             of (d). A probe of a resident line leaves its age unchanged.
======  ====================  ==================================================================

The round-robin pointer names the next victim. A miss takes the first way from
the pointer on that the same request neither hits nor has chosen, and the
pointer moves to the way after it, so two misses of one request in one set
take consecutive ways. A hit changes nothing. A probe allocates like a demand
miss and takes no queue entry.

The first plan's organization is selected with ``--ways 4 --replacement plru
--victim-rule last-reference``. Its pseudo-LRU takes an invalid way first and
a probed line enters as most recently used. Under its last-reference rule the
queue always holds the last 512 entries, as it does when the data stage waits
on fills, and a way named by a queued entry (by generations of 128 entries) is
no victim. A request that finds no legal way then retires the oldest entries
until one is legal, which stands for the tag stage's stall, and a probe
without a legal way is dropped. The trace range of a segment is computed from the exact coordinates at
its end points and widened by one texel. Lines 0 to 2 are probed before line
0, as the warm-up of band 0 at a rollover (Vignemale-LSR Architecture, section
4).

2.4 Limits
----------

The model leaves out everything that depends on time: fill latency, the 64
read IDs, the 192 fill slots and the probe reserve, fills outstanding,
tag-stage probe cycles, the probe write queue and lines cut at their
deadlines, which only ``--pairs`` imitates. A way reallocated while its
earlier fill is outstanding therefore cannot be told from one reallocated
later. The model counts instead the lines reallocated while an entry among the
last 512 names them, an upper bound of the case. Poisoned tiles are not
modeled, and flips only when asked for (section 2.5). A lookahead line is
traced with its own line homography, where the design uses
the newest accepted pose for a band not yet issued. The pseudo-LRU choice when
the pointed-to way is not a candidate is the model's own.

2.5 Flips
---------

With ``--flip`` and ``--flip-band`` each frame flips at the given band, and
the lines from that band on read the next buffer number. Lines still held
under that number are scrubbed at the start of the flip trace. The flip trace starts
``flip_lead`` less ``flip_pose_delay`` of the case before the flip band's first
line, 47 lines in both cases, with a pose that differs from the band's by up
to ``max_degrees_per_band``. It starts again 8 lines before the band with the
band's own pose, as the pose source of the performance test sends it in the
middle of the band before. Flip probes run at the end of each line and take
only the fills that the line's demand and lookahead leave below 305 per line
time (``--fill-capacity``). Those not made by the band's issue are counted as
not reached. The rules are listed in the following table.

================  ==============================================================
Rule              Flip tiles and pins
================  ==============================================================
``architecture``  The trace ranges of the first lookahead + 1 lines of the flip
                  band, the first line in full and the rest as additions. Every
                  line allocated under the armed number is pinned and counts
                  toward the limit (Vignemale-LSR Architecture, section 6).
``first-trace``   The trace ranges of the flip band's first line only, in full.
                  Every line allocated under the armed number is pinned and
                  counts toward the limit (section 4.6).
``first-line``    The footprint tiles of the flip band's first line, without
                  widening. Only the flip lines are pinned and counted.
================  ==============================================================

A pinned way is skipped by victim choice where another way is left. A flip
probe for a set whose count has reached the pin limit (``--pin-limit``, 4 by
default) is dropped. The lookahead does not trace lines of the armed flip band
before its issue, and the first line it traces after the issue restarts.
Every pin is released after the flip band's first line. For each flip the run
prints the flip probes made, hit, filled, dropped at the limit and not
reached, the dropped tiles that the first line reads, the first line's tiles
absent from the cache at the band's issue, the pinned lines per set at the
issue, and the old buffer's fills per line over the warm-up lines whose
lookahead line precedes the flip band. With ``--flip none`` and a flip band
the same lines are reported without a flip.

``make perf-model-flip`` runs the 20-degree case with a flip at band 64
(``FILL_FLIP_BAND``) of each frame, without a flip and under each rule at pin
limits of 4 to 6, and 8 for the first-line rule. It keeps the output and a
CSV file per run in ``build/model/flip/band<B>/`` and prints one row per flip with
the excess of the old buffer's fills over the run without a flip.

3. Running
==========

3.1 Options
-----------

``make perf-model`` passes ``FILL_MODEL_ARGS`` to the program and the band
groups 7 to 14 and 121 to 127, where the unrotated full-size run missed its
lines. Each group and the other bands of every frame get one summary row of
fills per line and the most fills in one line. The options are listed in the
following table.

========================  ==================================================================
Option                    Effect
========================  ==================================================================
``--case FILE``           Scenario file, ``dv/tests/cases/top_perf.txt`` by default
``--csv FILE``            Figures of every line, per channel and shared
``--band-csv FILE``       Figures of every band, per line, and its peak line
``--band-groups LIST``    Band ranges summarized per frame, such as ``7-14,121-127``
``--eyes N``              Head paths modeled, 2 by default
``--frames N``            Frames of the head path, the scenario's count by default
``--lines N``             First N lines of one frame only
``--first-lines N``       Lines of frame 0 printed one by one, 32 by default
``--queue N``             Queue entries whose lines stay referenced, 512 by default
``--index NAME``          Set index: folded (specified), plain {ty[..:1], tx[..:1]}, hashed,
                          linear, linear-folded or skewed (section 6.1)
``--fold NAME``           XOR fold of 256 sets on the line tag (section 4.4)
``--second-fold NAME``    Two groups of four ways, the upper group on this fold
``--group-choice NAME``   Group of a victim with two groups: toggle (the default) or older
``--group-bits N``        Width of the fill stamp that older compares, 0 (exact) by default
``--group-period N``      Bank allocations per step of that stamp, 64 by default
``--bank NAME``           Bank selection: parity (specified) or hashed (section 6.1)
``--replacement NAME``    round-robin (the default), plru (tree pseudo-LRU) or last-use,
                          which a skewed index needs
``--victim-rule NAME``    order (any way, the default) or last-reference (the first plan)
``--stamp-bits N``        Width of the last-use age, 0 (exact) by default
``--stamp-period N``      Requests per step of a narrow last-use stamp, 128 by default
``--sets N``              Sets per bank, 256 by default
``--ways N``              Ways per set, 8 by default
``--source WxH``          Source size in texels, the scenario's by default
``--cold``                No probes before line 0
``--pairs FILE``          Rows of a line and its pair count, one file per eye, comma list
``--start-sign S``        Sign of the head path's first turn, +1 or -1
``--start-degrees D``     First turn of each eye's head path, a comma list
``--lookahead N``         Trace distance in lines, the scenario's or 3 by default
``--flip RULE``           none (the default), architecture, first-trace or first-line
                          (section 2.5)
``--flip-band B``         Flip band of every frame
``--flip-lead-lines N``   Lines of flip warm-up, from the case by default
``--pin-limit N``         Flip lines per set, 4 by default
``--fill-capacity N``     Fills per line time, 305 by default
``--flip-csv FILE``       One row of figures per flip
========================  ==================================================================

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
Package index                   Over every tile, the folded index and bank equal
                                {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]} and {ty[0], tx[0]},
                                and bank, set and line tag {ty[9:5], tx[9:5]} name one tile
Round-robin                     Way 0 goes after eight fills whatever the hits, a way the
                                request hits is skipped and the pointer moves past the way
                                taken, two misses take consecutive ways, queued lines go
                                without a stall, a probe takes the pointer's way
Replacement                     Pseudo-LRU victims of A B C D E A B C in one set, a fully
                                associative cache of 4 lines on the same stream, 8 ways
                                filled in order, exclusion of a way the request hits,
                                merged channel tiles
Queue                           A referenced way is no victim, a generation of 4 entries
                                leaves as a whole, a probe without a legal way is dropped,
                                a probed tile hits on demand
Pins                            A buffer number keeps the bank and set and takes its own
                                line, pinned ways are skipped, a fifth flip probe is dropped
                                at a limit of four, demand under the armed number counts
                                only under the architecture's rule, a miss with every way
                                pinned evicts one, release and scrub
Pairs                           One window, a split pair, clamped and invalid footprints
Trace                           Widening and limits of a range, probe choice on a restart
                                line, after a previous line and with the neighbour rule
20 degrees, 256 x 256           Compulsory fills at most those of (b), (c) and (d), channel
                                fills adding up, every footprint inside its trace range,
                                no queued line evicted, each tile once and in its own set,
                                fills equal to evictions plus resident lines
32 x 32-tile source             Every tile has its own set, so (b) and (c) fetch each tile
                                exactly once
8,192 lines, 20 degrees         With round-robin and pseudo-LRU: compulsory fills at most
                                the fills with and without lookahead, a victim always
                                found, each tile once and in its own set
Organization index              Worked sets of tile (37, 70) at 128 and 64 sets, linear and
                                linear folded at pitches of 338 and 256 pairs, and in the
                                four skewed ways, with its hashed bank. Rows collapse onto
                                one set at a power-of-two pitch only without the fold. Each
                                skewed way spreads a row and a column over every set, and
                                ways 0 and 1 share a set for exactly 3 other pairs. Every
                                2x2-tile window reaches four hashed banks.
Organization replacement        Last use evicts the oldest of A B C D A E, a 1-bit stamp
                                evicts the lowest way of the same stream instead, and a
                                skewed cache keeps five tiles of one way-0 set
Organizations, 20 degrees       For each of the seven organizations of section 6.1:
                                compulsory fills at most the fills with and without
                                lookahead, no queued line evicted, each tile once and in its
                                own set and way, fills equal to evictions plus resident lines
Organizations, 32 x 32 tiles    Each organization with sets fetches every tile once. The
                                skewed one is left out, because skewed placement does not
                                keep all 1,024 tiles of that source resident.
==============================  ==========================================================

Groups that name no organization run the first plan's, whose last-reference
rule they also check. The check that (b) fetches no more than (c) is a property of the 20-degree
case, not a theorem, because a set-associative cache can beat LRU on some
streams. Six changes to a copy of the model (no generation check, no way
exclusion, fills charged to red, a narrower trace range, a wrong fold and a
wrong pseudo-LRU update) were each caught by at least one check. So were
eight changes to the organizations: a wrong skewed rotation, a bank hashed by
tx, a linear fold reduced to its low chunk, last use choosing the newest line,
a narrow stamp choosing the highest of equally old ways, one set for every
skewed way, a lookup of way 0 only, and the folded index bits split the other
way at 128 sets.

4. Organization of 8,192 Lines
==============================

4.1 Replacement
---------------

Round-robin replacement was run against tree pseudo-LRU on the organization of
8,192 lines in 8 ways, and for comparison on 4,096 lines in 4 ways, both with
the folded index, the parity banks and the request-order rule. ``make -j2
perf-model-replacement`` runs the four combinations on every frame of both
workloads, keeps the output in ``build/model/replacement/`` and prints the
table and the decision below. It takes about 75 s with two jobs. Each figure is
the shared fills per line averaged over one frame, without lookahead (c) and
with lookahead (d, demand and probe fills). Excess is round-robin over
pseudo-LRU.

======  ======================  =====  =====  =====  ======  =====  =====  ======
Lines   Workload                (a)    (c)    (c)    Excess  (d)    (d)    Excess
                                       RR     PLRU           RR     PLRU
======  ======================  =====  =====  =====  ======  =====  =====  ======
8,192   0 degrees               210.9  213.1  219.2  −2.8%   233.2  254.3  −8.3%
8,192   Head path, eye 0, f. 0  193.6  195.0  195.8  −0.4%   196.6  212.1  −7.3%
8,192   Head path, eye 0, f. 1  193.7  195.0  195.9  −0.5%   195.2  210.8  −7.4%
8,192   Head path, eye 1, f. 0  197.6  199.2  201.0  −0.9%   204.2  219.7  −7.1%
8,192   Head path, eye 1, f. 1  197.2  199.0  200.8  −0.9%   203.0  218.1  −6.9%
4,096   0 degrees               210.9  472.3  548.3  −13.9%  812.2  840.0  −3.3%
4,096   Head path, eye 0, f. 0  193.6  309.7  363.0  −14.7%  587.3  587.8  −0.1%
4,096   Head path, eye 0, f. 1  193.7  311.6  365.3  −14.7%  587.0  588.9  −0.3%
4,096   Head path, eye 1, f. 0  197.6  340.8  394.0  −13.5%  610.6  617.4  −1.1%
4,096   Head path, eye 1, f. 1  197.2  342.4  395.4  −13.4%  613.4  620.6  −1.2%
======  ======================  =====  =====  =====  ======  =====  =====  ======

Round-robin fetches fewer lines than pseudo-LRU in every row. With lookahead
the difference lies in the demand fills. At 0 degrees pseudo-LRU makes 36.9
demand fills per line against 21.5 for round-robin, and on the head path 13.7
against 2.5. A probed line is used about three lines after its probe, while
the tiles of the current line are hit again and again, so pseudo-LRU ranks the
probed line oldest and often evicts it before its first use. Round-robin
evicts by allocation order and keeps it.

4.2 Decision
------------

The rule of Vignemale-LSR Architecture, section 6, keeps pseudo-LRU bits in
flops only if round-robin costs more than 5% more fills. On the 8,192-line
organization round-robin costs at most −0.4% (it saves 0.4% to 8.3%) on both
workloads, with and without lookahead, so the round-robin pointer in the tag
row is kept and no replacement state is held in flops. The target prints this
decision from the table.

4.3 Other Figures
-----------------

The 8,192-line organization with round-robin meets the row "Fills per line
with lookahead" of Vignemale-LSR Architecture, section 13, with 233 fills per
line at 0 degrees and 195 to 204 on the head path, against the fill capacity
of 305 per line time. The model finds no allocation without a victim and no
probe dropped. Of the tiles of four consecutive lines, 3.2 per line at 0
degrees and 0.1 to 0.7 on the head path exceed the eight ways of their set,
against 309 beyond the four ways of the first plan at 0 degrees (section
5.2).

With lookahead, round-robin reallocates 7.5 lines per line at 0 degrees while
one of the last 512 entries still names them, and 1.2 and 2.4 per line on the
head paths of eyes 0 and 1 (0.9, 0.7 and 0.7 without lookahead). Under the request-order rule
this is correct. It bounds the case in which a way is reallocated while its
earlier fill may still be outstanding, which the performance build counts.

4.4 Set Index Folds
-------------------

The index of the cache package, {ty[4:1] ^ tx[8:5], tx[4:1] ^ ty[8:5]}, leaves
tx[9] and ty[9] to the tag. The folds modeled keep the line tag {ty[9:5],
tx[9:5]}, and with it the tag rows and data arrays, and XOR chosen tag bits
into the low tile-pair bits. Set bits 7 to 4 are ty[4:1] and set bits 3 to 0
are tx[4:1], each bit XORed with its own group of tag bits. Bank, set and tag
therefore name exactly one tile. At the start of a run the program checks this
over every tile, and it checks that a change of any one of tx[9:1] and ty[9:1]
moves a tile to another set. The named folds (``--fold``) are listed in the
following table.

==========  ==================================================  ==================================================
Fold        Set bits 7 to 4                                     Set bits 3 to 0
==========  ==================================================  ==================================================
first       ty[4:1] ^ tx[8:5]                                   tx[4:1] ^ ty[8:5]
top         ty[4:1] ^ {tx[8] ^ tx[9], tx[7:5]}                  tx[4:1] ^ {ty[8] ^ ty[9], ty[7:5]}
middle      ty[4:1] ^ {tx[8], tx[7] ^ tx[9], tx[6:5]}           tx[4:1] ^ {ty[8], ty[7] ^ ty[9], ty[6:5]}
bottom      ty[4:1] ^ {tx[8:6], tx[5] ^ tx[9]}                  tx[4:1] ^ {ty[8:6], ty[5] ^ ty[9]}
crossed     ty[4:1] ^ {tx[8] ^ ty[9], tx[7:5]}                  tx[4:1] ^ {ty[8] ^ tx[9], ty[7:5]}
rotated     ty[4:1] ^ {tx[7] ^ tx[9], tx[6:5], tx[8]}           tx[4:1] ^ {ty[7] ^ ty[9], ty[6:5], ty[8]}
diagonal    ty[4:1] ^ ty[8:5] ^ {tx[8] ^ tx[9], tx[7:5]}        tx[4:1] ^ tx[8:5] ^ {ty[8] ^ ty[9], ty[7:5]}
x11y11      ty[4:1] ^ {tx[7], tx[6], tx[5] ^ tx[9], tx[8]}      tx[4:1] ^ {ty[7], ty[6], ty[5] ^ ty[9], ty[8]}
x33y33      ty[4:1] ^ {tx[5] ^ tx[9], tx[8:6]}                  tx[4:1] ^ {ty[5] ^ ty[9], ty[8:6]}
==========  ==================================================  ==================================================

Besides the named folds, the program takes names of the form ``xRPySQ``, each
letter a digit from 0 to 3. The high half takes tx[8:5] turned left by R bit
places, with tx[9] XORed into its bit P, and the low half takes ty[8:5] turned
left by S, with ty[9] in its bit Q, so top is ``x03y03`` and rotated
``x13y13``.

The rule of Vignemale-LSR Architecture, section 6, compares the fills per line
with lookahead (d) of every band with those of policy (e), a fully associative
cache of 8,192 lines with the same lookahead. An organization passes only if
it uses every tile-pair bit and no band exceeds (e) by more than 5%. ``make
-j2 perf-model-folds`` runs each organization of ``FILL_FOLDS`` on every frame
and eye of both workloads of ``top_perf.txt`` (675 bands), keeps the output
and band CSV files in ``build/model/folds/``, prints one row per organization
and workload and prints the decision. It took about 7 minutes with two jobs.
Its organizations are listed in the following table, each with round-robin
replacement unless stated.

===================  ======================================================================
Name                 Organization
===================  ======================================================================
first to diagonal    8,192 lines, 256 sets x 8 ways, the fold of the same name
top-x11y11           8,192 lines, two groups of four ways on top and x11y11 (section 4.5)
top-x33y33           8,192 lines, two groups of four ways on top and x33y33
folded-16k           16,384 lines, 512 sets x 8 ways, {ty[4:1] ^ tx[9:6], tx[5:1] ^ ty[9:5]}
folded-16k-plru      As folded-16k, tree pseudo-LRU
===================  ======================================================================

The fills per line with lookahead are listed in the following table. The
0-degree columns are the single frame of that workload, and the head path
columns cover both frames of both eyes. Barrel is the mean over bands 7 to 14
and 121 to 127. Worst is the largest excess of one band over (e), and over
counts the bands more than 5% above (e). Policy (e) fetches 210.5 lines per
line at 0 degrees (277.2 in the barrel bands) and 192.7 to 197.9 on the head
path.

===============  =========  ==========  ======  ====  ==============  ======  ====
Organization     (d) 0 deg  Barrel (d)  Worst   Over  (d) head path   Worst   Over
===============  =========  ==========  ======  ====  ==============  ======  ====
first            233.2      369.4       58.39%  59    195.2 to 204.2  25.96%  80
top              227.3      334.1       33.30%  53    196.7 to 204.3  27.05%  77
middle           235.3      339.2       49.02%  69    196.1 to 208.2  56.02%  99
bottom           232.8      372.5       58.00%  63    195.3 to 204.1  25.83%  75
crossed          235.3      369.2       63.16%  65    196.1 to 204.8  45.81%  78
rotated          252.8      399.9       90.09%  73    202.8 to 212.6  74.16%  165
diagonal         227.8      345.2       37.99%  49    196.7 to 207.3  58.02%  107
top-x11y11       212.0      281.9       7.26%   1     194.5 to 199.9  7.14%   8
top-x33y33       211.9      282.2       7.96%   4     194.5 to 199.6  8.68%   8
folded-16k       210.7      277.5       3.14%   0     193.4 to 198.5  7.35%   4
folded-16k-plru  212.5      282.6       4.85%   0     194.3 to 199.4  3.44%   0
===============  =========  ==========  ======  ====  ==============  ======  ====

No fold of 8 ways on the present rows meets the rule. In each bank a
full-width row holds 338 tile pairs, 22 blocks of 16 that share tx[9:5], and
the four bits of the high half can tell only 16 of them apart. Because the
high half is an XOR of tag bits, six pairs of blocks share their sets along
every row whatever the fold, and the fold only chooses which blocks pair up.
The first index pairs blocks 0 to 5 with blocks 16 to 21, the two ends of the
row, where the lines of the barrel bands bend across the most tile rows. Top
pairs blocks 16 to 21 with blocks 8 to 13 near the middle of the row, where
the lines bend least, and lowers the barrel bands of the 0-degree frame from
369.4 to 334.1 fills per line. It still exceeds (e) by up to 33% at 0 degrees
and 27% on the head path. Bottom, middle and rotated pair the right end with
blocks 0 to 7, and crossed, which moves tx[9] into the low half, keeps the two
ends paired.

4.5 Two Groups of Four Ways
---------------------------

With two groups, ways 0 to 3 are placed by one fold and ways 4 to 7 by
another, each group in its own tag row with its own 2-bit round-robin pointer,
so a tile has four candidate ways in each of two rows. The second fold is
turned against the first, so that two blocks that share their sets in one
group do not in the other. A victim is taken from the group whose pointer
names the line filled first (``--group-choice older``), which the model knows
exactly. The hardware would need a fill stamp per line in the tag rows for
this, and its width was not modeled (``--group-bits`` is in the program but
was not run). A toggle per bank that alternates between the groups was run on
the 0-degree frame only (``--eyes 0 --group-choice toggle``, top with x10y10
to x13y13, outside the make targets) and fetched 251.9 to 255.8 lines per
line, about as many as rotated, the worst single fold, so the choice needs the
fill order.

Both pairs of folds in the table of section 4.4 come within 1.1% of (e) over
each frame, but top-x11y11 exceeds it in 9 bands by up to 7.26% and top-x33y33
in 12 bands by up to 8.68%. Every band that fails lies at the top (bands 1 to
3) or the bottom (bands 132 to 134) of a frame. Pins of two groups are not
modeled, and the program refuses a flip with two groups.

4.6 16,384 Lines
----------------

The folded index at 512 sets per bank, {ty[4:1] ^ tx[9:6], tx[5:1] ^ ty[9:5]},
uses every tile-pair bit and leaves the tag {ty[9:5], tx[9:6]}. With
round-robin it keeps the 0-degree frame within 3.14% of (e) in every band, but
four bands of the head path fail, band 4 of both frames of eye 0 (7.35% and
6.96%) and band 5 of both frames of eye 1 (5.50% and 5.02%). With tree
pseudo-LRU every band of both workloads stays within 4.85% of (e), and this is
the only organization modeled that meets the rule.

In the four bands that fail with 16,384 lines and round-robin, the probe fills
of (d) equal all the fills of (e) to within 0.2 per line, so the excess is the
demand fills of (d), 9.1 to 12.2 per line. The same holds in the failing bands
1 to 3 of the two groups. Pseudo-LRU on the same sets keeps those bands within
1.2% of (e), which points to round-robin evicting in fill order lines that are
still read. A line that stays inside the trace ranges is not probed again and
returns as a demand fill. Why the top of the frame holds lines longer was not
analyzed further.

4.7 Replacement on the Folds
----------------------------

Round-robin was checked against tree pseudo-LRU again with ``make -j2
perf-model-replacement FILL_REPL_ORGS="8192x8-top 16384x8"
FILL_REPL_DECIDE=8192x8-top``, on the top fold of 8,192 lines and on the
folded index of 16,384 lines, both workloads and every frame. It took about
2.5 minutes with two jobs. The shared fills per line are listed in the
following table, in the layout of section 4.1.

==============  ======================  =====  ======  ========  ======  ======  ========  ======
Organization    Workload                (a)    (c) RR  (c) PLRU  Excess  (d) RR  (d) PLRU  Excess
==============  ======================  =====  ======  ========  ======  ======  ========  ======
Top, 8,192      0 degrees               210.9  212.2   217.3     −2.35%  227.3   246.3     −7.71%
Top, 8,192      Head path, eye 0, f. 0  193.6  195.0   196.1     −0.56%  198.0   213.9     −7.43%
Top, 8,192      Head path, eye 0, f. 1  193.7  195.0   196.2     −0.61%  196.7   212.6     −7.48%
Top, 8,192      Head path, eye 1, f. 0  197.6  199.4   200.7     −0.65%  204.3   219.4     −6.88%
Top, 8,192      Head path, eye 1, f. 1  197.2  198.9   200.3     −0.70%  202.1   217.2     −6.95%
Folded, 16,384  0 degrees               210.9  211.1   211.2     −0.05%  210.7   212.5     −0.85%
Folded, 16,384  Head path, eye 0, f. 0  193.6  194.3   193.8     0.26%   194.6   195.6     −0.51%
Folded, 16,384  Head path, eye 0, f. 1  193.7  194.3   193.8     0.26%   193.4   194.3     −0.46%
Folded, 16,384  Head path, eye 1, f. 0  197.6  198.2   197.7     0.25%   198.5   199.4     −0.45%
Folded, 16,384  Head path, eye 1, f. 1  197.2  197.8   197.4     0.20%   196.8   197.8     −0.51%
==============  ======================  =====  ======  ========  ======  ======  ========  ======

On the top fold round-robin fetches fewer lines than pseudo-LRU in every row,
by 0.56% to 7.71%, so the rule of section 4.2 keeps the round-robin pointer,
as the target prints. On 16,384 lines round-robin costs at most 0.26% more
without lookahead and saves 0.45% to 0.85% with it, which the same rule also
keeps. Per band the ranking differs. On the top fold pseudo-LRU exceeds (e) by
more than 5% in 96 to 110 bands of each frame, against 10 to 53 for
round-robin, while on 16,384 lines pseudo-LRU meets the band rule of section
4.4 and round-robin does not (section 4.6). These band figures come from the
band CSV files that the target writes beside each run.

4.8 Flip Pin Limit
------------------

Flip prefetch traces the first line of the flip band in full and nothing more
(rule ``first-trace`` of section 2.5), and every line allocated under the
armed number is pinned and counts toward the limit. ``make -j2 perf-model-pins
FILL_PIN_NAME=top FILL_PIN_ARGS="--fold top"`` runs the 20-degree case with a flip at band 64 of
every frame of both workloads, without a flip and at each pin limit of
``FILL_PIN_LIMITS`` (2, 3, 4, 5, 6 and 8), on the top fold. It keeps the
output in ``build/model/pins/top/band64/`` and prints a row per flip, a row per
limit and the decision. It took about 5 minutes with two jobs. A limit passes
when no flip tile is dropped and the old buffer's fills per line over the
warm-up rise by at most 5% against the run without a flip. The worst flip of
the five at each limit is listed in the following table.

=====  =====  =============  ============  ===========  =============  =========
Limit  Flips  Tiles dropped  Read dropped  Not reached  Warm-up lines  Most rise
=====  =====  =============  ============  ===========  =============  =========
2      5      1386           469           0            17             2.20%
3      5      658            206           0            24             7.70%
4      5      238            57            0            27             13.83%
5      5      50             13            0            30             22.62%
6      5      5              3             0            31             25.22%
8      5      0              0             0            31             25.62%
=====  =====  =============  ============  ===========  =============  =========

No limit meets both conditions on the top fold. At 0 degrees every limit from
3 on drops no tile and leaves the old buffer's fills unchanged. On the head
path the flip trace fills 3,055 to 3,346 lines at a limit of 8, 2.7 to 3.0
times the 1,115 to 1,137 tiles that the first line reads, because a segment's
range is a widened box. A limit that drops fewer tiles pins more lines, and
from a limit of 3 on the largest rise of the old buffer's fills exceeds 5%. A
limit of 8 drops nothing and raises them by up to 25.62%, and the only limit
within 5%, a limit of 2, drops up to 1,386 tiles, 469 of them read by the
first line.

Flip probes take the fills that each line leaves below 305 per line time
(section 2.5). At a limit of 8 the flip trace made its last probe at most 31
lines after it started (warm-up lines), within the lead of 47 lines. Started
31 lines before the flip band (``FILL_PIN_NAME=top-lead31
FILL_PIN_ARGS="--fold top --flip-lead-lines 31" FILL_PIN_LIMITS="6 8"``), the
first trace has not finished when it restarts 8 lines before the band, and
the restarted trace ends 6 to 8 lines later with no flip probe left. A limit of 8 then
drops no tile and raises the old buffer's fills by up to 13.20%, and a limit
of 6 drops 5 tiles, 3 of them read, with the same rise. The shorter lead
halves the rise but does not bring it within 5%.

The same sweep on the folded index of 16,384 lines with pseudo-LRU
(``FILL_PIN_NAME=folded-16k-plru FILL_PIN_ARGS="--index folded --sets 512
--replacement plru"``, about 3 minutes) is listed in the following table, with
the lead of 47 lines. A limit of 6 drops no tile and raises the old buffer's
fills by at most 4.94%, so the target prints a pin limit of 6 for that
organization.

=====  =====  =============  ============  ===========  =============  =========
Limit  Flips  Tiles dropped  Read dropped  Not reached  Warm-up lines  Most rise
=====  =====  =============  ============  ===========  =============  =========
2      5      565            215           0            24             2.16%
3      5      163            47            0            27             3.52%
4      5      27             7             0            28             4.40%
5      5      2              0             0            28             4.90%
6      5      0              0             0            28             4.94%
8      5      0              0             0            28             4.94%
=====  =====  =============  ============  ===========  =============  =========

4.9 Decision
------------

No XOR fold of 256 sets and 8 ways on the present tag rows and data arrays
meets the rule of Vignemale-LSR Architecture, section 6. The best of them,
top, exceeds the fully associative cache by up to 33.30% and in 130 of the 675
bands. Two groups of four ways come within 1.1% of it over each frame but fail 9
or 12 bands at the top and bottom of a frame by up to 8.68%, and they need a
fill stamp per line that was not sized. The folded index of 16,384 lines fails
four bands of the head path with round-robin by up to 7.35%. With tree
pseudo-LRU it keeps every band within 4.85%, and it is the only organization
modeled that meets the rule. On it a pin limit of 6 drops no flip tile and
raises the old buffer's fills by at most 4.94%.

That organization doubles the data arrays to about 960 KiB per eye and takes
the tag {ty[9:5], tx[9:6]}. Pseudo-LRU changes on every hit, so its 7 bits per
set (14,336 bits per eye) cannot live in the tag rows, which a hit does not
write, and must be held in flops. It changes Vignemale-LSR Architecture,
sections 6, 12 and 13, and needs its own design review. Its margins of 0.15
and 0.06 percentage points on the band and pin rules were measured without
fill latency, read IDs or tag-stage cycles, so the full-size run must confirm
them. If the present rows are kept instead, top is the fold that uses every
tile-pair bit with the fewest fills in the barrel bands, and with it no pin
limit meets both conditions.

The cache package takes top, on the present rows, and keeps the pin limit of
four. The miss of the rule stays listed among the known issues until the
16,384-line organization has been reviewed and, if taken, built.

5. Results of the First Plan
============================

Sections 5 and 6 give the results of the first plan's organization, 4,096
lines in 4 ways with pseudo-LRU and the last-reference rule. Its runs take the
options of section 2.3 (``FILL_MODEL_ARGS="--ways 4 --replacement plru
--victim-rule last-reference"`` for ``make perf-model``), which the targets of
section 6 pass themselves. In these sections "specified" means that first
plan.

5.1 Fills per Line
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

5.2 Conflicts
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

5.3 Comparison with the Design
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

5.4 Other Organizations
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

5.5 Conclusion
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
of the model's (c) on the same pairs (section 5.3), so the excess over the
budget lies in the organization and not in the RTL. Of the organizations of
section 5.4, only the one of 8,192 lines came near the budget, with 286 and 299
fills per line including lookahead.

6. Organizations of 4,096 Lines
===============================

6.1 Organizations
-----------------

Seven organizations of 4,096 lines per eye are modeled. Each keeps the data
arrays of Vignemale-LSR Architecture, section 12, and looks up one tag entry
per channel and bank in a cycle. They are listed in the following table, in
which A is tx[9:1] and B is ty[9:1], the tile pair coordinates within a bank.
The names are those of ``mk/model.mk``.

==================  ==========================  ========  ===========================================  ============
Name                Bank                        Sets x    Set index                                    Replacement
                                                ways
==================  ==========================  ========  ===========================================  ============
folded-4way         {ty[0], tx[0]}              256 x 4   {B[3:0] ^ A[7:4], A[3:0] ^ B[7:4]}           Pseudo-LRU
folded-8way         {ty[0], tx[0]}              128 x 8   {B[2:0] ^ A[6:4], A[3:0] ^ B[6:3]}           Pseudo-LRU
folded-16way        {ty[0], tx[0]}              64 x 16   {B[2:0] ^ A[5:3], A[2:0] ^ B[5:3]}           Pseudo-LRU
skewed-4way         {ty[0], tx[0]}              256 x 4   Way w: rot(X, w) ^ rot(Y, 3w + 1)            Last use
linear-4way         {ty[0], tx[0]}              256 x 4   (B x P + A) mod 256                          Pseudo-LRU
linear-folded-4way  {ty[0], tx[0]}              256 x 4   XOR of the 8-bit chunks of B x P + A         Pseudo-LRU
bank-hashed-4way    {ty[0], tx[0] ^ ^ty[9:1]}   256 x 4   As folded-4way                               Pseudo-LRU
==================  ==========================  ========  ===========================================  ============

The first row is the specified organization (``vgm_cache_pkg``). The folded
index at 128 and 64 sets is built like the specified one, from the low bits of
B and of A, each XORed with the next bits of the other coordinate. In the skewed
index, X and Y are A and B folded to eight bits by an XOR of their 8-bit
chunks, and rot rotates left within eight bits. Two ways therefore differ in
the rotation of Y against X by an odd amount, so that two tiles sharing a set
in one way seldom share one in another. A skewed cache has no common set for
pseudo-LRU, and the model gives it an exact last-use stamp per line (the
sequence of the last request or probe naming it). P is the pitch in tile pairs
per row, taken from the buffer width (338 for 2,700 texels, 512 for 4,096 and
256 for 2,048).

The hashed bank changes only the x bit, and only by ty. The two tiles of a
window row share ty and differ in tx[0], and the two rows differ in ty[0], so
any 2x2-tile window still has one tile in each bank and the request split of
section 2.2 is unchanged. Hashing both bank bits by the other coordinate
breaks this for some windows that start at an odd tile in both directions.

6.2 Fills per Line
------------------

The tables of sections 6.2 and 6.3 come from ``make -j2
perf-model-organizations`` and the first table of section 6.5 from ``make -j2
perf-model-sizes``. Each runs the program once per organization and source
size with ``--frames 1 --eyes 1``, keeps the output in
``build/model/organizations/``, prints a summary and fails if a run did not
finish. The first target takes about 10 minutes with two jobs. Retired early
is the "(c) stalls" count of a run divided by 2,160 lines.

The shared fills per line on frame 0 of the 0-degree workload and of the head
path of eye 0, with the 2,700 x 2,700 source, are listed in the following
table. Here (c) is the organization named in the row and (d) is that
organization with lookahead (demand and probe fills). Retired early counts
the queue entries per line that the model retired before their time because
no way was a legal victim. Each stands for an entry that the tag stage waits
on, which shortens the queue's lead over the data stage.

==========================  =========  =========  =========  =========  ==============
Organization                (c) 0 deg  (c) head   (d) 0 deg  (d) head   Retired early
                                       path                  path       0 deg / head
==========================  =========  =========  =========  =========  ==============
(a) compulsory              210.9      193.6
(b) fully associative       215.0      193.6
folded-4way (specified)     547.6      362.6      830.2      580.5      491 / 308
folded-8way                 341.3      258.1      590.0      456.8      13 / 10
folded-16way                320.6      236.0      566.5      416.9      11 / 0
skewed-4way                 271.1      225.9      492.5      441.5      317 / 312
linear-4way                 406.6      812.6      595.7      1,125.6    214 / 679
linear-folded-4way          454.5      639.2      674.7      909.8      325 / 749
bank-hashed-4way            548.0      362.8      830.7      580.7      495 / 309
==========================  =========  =========  =========  =========  ==============

No organization of 4,096 lines meets 250 fills per line with lookahead on
either workload. The skewed cache comes closest to the fully associative one
without lookahead, at 1.29 and 1.17 times the compulsory fills. Every (d)
exceeds its (c), because the probes alone fill 242 to 271 lines per line
while the demand fills stay within about 60 of (c). The linear index spreads
an unrotated line well and a rotated one badly. The fold of the high bits
lowers its head-path fills and raises its 0-degree ones, and both stay far
above the budget. The hashed bank leaves the fills unchanged,
because the four tiles of an aligned 2x2 quad share one set index in all four
banks and the hash only exchanges them between banks.

6.3 Other Source Sizes
----------------------

The same runs on sources of 4,096 x 4,096 and 2,048 x 2,048 texels, whose
pitches of 512 and 256 pairs are powers of two, are listed in the following
table. The chromatic separation scales with the source width.

==========================  ===================  ===================  ===================  ===================
Organization                4,096, (c) 0 / head  4,096, (d) 0 / head  2,048, (c) 0 / head  2,048, (d) 0 / head
==========================  ===================  ===================  ===================  ===================
(a) compulsory              485.5 / 445.4                             121.4 / 111.5
(b) fully associative       1,727.7 / 1,267.7                         121.4 / 111.5
folded-4way (specified)     1,970.6 / 1,657.7    2,920.1 / 2,638.0    234.9 / 134.3        321.0 / 174.7
folded-8way                 1,832.9 / 1,569.0    2,930.7 / 2,650.5    129.5 / 115.5        163.8 / 141.3
folded-16way                1,815.4 / 1,493.0    2,943.1 / 2,704.9    130.6 / 115.8        164.3 / 139.1
skewed-4way                 1,468.6 / 1,329.3    2,588.1 / 2,437.4    124.6 / 113.8        149.6 / 141.9
linear-4way                 1,431.2 / 1,254.4    2,522.0 / 2,316.2    128.8 / 115.3        135.3 / 133.7
linear-folded-4way          1,787.2 / 2,137.6    2,694.0 / 2,932.5    161.4 / 267.3        225.1 / 409.5
bank-hashed-4way            1,970.9 / 1,657.8    2,920.5 / 2,638.4    235.1 / 134.3        321.2 / 174.6
==========================  ===================  ===================  ===================  ===================

The 4,096-texel source is larger than the 2,700 texels of the requirements.
Four of its lines touch 5,200 to 5,600 tiles, so no cache of 4,096 lines
holds them, the fully associative one included. At 2,048 texels every organization
except the specified one, the hashed bank and the folded linear index stays
below 250 with lookahead. The unfolded linear index puts every row of a
column on one set at a pitch of 256 pairs, which costs little here because a
line crosses each column in a few tile rows. The fold of the high bits, meant
to avoid that collapse, is worse on both workloads.

6.4 Cost in the Tag Stage
-------------------------

The tag stage of Vignemale-LSR Architecture, section 6, reads up to three
tiles per bank in a cycle through three read copies of the bank's tag RAM,
written together on allocation, and keeps replacement state and last
references in flops. What each organization needs there is listed in the
following table, per bank. The replacement state is that of the model's tree
pseudo-LRU (ways − 1 bits per set). The last-reference generation per line is
the same in every row.

==================  ========  ======  ====================================  ===========================  ====================================
Organization        Tags per  Tag     Tag arrays (three read copies)        Replacement state            Index logic per tile
                    lookup    bits
==================  ========  ======  ====================================  ===========================  ====================================
folded-4way         4         10      3 of 256 rows x 4 tags                256 x 3 = 768 bits           Two 4-bit XORs
folded-8way         8         11      3 of 128 rows x 8 tags                128 x 7 = 896 bits           XORs of 3 and 4 bits
folded-16way        16        12      3 of 64 rows x 16 tags                64 x 15 = 960 bits           Two 3-bit XORs
skewed-4way         4         10      12 of 256 rows x 1 tag, one per way   1,024 stamps of k bits       Four indexes, each an XOR of two
                                      and copy                                                           rotated 8-bit fields
linear-4way         4         10      As folded-4way                        768 bits                     8 x 8 multiply (low byte), an add
                                                                                                         and a pitch register
linear-folded-4way  4         10      As folded-4way                        768 bits                     9 x 10 multiply, 18-bit add and an
                                                                                                         XOR of three chunks
bank-hashed-4way    4         10      As folded-4way                        768 bits                     A 10-input XOR for the bank x bit
==================  ========  ======  ====================================  ===========================  ====================================

The tag bits are those that the set index leaves to identify the tile. The
skewed tag holds B and A[8], from which each way's index gives back A[7:0].
The linear tags hold (B x P + A) >> 8.

The 8-way and 16-way caches compare 24 and 48 tags per bank and cycle instead
of 12, and choose up to three victims per bank among 8 or 16 ways with the
exclusions of finding DR-13 of Vignemale-LSR Design Review. That selection may
need another tag-stage pipeline stage, which has not been estimated.

The skewed cache needs its own row address per way, so a row can no longer
hold a set. The same bits sit in four times as many arrays, and the 1R1W
macros of the ASAP7 platform are 46 or 64 bits wide, so one-tag arrays either
waste most of each macro or are built from flops. The
DR-13 rule that misses in one set are allocated in order becomes a rule for
misses that share an entry in any way, and the bypass of tag writes in flight
compares four indexes per tile instead of one. A last-use stamp of k bits per
line costs 1,024 k flops per bank, updated for up to three lines per bank per
cycle like the last references. Section 5.5 gives the width that is needed.

The linear indexes need the buffer pitch in tile pairs, which changes with the
buffer width at a commit and must reach the prefetch engine too. The four
tiles of a window take the base set plus 0, 1, P or P + 1, so one multiply per
channel window (three per cycle) is enough.

6.5 Larger Caches
-----------------

Caches of 8,192 to 65,536 lines per eye were run on the same frames to find
the size that meets the budget, the skewed one of 8,192 lines also with
narrow last-use stamps (``--stamp-bits``, ``--stamp-period``). Their fills per
line are listed in the following table. The compulsory and fully associative fills are those of
sections 6.2 and 6.3, the latter for 4,096 lines.

=====================  ==============================  ===============  ===============  ===============
Name                   Lines per eye, organization     2,700, (c)       2,700, (d)       2,048, (d)
                                                       0 / head         0 / head         0 / head
=====================  ==============================  ===============  ===============  ===============
skewed-4way-8k         8,192, 512 sets x 4, exact      214.4 / 195.5    237.2 / 218.7    123.6 / 113.0
skewed-4way-8k-stamp4  8,192, as above, 4-bit stamp    214.6 / 195.6    238.4 / 219.6    123.7 / 113.0
skewed-4way-8k-stamp3  8,192, as above, 3-bit stamp    314.5 / 266.0    483.5 / 462.2    243.7 / 235.4
folded-8way-8k         8,192, 256 sets x 8             218.6 / 195.7    253.8 / 210.5    127.7 / 112.5
skewed-4way-16k        16,384, 1,024 sets x 4, exact   211.4 / 193.8    214.1 / 195.2    121.4 / 111.1
folded-16way-64k       65,536, 1,024 sets x 16         210.9 / 193.6    210.5 / 192.7    121.1 / 110.9
=====================  ==============================  ===============  ===============  ===============

The 4-bit stamp steps once every 1,024 requests, so it tells apart the last 15
steps, about 14 lines. The 3-bit stamp steps every 128 requests, the step of
the model's last-reference generation, so that it could share that field. It
sees every line older than about one output line as equally old. It loses the benefit of
the larger cache. The 4-bit stamp gives the fills of the exact one within 1.2
per line.

The 65,536-line cache reaches the compulsory fills, so the lookahead as
modeled adds no fills of its own once the cache is large enough. Its (d) is a
little below (a) because the warm-up probes before line 0 are not counted in
the lines. On the 4,096-texel source even the compulsory fills (485.5 and
445.4) exceed 250, and the 8,192-line caches give 947 to 1,292 with lookahead.

The skewed 8,192-line cache was also run on every workload of section 5.1
(both eyes and both frames of the head path) with ``make perf-model
FILL_MODEL_ARGS="--index skewed --sets 512"``. With lookahead it fetched
237.2 lines per line at 0 degrees and 219.3 to 221.1 on the head path. With
the 4-bit stamp (adding ``--stamp-bits 4 --stamp-period 1024``) it fetched
238.4 and 220.2 to 222.4. In the exact run the most fills in one line were
675 at 0 degrees. On the head path they were 2,561 and 2,539 in line 2,157 of
frame 0, which probes the next frame's first trace line in full, and at most
416 in lines 11 to 2,149.

6.6 Recommendation
------------------

No organization of 4,096 lines meets 250 fills per line with lookahead on the
workloads of the 2,700-texel source. The best of them, skewed-4way, fetches
492.5 and 441.5, and 271.1 and 225.9 without lookahead. Of the sizes run,
the budget needs 8,192 lines per eye. A skewed 4-way cache of 512 sets per bank meets it on
every workload with 237.2 at 0 degrees and at most 221.1 on the head path, and
on the 2,048-texel source. An 8-way cache of 256 sets per bank with the folded
index keeps the specified tag structure and misses by 4 fills at 0 degrees
(253.8). A cache of 16,384 lines is within 2% of the compulsory fills.

The skewed cache of 8,192 lines with a 4-bit last-use stamp that steps every
1,024 requests is therefore the recommended basis for a later change to
Vignemale-LSR Architecture, sections 6, 12 and 13, which needs its own design
review. With that stamp it fetches 238.4 lines per line at 0 degrees and at
most 222.4 on the head path. It doubles the data arrays to 480 KiB per eye and
the tag arrays and last references with them. It needs the per-way tag arrays
of section 6.4 and 8,192 stamp bits per bank in flops, because a 3-bit stamp
sharing the last-reference generation is not enough. Its margin of 5% at 0 degrees
was measured with probes limited neither by MSHRs nor by tag-stage cycles and
without fill latency, so the full-size performance run must confirm it. No
cache meets the budget on a 4,096-texel source, which is larger than the
requirements allow.
