..
   ============================================================================
   physical.rst : ASAP7 synthesis, timing, layout and RAM mapping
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

Every unit is synthesized on its own. Ten units are flattened and mapped by
one ABC run each. The texel cache keeps its large submodules, and ABC maps
each of those separately. The top level is never synthesized as a whole. Its
glue logic (the eye wrappers and the reset synchronizer) is synthesized with
every unit as a black box, and OpenSTA links the glue to the unit netlists. Every path between units is therefore timed
through the gates of the units it crosses.

The units below about 40,000 cells are also placed and routed, each on its
own, from the same configuration and constraints. The layout is timed after
routing at the slow corner and at the fast corner (FF, 0.77 V, 25 C).

The flow is installed outside the repository and is found through
``$(FLOW_HOME)``. Its platform files (LEF, Liberty and the cell maps) are read
in place, and nothing from the flow is copied into the repository.

2. Flow
=======

2.1 Make Targets
----------------

The targets in the following table run outside CI. Synthesis builds go to
``build/syn``, each layout to its own folder ``build/pnr/<unit>`` and netlist
simulations to ``build/gate``.

==========================  ================================================================
Target                      Action
==========================  ================================================================
``make synth``              Runs ``syn-<unit>`` for every unit, then ``syn-vgm_lsr_top`` and
                            ``syn-table``, and fails if a design does not finish or has
                            negative setup slack
``make syn-<unit>``         Synthesizes and times one unit (``make syn-vgm_filter``), or any
                            module of the design as a top of its own
``make syn-vgm_lsr_top``    Synthesizes the top-level glue and times the whole design from
                            the unit netlists
``make syn-table``          Writes ``build/syn/summary.txt``, the tables of section 5
``make syn-through``        Lists the unit outputs that an input reaches without a flop, from
                            the RTL, in ``build/syn/through.txt``
``make pnr``                Runs ``pnr-<unit>`` for every unit in ``PNR_UNITS``, then
                            ``pnr-report``, and fails if a unit stops or a figure is
                            missing or violated
``make pnr-<unit>``         Places and routes one unit or module and times it at both
                            corners (``make pnr-vgm_regs``)
``make pnr-report``         Writes ``build/pnr/summary.txt``, the table of section 5.4, and
                            fails on a missing report, an unparsed line, an unrouted net, a
                            router DRC violation, negative slack or a port without delays
``make syn-ramcheck``       Runs random traffic through the synthesis RAM wrappers and the
                            behavioral ones side by side and compares every read
``make syn-filelist``       Rewrites ``syn/vgm_lsr_syn.f`` from ``rtl/vgm_lsr.f``
``make gate-xreset``        Starts a netlist from an unknown state in Icarus, resets it and
                            checks that its control outputs are known (section 5.6)
``make gate-e2e``           Runs the top-level test ``e2e`` on the netlists in Verilator
                            (section 5.6)
==========================  ================================================================

``syn/vgm_lsr_syn.f`` is ``rtl/vgm_lsr.f`` with ``vgm_ram_1p.sv`` and
``vgm_ram_1r1w.sv`` replaced by ``vgm_ram_1p_asap7.sv`` and
``vgm_ram_1r1w_asap7.sv``, and with the package, the macro tiling and the read
hold (``vgm_ram_asap7_pkg.sv``, ``vgm_ram_macros_asap7.sv``,
``vgm_ram_hold_asap7.sv``) that both use. The
synthesis targets stop when the two lists differ in any other line.

The variables in the following table control the runs.

======================  =========  ============================================================
Variable                Default    Effect
======================  =========  ============================================================
``SYN_THREADS``         2          Threads of OpenROAD and OpenSTA. Yosys and ABC run in one
                                   thread
``SYN_TIMEOUT``         4h         Limit on the synthesis step of one design
``SYN_UNITS``           all 11     Units of ``make synth`` and of the top-level netlist
``PNR_UNITS``           ten        Designs of ``make pnr``, those of section 5.4
``PNR_CACHE_SET_W``     6          Set index width of the texel cache in its layout (64 sets
                                   per bank)
======================  =========  ============================================================

``make -j4 synth`` runs four units at once. In the run of this release on
77ca87c the Yosys steps took the times in the following table, on a shared
eight-core machine with other runs going, with ``SYN_THREADS=4``.

==============================  ==========  ==================================================
Target                          Time (min)  Note
==============================  ==========  ==================================================
``make syn-vgm_coord_gen``      96          Flat, area script
``make syn-vgm_texel_cache``    104         Hierarchical, speed script
Nine other ``syn-<unit>``       44          In total, ``vgm_filter`` longest at 15
``make syn-vgm_lsr_top``        90          Almost all in OpenSTA, at up to 7.3 GB
==============================  ==========  ==================================================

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
``VERILOG_FILES``            package copy for the cache       Texel cache layout at 64 sets, section 5.4
``CORE_UTILIZATION``         40, 12 for ``vgm_axi_rd``        Die of the AXI read unit sized by its 1,613 pins
``PLACE_DENSITY``            0.55
``POST_FINAL_REPORT_TCL``    ``syn/scripts/pnr_corners.tcl``  Worst slack of each corner after routing
===========================  ===============================  ==================================================

