# Vignemale-LSR

Vignemale-LSR is a dual-eye late-stage reprojection and display compression
engine for a VR headset SoC, written in SystemVerilog. For each eye it reads a
tiled RGB10A2 eye buffer over a shared AXI4 read master, maps every output pixel
through a lens-distortion mesh and a per-band homography, filters the source
bilinearly, cuts each line into four slices and codes every slice line into one
fixed-size chunk on a 64-bit AXI4-Stream. The block runs on one clock, 333 MHz
in the ASAP7 reference flow.

## Block diagram

```
                AXI4-Lite          pose port
                    |                  |
               +----------+       +----------+
               | vgm_regs |       | vgm_pose |----------------------------+
               +----------+       +----------+                            |
                    | configuration     ^ band jobs                        | H per line
   per eye x2       v                   |                                  v
  +------------+   jobs   +----------------+  rows  +---------------+  pairs  +-----------------+
  | vgm_timing |--------->| vgm_mesh_fetch |------->| vgm_coord_gen |-------->| vgm_texel_cache |
  +------------+          +----------------+        +---------------+         +-----------------+
     | slots                      |                                              |        | windows
     |                            | mesh bursts          fills                   |        v
     |                            +----------> +------------+ <------------------+   +------------+
     |                                         | vgm_axi_rd | <== AXI4 256-bit ==>    | vgm_filter |
     |                                         +------------+      (shared)           +------------+
     v                                                                                      | pixel pairs
  +-----------------+  4 slice streams  +-------------------+  chunks  +------------+       |
  | vgm_line_buffer |------------------>| 4 x vgm_slice_enc |--------->| vgm_packer |--> AXI4-Stream 64-bit
  +-----------------+                   +-------------------+          +------------+
           ^----------------------------------------------------------------------------------+
```

## Features

The table below lists what this release holds. Every item is built; the
known-issues list says where a target is missed or a run was not made.

| Feature | State |
|---|---|
| Two eye pipelines, shared registers, pose unit and AXI4 read master | built |
| Raster timing, encode slots, band job issue ahead of scanout, frame rollover, 2-bit frame tags | built |
| Pose intake with sequence and stale checks, table replacement, disabled-eye drop, first pose after reset or enable | built |
| Per-line homography interpolation, restarting at band 0 and at the flip band | built |
| Mesh rows fetched ahead into a four-row buffer, shared by the pixel path and the prefetch trace | built |
| Exact coordinates, correctly rounded 16.8, two pixels per clock | built |
| Prefetch trace of 16-pixel segments per channel, lookahead lines ahead and the first line of an armed flip band, the two lines in turn, the next frame's first lines with that frame's source size | built |
| Texel cache, 8,192 lines in 8 ways with all line state in the tag rows, three channel arrays (480 KiB), three channel windows per pair, data written in request order, a pair lookup port and a probe lookup port with four tag-RAM copies per bank, a set index that folds bit 9 of each tile coordinate | built |
| 128 read IDs and 320 fill slots per eye, flip probes held to 32 read IDs and 64 fill slots, flip fills issued only when no other read of either eye waits, probe write queue of 128 lines, up to 64 due probe lines that hold only the entries naming them, write queues with forwarding | built |
| Lookahead and flip prefetch with probes of one window of up to four tiles, lookahead and flip probes in turn, probes that wait for resources and drop nothing, pins as lines of the armed buffer (four per set), scrub of recycled buffer numbers, tile poisoning | built |
| Warm-up of band 0 at a raster start: the cache takes the first band's buffer, the trace runs lines 0 to the lookahead in the blanking | built |
| Bilinear filter per channel window with clamp and border modes | built |
| Line buffer with deadline check, copy-above on a miss, stale-pair discard, poisoned pixels counted per line half and added at the deadline only for a sent line | built |
| Slice encoder: YCoCg-R, MED, adaptive quantizer, predicted, midpoint and flat modes, VLC, rate control | built |
| Chunk packer with TUSER markers, copy-above chunks, runs of missed lines, whole-frame drop past its bound | built |
| Frame CRC-32 per eye in FRAME_CRC | built |
| Shadow, pending and active register banks, commit and epoch sequencer, held 40-bit addresses, counters | built |

## Build and test

The tools are Verilator 5.052, slang, Yosys with the slang frontend, g++ and
ffmpeg, and SymbiYosys for the proofs. `.ci/run` installs the Debian packages
it needs and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make formal`, `make formal-broken`, `make formal-twins` and `make mutants`, and prints the wall and
CPU time of each. The test command is `make test`. It builds every test with
coverage, so that `make coverage` reports on the data of the same run.
Verilator builds compile through ccache when it is installed (`OBJECT_CACHE=`
turns it off). The cache is kept in the build folder, so within one run an
identical model, the Verilator runtime and the unchanged models of the mutant
copies are compiled once. `.ci/run` installs ccache and empties the cache
first. The longest test targets and top-level runs start first.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/vgm_lint.vlt` |
| `make test` | Every unit and top-level test, self-checking, assertions on, random initial state, on coverage builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven output or multiply driven net |
| `make mutants` | Deliberate one-line RTL faults, each applied to a copy and run against its unit test |
| `make coverage` | Line and branch coverage of the data of `make test`, with exclusions and cover points; fails below 90% |
| `make formal` | SymbiYosys proofs at small sizes (`make formal-broken` runs each on broken copies, `make formal-twins` runs their SVA twins on broken copies in Verilator) |
| `make test-model-warp` | Fixed-point warp against the double-precision warp at full size, figures per content item; fails while the accuracy target is missed (not in CI) |
| `make psnr` | RTL slice encoder on the codec test set, decoded by the model decoder |
| `make top-run-reconfig RECONFIGS=500` | The full 500 random reconfigurations (CI runs 100) |
| `make model` | Murphi models of the texel cache (not in CI) |
| `make perf` | Full-size run (not in CI) |
| `make perf-model` | Fill model of the texel cache on both full-size scenarios, with figures per band (`perf-model-flip` for a warm flip with pinned lines, `perf-model-organizations` and `perf-model-sizes` for other organizations; not in CI) |
| `make perf-model-replacement` | Fill model: round-robin against pseudo-LRU on both workloads (not in CI) |
| `make test-cache-open` | Cache cases that fail on this release, outside `make test` (known issues) |
| `make test-top-open`, `make test-top-stats` | Top-level tests that fail on this release (`misses_last_line`, `restart_mesh_slow_long`, known issues), and the tests that read the statistics port, on the performance build (not in CI) |
| `make perf-model-folds`, `make perf-model-pins` | Fill model: set index folds, two groups of ways and 16,384 lines against a fully associative cache, and the flip pin limit (not in CI) |
| `make mutants-check` | Finds mutant rows whose line has moved or is gone, without building (`dv/mutants/draw.py --refresh` moves them or draws replacements) |
| `make synth` | ASAP7 synthesis and timing per unit and of the top (not in CI) |
| `make syn-through` | Lists every unit output that a unit input reaches without a flop (not in CI) |
| `make pnr` | Place and route of the units listed in the physical design document, with `make pnr-report` (not in CI) |
| `make gate-xreset`, `make gate-e2e` | Synthesized netlists from unknown state in Icarus, and the end-to-end test on netlists in Verilator (not in CI) |

The interface is specified in `doc/interface.rst`, the review findings and
their coverage are in `doc/design_review.rst`, the texel cache's protocol and
its Murphi models in `doc/cache_protocol.rst`, coverage in `doc/coverage.rst`,
the proofs in `doc/formal.rst`, synthesis in `doc/physical.rst`, and the
register header for software is `sw/include/vgm_regs.h`.

The codec test set (`dv/tests/cases/codec_set.txt`) was fixed before the codec
was tuned: 17 lavfi images of gradients, dither and grain, text, zone plates
and scenes. The rate-control tables were searched on the whole set. One
structural rule (the midpoint qp the budget guard takes) was changed after a
first look at the set's results, before that search.

