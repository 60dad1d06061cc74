..
   ============================================================================
   physical.rst : ASAP7 synthesis, timing and RAM mapping
   ============================================================================

#########################################
Vignemale-LSR Physical Design
#########################################

1. Description
==============

Vignemale-LSR is synthesized for ASAP7 with the stock OpenROAD flow at a
single 333 MHz clock (3,000 ps). Yosys reads the RTL through the slang front
end and maps it to the RVT standard cells with ABC. Each netlist is then timed
by OpenSTA at the slow corner (SS, 0.63 V, 100 C). The RAM wrappers have
synthesis versions that build every array above 4,096 bits from the
platform's SRAM and register-file macros, so synthesis sees no inferred
memory.

Every unit is synthesized on its own. Nine units are flattened and mapped by
one ABC run each. The texel cache and the coordinate generator keep their
large submodules, and ABC maps each of those separately. The top level is
never synthesized as a whole. Its glue logic (the eye wrappers and the reset
synchronizer) is synthesized with every unit as a black box, and OpenSTA links
the glue to the unit netlists. Every path between units is therefore timed
through the gates of the units it crosses.

The flow is installed outside the repository and is found through
``$(FLOW_HOME)``. Its platform files (LEF, Liberty and the cell maps) are read
in place, and nothing from the flow is copied into the repository.

2. Flow
=======

2.1 Make Targets
----------------

The targets in the following table run outside CI. Every build goes to
``build/syn``.

==========================  ================================================================
Target                      Action
==========================  ================================================================
``make synth``              Runs ``syn-<unit>`` for every unit, then ``syn-vgm_lsr_top`` and
                            ``syn-table``, and fails if a design does not finish or has
                            negative setup slack
``make syn-<unit>``         Synthesizes and times one unit (``make syn-vgm_filter``)
``make syn-vgm_lsr_top``    Synthesizes the top-level glue and times the whole design from
                            the unit netlists
``make syn-table``          Writes ``build/syn/summary.txt``, the tables of section 5
``make pnr``                Runs ``PNR_DESIGN`` (default ``vgm_regs``) through floorplan,
                            placement, clock tree and routing
``make syn-ramcheck``       Runs random traffic through the synthesis RAM wrappers and the
                            behavioral ones side by side and compares every read
``make syn-filelist``       Rewrites ``syn/vgm_lsr_syn.f`` from ``rtl/vgm_lsr.f``
==========================  ================================================================

``syn/vgm_lsr_syn.f`` is ``rtl/vgm_lsr.f`` with ``vgm_ram_1p.sv`` and
``vgm_ram_1r1w.sv`` replaced by ``vgm_ram_1p_asap7.sv`` and
``vgm_ram_1r1w_asap7.sv``. The synthesis targets stop when the two lists
differ in any other line.

The variables in the following table control the runs.

=================  ========  ==================================================================
Variable           Default   Effect
=================  ========  ==================================================================
``SYN_THREADS``    2         Threads of OpenROAD and OpenSTA. Yosys and ABC run in one thread
``SYN_TIMEOUT``    4h        Limit on the synthesis step of one design
``SYN_UNITS``      all 11    Units of ``make synth`` and of the top-level netlist
=================  ========  ==================================================================

``make -j2 synth`` runs two units at once. The run times of the released
design on a shared eight-core machine, with two threads per run and other
runs going, are listed in the following table.

==============================  ==========  ============================================
Target                          Time (min)  Note
==============================  ==========  ============================================
``make syn-vgm_coord_gen``      33          29 of them in Yosys and ABC
``make syn-vgm_texel_cache``    23          21 of them in Yosys and ABC
Nine other ``syn-<unit>``       15          In sequence, ``vgm_filter`` longest at 5
``make syn-vgm_lsr_top``        41          Almost all in OpenSTA, 11 GB of memory
==============================  ==========  ============================================