The fakeram and fakeregfile Liberty files have one timing corner. Both the
WC and the BC corner read that one view, so the macros have the same timing at
both corners.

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
time in one ABC run over the whole design, and ABC's run time grows faster
than its input. The texel cache is therefore synthesized hierarchically
(``VGM_HIERARCHICAL`` in ``syn/config.mk``). Every submodule above 1,000 NAND2
equivalents keeps its own module and ABC run, smaller ones are flattened into
their parent, and the netlist keeps the hierarchy. The coordinate generator
runs flat, because its hierarchical run stops with a segmentation fault in
Yosys. It is mapped with the flow's area script (``VGM_ABC_AREA``), because
the speed script repeats resynthesis and mapping five times. The texel cache
and every other design use the speed script. The tag stage of
the cache is now the largest single ABC input of the design (section 5.3).

The previous release was synthesized both ways, and the results are compared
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

The hierarchical runs took well under half the time. Module boundaries stop
constant propagation and logic sharing, so the hierarchical coordinate
generator had 63% more cells than the flat one, and the cache lost 271 ps of
slack.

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

Every port delay counts from the clock at one flop of the design (the first
edge-triggered register that OpenSTA lists) instead of the clock port. The
flops on the other side of a port hang on the same clock tree, so at the top
level they launch and capture as late as the design's own. Measured from the
clock port, the unit's own insertion delay counts against every input path
to a flop. After clock tree synthesis 322 endpoints of ``vgm_axi_rd`` and
1,070 of ``vgm_mesh_fetch`` then missed hold or removal, by up to 119.6 ps,
and the flow's hold repair stopped at its buffer limit in both. With ideal
clocks, as in synthesis, the reference makes no difference.

The SDC holds one exception, a false path from ``rst_n`` that applies only
where the design contains ``vgm_reset_sync``. At the top level the port is
asynchronous and reaches nothing but that synchronizer. In a unit run
``rst_n`` is the synchronizer's output, a normal launch at the top level, so
the SDC leaves it timed against the port budgets. The layout run of a unit
therefore checks recovery and removal from its ``rst_n`` port to every
asynchronous reset pin of the unit.

Timing after synthesis checks data pins only. The reset net has no buffer
tree before placement, and it drives thousands of pins from one cell, with
more than 7 ns of delay. ``syn/scripts/sta_synth.tcl`` therefore disables
recovery and removal checks, cuts ``rst_n`` in a unit run and disables the
timing arcs of ``vgm_reset_sync`` at the top level. After synthesis, reset is
the start of no timed path.

The net from the synchronizer to the units is timed by no run, because the
top level is never laid out and its timing after synthesis leaves out reset.
The units therefore do not rely on the release reaching all their flops in
the same cycle. In the RTL the synchronized reset drives only asynchronous
resets, and every ready output is gated by a flop of its unit that reset
holds low and that is set in the first cycle after the release (interface
specification, section 2.3). A release that reaches some flops up to one cycle
late then cannot split a first-cycle handshake.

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
follows no read. Both synthesis wrappers tile their macros in
``vgm_ram_macros_asap7``, which takes this register from
``vgm_ram_hold_asap7``. A wrapper with the parameter ``HOLD`` clear has no such
register, and its read word is valid only in the cycle after the read. Its
behavioral model then gives all ones in every other cycle, so a user that
relies on a held word fails in simulation. The flag of the cycle after a
read is reset in every wrapper, which takes ``rst_n`` for it. The
texel cache's channel arrays, request queue halves, fill buffer and tag copies
clear ``HOLD``. A read and a write of the same word in one cycle of a 1R1W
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

Every unit of this release was synthesized by ``make -j4 synth`` on commit
77ca87c. The texel cache and the packer changed after that commit and were
synthesized again by their own targets, so their second rows give the later
commit, whose RTL is the release's. The results are listed in the following
table, taken from the summary of each finished run. The cell count includes
macros. The slack is the worst setup slack at the slow corner with ideal
clocks and without wire load.

===================  ==============================  ========  ============  =======  ======  ==========
Design               Make target                     Commit    Cells         Flops    Macros  Slack (ps)
===================  ==============================  ========  ============  =======  ======  ==========
``vgm_timing``       ``make syn-vgm_timing``         77ca87c   12,658        862      0       262.6
``vgm_pose``         ``make syn-vgm_pose``           77ca87c   69,220        13,165   0       513.3
``vgm_axi_rd``       ``make syn-vgm_axi_rd``         77ca87c   2,208         321      0       677.4
``vgm_mesh_fetch``   ``make syn-vgm_mesh_fetch``     77ca87c   4,913         721      8       1,070.4
``vgm_mesh_fetch``   ``make syn-vgm_mesh_fetch``     7af27dd   4,981         721      8       1,083.4
``vgm_coord_gen``    ``make syn-vgm_coord_gen``      77ca87c   401,775       44,745   0       432.3
``vgm_texel_cache``  ``make syn-vgm_texel_cache``    77ca87c   343,663       40,656   164     48.8
``vgm_texel_cache``  ``make syn-vgm_texel_cache``    ae0d849   277,992       34,547   164     39.3
``vgm_texel_cache``  ``make syn-vgm_texel_cache``    23da5be   381,180       42,266   188     136.9
``vgm_filter``       ``make syn-vgm_filter``         77ca87c   58,253        1,757    0       1,450.5
``vgm_line_buffer``  ``make syn-vgm_line_buffer``    77ca87c   7,017         1,149    24      693.3
``vgm_slice_enc``    ``make syn-vgm_slice_enc``      77ca87c   24,485        3,079    4       1,076.0
``vgm_packer``       ``make syn-vgm_packer``         77ca87c   8,388         1,006    0       733.9
``vgm_packer``       ``make syn-vgm_packer``         5ba4987   8,552         1,006    0       766.6
``vgm_regs``         ``make syn-vgm_regs``           77ca87c   15,740        2,712    0       1,162.9
``vgm_lsr_top``      ``make syn-vgm_lsr_top``        77ca87c   1,956,387     222,624  424     360.3
===================  ==============================  ========  ============  =======  ======  ==========

