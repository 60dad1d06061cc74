..
   ============================================================================
   coverage.rst : RTL line, branch and cover-point coverage
   ============================================================================

#########################################
Vignemale-LSR Coverage
#########################################

1. Description
==============

Coverage of the RTL is measured with Verilator 5.052 on the existing unit and
top-level tests. ``make test`` builds every test binary with
``--coverage-line`` and ``--coverage-user`` and runs it with its own cases,
seeds and plusargs, so one run of the test list gives both the results and the
coverage data. Two
encoder cases (``enc_qp_max`` and ``enc_short``) were written while the
coverage holes were examined, and they run in ``make test`` too.

The testbenches do not write coverage data themselves. The coverage builds
therefore bind ``vgm_coverage_dump`` (``dv/coverage``) into every simulated
top, and only the instance on the top writes.
Its ``final`` block calls a DPI-C function that writes the model's counters to
a file of its own, per instance, and then clears them. The counters are
cleared because they live in the model, which the testbench deletes next. One
file is written per model, because several testbenches build a new model for
every case in one context and some run one binary several times in parallel.

The data files of all runs are merged by ``verilator_coverage --write``, which
also writes the lcov tracefile (``--write-info``) and the annotated sources
(``--annotate``). ``dv/coverage/vgm_coverage_report.py`` adds only what
``verilator_coverage`` does not give. It applies the exclusions of section 4,
counts the remaining lines and branch arms per RTL folder and checks the cover
points of section 5 per instance.

1.1 Coverage Points
-------------------

The kinds of point counted are listed in the following table. A point is hit
when any run of any test reaches it in any instance.

=============  ================================================================
Kind           Point
=============  ================================================================
Line           A source line holding a statement of a procedural block or
               function, or a continuous assignment with a ``?:`` operator
Branch         One arm of an ``if`` (taken or not), ``else if``, ``case`` item
               or ``?:`` operator, counted once per source line and arm name
Cover point    One ``cover property`` of ``rtl/checkers/vgm_cover_points.sv``
=============  ================================================================

Verilator gives other continuous assignments and port connections no point.
The packages and ``vgm_eye.sv`` hold nothing else, so they do not appear in
the results. ``vgm_cache_fill_buffer.sv`` held nothing else either on the
commit of section 3, and it has a procedural block now.

2. Running
==========

``make test`` builds into ``build/test`` and writes the data of each test
target to ``build/test/coverage-data``. ``make coverage`` merges and reports
the data of the last ``make test`` that passed, and runs ``make test`` first
when there is none or a source file changed after it started. ``make
coverage-report`` repeats the merge and the report on the data already there,
for example after an exclusion is changed. The unit and top-level test targets
run alone (``make test-top``) build without coverage into ``build``.

Every coverage build also passes ``--output-split-cfuncs 1000`` and
``--output-groups 0`` to Verilator. The instrumented top level registers
56,101 coverage points, and Verilator writes most of them as one function of
40,000 calls. By default it also joins its C++ output into one file per
compile job, and the top-level build did not finish with that code. The
options split generated functions after about 1,000 statements and compile
every file alone. They change the C++ code only, not the points or their
counts. Section 6 gives the build times before and after.

The test targets that contribute are listed in the following table with the
tops they simulate. Every one must leave data.

=====================  ============================================================
Test target            Simulated tops
=====================  ============================================================
``test-top``           ``vgm_lsr_top``
``test-cache``         ``vgm_texel_cache``, with the stand-in and with the prefetch
                       engine
``test-prefetch``      ``vgm_cache_prefetch``
``test-prefetch-ref``  ``vgm_cache_prefetch``, against the probe reference model
``test-enc``           ``vgm_slice_enc``
``test-coord``         ``vgm_coord_gen``, ``vgm_mesh_fetch``,
                       ``vgm_coord_mesh_harness``
``test-filter``        ``vgm_filter``
``test-frontctl``      ``vgm_timing``, ``vgm_regs``, ``vgm_ctrl_harness``,
                       ``vgm_pose``, ``vgm_axi_rd``