Each design leaves one summary line in ``build/syn/sta/<design>.sum``, next to
the flow log and the full timing report. The line holds either the figures of
a finished run or the state of a run without figures, as listed in the
following table. ``make syn-table`` fails when a summary or a section of its
report is missing or cannot be parsed, and when a design has no figures or
negative slack.

=======================  ====================================================================
State                    Meaning
=======================  ====================================================================
``started``              The run is going, or was stopped before it wrote a result
``synthesis_failed``     The flow stopped with an error
``synthesis_timeout``    The synthesis step was stopped at ``SYN_TIMEOUT``
``timing_failed``        OpenSTA stopped with an error
``units_missing=``       The top was not timed, because the listed units have no netlist,
                         did not finish, or are older than the RTL
``unlinked_cells=``      Cells of the top-level netlist found no library cell or unit
=======================  ====================================================================

2.2 Flow Settings
-----------------

The settings in ``syn/config.mk`` that differ from the platform defaults are
listed in the following table.

===========================  ===============================  ==================================================
Variable                     Value                            Reason
===========================  ===============================  ==================================================
``SYNTH_HDL_FRONTEND``       ``slang``                        SystemVerilog packages, structs and interfaces
``SYNTH_ARGS``               ``-noabc``                       Faster adders and multipliers, see below
``ADDER_MAP_FILE``           empty                            Adders from the flow's Kogge-Stone map
``SYNTH_SLANG_ARGS``         ``--no-implicit-memories``       Shift registers stay flops, see below
``SYNTH_HIERARCHICAL``       1 for ``vgm_texel_cache``        One ABC run per large submodule, see below
``SYNTH_MINIMUM_KEEP_SIZE``  1,000 for the same               Submodules kept, in NAND2 equivalents
``ABC_AREA``                 1 for ``vgm_coord_gen``          One mapping pass instead of five, see below
``CORNER``, ``CORNERS``      ``WC``, ``WC BC``                Setup at SS, hold at FF
``WC_LIB_FILES``             SS cells and macros
``BC_LIB_FILES``             FF cells and macros
``ADDITIONAL_LEFS/LIBS``     the 18 macros of section 4
``MACRO_PLACE_HALO``         ``2 2``                          Footprint used by the macro choice
``GDS_ALLOW_EMPTY``          ``fake.*``                       The macros have no layout
===========================  ===============================  ==================================================

``-noabc`` was chosen on a small test design outside the repository, with a
registered 32-bit adder and a 16x16 multiplier, synthesized both ways with
``ADDER_MAP_FILE`` empty. At the
slow corner the adder path took 1,076 ps with ``-noabc`` and 1,117 ps
without, the multiplier path 1,126 ps and 1,135 ps, and the area was 1.4%
smaller.

Without ``--no-implicit-memories`` the front end turns every unpacked array
into a memory. Shift registers such as ``vgm_coord_delay`` then exceed the
flow's 4,096-bit memory limit and synthesis stops. With the option, only the
RAM wrappers hold storage that is not plain flops. Note that the flow's memory
limit no longer catches a large array written outside a wrapper, so such an
array shows up only as a rise in flop count.

Flat runs of ``vgm_texel_cache`` and ``vgm_coord_gen`` spend most of their
time in one ABC run over the whole design, whose input has about 218,000 and
539,000 gates, and ABC's run time grows faster than its input. Both designs
were therefore synthesized hierarchically in the previous release
(``VGM_HIERARCHICAL`` in ``syn/config.mk``). The current coordinate generator
runs flat again, because its hierarchical run stops with a segmentation fault
in Yosys (section 5.4). Every submodule above 1,000 NAND2 equivalents keeps its
own module and ABC run, smaller ones are flattened into their parent, and the
netlist keeps the hierarchy. The cache is then mapped in 33 runs, of which
the tag stage (108,403 gates) is the largest, and the coordinate generator in
78. The coordinate generator is also mapped with the flow's area script
(``VGM_ABC_AREA``), because the speed script repeats resynthesis and mapping
five times. On the ABC input of the cache's tag stage the area script took
6 minutes and reached a mapped delay of 1,036 ps, while the speed script took
more than 15 minutes.