Every unit meets 3,000 ps. The texel cache of 23da5be, the release's, has
the least slack, 136.9 ps, from the request queue's read buffer through the
due-line table to the ``cache_stats_data_cycle`` output. Its probe statistics
are registered, so the path from the flip source input through the armed
buffer's number claim and the probe port's ready ends at flops, with 439.7 ps
at the tag RAM's read-set register. The cache's worst internal path has 280.1
ps, from the request queue's read buffer to the data stage's poison register.
Its 381,180 cells exceed the architecture's budget of about 300,000 per eye.
The run took about 12 minutes. The previous release's cache, with line state
in flops, gave 724,606 cells with the area script (section 5.3). The packer's stream sideband registers gained a reset on 5ba4987.

``make syn-vgm_lsr_top`` linked the unit netlists of 77ca87c, both eyes and
the glue, and finished after about 1 hour 20 minutes of OpenSTA with
``SYN_THREADS=4`` on a shared machine, at up to 7.3 GB. It has no failing
endpoint. Its worst path, 360.3 ps, is the texel cache's own worst internal
path on that commit, from the request queue's read buffer to the data stage's
poison register. The top level's cells, flops and macros are those of its unit
instances and the glue. The texel cache and the packer changed after 77ca87c
(rows above), and the top was not timed again with their new netlists.

The same run timed the worst path through each unit instance (section 5.2).
The paths with the least slack are the pose unit's port-to-port path
(523.2 ps) and a path from the register bank's pending flag through
``vgm_timing`` to the prefetch engine's probe counter of the texel cache
(572.6 ps, 580.6 ps for the other eye). Every other path through a unit has at
least 1,193.9 ps.

5.2 Paths Between Units
-----------------------

A path that enters a unit and leaves it without passing a flop continues in
the units on either side, so only the top level can time it. ``make
syn-through`` finds such paths from the RTL of every unit with Yosys. Each
unit is flattened, its flops and macros are deleted, and the input cone of
every output port is traced to the input ports. Five units have such paths,
and the paths that they form at the top level are listed in the following
table. The texel
cache's only ones end at its statistics outputs, which reach ports only in a
performance build.

The slack of each path was first timed by OpenSTA by hand, from the unit
netlists of section 5.1 and the glue of ``make syn-vgm_lsr_top``, with a
stand-in for the texel cache that had ports and no logic. ``make
syn-vgm_lsr_top`` then timed the worst path through each unit instance over
the real cache netlist, and its figures agree with the hand-timed ones. The
figure is the worst over both eyes.

==========================================================  ========================================  ==========
Path                                                        Units crossed                             Slack (ps)
==========================================================  ========================================  ==========
``pose_eye``, ``pose_band`` to ``pose_ready``               ``vgm_pose``                              523.2
Register bank enable to ``pose_ready``                      ``vgm_regs``, ``vgm_pose``                1,355.8
Active configuration to the pose table                      ``vgm_regs``, ``vgm_timing``,             1,191.3
                                                            ``vgm_pose``
Active configuration to the register bank                   ``vgm_regs``, ``vgm_timing``              1,397.0
Active configuration to the mesh fetcher                    ``vgm_regs``, ``vgm_timing``,             1,472.8
                                                            ``vgm_mesh_fetch``
Active configuration to the line buffer                     ``vgm_regs``, ``vgm_timing``,             1,671.0
                                                            ``vgm_line_buffer``
Active configuration to the coordinate generator            ``vgm_regs``, ``vgm_timing``,             1,913.1
                                                            ``vgm_coord_gen``
``m_axi_arready`` to the mesh fetchers                      ``vgm_axi_rd``, ``vgm_mesh_fetch``        1,394.3
Mesh request of either eye to both mesh fetchers            ``vgm_mesh_fetch``, ``vgm_axi_rd``        2,041.5
Deadline slack to the mesh fetchers                         ``vgm_timing``, ``vgm_axi_rd``,           2,062.0
                                                            ``vgm_mesh_fetch``
Fill request to ``axi_cache_fill_ready`` of both eyes       ``vgm_texel_cache``, ``vgm_axi_rd``       1,252.8 or more
Filter output queue to ``filter_cache_ready``               ``vgm_filter``, ``vgm_line_buffer``       1,843.8
Encode slot and blanking to ``filter_cache_ready``          ``vgm_timing``, ``vgm_line_buffer``,      1,957.0
                                                            ``vgm_filter``
``enc_pack_chunk_avail`` to the rate buffer read            ``vgm_slice_enc``, ``vgm_packer``         1,999.9
==========================================================  ========================================  ==========

Apart from the pose unit's port-to-port path, which the port budgets of
section 3 hold to 1,100 ps of logic, every timed path has at least 1,191.3 ps
of slack. No unit was changed for timing. The arbiter of ``vgm_axi_rd`` joins the two eyes, so a mesh request
of one eye reaches the other eye's mesh fetcher in the same cycle. The worst
path through ``vgm_axi_rd`` at the top level, 1,252.8 ps, runs from
``m_axi_arready`` to a texel cache's MSHR issue counter. Every fill request
path to ``axi_cache_fill_ready`` crosses the same unit, so none has less
slack. In the unit run the arbiter's own part of that path is the worst path
of ``vgm_axi_rd``, with 677.4 ps of slack against both port budgets.