``test-backend``       ``vgm_regs``, ``vgm_packer``, ``vgm_line_buffer``
=====================  ============================================================

``test-model`` and ``test-codec`` run the C++ reference model alone and hold
no RTL, so they contribute nothing.

The target fails when any of the following holds.

* Lines or branches are below the target of section 3.
* A test fails, or a test target leaves no data file.
* A data file holds a record that is not a coverage record. The check is made
  before the merge because ``verilator_coverage`` skips such a record and still
  succeeds.
* ``verilator_coverage`` fails, or a record of its lcov output cannot be
  parsed.
* A file of ``rtl/vgm_lsr.f`` with a procedural block is missing from the
  data.
* An exclusion has no reason, a line exclusion no longer reads its quoted
  text, or a line exclusion matches no point.
* A cover point is missing from the data or is not hit.

The outputs in ``build/coverage`` are listed in the following table.

=====================  ========================================================
File                   Content
=====================  ========================================================
``summary.txt``        The printed tables
``coverage.dat``       Merged Verilator coverage data
``coverage.info``      Merged lcov tracefile, before exclusions
``annotated/``         Every source with a point not hit, annotated with
                       ``--annotate-min 1`` so that such lines are marked ``%``
                       (no point hit) or ``~`` (some points not hit)
``logs/``              The point summary printed by
                       ``verilator_coverage --annotate``
=====================  ========================================================

3. Results
==========

The target is 90% of the lines and 90% of the branches of the RTL. The results
of ``make coverage`` on commit 7eb3068 per RTL folder are given in the
following table, after the exclusions of section 4. The ``top`` row holds
``vgm_lsr_top.sv``.

===========  ===============  ========  ===============  ========
Unit         Lines hit        Lines     Branches hit     Branches
===========  ===============  ========  ===============  ========
axi          49 / 49          100.0%    44 / 44          100.0%
cache        985 / 989        99.6%     675 / 689        98.0%
common       35 / 36          97.2%     36 / 38          94.7%
coord        1095 / 1103      99.3%     1055 / 1067      98.9%
enc          524 / 525        99.8%     459 / 467        98.3%
filter       109 / 109        100.0%    62 / 62          100.0%
linebuf      117 / 117        100.0%    110 / 110        100.0%
mesh         143 / 143        100.0%    138 / 138        100.0%
packer       174 / 174        100.0%    140 / 140        100.0%
pose         175 / 175        100.0%    152 / 152        100.0%
regs         253 / 258        98.1%     191 / 191        100.0%
timing       329 / 329        100.0%    284 / 284        100.0%
top          4 / 4            100.0%    0 / 0            n/a
**Total**    3992 / 4011      99.5%     3346 / 3382      98.9%
===========  ===============  ========  ===============  ========

Both targets are met in every unit. Most of the RTL has changed since that
commit, the texel cache and the coordinate trace most of all, so the figures,
points and hits of this section must be measured again. Its line numbers are
those of the sources of that commit.

3.1 Points Not Hit
------------------

The 55 points not hit (19 lines and 36 branch arms) are marked in the
annotated sources. Most lie in an ``if`` arm of a function whose body ends in
a ``return``. They are listed in the following table.

========================================  ======================================
Source                                    Points
========================================  ======================================
``rtl/cache/vgm_cache_tag.sv``            Lines 131 to 146, victim choice, and 222
                                          to 223, row update (2 lines, 10 arms)
``rtl/cache/vgm_cache_window.sv``         Lines 57 to 61, index clamp (2 lines,
                                          4 arms)
``rtl/common/vgm_fifo.sv``                Lines 36 and 37, pointer wrap (1 line,
                                          2 arms)
``rtl/coord/vgm_coord_trace.sv``          Lines 548 to 551, clip (3 lines, 4 arms)
``rtl/coord/vgm_coord_trace_point.sv``    Lines 185 to 190, saturation (4 lines,
                                          6 arms)
``rtl/enc/vgm_enc_predict.sv``            Lines 26 to 30, MED predictor (5 arms)
========================================  ======================================