The released design was synthesized both ways, and the results are compared
in the following table. Synthesis time is that of the Yosys step on a shared
machine, with other runs going. An empty ``VGM_HIERARCHICAL`` and
``VGM_ABC_AREA`` in the environment select the flat runs.

===================  ============  ==========  =========  ==========  ==========
Design               Synthesis     Time (min)  Cells      Area (um2)  Slack (ps)
===================  ============  ==========  =========  ==========  ==========
``vgm_texel_cache``  flat, speed   58          298,346    141,320     636.5
``vgm_texel_cache``  hierarchical  21          320,555    143,479     365.1
``vgm_coord_gen``    flat, speed   68          563,530    76,261      681.6
``vgm_coord_gen``    hierarchical  29          920,514    112,674     1,270.6
===================  ============  ==========  =========  ==========  ==========

The hierarchical runs take well under half the time. Earlier flat runs on a
busier machine were stopped in ABC after 88 and 10 minutes without a result.
Module boundaries stop constant propagation and logic sharing, so the
hierarchical coordinate generator has 63% more cells than the flat one, and
the cache loses 271 ps of slack. Both still meet timing. A flat run gives the
better netlist for layout wherever its time can be afforded.

2.3 Top Level
-------------

``make syn-vgm_lsr_top`` first checks that every unit in ``SYN_UNITS`` has a
finished summary and a netlist newer than every RTL file. It then runs the flow
on ``vgm_lsr_top`` with ``SYNTH_BLACKBOXES`` set to the units, which leaves the
eye wrappers, the reset synchronizer and the wiring. Yosys writes each unit's
parameters on its black-box instance, and OpenSTA does not read parameters in
a netlist, so they are removed from a copy of the glue netlist. OpenSTA reads
that copy with the eleven unit netlists and links them. The
``EYE`` parameter of ``vgm_mesh_fetch`` is not used in its logic, so one
netlist serves both eyes. A unit whose instances differ in a parameter that
changes its logic would need one netlist per parameter set, which this flow
does not build.

Constants at the top are not propagated into the units, and unit outputs that
nothing reads keep their logic, so the top is timed slightly pessimistically.

For every unit instance the report gives the worst path that enters the unit
and leaves it without passing a flop. Such a path continues in the units on
both sides, and these are the paths that no unit run can time.

3. Constraints
==============

``syn/constraint.sdc`` serves every unit and the top level. Its values are
given in the following table.

==========================  ==========  ===========================================================
Constraint                  Value       Note
==========================  ==========  ===========================================================
Clock ``clk``               3,000 ps    On port ``clk``
Setup uncertainty           100 ps      Jitter and skew not known before clock tree synthesis
Hold uncertainty            20 ps
Input delay, maximum        900 ps      30% of the cycle outside the block
Input delay, minimum        50 ps       Fastest clock-to-output of a driving flop
Output delay, maximum       900 ps      30% of the cycle outside the block
Output delay, minimum       -20 ps      Hold time of a receiving flop
Input drive                 BUFx2
Output load                 4 fF
==========================  ==========  ===========================================================

The only exception in the SDC is a false path from ``rst_n``. The reset is
asserted asynchronously, and its release is retimed by ``vgm_reset_sync`` at
the top level. A unit run therefore does not time its own reset release.

Timing after synthesis checks data pins only. The reset net has no buffer
tree before placement, so recovery and removal checks are disabled in
``syn/scripts/sta_synth.tcl`` and left to the layout run. For the same reason
that script disables the timing arcs of ``vgm_reset_sync`` at the top level.
The synchronized reset also gates the ready outputs of several units, but
before placement it drives thousands of pins from one inverter, with more
than 7 ns of delay and a slew that spreads into every gate it reaches. Only
the buffered net of the layout run gives a meaningful figure. After
synthesis, reset is therefore the start of no timed path, at the top level as
in the unit runs. In a unit run ``rst_n`` is still driven like every other
input, so its slew reaches the gates that it shares with data paths, and those
paths come out slightly pessimistic.