5.3 Texel Cache Synthesis Time
------------------------------

The standard cells of each part of the texel cache, counted in the
hierarchical netlist of ``make syn-vgm_texel_cache`` (``1_2_yosys.v``), are
listed in the following table for commit 9ee82b5, whose cache RTL is that of
7e8a3b5, and for commit ae0d849. Macros are not counted, and a part includes
the RAM wrappers it instantiates.

===============================  ===========================  ==========  ==========
Part                             Module                       9ee82b5     ae0d849
===============================  ===========================  ==========  ==========
Data stage, own logic            ``vgm_cache_data``           26,960      26,937
Deferred probe lines             ``vgm_cache_defer``          30,890      28,143
Write queues, four               ``vgm_cache_write_queue``    24,006      23,981
Output buffer                    ``vgm_fifo``                 19,027      19,027
Channel array wrappers, twelve   ``vgm_ram_1p``               6,276       12
Read IDs and fill slots          ``vgm_cache_rid``            54,561      36,930
Request queue                    ``vgm_cache_queue``          46,035      36,552
Probe write queue                ``vgm_cache_pwq``            43,700      22,031
Prefetch engine                  ``vgm_cache_prefetch``       37,802      37,802
Tag stage                        ``vgm_cache_tag``            32,362      26,937
Window stage                     ``vgm_cache_window``         8,720       8,794
Fill buffer                      ``vgm_cache_fill_buffer``    4,780       2,302
Window buffer                    ``vgm_fifo``                 4,588       4,588
Input buffer                     ``vgm_fifo``                 3,757       3,757
Total                                                         343,499     277,828
===============================  ===========================  ==========  ==========

The parts are those of the two commits. Since then the deferred probe lines
have been replaced by the due-line table ``vgm_cache_due``, and the tag stage
has two submodules of its own, the probe port ``vgm_cache_tag_probe`` and the
tag-RAM copies with their bypass ``vgm_cache_tag_ram``. No synthesis of the
cache with these parts is recorded, so the table has no figures for them.