Verilator 5.052 does not count such an arm. In a six-line function of the same
shape, driven so that the ``return`` arm is taken 6 times in 32 calls, the arm
and its line are reported with a count of 0. The arms above are therefore not
known to be missed, but they cannot be shown as hit either.

The points of the coordinate trace listed in the following table were not
investigated in this release.

========================================  ======================================
Source                                    Points
========================================  ======================================
``rtl/coord/vgm_coord_trace.sv``          Line 236, tag wrap of a look-behind jump
                                          (1 arm)
``rtl/coord/vgm_coord_trace.sv``          Line 456, default of the state case
                                          (1 line, 1 arm)
========================================  ======================================

The points of the encoder and the register bank cannot be reached. They are
listed with their cause in the following table and are excluded in section 4.

================================  ===================  ==========================================
Source                            Points               Cause
================================  ===================  ==========================================
``rtl/enc/vgm_enc_bitpack.sv``    Line 79, chunk       The entropy coder raises
                                  whose first field    ``vlc_bitpack_first`` with the Y field of a
                                  is its last (1 arm)  line's first group and ``vlc_bitpack_last``
                                                       with the Cg field of its last group, two
                                                       cycles later. Groups start at least six
                                                       cycles apart, so a chunk always holds three
                                                       fields or more.
``rtl/enc/vgm_enc_rate_ctl.sv``   Lines 70 and 71, qp  The fullness never passes 145 bits at 8 bpp
                                  clamp at ``QP_MAX``  or 121 bits at 10 bpp, below the last
                                  (1 line, 2 arms)     threshold of 192 bits. The base qp is thus
                                                       at most 11, and with the activity step at
                                                       most 12.
``rtl/regs/vgm_regs.sv``          Lines 329 to 334,    The function is called only to form the
                                  function             localparam ``BANK_RESET_EYE``, so it runs
                                  ``eye_words_reset``  at elaboration and never in simulation.
                                  (5 lines, now 325
                                  to 330)
================================  ===================  ==========================================

The fullness bound is computed by ``dv/enc/vgm_rate_peak.py``. It enumerates
every fullness that the rate control of the interface specification, section
10.7, can reach in a line of 180 groups, with any activity step, any group of
one to three pixels and any cost from 2 bits up to the midpoint cost at the
group's qp. No group can cost more, so the set contains every fullness the
encoder reaches. The script fails if the base qp plus the step can exceed 12.
The test ``enc_qp_max`` drives the rate-control qp to 12 at 8 bpp (40 groups,
model fullness up to 142 bits) and compares every group and chunk with the
model encoder. At 10 bpp the highest rate-control qp is 11. The test
``enc_short`` codes the shortest chunk the interface specification allows, at
slice width 16, which ends in a group of one pixel.

Verilator 5.052 reports the lines of a function evaluated only at elaboration
with a count of 0. In a small module whose function forms a localparam read in
the reset branch, the function's five lines had a count of 0 while the reset
value was read correctly, and a second function called from the same
``always_ff`` counted 33 calls. The coverage run of ``test-regs`` alone reports
lines 329, 330, 331, 332 and 334 of ``vgm_regs.sv`` with a count of 0 and no
other line of the file. The reset bank that ``eye_words_reset`` forms is
compared with the register reset values of the interface specification,
section 3.4, on every cycle after a reset by the register bank testbench. That
testbench failed on a copy of the design whose function returned a wrong
H_TOTAL.

The nine points of the encoder and the register bank are excluded together
with the hit points on the same lines. The other 46 points are left in the
totals rather than excluded. The figures above were measured before these
exclusions and are a lower bound.

4. Exclusions
=============

The exclusions are kept in ``dv/coverage/vgm_coverage_exclusions.txt``, each
with its reason. A line exclusion quotes the text of its line, and the report
fails when the line no longer reads that text. The exclusions are listed in
the following table.