4. RAM Mapping
==============

4.1 Rule
--------

Each wrapper picks its implementation from ``DEPTH`` and ``WIDTH`` at
elaboration:

- An array of at most 4,096 bits is built from flops.
- A larger one is tiled from one macro type, with ``ceil(WIDTH / macro
  width)`` macros side by side and ``ceil(DEPTH / macro depth)`` banks. The
  type with the smallest total placed footprint (LEF outline plus the 2 um
  halo on each side) is chosen. One-port wrappers choose among the 15 fakeram
  macros and 1R1W wrappers among the 3 fakeregfile macros.

The upper address bits select the bank. The bank of a read is registered and
selects the bank's output in the next cycle. Write data is padded with zeros
to the tiled width and the extra read bits are dropped. The register files
have a write mask, which is tied high.

The macros drive their outputs in every enabled cycle, including writes, and
leave them undefined while idle. The behavioral wrappers hold the last read
word until the next read instead, so each synthesis wrapper keeps the last read
word in a register of ``WIDTH`` flops and selects it in every cycle that
follows no read. A read and a write of the same word in one cycle of a 1R1W
wrapper return the old word, as in the behavioral model. The fakeregfile
Liberty files do not state this behavior.

4.2 Mapping
-----------

The mapping that the rule gives for the RAMs of the design is listed in the
following table, per eye. It keeps the organization given in Vignemale-LSR
Architecture, section 12, and differs from the macro types proposed there
where the footprint rule found a smaller one. The macro counts are those the
wrappers select for these shapes.

=======================  =======  =========  ===================  ===========  =========  ========
Storage                  Type     Shape      Macro                Banks x      Wrappers   Macros
                                                                  columns
=======================  =======  =========  ===================  ===========  =========  ========
Cache channel array      1P       1024x161   fakeram_256x64       4 x 3        12         144
Request queue half       1P       128x952    fakeram7_128x64      1 x 15       2          30
Cache tag copy           1R1W     256 sets   fakeregfile_128x64   2 x 1        12         24
Fill buffer half         1R1W     64x256     fakeregfile_64x64    1 x 4        2          8
Line buffer bank         1P       270x60     fakeram7_128x64      3 x 1        8          24
Above-line store         1P       540x32     fakeram7_256x32      3 x 1        4          12
Rate buffer              1P       256x64     fakeram_256x64       1 x 1        4          4
Mesh rows                1R1W     256x256    fakeregfile_128x64   2 x 4        1          8
Pose table               1R1W     8x288      flops                             1
=======================  =======  =========  ===================  ===========  =========  ========

``make syn-ramcheck`` compared the synthesis and behavioral wrappers over
20,000 random cycles for each of the following shapes, with macro models whose
outputs are random while idle and show the old word during a write. Every
shape passed.

- One-port: 128x670, 256x512, 270x60, 540x32, 2048x39, 64x256, 16x8,
  1024x161 and 128x952.
- 1R1W: 64x256, 192x256, 256x64, 256x107 and 8x288.

5. Results
==========

5.1 Synthesis and Timing
------------------------

The table below gives the design of the previous release, before the
channel-window cache, the prefetch trace and engine, the full codec and the
register banks were added. Each unit row of the table was produced by
``make syn-<unit>`` for that unit, and the top row by
``make syn-vgm_lsr_top``. The results of the current design are in section
5.4. The cell count
includes macros, and the area is the Liberty area of cells and macros before
placement. The slack is the worst setup slack at the slow corner with ideal
clocks and without wire load, and its path is given by start and end point.
Failing counts the endpoints with negative slack. Internal is the worst slack
between flops and macros alone, away from the port budgets of section 3.