## Measured results

Every figure below was measured by the make target named beside it, at the
programmed 256x256 CI timing unless the row says otherwise. Targets are those of
the requirements.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Both panel streams against the model, 58 top-level tests, 1 to 14 frames per eye | bit for bit | 0 differing chunks | `make test-top` |
| Model decoder on the design's streams, every top-level test | encoder reconstruction | 0 decoder desyncs | `make test-top` |
| Random reconfigurations in operation, commits, flips, mesh swaps, rate, border and refresh changes | 0 torn frames, 0 desyncs | 100 changes: 0 and 0; 500 changes on commit 741d80a, whose RTL and testbench are the release's: 0 and 0 (6,314,090 cycles, 64 minutes beside other runs) | `make top-run-reconfig`, `RECONFIGS=500` |
| Reset in traffic, then an AXI4-Lite write and read and a pose transfer offered from the cycle in which the logic leaves reset | every ready low in that cycle, each transfer taken in the next, the first after the reset ends (interface specification, section 2.3) | all five readies low in that cycle, write, read and pose taken in the next, reset values, 2 frames bit for bit | `make test-top` (`reset_first`, `reset`), `make test-regs`, `make test-pose`, `make test-axi-rd` |
| A read accepted behind a waiting R beat in the cycle in which a write to the same register takes effect | the value before the write (section 3.1) | 0x000002A3 before a write of 0x4000, at the top and in the register block | `make test-top` (`axil_read_order`), `make test-regs` (`read_behind`) |
| A frame whose last band issues in the blanking before its first line (64x16 with JOB_LEAD 168, 64x32 with JOB_LEAD of 16 lines plus 40 cycles), a new epoch, bit rate and W_MIN committed before that issue | the frame's own epoch and bit rate (sections 8.5 and 8.6) | frame 0 with epoch 1 and 16-byte chunks, frame 1 with epoch 2 and 20-byte chunks, every line coded | `make test-top` (`rollover_epoch`), `make test-timing` (`lastband1`, `lastband2`, `lastbandmix1`, `lastbandmix2`) |
| A pose for a frame's last band after a COMMIT that clears ENABLE, taken by the eye at that band's issue | stored and used by the band (section 9.2) | taken with no reject, band 1 bit for bit with that pose | `make test-top` (`disable_pose`), `make test-regs-commit` (`pose_enable`), `make test-ctrl` |
| A pose for band 0 sent in the cycle after a COMMIT that enables a stopping eye again, before its stop, and a transfer with a band out of range in the COMMIT's cycle | dropped in the COMMIT's cycle, then stored with its number taken as in sequence and used by band 0 of the restarted frame (interface specification, section 9.2) | the first dropped, the pose taken with no reject 0x4000 behind the last number; 64 of 64 band-0 chunks as the model | `make test-top` (`restart_window_pose`) |
| An eye stopped by a COMMIT clearing ENABLE and started again with three to nine mesh rows: the reported sequence at exact cycles (64x64, H_TOTAL 112, JOB_LEAD 168, latency 64, one start after the stop and one in the cycle after it), random stops and restarts of either eye or both from 64x64 to 256x80 and 80x256 with the enabling COMMIT right after the disabling rollover, before the stop, within two cycles of it and after it, and bursts of 4,500 to 5,000 cycles of latency around stops | rows 0 and 1 of each started frame read before the slot of its line 0, no missed line outside a burst and its settling time, every chunk as the model (sections 8.1 and 8.3) | every cycle of the reported sequence as listed, 15 random stops and restarts in three cases, mesh rows read before line 0 at every start, 0 missed lines, 0 differing chunks; all five tests fail on the previous mesh fetcher at the first restart | `make test-top` (`restart_mesh_rows`, `restart_mesh_random`, `restart_mesh_random_tall`, `restart_mesh_random_wide`, `restart_mesh_slow`, `restart_lone_eye_four_bands`), `make test-mesh-fetch` |
| An eye buffer withdrawn by a flip, rewritten and armed again, with and without SLVERR fills, and a buffer rewritten before a raster start or rollover | a new buffer number, new fills and the new image (section 6.5) | every tile fetched again, 0 differing chunks, POISONED_PIXELS of the old image's band only; at the cache, 128 of 128 tiles fetched again in each of five re-arm rounds | `make test-top` (`flip_rearm`, `rollover_epoch`), `make test-cache` (`cache_flip_rearm`, `cache_rollover_first_pair`) |
| An eye buffer withdrawn by a flip band, rewritten and armed again 2, 10, 30 and 60 cycles after that band's job issue, before its first pixel pair reaches the cache (64x32, H_TOTAL 112, JOB_LEAD 168, FLIP_LEAD 0), with and without SLVERR fills | a new buffer number, new fills and the new image (section 6.5) | 4 of 4 rounds with 0 differing chunks in the re-armed band and 255 to 262 fills of the buffer after the arming, POISONED_PIXELS as the predictor; on the statistics build every arming lies before the band's first pair, which reaches the cache 61 cycles after the issue | `make test-top` (`flip_rearm_window`, `flip_rearm_window_error`), `make test-top-stats` |
| Three eye buffers per eye, rewritten and armed again at random times aimed before and just after the withdrawing band's first pair, after a replaced flip and at restarts, both eyes, one eye alone, and JOB_LEAD above a band time | every chunk as the model | 0 differing chunks in 69 arms (14 before the first pair, 12 just after it, 19 after a replaced flip, 17 later, 7 at restarts with both eyes enabled) | `make test-top` (`flip_rearm_random`, `flip_rearm_random_single`, `flip_rearm_random_long`) |
| At the cache, a withdrawn buffer armed again while its pairs or fills are still in the cache, with a long lead while its older pairs still arrive, in the flip band's issue cycle, after a flip band that sends no pair, after a replaced flip with fills outstanding, and at a raster start behind held pairs | a new number for the new arming, the old image for older pairs | 32 of 32 rewritten tiles fetched again and 0 wrong texels in every round of six cases; the replaced flip with no fill outstanding also passes | `make test-cache` (`cache_withdraw_*`) |
| A replaced flip's buffer rewritten and armed again 1 to 300 cycles after the replacement (A and B share BUF_BASE_LO, so one BUF_BASE_HI write arms each, 1 cycle apart at the fastest), replaced by another buffer or by the current one, both eyes, directed and 20 random rounds | A's new image in its flip band and later bands, new fills of A (interface specification, section 6.5) | 0 differing chunks in every round, fills of A after every second arming; both tests fail on the earlier window stage in every round armed again 1 cycle after the replacement | `make test-top` (`flip_replace_rearm`, `flip_replace_rearm_random`) |
| At the cache, a replaced flip's buffer rewritten and armed again 1, 2, 3, 4 and 8 cycles after the replacement, pairs of a buffer's last band taken in and after a raster start's cycle before the buffer is armed again, and a rollover whose take waits behind pairs while a flip band withdraws its buffer, fill data taken at the request | every tile of the newly armed buffer's band fetched after the arming, the new image | 64 of 64 tiles fetched again and 0 wrong texels in every round of the three cases; on the earlier window stage the 1-cycle round, every raster-start round and every rollover round fail | `make test-cache` (`cache_rearm_*`) |
| At the cache, three or four buffers (two sharing a base) with random arms, replacements, flip bands, rollovers, stops and raster starts with late pairs, a renderer that rewrites a buffer only when section 6.5 lets it, four seeds | every texel as the image of its band's buffer at the band's issue | 0 wrong pairs in 8,640 to 11,660 pairs per case, each re-arm kind (after a flip band, a replacement, a raster start) 12 to 128 times after a write; the earlier window stage fails three of the four cases | `make test-cache` (`cache_rearm_random_*`) |
| A BUF_BASE_HI write, arming or replacing, taken one or two cycles before a band's job issue, or at the lead before it | the flip band of section 8.4 | 8 of 8 armings at FLIP_LEAD 0 and 300: flip band, FLIP_STATUS and FLIP_REPLACED as predicted | `make test-top` (`flip_arm_edge`) |
| Reset with 30 and 39 fills outstanding, the interconnect's read path reset with the block (DR-22) | no stale beat, new texels after the reset | 1 frame bit for bit, discarded read IDs reused | `make test-top` (`reset_fills`) |
| Eight flips per eye over three buffers with FLIP_LEAD 0, a buffer number recycled during its scrub (DR-21) | every frame as the model | 2 frames bit for bit | `make test-top` (`flip_recycle`) |
| Missed lines forced by a latency burst at full-size clocks per pair, 512 pixels | every line after the burst met | 12 and 11 lines missed in the burst, none after | `make test-top` (`miss_recovery`) |
| A commit changing SRC_PITCH from 80 to 320 at a rollover, the next frame's first lines warmed in the blanking | every tile of lines 0 to 2 fetched at the new pitch, both frames bit for bit | 97 of 97 tiles, 2,048 of 2,048 chunks | `make test-top` (`pitch_rollover`) |
| Warm flip at full-size clocks per pair, the flip band's pose taken 5 and 6 cycles after arming and the band issued 17.2 full-size line times after it, commit 74236c6 | the flip band's first line makes no demand fill of the new buffer, every line of the band in time | 271 of 271 and 251 of 251 first-line tiles fetched before the band issues, 0 fetched during its pairs, 0 lines missed | `make test-top-stats` (`flip_warm`) |
| A commit changing SRC_SIZE from 320x320 to 480x480 at a rollover, the next frame's first lines warmed in the blanking | every tile of lines 0 to 2 outside the old size fetched between the rollover and band 0, both frames bit for bit | 40 of 40 tiles, 2,048 of 2,048 chunks | `make test-top` (`size_rollover`) |
| Poisoned tiles read by lines that then miss their deadline, and by lines that are sent (DR-35) | POISONED counts the pixels of sent lines only, at their deadlines | as the predictor, at every read of the counter | `make test-top` (`poison_missed`) |
| Flip band with FLIP_LEAD + JOB_LEAD above and below the blanking, armed across the window after a rollover | interface specification, section 8.4 | every FLIP_STATUS and flip band as predicted | `make test-top` (`flip_window`), `make test-timing` |
| Raster start after the enabling COMMIT | the next cycle (section 8.1) | exact, band 0 at +0 cycles from the predicted raster | `make test-top`, `make test-ctrl` |
| Fixed-point warp against a double-precision warp (unrounded coordinates, filter in double, one rounding), 2160x2160 from 2700x2700, chromatic barrel mesh, rotation sweeps from -20 to 20 degrees in clamp mode and back with perspective in border mode, 13 lavfi items of 8.2 M pixels sampled inside the source, each pixel judged by its worst channel | 99.9% of pixels within 1 LSB, never over 2 | missed: gradients, dither, grain and the low zone plate 100% (worst 1); full-scale noise 94.48% (4,296 pixels over 2, worst 4); text 99.75%, 99.88% and 99.995% (57, 41 and 0 over 2, worst 3); zone plates 99.46% and 86.62% (36 and 31,927 over 2, worst 4); all content 98.48%, 36,357 of 106.6 M pixels over 2 | `make test-model-warp` |
| Coordinate generator against exact rational arithmetic, 883,548 coordinates, interpolated homographies, every field at the end of its format, midpoint ties at the widest W, tiny W | correctly rounded | all exact, unchanged by the shared carry-save module | `make test-coord` |
| Coordinate generator started with the cell build's valid flop set, its entry number at 9 and its step at all ones before the first clock edge, then a band in border mode with border colour 0 | the programmed border colour in every cell (interface specification, section 5.4) | 512 of 512 pairs carry border colour 0 | `make test-coord` (`test-coord-power-up`) |
| Coordinate generator throughput without backpressure, up to 2160 wide | 1 pair per clock | 1.0000 pairs per clock | `make test-coord` |
| Prefetch trace, 16-pixel segments | every footprint inside its range | all inside | `make test-coord` |
| Prefetch trace cover of a whole line at full width, tiles named over tiles touched, 0 and 20 degrees | 1.2 to 1.7 (architecture, section 13) | 16 pixels: 1.310 and 1.889 (missed at 20 degrees); 8 pixels: 1.152 and 1.465 | `make test-coord`, `make coord-trace-seg8` |
| Texel cache hits at every request-queue occupancy (DR-9) | 1 pair per clock | 1.000 clocks per pair | `make test-cache` (`cache_dr9`) |
| Texel cache hits, red-to-blue separation 0, 4, 16 and 32 texels, 0 and 20 degrees | 1 request per pair | 1.000 clocks per pair each | `make test-cache` |
| Texel cache hit streams with a probe offered in every cycle, hitting and cold probes, 0 and 20 degrees | 1.000 clocks per pair (architecture, section 6) | 1.000 in each of the four streams | `make test-cache` (`cache_dual_probe_rate_*`) |
| Texel cache, a raster start: lines 0 to 3 probed in the blanking, 0 and 20 degrees | at most 1.15 clocks per pair from line 0 | 1.000 and 1.000 | `make test-cache` (`cache_pf_raster_start_*`) |
| Texel cache, a frame start: lines 0 to 3 probed in a 62-line blanking, then 32 lines paced at 1,665 cycles, 0 and 20 degrees | at most 1.15 clocks per pair from line 0 | 1.000 and 1.000 | `make test-cache` (`cache_pf_frame_start_*`) |
| Texel cache, the line buffer holding the output for the rest of every line while lookahead probes (DR-19), 0 and 20 degrees | at most 1.15, no missed line | 1.001 and 0.985, none missed | `make test-cache` (`cache_pf_lb_hold_*`) |
| Texel cache, 32 lines paced at 1,665 cycles from an empty cache, measured from line 12, 0 and 20 degrees | at most 1.15 clocks per pair | 1.084 and 1.077 | `make test-cache` (`cache_pf_perf_steady_*`) |
| Texel cache, 2160-wide lines from an empty cache, latency 100 to 600, 0 and 20 degrees, with prefetch | at most 1.15 clocks per pair | 1.209 and 1.183 (missed) | `make test-cache` (`cache_pf_perf_rot*`) |
| Texel cache, DR-19 to DR-23, DR-29, DR-31, DR-34, the two lookup ports, due lines and the protocol counterexamples CE-1 to CE-14, texel by texel | every texel from the memory model | all pass but `cache_ce6_waiting_pair` and `cache_ce12_push_cycle` (known issues) | `make test-cache`, `make test-cache-open` |
| Texel cache, 250, 300 and 420 misses behind a held filter (DR-34) | up to 320 fill slots, no slot wait while read IDs last | 247, 297 and 320 slots, slot waits only in the 420-miss round | `make test-cache` (`cache_dr34_slot_hold`) |
| A line missed with the request queue full, cycles taken from the next line (DR-29) | at most the bound of the interface specification, section 9.1 | 520 cycles behind 519 entries (bound 532) | `make test-cache` (`cache_dr29_recovery`) |
| Top level at full-size clocks per pair (1,665 cycles per 1,080 pairs, scaled), JOB_LEAD 2,500 cycles (the full-size value, kept because the latency is not scaled), LOOKAHEAD 6 at 512 pixels and 5 at 768, latency 100 to 600, 10% backpressure, 15 to 20 degrees: cold raster start at 768 pixels, rollover and flips at 512 and 768 pixels with FLIP_LEAD 22,120 and 28,416 cycles | no missed line | 0 missed lines in each (`deadline_start`, `deadline_flip`, `deadline_flip_wide`) | `make test-top` |
| Missed lines forced at 256x256: MISSED_LINES, status bits and interrupt timing, prompt copy-above chunks | interface specification, sections 3.4, 3.5, 7.2 and 9.1 | all as specified | `make test-top` (`miss_irq`) |
| Prefetch engine against a reference from the specification, one-window probes, turns between lookahead and flip, 10 cases | every probe and unpin as specified, in time | 10 of 10 pass, 0 late segments beyond what the port rate explains | `make test-prefetch-ref` |
| AXI read master, flip-prefetch fills behind waiting demand and mesh reads of both eyes (DR-32) | a flip read only when no other read waits | 8 phases, 25,510 checks, 0 mismatches | `make test-frontctl` (`test-axi-rd`) |
| Lookahead probes per 2160-wide line (one window of up to four tiles each), unrotated, 20 degrees with 16 texels of chromatic offset | a few hundred (architecture budget) | 124.6 probes for 207.7 tiles (405 for 675 on a new tile row), 264.5 for 390.0 | `make test-prefetch` |
| A flip's first line traced in full, 0 and 20 degrees | about 3,000 probe-port lookups (architecture, section 13) | 1,525 probes for 2,646 tiles, 2,127 for 4,698 | `make test-prefetch` |
| Probe turns with lookahead and flip probes both waiting (`prefetch_turns`) | no source twice in a row (asserted) | 31,247 probes, longest run of one source 4 | `make test-prefetch` |
| Fill model, 8,192 lines in 8 ways with the first set index, full-size scenario, fills per line with lookahead, 0 degrees and head path, round-robin against pseudo-LRU | architecture budget 211 to 254, round-robin within 5% of pseudo-LRU | round-robin 233.2 and 195.2 to 204.2, pseudo-LRU 254.3 and 210.8 to 219.7; round-robin kept | `make perf-model-replacement` |
| Fill model, round-robin against pseudo-LRU on the package's fold (top), both workloads, frame means | round-robin within 5% of pseudo-LRU | round-robin fetches 0.6 to 2.4% fewer without lookahead and 6.9 to 7.7% fewer with it; round-robin kept | `make perf-model-replacement` |
| Fill model of both full-size scenarios as the full-size run plays them, fills per line with lookahead, per band, first set index | fill capacity of 305 per line time (architecture, section 13) | unrotated: 372.6 to 373.2 in bands 7 to 14 and 360.3 to 364.4 in bands 121 to 127, of which 277.6 to 278.1 are first fetches, and 215.7 to 216.7 in the other bands; 20 degrees: 186.5 to 219.3 in every band | `make perf-model` |
| The same bands unrotated under other organizations (one eye and frame, run by hand with the model's options) | | 8,192 lines skewed 512 by 4 with exact last use: 278.9 and 275.8; 16,384 lines folded 8-way: 279.0 and 275.9; the 8,192-line folded 8-way organization with pseudo-LRU: 410.3 and 402.5 | `make perf-model` options |
| Fill model, warm flip at band 64 with a lead of 47 lines at 20 degrees, flip lines pinned at four per set (DR-26) | no tile of the flip band's first line dropped | architecture's rule (first four lines traced): 299 to 388 flip tiles dropped, 47 to 61 of them read by the first line, old buffer's fills up 8.9 to 13.8%; first line only: 0 to 7 dropped, 0 to 6 read, up 1.5 to 2.8%; flip at band 8: both rules drop tiles the first line reads (25 to 124 and 26 to 68) | `make perf-model-flip` |
| Set index folds on the present tag rows, two groups of four ways and 16,384 lines, worst band against a fully associative cache of 8,192 lines with lookahead, both scenarios | within 5% (architecture, section 6) | first fold 58.4%, top (the package's fold) 33.3% at 0 degrees and 27.1% on the head path, two groups 7.3% and 8.7%, 16,384 lines round-robin 7.4%, 16,384 lines pseudo-LRU 4.9% (the only one within 5%) | `make perf-model-folds` |
| Flip pin limit with the flip band's first line traced alone, the package's fold | no tile of the first line dropped and the old buffer's fills up by at most 5% | no limit meets both: 238 dropped and 13.8% at four, 5 and 25.2% at six, 0 and 25.6% at eight; on 16,384 lines with pseudo-LRU six meets both (0 and 4.9%) | `make perf-model-pins` |
| Murphi models of the cache with two lookup ports and due lines, messages and pipeline (two pipeline sizes) | no violation, drains, every cover reached | 3,323,917 states; 519,386 and 300,106 states, two covers skipped by size in each pipeline run; pass; 15 of 15 relaxed rules give their counterexample | `make model`, `make model-cex` |
| Slice encoder against the model encoder, every mode and coded qp, W 64 and 540, both rates | bit for bit | 0 differences in 39,996 groups | `make test-enc` |
| Slice encoder loop and chunk completion | 1 pixel per 2 cycles per slice | held, chunk complete at most 22 cycles after the last pixel | `make test-enc` |
| Chunk size on adversarial content (noise, extremes, noise beside flat) | never over bpp x W | never over | `make test-enc`, `make test-model` |
| Codec PSNR, mean over the 17-image set, design's streams through the model decoder, W 64 | 40 dB at 8 bpp, 46 dB at 10 bpp | 43.57 dB and 49.11 dB (commit 047b1b2; the encoder is unchanged since) | `make psnr` |
| Codec PSNR, the same set at full slice width (W 540) | 40 dB at 8 bpp, 46 dB at 10 bpp | 54.44 dB and 58.28 dB (commit 047b1b2) | `make psnr` |
| Encode slot to the last chunk of a line | none at 256x256 | 205 cycles (eye 0) and 206 (eye 1), commit 047b1b2, the same after the RAM wrapper change | `make test-top` (`e2e`) |
| Packer stall with no dropped chunk | at least two frames | 3.0 frames held, 8 and 10 frames drop whole frames | `make test-packer` |
| Full size, two frames, both eyes, head path 16.0 to 17.3 degrees, chromatic barrel mesh, latency 100 to 600, 10% backpressure, two flips per eye with FLIP_LEAD of three band times and the flip band's pose 1,600 cycles after the FLIP_STATUS read, commit 3343edb, run again on commit 0c8f845 with the same figures on this and the next three rows, and on 6cfba1c (this release's RTL) with the same missed lines, clocks per pair, torn frames and desyncs | no missed line | 0 and 0 of 4,320 lines missed, none in the 4 flip bands; 0 torn frames, 0 decoder desyncs (7,400,277 cycles, 2,601 s; 1,335 s on 0c8f845; 1,782 s on 6cfba1c beside other runs) | `make perf PERF_STATS=1` |
| The same run, clocks per pair in the cache | at most 1.15 | 0.996 and 0.998 | `make perf PERF_STATS=1` |
| The same run, per eye: fills and prefetch probes per line, peak read IDs and fill slots, slot waits with read IDs free, refetches, data-stage cycles per line (mean, peak in a line time) | reported | 205.7 and 206.7 fills, 239.5 and 239.1 probes, 128 of 128 read IDs, 279 and 320 of 320 slots, 0 and 84 slot waits, 0 refetches counted by the memory model, 1,080.2 and 1,080.7 cycles (peak 1,420 and 1,399); the run's read-channel refetch monitor still indexed 64 read IDs at this commit and its figure is void | `make perf PERF_STATS=1` |
| The same run, flips: fills of the new buffer before the flip's pose, flip warm-up, flip tiles dropped at the pin limit, missed lines of the flip bands | the flip band's lines in time | 0 fills before each pose; 2,780 to 3,413 new-buffer fills from the first pose, the last 23.3 to 29.1 lines after it, with 49 to 64 lines from the pose to the band; 274 to 659 tiles dropped per flip; 0 lines missed | `make perf PERF_STATS=1` |
| The same run cut to 96 lines, each eye's first flip armed at line 8 (flip band 4), commit 3343edb | the flip band's lines in time, at most 1.15 | 0 and 0 lines missed, none in the flip band; 1.068 and 1.072 clocks per pair; 22.3 and 22.5 lines of warm-up; the run fails its commit-to-last-chunk figure as not measured within 96 lines | `make perf PERF_STATS=1 PERF_LINES=96` |
| The same run, pose taken at the last cycle its band allows, to the last chunk of the band's first line | at most 5,000 cycles | 3,923 and 3,993 cycles worst, over 32 late-pose lines per eye | `make perf PERF_STATS=1` |
| The same scenario unrotated, commit 3343edb, run again on commit 0c8f845 with the same figures on this and the next row, and on 6cfba1c (this release's RTL) with the same figures on this row | no missed line, at most 1.15 clocks per pair | 8 and 1 lines missed (missed), every one in the lines before a flip band or its first line, none in the barrel bands; 1.010 and 1.009 clocks per pair; 3,919 and 3,991 cycles commit to last chunk | `make perf PERF_STATS=1 PERF_CASE=perf_rot0` |
| The unrotated run, per eye | reported | 222.7 and 223.8 fills and 247.4 and 247.2 probes per line, 128 of 128 read IDs, 299 and 320 of 320 slots, 0 and 332 slot waits, 0 refetches counted by the memory model, 1,081.1 and 1,081.5 data-stage cycles per line; flip warm-up 15.7 to 22.9 lines, 84 to 434 flip tiles dropped per flip | `make perf PERF_STATS=1 PERF_CASE=perf_rot0` |
| The same unrotated case cut to 256 lines, flip at band 4, commit 3343edb | no missed line | lines 55, 56 and 58 to 65 (eye 0) and 55 and 58 to 64 (eye 1) missed, before and at the flip band; the barrel bands 7 to 14 miss none; 1.083 clocks per pair | `make perf PERF_STATS=1 PERF_CASE=perf_rot0 PERF_LINES=256` |
| `.ci/run` on a clean clone with an empty HOME, 8 cores shared with two full-size runs: lint, elab, test, coverage, formal, formal-broken, formal-twins, mutants, commit f86e906 (this release's RTL and tests) | about 30 minutes on 8 cores, well inside 120 on 2 | passed in 2,009 s wall and 8,452 s of CPU (`make test` 973 s wall and 5,581 s CPU, `make mutants` 210 s and 1,122 s, `make formal` 1,595 s wall on one core beside the tests, of which the window stage's search took 1,342 s; compiler cache 433 hits, 652 misses); about 70 minutes on 2 cores by CPU time | `.ci/run` |
| `.ci/run` pinned to 2 cores (`taskset -c 0,1`) on a clean clone with an empty HOME, other jobs on the other six cores, commit 047b1b2 (the previous release) | at most 90 minutes | passed in 3,957 s wall (66 minutes) and 6,466 s of CPU; `make test` 3,440 s wall | `.ci/run` |
| Mutants, 30 deliberate one-line RTL faults | every fault caught, at most two waived | 29 killed, 1 waived as equivalent (M36) | `make mutants`, `make mutants-check` |
| RTL line and branch coverage of the data of `make test`, with exclusions, commit f86e906 | 90% | 99.5% of lines (4,825 of 4,849), 99.3% of branches (3,952 of 3,980), all 10 cover points hit | `make coverage` |
| Read-ID file: no fill lost or duplicated, flip marks, counts and order, at 4 read IDs (4 flip) and 6 slots, and at 8 read IDs (4 flip) and 5 slots | proved | proved by k-induction (depth 2 and 1) | `make formal` |
| Rate buffer bounds of the one-port writer, at 8 words and at the real 256 words | proved | proved by k-induction (depth 6) | `make formal` |
| Commit atomicity of the register banks, at 3 bits and at the real 189 bits | proved | proved by k-induction (depth 2) | `make formal` |
| EPOCH counts applied commits, one AXI burst per ARID, a flip fill only when no other read waits | proved | proved, full size with 9-bit ARID (depth 3) | `make formal` |
| Buffer numbers of the cache window stage at its ports, 3 buffers, up to 4 pairs and 4 runs of bands: a flip or pair never takes a number claimed before its buffer was armed again | no counterexample | none to depth 16 (1,015 s) and, with eight runs, to depth 14 (256 s, by hand); the unbounded proof did not finish; 12 of 12 covers reached (37 s, by hand); 4 broken copies fail | `make formal` |
| Every proof against its broken copies, 28 copies | each copy fails | all 28 fail | `make formal-broken` |
| SVA twin of every proved property on broken copies in Verilator, 47 copies, random harnesses at the proofs' small sizes, 20,000 cycles each | every named assertion fails, unchanged units pass | all 60 named failures seen, 5 unchanged units pass; `a_read_available` and `a_slot_ring_unique` were not seen to fail | `make formal-twins` |
| Texel cache per eye, speed script, slow corner before placement, commit 23da5be (this release's cache RTL; probe statistics registered) | at least 0 at 3.0 ns; architecture budget about 300,000 cells | 381,180 cells (over budget), 42,266 flops, 188 macros; 0 failing endpoints, worst 136.9 ps from the request queue's read buffer through the due-line table to `cache_stats_data_cycle`; 280.1 ps inside, from the request queue's read buffer to the data stage's poison register; 439.7 ps from `timing_flip_src` through the window stage's number claim and the probe port's ready to the tag RAM's read-set register | `make syn-vgm_texel_cache` |
| Slow-corner setup slack before placement, every other unit, commit 77ca87c (packer again on 5ba4987) | at least 0 at 3.0 ns | worst 262.6 ps (`vgm_timing`); coordinate generator 401,775 cells, 432.3 ps; packer 8,552 cells, 766.6 ps | `make synth`, `make syn-<unit>` |
| Slow-corner setup slack before placement, the nine units other than the coordinate generator and the texel cache, commit ad23348 | at least 0 at 3.0 ns | 0 failing endpoints; worst 240.7 ps (`vgm_timing`, 13,551 cells), then 580.3 ps (`vgm_pose`, 69,388 cells) and 631.2 ps (`vgm_axi_rd`); `vgm_regs` 1,242.8 ps | `make syn-<unit>` |
| Slow-corner setup slack of the whole top, paths between units included, unit netlists of commit 77ca87c (texel cache before its area change) | at least 0 at 3.0 ns | 360.3 ps, 0 failing endpoints; 1,956,387 cells, 222,624 flops, 424 macros; worst path through a unit 523.2 ps (`vgm_pose`), then 572.6 ps through `vgm_timing` to the cache's probe counter | `make syn-vgm_lsr_top` |
| Layout of `vgm_timing`, `vgm_regs`, `vgm_axi_rd`, `vgm_packer`, `vgm_mesh_fetch` and `vgm_line_buffer`, each whole, on this release's RTL (commits d5396fa, 7953eef, 7953eef, ad23348, 26c5378 and ad23348), 333 MHz, WC and BC corners, port delays of 50 to 900 ps in and -20 to 900 ps out | every net routed, no router DRC violation, no negative setup or hold slack | all six pass: 14,933, 19,406, 3,344, 9,270, 7,286 and 10,849 cells (8 macros in the mesh fetcher, 24 in the line buffer); setup slack 141.0, 751.5, 538.2, 474.8, 978.9 and 593.1 ps (WC) and 693.1, 1,379.7, 850.6, 929.9, 1,539.3 and 862.8 ps (BC); hold slack 22.5, 31.4, 25.8, 24.4, 32.7 and 47.3 ps (WC) and 16.0, 12.5, 15.0, 18.6, 5.4 and 3.0 ps (BC); 0 DRC; every net routed; 16, 26, 4, 12, 22 and 41 minutes | `make pnr-<unit>`, `make pnr-report` |
| Layout of `vgm_slice_enc` whole, commit 047b1b2 | every net routed, no router DRC violation, no negative setup or hold slack | 25,173 cells and 4 macros, 23,826 of 23,826 nets routed, 0 DRC, setup slack 508.5 ps (WC) and 1,400.4 ps (BC), hold slack 38.4 ps (WC) and -7.4 ps (BC, missed) | `make pnr-vgm_slice_enc`, `make pnr-report` |
| Layout of the texel cache at 64 sets, and the coordinate generator's divider and setup stage | as above | not run again on this release: the cache (274,405 cells at 64 sets, before this release) stopped in macro placement, the divider in detailed routing and the setup stage in global routing (see known issues) | `make pnr` |
| Synthesized netlists of `vgm_timing`, `vgm_regs`, `vgm_axi_rd`, `vgm_packer`, `vgm_mesh_fetch` and `vgm_line_buffer` from their layout runs (this release's RTL) from unknown state in Icarus, inputs idle | every valid, ready and 1-bit output known after reset | 6 of 6 pass; the netlist of `vgm_axi_rd` also passes its unit test (25,510 checks) | `make gate-xreset GATE_DESIGN=<unit> GATE_SYN=build/pnr/<unit>`, `make gate-axi-rd` |
| `e2e` and `reset_first` on the nine unit netlists of commit ad23348 (this release's RTL of those units except the mesh fetcher), with the coordinate generator, the texel cache and the glue as RTL | bit for bit | `e2e` 3,072 of 3,072 chunks per eye, `reset_first` 1,024 of 1,024 chunks per eye with the readies of the interface specification, section 2.3 | `make gate-e2e GATE_RTL_GLUE=1 GATE_RTL_UNITS="vgm_coord_gen vgm_texel_cache"`, `make gate-run-reset_first` with the same variables |
| `e2e` and `reset_first` on the mesh fetcher's netlist from its layout run on 26c5378 (this release's RTL), with every other unit and the glue as RTL | bit for bit | `e2e` 3,072 of 3,072 chunks per eye, `reset_first` 1,024 of 1,024 chunks per eye | `make gate-e2e GATE_SYN=build/pnr/vgm_mesh_fetch GATE_RTL_GLUE=1 GATE_RTL_UNITS="<every other unit>"`, `make gate-run-reset_first` with the same variables |
| Synthesized unit netlists of earlier commits from unknown state in Icarus, inputs idle | every valid, ready and 1-bit output known after reset | 11 of 11 pass on each unit's latest netlist: nine of 77ca87c, `vgm_packer` of 5ba4987, `vgm_mesh_fetch` of cc479b4 (read flops reset); on 77ca87c the packer and the mesh fetcher fail | `make gate-xreset GATE_DESIGN=<unit>` |
| Synthesized top from unknown state in Icarus, inputs idle: nine unit netlists and the glue netlist, coordinate generator and texel cache elaborated from the RTL | every valid, ready, interrupt and AXI control output known after reset, at the levels of the interface specification, section 2.3 | with the packer of 5ba4987 and the mesh fetcher of cc479b4 and the rest of 77ca87c: pass, 15 control outputs known and 12 at their reset levels from cycle -12 to 199; with every netlist of 77ca87c: fail, `tlast` and `tuser` of both streams unknown (the packer before its sideband reset) | `make gate-xreset GATE_SYN=<netlist folder> GATE_RTL_UNITS="vgm_coord_gen vgm_texel_cache"` |
| `e2e` on 9 unit netlists with the coordinate generator, the texel cache and the glue as RTL, commit 77ca87c netlists | bit for bit | 3,072 of 3,072 chunks per eye; `reset_first` and `reset_fills` also pass | `make gate-e2e GATE_RTL_GLUE=1 GATE_RTL_UNITS="vgm_coord_gen vgm_texel_cache"` |
| `e2e` build with the texel cache netlist (343,663 cells, 77ca87c), the coordinate generator and the glue as RTL | builds within 8 GB and 60 minutes | stopped at 9.3 GB, 317 s into Verilator's front end; the coordinate generator's netlist was not tried | `make gate-e2e GATE_RTL_GLUE=1 GATE_RTL_UNITS=vgm_coord_gen` |

## Known issues

- Array indices that can power up past their array are kept inside it where
  they write a packed array (the coordinate generator and the cache's
  fill-slot tables). Reads past a packed array are left in the coordinate
  generator's cell queue (slots 6 and 7 of its 1,359-bit words, where every
  bound costs logic on the read) and in the cache's flip-slot count, and
  writes past an unpacked array are left to the simulator and the hardware,
  which both drop them. Only the cell build's write has a test that starts
  from such a state (`test-coord-power-up`).
- The net from the reset synchronizer to the units is timed for recovery and
  removal by no run. The top is never laid out, and timing after synthesis
  turns recovery and removal checks off and disables the synchronizer's arcs.
  Inside each laid-out unit, its `rst_n` port is timed against the port
  budgets. The ready outputs rise a cycle after the release (interface
  specification, section 2.3), so a release that reaches some flops up to a
  cycle late cannot split a handshake. A later release, or one that reaches
  the flops of another state machine a cycle apart, is not covered.
- A flip armed in the issue cycle of the pending flip band keeps the timing
  unit's flip signals high, although the interface specification, section
  6.4, says they fall at the flip band's job issue. The cache's window stage
  takes the issue from its own input and keeps the issued flip's number, but
  the prefetch engine and its unpin watch take the case as a replacement: the
  issued band's queued flip segments are still probed under the new flip's
  number and count toward its pin limit. This costs fills, not correctness,
  and no test measures it. A flip that a raster start ends can still claim a
  number in the start cycle. The entry is withdrawn at once, but the claim may
  start a scrub.
- A raster start drops every buffer number, so a restart on the same buffer
  fetches it again. Pairs of a replaced flip's buffer whose band never issued
  would still take that buffer's old entry at the cache's port, which no
  sequence at the block's ports produces.
- Pairs of the frame before a stop count as older than every withdrawal only
  until the first rollover after the raster start, which comes at least a band
  time after it. A pair of that frame arriving later would be taken as a pair
  of the new run, and the formal search does not play it.
- The window stage is searched to a bounded depth of 16 cycles with three
  buffers, four pairs and four runs of bands (`make formal`), and to depth 14
  with eight runs by hand. Its unbounded proof (`abc pdr`) did not finish and
  is not a result.
- Two rules of the window stage are checked only by the bounded search, with
  no checker assertion and so no broken-copy row: a flip never claims the
  number that a waiting rollover hits, and a flip band that issues while a
  rollover waits redirects it to the flip's buffer. The window stage's random
  twin does not play pairs from before a raster start after its cycle,
  rollovers that name the armed flip's buffer or runs that end without a
  pair, which the proof does.
- The cache cases `cache_rearm_random_*` run without the bench's check for a
  tile fetched twice with no allocation in its set in between, because a
  buffer armed again keeps its old number for older pairs and earlier probes,
  so one tile can be fetched under two numbers. Those cases cannot catch a
  needless refetch.
- Lookahead probes of a flip band's lines before its first pair, and of band 0
  after a rollover that named the old buffer, are looked up under the old
  buffer's number and fetch its tiles. A pair that finds no other free number claims a
  withdrawn buffer's entry, and that buffer's older pairs then fetch their
  tiles again. A COMMIT that changes SRC_PITCH while a flip into the next
  frame is pending changes the armed buffer's pitch without an arm, so the
  flip claims a new number and loses its warmed lines. Pins of a flip
  withdrawn by a raster start stay on its number until a pair of the flip
  band's lines passes, and another buffer can claim that number meanwhile.
  A frame number that a rollover took for a flip that is then replaced still
  serves that frame's lookahead probes until its first pair, so they fetch
  the replaced buffer's tiles. A flip that finds no free number before its
  band issues leaves that band to start cold. These cost fills, not
  correctness.
- Two withdrawn entries of one buffer (armed again and withdrawn again before
  the older pairs of its first arming have passed) are served lowest number
  first. Both hold the same image under the renderer rule of section 6.5, and
  no test reaches the case.
- The cache cases CE-9 and CE-10 lower the flip signals without a job issue, a
  stimulus the timing unit gives only at a raster start, so that their
  old-buffer pairs after the flip band's first line keep the old number.
- The arming windows of `flip_rearm_window` and `flip_rearm_random` are aimed
  with a fixed delay from a band's job issue to its first pair at the cache
  (62 cycles, 61 to 67 measured). Only `make test-top-stats`, outside CI,
  checks the arming of `flip_rearm_window` against the first pair seen on the
  statistics port.
- A latency window that makes the line buffer miss a frame's last line leaves
  the coordinate generator's abort of that line held, because the abort
  carries a line number and no frame tag and is released only by a later line
  of the same number range. The same line of every later frame is then
  skipped and goes out copy-above (`make test-top-open`: `misses_last_line`,
  64 lines, line 63 of frames 1 to 3 of eye 1; `restart_mesh_slow_long`, line
  63 of four later frames after a burst of 7,000 cycles of latency). Frames of
  2,048 lines or more are not affected. Carrying the frame tag with the abort,
  through the line buffer and the coordinate generator, would mend it and was
  not built on this release.
- A memory stall long enough for the pixel path to leave a frame before all
  its mesh rows have been requested drops the rest of that frame's rows. The
  next frame's first rows then wait for the stalled beats, so its first lines
  can be missed. A second rollover before a waiting frame has been loaded
  replaces it, which needs a stall of about a frame time and is not tested.
- The eye glue's rule that a rollover taking ENABLE clear starts no mesh fetch
  has no assertion, because the mesh fetcher does not see ENABLE. Only the
  top-level restart tests catch its removal.
- While an eye enabled again stops, the pose unit judges a transfer's band
  against the band count of the frame that never runs (the disabling bank's
  ACTIVE), not that of the restarted frame. A COMMIT that changes ACTIVE as it
  enables the eye again therefore rejects or accepts such a transfer wrongly.
  The predictor does not model a raster change at a restart, and no test
  covers it.
- At a raster start that drops a pending flip, the prefetch engine's unpin
  watch takes the fall of the flip signals as the flip's issue and keeps the
  pins of its number until the flip band's first line would have passed. This
  costs fills. A real flip of the restarted frame whose band issues before
  that line passes has its new pins released at its issue, which the code
  allows and no test runs.
- No top-level test sends a pose in the cycle in which its eye takes a bank
  with ENABLE clear, or in the stop or start cycle of a restart. The predictor
  judges such transfers as for an enabled eye, and only the testbench
  self-test checks it there.
- The warp misses its accuracy target against a double-precision warp
  (`make test-model-warp`, outside `make test`). The target of 99.9% of
  pixels within 1 LSB and none over 2 is met on gradients, dither, grain, the
  low zone plate and text on a gradient. It is missed on full-scale noise
  (94.48%, 4,296 pixels over 2), dark and light text (99.75% and 99.88%, 57
  and 41 over 2) and the middle and high zone plates (99.46% and 86.62%, 36
  and 31,927 over 2), worst 4 LSB. The cause is the 16.8 coordinate code and
  the 8-bit filter weights that the requirements fix: a position off by up to
  1/512 texel moves the output by up to 2 LSB per axis across a full-scale
  step between neighbouring texels. Meeting the target needs more fraction
  bits in the coordinate and the weights, a change of the requirements. The
  text items are rendered with the fonts of the machine that runs the target.
- The unrotated full-size run misses lines (`make perf PERF_STATS=1
  PERF_CASE=perf_rot0`, commit 3343edb, the first run of this release's
  cache): eye 0 missed 8 lines (489 to 496 of frame 1, the lines before its
  flip band at band 31 and the band's first line) and eye 1 one line (549 of
  frame 0, before its flip band at band 35). The barrel bands, which missed
  every line in the previous release, miss none. A 256-line run of the same
  case with its flip at band 4 (`PERF_LINES=256`) misses lines 55 to 65 in the
  same way. In that run the lines before the flip band take 350 to 480 fills
  each, 100 to 320 of them demand fills, with all 128 read IDs busy. A build
  without the pin skip in victim choice (a diagnosis copy, not kept) served
  those lines with 0 to 32 demand fills and moved the misses into the flip
  band, whose pinned first line was then evicted. The pins of the flip's
  first line therefore take the ways that the old buffer needs in the lines
  just before the band, where the set index places the new buffer's tiles in
  the sets of the old buffer's tiles at the same coordinates (inferred, one
  seed). Starting the flip trace 24 lines before the band, the fallback the
  architecture allows, missed 6 and 8 lines instead. A fix needs a change of
  the architecture's section 6 (the buffer number in the set index, a lower
  pin limit or an earlier release of the pins). Only one attempt at this
  target was made on this release.
- The unrotated full-size case does not yet place a flip of each eye inside
  the barrel bands with both eyes flipping together, and no run with
  FLIP_LEAD 0 reports the flip band's missed lines. Both runs were not built.
- No XOR fold of the set index on the present tag rows keeps every band of
  both scenarios within 5% of a fully associative cache of 8,192 lines
  (architecture, section 6), after modelling the folds, two groups of four
  ways and 16,384 lines (`make perf-model-folds`). The package uses the fold
  with the fewest fills in the barrel bands (33.3% worst band at 0 degrees,
  27.1% on the head path). Only 16,384 lines with pseudo-LRU met the rule
  (4.85%), which changes the architecture and needs its own review.
- No pin limit meets both flip conditions on the present rows (`make
  perf-model-pins`): at four, 238 flip tiles are dropped and the old buffer's
  fills rise 13.8%. The limit stays at four. The architecture's fallback, to
  start the flip trace no earlier than its measured warm-up before the band,
  is not built. The full-size runs drop 274 to 659 flip tiles per flip at the
  limit at 20 degrees and 84 to 434 unrotated (counted from the flip's first
  pose), and still miss no line of a flip band at 20 degrees.
- The texel cache synthesizes to 381,180 cells per eye (`make
  syn-vgm_texel_cache`, commit 23da5be), above the architecture's budget of
  about 300,000. It meets 3.0 ns at the slow corner before placement, worst
  136.9 ps. The probe statistics are registered and lag the probe handshake
  by a cycle, so no input reaches an output through the probe port's ready.
  The worst path between flops has 280.1 ps, but that figure is not stable
  between runs: the same request queue and data stage RTL gave 85.7 ps on the
  previous commit, because synthesis mapped those unchanged submodules
  differently. The whole top was not timed again on this release.
- `cache_ce6_waiting_pair` and `cache_ce12_push_cycle` (`make
  test-cache-open`, outside `make test`) fail. A probe needs more than two
  free read IDs and a waiting pair takes each read ID as it is freed, so no
  probe allocates while a pair waits for read IDs (the CE-6 hazard is covered
  by `cache_ce6_staying_pair`). The probe port skips the ways of a pair also
  in the cycle in which that pair is pushed, so a probe never takes a way of
  the pushed pair and the mark rule for that cycle (protocol rule P-15) is
  never exercised in the RTL.
- `flip_warm` reads the statistics port, so it runs on the performance build
  in `make test-top-stats`, outside `make test` and CI.
- The texel cache from an empty cache misses 1.15 clocks per pair with
  full-width lines at latency 100 to 600 (1.209 and 1.183, `cache_pf_perf_*`,
  `make test-cache`). Paced at 1,665 cycles per line and measured from line
  12, or started as a raster or frame start with lines 0 to 3 probed in the
  blanking, it meets the target.
- The due-line table's head compares (12 positions by 64 lines) and its
  fill-complete selects are in flops and were timed only as part of the cache
  synthesis above. The data-stage cycle statistic now counts served entries,
  own fills read ahead and due writes while the head waits, so its figures
  are not comparable with the previous release.
- A missed line with the request queue full can cost the next line up to 520
  data-stage cycles (interface specification, section 9.1), which is stated
  and measured (`cache_dr29_recovery`) rather than removed.
- Prefetch trace cover of a line at full width with 16-pixel segments is 1.889
  at 20 degrees, above the 1.7 of the architecture's flip budget. 8-pixel
  segments give 1.465 (`make coord-trace-seg8`); they were not tried again in
  the full-size runs of this release. The footprints are widened by a quarter
  texel, not the architecture's one texel, which the trace check covers while
  w' is at least 1/4.
- A commit that changes the output size (ACTIVE) or W_MIN at a rollover is
  still traced with the old frame's values for the next frame's lines traced
  before band 0 issues. The source size, pitch and buffer number are kept per
  frame (`size_rollover`, `pitch_rollover`). Probes of the next frame are
  dropped until its buffer number is taken at the rollover.
- The read-ID proof runs at 4 read IDs with 6 slots and at 8 read IDs with 5
  slots, not at 128 and 320. `a_read_available` (rate buffer) and
  `a_slot_ring_unique` (read-ID file) have not been seen to fail on a broken
  copy. The twin harnesses use one seed and 20,000 cycles at the proofs'
  small sizes.
- The Murphi pipeline model runs at two sizes to stay under five minutes, one
  without flip probes and one with a due table of one line, and both have one
  bank and one set, so probes of several tiles are not modelled (texel cache
  protocol document).
- The prefetch reference's turn check allows four probes of one source in a
  row and does not count a wait at a segment boundary, and its lateness
  allowance of 16 cycles is the testbench's own figure. `prefetch_ref_rot20`
  never has a late segment, so its lateness check does not detect a slow
  engine.
- A flip armed in an eye's start cycle takes its band by the flip rule. This
  relies on the bank staying unchanged in the cycle after a register write,
  which an assertion checks in simulation and no proof covers.
- `duplicates` finds repeated case scaffolding between the new cache case
  files (`dv/cache/tb_cache_dual.cpp`, `dv/cache/tb_cache_ce.cpp`) and
  `dv/cache/tb_cache.cpp`, repeats between and within the two Murphi models,
  the per-macro instance blocks of the RAM macro module (a module name cannot
  be a parameter) and the per-test prologue of the reset and live top-level
  tests. They were not folded in this release.
- The flip band past a rollover is searched among that frame's bands 0 to 6
  only, so FLIP_LEAD is limited as the interface specification, section 8.4,
  states. The timing checker flags an arming outside that range.
- `make pnr` does not pass on this machine, after two attempts. Of the seven
  units it routes whole (those below about 40,000 cells), `vgm_axi_rd`,
  `vgm_mesh_fetch`, `vgm_regs`, `vgm_packer`, `vgm_timing` and
  `vgm_line_buffer` pass. `vgm_timing`, `vgm_regs`, `vgm_axi_rd` and
  `vgm_packer`, `vgm_mesh_fetch` and `vgm_line_buffer` were laid out on this
  release's RTL. `vgm_slice_enc` was routed on
  047b1b2 with every net routed and no DRC violation, but fails hold at the
  fast corner by 7.4 ps on an internal path (`make pnr-vgm_slice_enc`, one
  attempt, about 140 minutes). A second run on ad23348, this release's RTL of the
  unit, was started near the end of the time for this release and had not
  finished routing at its end, so it gives no figure. The texel cache at
  64 sets per bank (the layout reads a copy of the cache package with fewer
  sets) synthesizes to 274,405 cells, only 1.3% fewer than at 256 sets, and
  was stopped by hand in macro placement after 70 minutes. The router used
  5.7 GB for the 19,308 cells of `vgm_regs` and 7 GB for the 9,757 of
  `vgm_line_buffer`, so the cache cannot be routed within this machine's
  memory. The 64-set cache is a layout model only, whose lines alias, and its
  netlist is never simulated. The coordinate generator is not routed whole,
  and its largest submodules (the trace at 67,840 cells and the cell stage at
  59,804) are above what the router can take here. Its divider (41,743 cells)
  was stopped in detailed routing and its setup stage (40,631) in global
  routing, where their runs were stopped before they finished, and both are
  timed against the unit port budgets, which their ports do not have inside
  the unit. `vgm_pose` and `vgm_filter` (above 40,000 cells) are not routed.
  Hold margin is thin in places (3.0 ps at BC in `vgm_line_buffer`, 5.4 ps at
  BC in `vgm_mesh_fetch`). The ASAP7 macro Liberty files have one timing
  corner, used at both.
- Port delays in the layout runs count from the clock pin of one flop of the
  unit, as the neighbouring units' flops sit on the same clock tree, so skew
  between that flop and the others is not seen.
- The netlist checks of this release's RTL are `make gate-xreset` on the six
  laid-out unit netlists, `make gate-e2e` and `reset_first` on nine unit
  netlists of ad23348 with the coordinate generator, the texel cache and the
  glue as RTL, and the same two tests on the mesh fetcher's netlist of 26c5378
  with every other unit as RTL. The nine-netlist run was not repeated with the
  new mesh fetcher, which would need the other eight units synthesized again.
  The reset check of the synthesized top and the build with the texel cache
  netlist, below, are of earlier netlists.
- The synthesized top was not simulated as a whole. Icarus would need more
  than 20 GB to compile it, and the Verilator build with the texel cache
  netlist was stopped at 9.3 GB. The reset check of the top ran with the
  coordinate generator and the texel cache elaborated from the RTL by Yosys.
  It passes with the packer of 5ba4987 and the mesh fetcher of cc479b4 beside
  the other netlists of 77ca87c, whose glue and ports they match, and fails
  with the packer of 77ca87c. The end-to-end test passed on 9 unit netlists with the coordinate
  generator, the texel cache and the glue as RTL. The other netlists simulated
  at the top are of 77ca87c, and neither the Yosys flattening nor the RTL
  elaboration was checked for equivalence. The reset check covers 200 cycles
  with idle inputs, and does not require `tkeep`, which is unknown on
  77ca87c, or the AR address fields, unknown while `arvalid` is low.
- The mesh fetcher's beat counters (`tag_word_q`) have no reset. Each is
  written before it is used.
- The prefetch trace is guaranteed to contain every footprint only while w' is
  at least 1/4 at both segment ends. A flip trace starts only once the flip
  band is less than 64 lines ahead of the pixel path, because its mesh rows
  must be resident.
- A stream that drains more slowly than lines arrive, with copy-above lines
  between coded ones, can reach the packer's stall bound before two frames
  (interface specification, section 7.5).
- Frame tags have two bits, so the line buffer recognizes a stale pair only up
  to two frames old.
- The pose, packer and timing unit tests compare against models written by the
  designer of the unit, so they are not independent. The top-level predictor,
  written from the specification alone, covers the same rules, and the
  prefetch engine now has its own reference (`make test-prefetch-ref`).
- In the codec test set, `grain_scene` is impulse noise (lavfi's geq wraps
  instead of clipping, 14.7 to 21.5 dB) and the grain and noise items carry no
  chroma noise. The set was kept as fixed.
- Verilator 5.052 does not count an `if` arm that ends in a `return` inside a
  function, or the lines of a function evaluated only at elaboration, so the
  coverage figures are a lower bound.