The rings and queues that take several entries per cycle (the probe write
queue, the free read-ID and fill-slot rings, the fill issue queue and the
request queue's read buffer) are split into columns by position, so each
column has one write or read port. The channel arrays, the request queue
halves, the fill buffer and the tag copies use RAM wrappers without the read
hold register (section 4.1). The probe write queue is still built from
flops, because its 3,968 bits lie below the wrapper's macro threshold, and
its flops and read selector take most of its cells.

Each submodule of the texel cache was read as ``make elab`` reads the design,
with the synthesis RAM wrappers, and taken through Yosys's generic synthesis
without ABC (``synth -flatten -noabc``), one module at a time. The generic
cells of each module are listed in the following table. ABC receives all of
them except the flops and macros. Multiplexers are 2-input. The tag stage row
is for the restructured tag stage described below, and the other rows are
from the earlier run.

=========================  =========  =======  ============  ======  ========
Module                     Cells      Flops    Multiplexers  Macros  Time (s)
=========================  =========  =======  ============  ======  ========
``vgm_cache_tag``          299,560    43,116   180,464       24      553
``vgm_cache_queue``        35,270     7,209    27,641        30      31
``vgm_cache_mshr``         34,248     3,374    25,586        0       38
``vgm_cache_data``         28,479     7,161    19,877        144     45
``vgm_cache_prefetch``     23,787     2,070    2,039         10      32
``vgm_cache_window``       8,982      696      2,306         0       12
``vgm_cache_fill_buffer``  1,036      513      512           8       1
=========================  =========  =======  ============  ======  ========

The tag stage was read from ``syn/vgm_lsr_syn.f`` by Yosys 0.69 with the
commands ``read_slang -f syn/vgm_lsr_syn.f --top vgm_cache_tag``,
``hierarchy -top vgm_cache_tag``, ``synth -flatten -noabc -top
vgm_cache_tag`` and ``stat``. The register-file macros were declared as black
boxes, because the file list holds no model of them. The time is the one
Yosys reports, and the run peaked at 862 MB. The same commands on the tag
stage before the change gave 480,626 cells, 43,116 flops and 324,241
multiplexers in 713 s. The earlier table had 479,918 cells and 43,099 flops
for it, and the difference was not looked into.

The flops keep the line state of all 1,024 sets (valid, busy, pin,
last-reference bit and generation, buffer number and PLRU, 39 bits each).
Every field has its own load enable. The tag write, the fill and the three
queue-push touches of a bank are decoded from their set and way, and a
buffer-number claim or a generation restart compares one field of every way
with a broadcast value. A set's PLRU is loaded from the next state of a lookup
slot that touches the set, which holds every touch of the cycle in channel
order. A probe reads the line state through the read copy that it uses for the
tag RAM, so the stage has 12 read selectors of 256 sets and none of 1,024. The
gates are split by the RTL line they come from in the following table.

===============================================  =========  =====
Logic                                            Gates      Share
===============================================  =========  =====
Line-state reads of the 12 read copies           119,340    40%
Line-state flops                                 39,936     13%
Generation-restart clear, per way                24,576     8%
Queue-push load enable, per way                  20,480     7%
Tag write, fill and unpin enables, per way       20,480     7%
Claim clear, per way                             16,384     5%
PLRU load, per set                               13,312     4%
Busy queries of the data stage                   12,276     4%
Set decoders of the writers                      6,213      2%
Rest of the tag stage                            26,563     9%
===============================================  =========  =====

The read selectors, the busy queries and the 43,116 flops come to 174,732
cells and follow from the organization (12 lookups of 39 bits, 12 single-bit
queries and 39,936 line-state bits). The load enables cost about 20 gates per
way. The stage has not been mapped to ASAP7 since the change.

The ASAP7 figures of section 5.1 are from commit 3a9ea7f, before the change.
On that RTL the Yosys steps before ABC took 12 minutes for the tag stage
alone, 60% of them in ``opt_expr`` and ``opt_clean``. ABC's area script was
run on the 13 read selectors alone and was stopped after 10 minutes at 2.6 GB
without a result. In ``make syn-vgm_texel_cache`` with the area script
(``VGM_ABC_AREA=vgm_texel_cache``), ABC ran 56 minutes on the tag stage, grew
to 8.0 GB and was killed when the machine ran out of memory. A third run with
the area script, with more memory free, finished in 64 minutes at a peak of
8.0 GB.

5.4 Place and Route
-------------------

``make pnr`` lays out each design of ``PNR_UNITS`` on its own, from
``syn/config.mk`` and ``syn/constraint.sdc``. These are every unit below about
40,000 cells, the texel cache at 64 sets per bank and the two largest
submodules of the coordinate generator that fit. Each run goes from synthesis
through floorplan, placement, clock tree synthesis and global and detailed
routing to the flow's final report, which extracts the parasitics of the
routes with OpenRCX and times them at both corners. No GDS is written. The
step ``syn/scripts/pnr_corners.tcl`` then adds the worst setup and hold slack
of each corner and counts the routed nets, and ``make pnr-report`` checks
every figure and the delays of every port.

The units that finished are listed in the following table, with the figures
that ``make pnr-report`` printed for them. ``vgm_timing`` was laid out on
commit d5396fa and ``vgm_regs`` and ``vgm_axi_rd`` on 7953eef, whose RTL,
configuration and constraints of these units are those of the release.
The packer and ``vgm_line_buffer`` were laid out on ad23348 and
``vgm_mesh_fetch`` on 26c5378, whose RTL of these units is also the
release's. Cells count every
instance but the fill and tap cells, so they include the port buffers and tie
cells that the flow adds, and the area is theirs with the macros.
Slack is the worst over all paths at the corner, recovery and removal at the
asynchronous reset pins included.

====================  ======  ======  ==========  ==========  ========  =======  ========  =======  ===  ===========
Unit                  Cells   Macros  Area (um2)  Die (um2)   WC setup  WC hold  BC setup  BC hold  DRC  Routed nets
                                                              (ps)      (ps)     (ps)      (ps)
====================  ======  ======  ==========  ==========  ========  =======  ========  =======  ===  ===========
``vgm_axi_rd``        3,344   0       350.2       2,659.9     538.2     25.8     850.6     15.0     0    3,375/3,375
``vgm_mesh_fetch``    7,286   8       3,044.7     7,987.0     978.9     32.7     1,539.3   5.4      0    7,311/7,311
``vgm_regs``          19,406  0       2,509.2     6,321.8     751.5     31.4     1,379.7   12.5     0    18,474/18,474
``vgm_packer``        9,270   0       1,163.7     3,215.6     474.8     24.4     929.9     18.6     0    8,930/8,930
``vgm_timing``        14,933  0       1,743.1     4,694.4     141.0     22.5     693.1     16.0     0    14,476/14,476
``vgm_line_buffer``   10,849  24      9,890.4     25,446.0    593.1     47.3     862.8     3.0      0    9,991/9,991
====================  ======  ======  ==========  ==========  ========  =======  ========  =======  ===  ===========

The state of every design at the end of the time for this release is given
in the following table, with its cells after synthesis. The time is that of
the whole run, on a shared eight-core machine with other runs going.
The six units above ran on the commits named above with ``SYN_THREADS=4``,
except ``vgm_mesh_fetch`` with ``SYN_THREADS=2``, and their cells are those of
``make syn-<unit>`` on ad23348, or 7af27dd for ``vgm_mesh_fetch``, whose RTL of
these units is the same. The router of ``vgm_regs`` peaked at 7.0 GB.

``vgm_slice_enc`` was laid out on 047b1b2 (``make pnr-vgm_slice_enc``, then
``make pnr-report``). Its 25,173 cells after placement and 4 macros were routed
with no DRC violation and 23,826 of 23,826 nets routed. Setup slack is 508.5
ps (WC) and 1,400.4 ps (BC), and hold slack 38.4 ps (WC) and -7.4 ps (BC), so
the report fails it. The failing hold path is internal, since the hold slack
of the input and output paths at BC is 11.8 and 26.6 ps. Detailed routing
took 6,015 seconds and peaked at 8.5 GB. It was run once, and the hold miss
was not attempted again.

======================  =========  ==========================================  ==========
Design                  Cells      State                                       Time (min)
======================  =========  ==========================================  ==========
``vgm_axi_rd``          2,144      Routed, every check passes                  4
``vgm_mesh_fetch``      4,981      Routed, every check passes                  22
``vgm_packer``          8,552      Routed, every check passes                  12
``vgm_line_buffer``     7,295      Routed, every check passes                  41
``vgm_regs``            15,747     Routed, every check passes                  26
``vgm_timing``          13,551     Routed, every check passes                  16
``vgm_slice_enc``       24,485     Routed on 047b1b2, every net routed, 0      140
                                   DRC, hold slack -7.4 ps at BC (fails)
``vgm_pose``            69,220     Not laid out, above 40,000 cells
``vgm_filter``          58,253     Not laid out, above 40,000 cells
``vgm_texel_cache``     274,405    64 sets per bank, stopped by hand in        70
                                   macro placement, see below
``vgm_coord_gen``       401,775    Not laid out whole, see below
``vgm_coord_divide``    41,743     Stopped in detailed routing
``vgm_coord_setup``     40,631     Stopped in global routing
======================  =========  ==========================================  ==========

The earlier run of ``vgm_regs`` was stopped at 80% of the router's first
iteration with 3,031 open violations after 43 minutes. That count does not
point to a fault. The first iteration routes every net once and leaves the
repair to the later ones, and the run of this release stood at 2,820
violations at the same point and ended the iteration with 4,921, 3,517 of them
on M2. Global routing had no overflow, with M2 at 35% and M3 at 30% of their
capacity and the upper layers nearly empty, so the violations come from the
crowded cell rows and their pins rather than from congestion between them.
In this release the second iteration left 606 violations and the third 325,
and the later iterations cleared the rest. The earlier run was slow
for three reasons:

- It ran on one thread. The first routing iteration of ``vgm_regs`` takes
  about 50 minutes of processor time (49.8 in this release, in 30.5 minutes
  on two threads), so 80% of it after 43 minutes was the expected pace.
- Its port delays counted from the clock port, so the flow added 1,173 hold
  buffers in front of its flops (section 3). No hold buffer is needed now.
- 2,656 of its 2,712 flops have an asynchronous reset. The platform's only
  such flop, DFFASRHQNx1, also has a set pin, and the flow ties each unused
  set pin through a tie cell of its own. These 2,656 tie cells make up 14% of
  the unit's instances and add their pins to the crowded rows.

``vgm_pose`` (69,220 cells) and ``vgm_filter`` (58,253 cells) are above
40,000 cells and were not laid out.

The texel cache keeps its set count in ``vgm_cache_pkg`` (``SET_NUM`` and
``SET_W``), and a package constant cannot be overridden by a parameter. For
the layout, ``mk/syn.mk`` therefore writes a copy of the package with
``2^PNR_CACHE_SET_W`` sets into the cache's layout folder, and
``syn/config.mk`` reads that copy in place of the RTL one. ``make
syn-vgm_texel_cache``, the simulations and the shipped RTL keep 256 sets. The
set index keeps the low ``SET_W`` bits of the folded index while the line tag
stays as it is, so lines that differ only in the dropped bits share a tag. The
reduced cache is therefore a layout model, and its netlist is never
simulated. At 64 sets every RAM of the cache is still a macro. At 32 sets
each tag copy (32 x 107 bits) falls below the 4,096-bit threshold of section
4.1, and the twelve copies would add 41,088 flops and their read selectors.

Most of the cache's logic does not scale with its sets. The layout's synthesis
at 64 sets gave 274,405 cells with 150 macros, against 277,992 cells with 164
macros at 256 sets (section 5.1), 1.3% fewer. The floorplan put 281,614
instances, 7,838 of them tie cells added by the flow, in a die of 526 x 526 um
(277,024 um2), with 35,556 um2 of standard cells and 73,916 um2 of macros.
Synthesis took 36 minutes and the floorplan 28 minutes at a peak of 1.7 GB.
The run was stopped by hand in macro placement, because the router could not
be run here. The router needed 5.7 GB for the 19,308 cells of ``vgm_regs`` and
6.6 GB for the 7,017 cells and 24 macros of ``vgm_line_buffer``, and a design
of 14 times the cells of ``vgm_regs`` would need far more than the 23 GB that
the machine shares among all its runs. The floorplan's setup slack of
-10,550.7 ps lies on the reset net, which has no buffer tree before
placement (section 3), and is not a result.

The coordinate generator has 401,775 cells flat and was not laid out whole.
Each of its submodules was synthesized as a design of its own by ``make
syn-<module>`` on 124976d, with the speed script, while the unit runs flat
with the area script (section 2.2). The results are listed in the following
table. The submodules add up to 466,419 cells with their instance counts,
more than the flat unit, because constant propagation and logic sharing stop
at a module's ports. The slack is taken against the port budgets of section
3, which a submodule's ports do not have inside the unit.

======================  =========  ======  ======  ==========  ====================
Module                  Instances  Cells   Flops   Slack (ps)  Synthesis time (min)
======================  =========  ======  ======  ==========  ====================
``vgm_coord_trace``     1          67,840  6,305   -431.7      21
``vgm_coord_cells``     1          59,804  9,226   1,256.0     6
``vgm_coord_divide``    6          41,743  2,705   976.6       7
``vgm_coord_setup``     1          40,631  5,696   120.1       4
``vgm_coord_lines``     1          10,030  1,617   979.2       2
``vgm_coord_step``      24         1,569   228     1,701.1     0.4
======================  =========  ======  ======  ==========  ====================

The prefetch trace misses 3,000 ps only on a path from its input
``lines_trace_entry`` straight to its output ``trace_read_req``, which takes
both port budgets, and its worst path between flops has 897.1 ps of slack.
The six dividers hold 250,458 of the 466,419 cells. The divider and the setup
stage are the largest submodules that fit the machine, and ``make pnr`` lays
them out. The prefetch trace and the cell stage, at 67,840 and 59,804 cells, are
not laid out.

5.5 Previous Release
--------------------

The previous release, before the channel-window cache, the prefetch trace and
engine, the full codec and the register banks were added, was synthesized and
timed whole with ``make synth``. Every unit and the top met 3,000 ps. The top
had 2,733,041 cells and 247,597 flops, its worst path (365.1 ps) lay inside
the texel cache, and every path between units had at least 758.7 ps of
slack.

5.6 Netlist Simulation
----------------------

The netlists that ``make synth`` leaves in ``build/syn`` are simulated by the
targets in the following table. ``GATE_SYN`` names the synthesis folder of
another checkout. The top is the glue copy without unit parameters (section
2.3) and the eleven unit netlists, and both eyes share each unit's netlist.
The macros are simulated by models built from the two templates of ``make
syn-ramcheck``, one per macro of ``syn/config.mk``, whose outputs are unknown
while idle.

==================================  ===========================================================
Target                              Action
==================================  ===========================================================
``make gate-xreset``                Resets ``GATE_DESIGN`` (default the top) from an unknown
                                    state in Icarus and checks its control outputs
``make gate-xreset-selftest``       The same without reset, which passes only if the check
                                    fails
``make gate-axi-rd``                The unit test of ``make test-axi-rd`` on the netlist of
                                    ``vgm_axi_rd``, in Verilator
``make gate-e2e``                   The top-level test ``e2e`` of ``make test-top`` on the
                                    netlists, in Verilator (``gate-run-<test>`` for any other)
==================================  ===========================================================

``make gate-xreset`` simulates the cell library's own Verilog models, whose
flops start unknown, and every RAM word starts unknown too. Its testbench is
written from the netlist's ports by ``syn/scripts/gate_xreset_tb.py``. Inputs
are idle and the ready inputs high. ``rst_n`` is low for 16 cycles and high
for 200, and the outputs are sampled at every falling edge from the fifth
cycle of reset on. At the top, every output of the following table must be
known in each sample, and the levels are those of interface specification,
section 2.3. A unit run checks every valid, ready and 1-bit output for
unknown values only. Every other output that is still unknown at the end is
named in an ``INFO`` line, which is not a failure.

=================================================  =======================================
Top-level outputs                                  Required
=================================================  =======================================
``s_axil_awready``, ``s_axil_wready``,             Known, low until the logic leaves reset
``s_axil_bvalid``, ``s_axil_arready``,
``s_axil_rvalid``, ``irq``, ``m_axi_arvalid``,
``pose_ready``, ``m_axis_eye<n>_tvalid``
``m_axi_rready``                                   Known, low in reset, then high
``m_axis_eye<n>_tlast``, ``m_axis_eye<n>_tuser``   Known
=================================================  =======================================

Verilator does not run the UDP tables of the library's flops, so the Verilator
targets simulate cells that Yosys builds from the Liberty files that timing
reads, and each unit netlist is flattened into those cells first. Verilator's
inlining time grows with the square of a module's cell count, and took 266 s
of 457 s for the 69,220 cells of ``vgm_pose`` when the cells were modules. The
variables in the following table select a mixed build, in which units or the
glue come from the RTL.

==================  =============  ==============================================================
Variable            Default        Effect
==================  =============  ==============================================================
``GATE_SYN``        ``build/syn``  Synthesis folder whose netlists are simulated
``GATE_DESIGN``     the top        Design of ``make gate-xreset``
``GATE_RTL_UNITS``  none           Units taken from the RTL in ``make gate-e2e`` and in ``make
                                   gate-xreset`` of the top
``GATE_RTL_GLUE``   0              1 takes the eye wrappers and the reset synchronizer from the
                                   RTL
``GATE_HIER``       1              One Verilator block per unit netlist, 0 with
                                   ``GATE_RTL_GLUE=1``
==================  =============  ==============================================================

Icarus does not read the RTL. In a reset check of the top, a unit of
``GATE_RTL_UNITS`` is therefore Verilog that Yosys elaborates from the
synthesis sources. Its multiplexers are written as selects and gates, so an
unknown select gives an unknown result as in a netlist, and its flops are
mapped to the library's flops, whose models are those of the netlists. Icarus
had not finished merging the events of one ``always`` block per flop after
seven minutes. The macros are instances of the same models as in the
netlists.

The runs on the netlists of this release are listed in the following table.
Each netlist is named by the commit of its RTL. A top-level run uses the glue
netlist of 77ca87c and was made from a checkout of 77ca87c, so that its RTL
parts, testbench and model are those of the netlists. The unit netlists are
those of the run of section 5.1, apart from the two later ones named in the
table.

==========================================  ================================  ==========================
Run                                         Simulated                         Result
==========================================  ================================  ==========================
``make gate-xreset GATE_DESIGN=<unit>``     Each of the 11 units alone,       9 pass, 2 fail (below)
                                            77ca87c
``make gate-xreset GATE_DESIGN=<unit>``     ``vgm_packer`` of 5ba4987 (8,552  Both pass
                                            cells), ``vgm_mesh_fetch`` of
                                            cc479b4 (5,200 cells)
``make gate-xreset-selftest``               ``vgm_axi_rd``, ``vgm_packer``,   All fail without reset,
                                            ``vgm_mesh_fetch`` of cc479b4     so all pass
``make gate-axi-rd``                        ``vgm_axi_rd``                    Pass, 140,000 cycles,
                                                                              figures equal to the RTL's
``make gate-xreset GATE_RTL_UNITS=``        Top, 77ca87c: nine unit           Fail, 4 of 15 outputs
``"vgm_coord_gen vgm_texel_cache"``         netlists in both eyes and the     unknown (below)
                                            glue netlist (465,511 cells),
                                            coordinate generator and texel
                                            cache elaborated from the RTL
The same with ``GATE_SYN`` set to a         As above, with ``vgm_packer`` of  Pass, 15 outputs known,
folder of mixed netlists                    5ba4987 and ``vgm_mesh_fetch``    12 at their reset levels
                                            of cc479b4
``make gate-e2e GATE_RTL_GLUE=1``           Nine unit netlists (318,596       Pass, 363,030 cycles in
``GATE_RTL_UNITS="vgm_coord_gen``           cells), RTL glue, coordinate      19 minutes, every chunk
``vgm_texel_cache"``                        generator and texel cache         as the model
``gate-run-reset_first``, same variables    The same                          Pass, 172,251 cycles
``gate-run-reset_fills``, same variables    The same                          Pass, 90,355 cycles
``make gate-e2e GATE_RTL_GLUE=1``           As above with the texel cache     Build stopped at 9.3 GB
``GATE_RTL_UNITS=vgm_coord_gen``            netlist (343,663 cells)           (below)
``make gate-xreset``, ``make gate-e2e``     Whole top (1,956,387 cells)       Not run (below)
==========================================  ================================  ==========================

The mixed ``e2e`` run compared all 3,072 chunks of each eye with the model.
The logs of the three mixed runs, apart from their run times, are those of
``make top-run-<test>`` on the same RTL line for line, frame CRCs and cycle
counts included.

Two unit runs of 77ca87c fail. In ``vgm_packer`` the stream's
``m_axis_tlast`` is unknown from reset until the first beat is loaded,
because ``tlast_q`` and ``tuser_q`` are payload flops without reset. In
``vgm_mesh_fetch`` the 1-bit ``mesh_coord_rd_error`` is unknown, because the
flop behind it was loaded only on a vertex read and had no reset, and with
idle inputs no vertex is read. It is a field of the vertex read and stays
inside the eye. The packer's sideband flops are reset on 5ba4987 and the mesh
fetcher's read flops on cc479b4, and both later netlists pass.

The reset check of the top on 77ca87c fails on ``m_axis_eye0_tlast``,
``m_axis_eye0_tuser``, ``m_axis_eye1_tlast`` and ``m_axis_eye1_tuser``, which
are unknown in each of the 212 samples. These are the packer outputs of the
unit run above. The other 11 outputs of the table above are known in every
sample and at their levels, ``irq``, every valid and ready output of both AXI
interfaces, ``pose_ready`` and both ``tvalid`` included. At the end of the run
``m_axi_arid``, ``m_axi_araddr`` and 4 bits of ``m_axi_arlen`` are unknown
while ``m_axi_arvalid`` is low, as are both streams' ``tdata`` and ``tkeep``.
The compile took 327 s and 7.6 GB, the run 239 s and 3.0 GB. With the
packer of 5ba4987 and the mesh fetcher of cc479b4 in place of their 77ca87c
netlists, whose ports and the glue's they match, every one of the 15 outputs
is known from cycle -12 to 199 and the 12 with a reset level are at it.
``tkeep`` is not among the outputs the check requires.

The whole top was not simulated. In their unit runs the netlists of the
coordinate generator and the texel cache took 4.3 GB and 3.6 GB to compile in
Icarus, so their four instances alone need about 15.8 GB, and the whole top
more than 20 GB. In Verilator the mixed build with the texel cache netlist
was stopped when it reached 9.3 GB, 317 s after Verilator started and still
in its front end. The build was limited to 8 GB on this machine, so the
coordinate generator, at 401,775 cells flat, was not tried. The glue netlist has run in the reset check only. A Verilator lint (``-Wall``) of
the glue with port-only copies of the eleven unit netlists found no missing
pin and no width mismatch.

6. Not Run
==========

The following were not run or did not complete:

- ``make syn-vgm_lsr_top`` over the netlists of the texel cache on ae0d849
  and the packer on 5ba4987 (section 5.1).
- Layout of ``vgm_pose`` and ``vgm_filter``, of the whole coordinate
  generator and of its prefetch trace and cell stage, routing of the texel
  cache at 64 sets, and the designs that section 5.4 lists as stopped.
- Hold timing after synthesis. Hold is checked in the layout runs only, at
  both corners.
- ``make gate-xreset`` with every unit a netlist, which needs more than 20 GB
  in Icarus (section 5.6).
- ``make gate-e2e`` with the netlist of the coordinate generator, the texel
  cache or the glue. The build with the texel cache was stopped at 9.3 GB,
  and the other two were not tried.
- The reset check of the top with the packer of 5ba4987 and the mesh fetcher
  of cc479b4.
- Any simulation of the texel cache netlist of ae0d849.

The flow's own Verilog views of the macros do not match their Liberty and LEF
pins for the register files, and write the OR of old and new data, so the
netlist simulations use the models of ``make syn-ramcheck`` instead.