=================================================  ======  ==============================================
Exclusion                                          Points  Reason
=================================================  ======  ==============================================
``rtl/checkers/*.sv``                              296     Bound assertion and cover-point modules, which
                                                           are verification code and are not taped out
``rtl/common/vgm_ram_*_asap7.sv``                  0       Macro wrappers read by synthesis only. The
                                                           simulation uses the behavioral RAMs
``rtl/coord/vgm_coord_recip_table.sv`` line 140    2       Default of a case that lists all 128 values
                                                           of the 7-bit seed index
``rtl/coord/vgm_coord_setup.sv`` line 160          2       Default for the three unused encodings of the
                                                           reset 3-bit state, which no transition reaches
``rtl/enc/vgm_enc_bitpack.sv`` lines 94 and 95     4       Default of a case whose four states fill the
                                                           2-bit encoding
=================================================  ======  ==============================================

Files outside ``rtl/`` (the ``vgm_coord_mesh_harness`` testbench top and the
coverage dump) are not counted.

5. Cover Points
===============

The cover points are the one ``cover property`` of ``vgm_cover_points``, bound
once per event into the unit that owns it. The coverage builds of the units add
the file to their sources. The top-level build reads it with the other
checkers, so the points also run in ``test-top``, and ``make lint`` reads it. The
points and their hits over all runs are listed in the following table.

==========================  =======================  ==============================================  ========
Instance                    Unit                     Event                                           Hits
==========================  =======================  ==============================================  ========
``u_cover_pose_late``       ``vgm_pose``             Pose accepted for the band issued in that           2321
                                                     cycle, so rejected as late
``u_cover_flip_taken``      ``vgm_timing``           Armed flip taken at its band                         548
``u_cover_mesh_error_row``  ``vgm_mesh_fetch``       Row with a read error read by the coordinate        2721
                                                     generator
``u_cover_split_pair``      ``vgm_cache_window``     Window accepted that is not the last of its         4588
                                                     pixel pair
``u_cover_mshr_exhausted``  ``vgm_cache_mshr``       No MSHR free                                      273588
``u_cover_queue_full``      ``vgm_cache_queue``      Request queue holding 512 entries               11588846
``u_cover_copy_above``      ``vgm_line_buffer``      Slot issued as a copy-above line                    2633
``u_cover_rate_no_room``    ``vgm_enc_rate_buffer``  Rate buffer without room for a chunk             4857464
==========================  =======================  ==============================================  ========

All eight cover points are hit. A hit is a cycle in which the event holds.
Every point except ``u_cover_split_pair`` is also hit in ``test-top`` alone.
That point is hit only by ``test-cache``.

The table is that of commit 7eb3068. The file now holds ten cover points.
``u_cover_mshr_exhausted`` has been replaced by ``u_cover_rid_exhausted`` and
``u_cover_slot_exhausted``, bound into ``vgm_cache_rid`` (no read ID free, no
fill slot free), and ``u_cover_scrub_restart`` has been added in
``vgm_cache_tag_scrub``. Their hits have not been recorded here.

6. Limitations
==============

The figures are statement and branch coverage as Verilator defines them. They
are not the point counts of ``verilator_coverage --report summary``, which
counts every statement block and hierarchy instance separately and applies no
exclusion. Expression, toggle and FSM-arc coverage are not measured. Two arms
of the same name on one source line are counted as one, because the lcov output
of ``verilator_coverage`` tells them apart by line and name only.

``make coverage JOBS=2`` took about 68 minutes on a shared 8-core host under a
load of about 10 from other work. The top-level run took 3,949 s of it, about
1,000 s of which is its build (verilating and compiling at two jobs), and its
24 tests ran two at a time. The unit runs finished alongside it, the texel
cache's in 1,313 s. The merge and report take about 9 s.

The top-level build was also timed alone with ``make coverage-run-top
JOBS=2``, before and after the options of section 2, on the same host. Before,
it was stopped unfinished after 61 minutes. Its two joined fast-path files had
compiled in about 10 minutes, and the joined slow-path file that holds the
coverage registration had compiled for 43 minutes. After, Verilator reported
890 s for the build (79 s to verilate and 811 s to compile).