===================  =========  =======  ======  ==========  ==========  =======  =============  ================================================================
Design               Cells      Flops    Macros  Area (um2)  Slack (ps)  Failing  Internal (ps)  Critical path
===================  =========  =======  ======  ==========  ==========  =======  =============  ================================================================
``vgm_timing``       6,483      669      0       841         482.6       0        1,680.6        ``regs_timing_cfg[236]`` to ``timing_rollover``
``vgm_pose``         29,768     6,748    0       4,652       730.1       0        1,998.9        ``pose_eye`` to ``pose_ready``
``vgm_axi_rd``       2,208      321      0       272         677.4       0        2,516.5        ``mesh_axi_req_valid[0]`` to ``axi_cache_fill_ready[1]``
``vgm_mesh_fetch``   4,864      697      8       2,834       1,056.1     0        2,061.0        ``axi_mesh_beat[260]`` to ``tag_word_q[47]/D``
``vgm_coord_gen``    920,514    69,103   0       112,674     1,270.6     0        1,744.6        ``cache_coord_ready`` to ``u_divide/shift1_q[5]/D``
``vgm_texel_cache``  320,555    42,382   78      143,479     365.1       0        365.1          ``u_window/s_fp_q[136]`` to ``u_tag/line_valid_q[1214]/D``
``vgm_filter``       58,842     1,748    0       6,305       1,468.5     0        1,517.1        ``cache_filter_window[2110]`` to ``texel_s1[218]/D``
``vgm_line_buffer``  6,975      1,143    24      9,227       696.1       0        2,174.5        ``filter_lb_pair[78]`` to ``lb_filter_ready``
``vgm_slice_enc``    5,487      770      5       2,328       1,067.5     0        1,613.7        ``lb_enc_line[3]`` to ``chunk_words_q[7]/D``
``vgm_packer``       6,882      866      0       909         748.5       0        930.6          ``enc_pack_chunk_avail[0]`` to ``pack_enc_rd_en[0]``
``vgm_regs``         6,934      1,150    0       978         1,416.0     0        2,172.6        ``s_axil_awaddr[9]`` to ``epoch_q[31]/D``
``vgm_lsr_top``      2,733,041  247,597  260     577,065     365.1       0        365.1          same path in ``g_eye[0].u_eye.u_texel_cache``
===================  =========  =======  ======  ==========  ==========  =======  =============  ================================================================

Every design meets 3,000 ps at this stage. The tightest path runs inside the
texel cache, from the window stage to the line valid bits of the tag stage,
and it is also the worst path of the top level. The coordinate generator's
worst path starts at ``cache_coord_ready``, which stalls every stage of its
pipeline and comes from a flop in the cache. In the top-level netlist the
coordinate generator appears twice and holds about two thirds of the
design's cells.

5.2 Paths Between Units
-----------------------

The worst path through each unit instance of eye 0 and of the shared units,
entering the unit and leaving it without passing a flop, is listed in the
following table from ``make syn-vgm_lsr_top``. Eye 1 gives the same paths
within 5 ps. The register block, coordinate generator, texel cache, filter,
mesh fetcher and slice encoders have no such path.

=======================  ==========  ===============================================================================================
Unit instance            Slack (ps)  Path
=======================  ==========  ===============================================================================================
``u_pose``               758.7       ``pose_eye`` port to the ``pose_ready`` port
``u_axi_rd``             1,280.5     ``m_axi_arready`` port through the arbiter to ``u_texel_cache/u_mshr/issue_count_q[6]/D``
``u_timing``             1,635.7     ``u_regs/regs_eye_cfg[236]`` through the band outputs to ``u_pose/u_table.newer_q[12]/D``
``u_line_buffer``        1,881.8     ``u_filter/u_out_fifo.rd_ptr_q[1]`` through ``lb_filter_ready`` to ``u_filter/filter_cache_ready/D``
``u_packer``             2,130.6     ``u_slice_enc/enc_pack_chunk_avail`` through ``pack_enc_rd_en`` to ``u_rate_buffer.read_ptr_q[7]/D``
=======================  ==========  ===============================================================================================

Every path between units meets timing with at least 758.7 ps of slack. The
ready of the pose unit is a path from port to port, which the port budgets of
section 3 and the clock uncertainty limit to 1,100 ps of logic. The ready of
the line buffer and the read enables of the packer leave 1,881.8 ps and
2,130.6 ps, so no RTL change is needed for timing after synthesis.

5.3 Place and Route
-------------------

``make pnr`` ran ``vgm_regs`` through floorplan, placement, clock tree
synthesis and global routing with the configuration and constraints above.
The results after global routing are listed in the following table. The slack
figures are the worst over the WC and BC corners, with parasitics estimated
from the global routes.

==================================  ==============
Quantity                            Value
==================================  ==============
Die area                            2,856 um2
Standard-cell area                  1,149 um2
Utilization                         47%
Instances                           9,564
Global route wirelength             52,038 um
Global route overflow               0
Worst setup slack                   1,178.4 ps
Worst hold slack                    10.6 ps
Slew and capacitance violations     0
==================================  ==============

Detailed routing did not finish in the time available, so the routed
wirelength, the final timing and the router DRC count are not known.

5.4 Current Design
------------------

The units of the current design were synthesized with the same targets and
settings, and the results are listed in the following table. The texel cache
runs hierarchically and the coordinate generator flat, because the
hierarchical run of the current coordinate generator stopped with a
segmentation fault in Yosys, so ``syn/config.mk`` now names the texel cache
alone for hierarchical synthesis. The texel cache's run had not finished when
this document was written, so the top level was not timed for the current
design.

===================  =========  =======  ======  ==========  ==========  =======  =============
Design               Cells      Flops    Macros  Area (um2)  Slack (ps)  Failing  Internal (ps)
===================  =========  =======  ======  ==========  ==========  =======  =============
``vgm_timing``       6,706      681      0       860         444.0       0        1,756.7
``vgm_pose``         69,220     13,165   0       10,112      513.3       0        1,635.9
``vgm_axi_rd``       2,208      321      0       272         677.4       0        2,516.5
``vgm_mesh_fetch``   4,912      721      8       2,860       1,070.4     0        2,061.3
``vgm_coord_gen``    591,530    58,411   0       78,521      908.7       0        1,361.8
``vgm_texel_cache``  running
``vgm_filter``       58,253     1,757    0       6,240       1,450.5     0        1,456.3
``vgm_line_buffer``  7,017      1,149    24      9,233       693.3       0        2,186.3
``vgm_slice_enc``    24,485     3,079    4       4,934       1,076.0     0        1,076.0
``vgm_packer``       8,388      1,006    0       1,087       733.9       0        952.6
``vgm_regs``         15,706     2,715    0       2,241       1,319.1     0        2,100.9
===================  =========  =======  ======  ==========  ==========  =======  =============

The pose unit more than doubled with its two line interpolators and prefetch
outputs, and its worst path still runs from ``pose_eye`` to ``pose_ready``.

6. Not Run
==========

The following were not run or did not complete:

- ``make syn-vgm_texel_cache`` for the current design, which was still
  running, and therefore ``make syn-vgm_lsr_top``, which needs every unit's
  result first (section 5.4).
- Hold timing after synthesis. Hold is checked at the fast corner in the
  layout run only.
- Detailed routing, the final timing at both corners and the router DRC count
  of ``make pnr``.
- A gate-level simulation of a synthesized netlist. The macro models that
  ``make syn-ramcheck`` builds are for that check only. The flow's own
  Verilog views of the macros do not match their Liberty and LEF pins for the
  register files, and write the OR of old and new data, so they are not
  suitable.
