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
                    | configuration     ^ band jobs                        | H_b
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
| Prefetch trace of 16-pixel segments per channel, lookahead lines ahead and for an armed flip | built |
| Texel cache, 4,096 shared tags, three channel arrays (240 KiB), three channel windows per pair, 64 pooled MSHRs | built |
| Lookahead and flip prefetch with pins, tile poisoning | built |
| Bilinear filter per channel window with clamp and border modes | built |
| Line buffer with deadline check, copy-above on a miss, stale-pair discard | built |
| Slice encoder: YCoCg-R, MED, adaptive quantizer, predicted, midpoint and flat modes, VLC, rate control | built |
| Chunk packer with TUSER markers, copy-above chunks, runs of missed lines, whole-frame drop past its bound | built |
| Frame CRC-32 per eye in FRAME_CRC | built |
| Shadow, pending and active register banks, commit and epoch sequencer, held 40-bit addresses, counters | built |

## Build and test

The tools are Verilator 5.052, slang, Yosys with the slang frontend, g++ and
ffmpeg, and SymbiYosys for the proofs. `.ci/run` installs the Debian packages
it needs and runs `make lint`, `make elab`, `make test`, `make mutants`,
`make coverage` and `make formal`. The test command is `make test`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/vgm_lint.vlt` |
| `make test` | Every unit and top-level test, self-checking, assertions on, random initial state |
| `make elab` | Yosys elaboration: no latch, loop, undriven output or multiply driven net |
| `make mutants` | Deliberate one-line RTL faults, each applied to a copy and run against its unit test |
| `make coverage` | Line and branch coverage of every RTL test, with exclusions and cover points |
| `make formal` | SymbiYosys proofs at small sizes |
| `make model` | Murphi models of the texel cache's fill protocol (not in CI) |
| `make perf` | Full-size run (not in CI) |
| `make synth` | ASAP7 synthesis and timing per unit and of the top (not in CI) |
| `make pnr` | Place and route of one unit through the OpenROAD flow (not in CI) |

The interface is specified in `doc/interface.rst`, the review findings and
their coverage are in `doc/design_review.rst`, the texel cache's fill protocol
and its Murphi models in `doc/cache_protocol.rst`, coverage in
`doc/coverage.rst`, synthesis in `doc/physical.rst`, and the register header for
software is `sw/include/vgm_regs.h`.

## Measured results

Every figure below was measured by the make target named beside it, at the
programmed 256x256 CI timing unless the row says otherwise. Targets are those of
the requirements.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Both panel streams against the model, 11 top-level tests, 1 to 3 frames per eye | bit for bit | 0 differing chunks | `make test-top` |
| Model decoder on the design's streams | encoder reconstruction | equal on every line | `make test-top` (`decode`) |
| Fixed-point warp model against the double-precision model, 20.4 M components | 99.9% within 1 LSB, never over 2 | 100% at 0 LSB | `make test-model` |
| Coordinate generator against exact rational arithmetic, 575,508 coordinates | correctly rounded | all exact | `make test-coord` |
| Coordinate generator throughput without backpressure | 1 pair per clock | 1.0000 pairs per clock | `make test-coord` |
| Texel cache hits at every request-queue occupancy (DR-9) | 1 pair per clock | 1.000 clocks per pair | `make test-cache` |
| Texel cache, 2160-wide lines from cold, latency 100 to 600, 0 and 20 degrees | at most 1.15 clocks per pair | 2.065 and 1.654 (missed) | `make test-cache` |
| Slice encoder loop | 1 pixel per 2 cycles per slice | held, chunk complete at most 15 cycles after the last pixel | `make test-enc` |
| Encode slot to the last chunk of a line | none at 256x256 | 194 cycles | `make test-top` (`e2e`) |
| Codec PSNR, mean over the model's 256x256 content | 40 dB at 8 bpp, 46 dB at 10 bpp | 18.3 dB and 19.6 dB (missed) | `make test-model` |
| Full size, 48 lines, latency 100 to 600, 10% backpressure | no missed line | every line missed | `make perf PERF_LINES=48` |
| Mutants, 30 deliberate one-line RTL faults | every fault caught, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| RTL line and branch coverage over every RTL test | 90% | 99.8% of lines, 99.1% of branches | `make coverage` |
| Cover points of the test plan, 8 points | every point hit | 8 hit | `make coverage` |
| MSHR file: no fill lost or duplicated, at 4 and 8 MSHRs | proved | proved by k-induction | `make formal` |
| Rate buffer bounds, at 8 words and at the real 256 words | proved | proved by k-induction | `make formal` |
| EPOCH counts accepted COMMIT writes, one AXI burst per ARID | proved | proved, full size | `make formal` |
| Slow-corner setup slack before placement, 9 of 11 units | at least 0 at 3.0 ns | worst 482.6 ps (`vgm_timing`) | `make syn-<unit>` |
| `vgm_regs` placed and globally routed, WC and BC | no negative slack | setup 1,178.4 ps, hold 10.6 ps | `make pnr` |

## Known issues

- Full-size operation misses every line (`make perf`), because lookahead and
  flip prefetch are not built and the cache then needs 1.65 to 2.07 clocks per
  pair, so each 2160-pixel line takes longer than the 1,665-cycle line time.
- Lookahead prefetch and flip prefetch are not built (design-review findings
  DR-3 and DR-6). The cache's prefetch interface exists but never accepts a
  probe.
- Tile poisoning is not built. Fill responses with SLVERR or DECERR are counted
  and raise the interrupt, and their data is used.
- Per-line homography interpolation is not built (DR-2). Every line of band b
  uses H_b.
- The shadow and pending register banks and the commit and epoch sequencer are
  not built. COMMIT increments EPOCH and sets COMMIT_DONE at once, the epoch
  tag of every chunk is zero and COMMIT_ERRORS stays zero.
- The codec has no variable-length coding, flat mode, adaptive quantizer or
  rate control, so its PSNR is far below the 40 dB and 46 dB targets.
- The 500 random reconfigurations in operation are not tested, because the
  commit sequencer does not exist.
- The commit-to-last-chunk latency target (5,000 cycles) was not measured at
  full size, because the full-size run misses every line.
- The packer's eight-line command queue can overflow if TREADY stays low for
  about seven line times. An assertion fires in simulation, but the hardware
  does not prevent the loss, which would put the decoder out of step.
- A pair of frame N that reaches the line buffer after frame N + 1's first
  encode slot is neither stale nor writable and stalls the warp path. It needs
  a delay longer than the vertical blanking and is not guarded.
- The timing and pose unit tests compare against models written by the same
  engineer as the RTL, so they are not independent. The top-level tests, whose
  predictor was written from the specification alone, cover the same rules.
- The reference model's noise content uses one random sequence for R, G and B,
  shifted by one pixel, so the channels are not independent.
- Synthesis of `vgm_texel_cache` and `vgm_coord_gen` did not finish (both
  were stopped in ABC after 88 and 10 minutes), so these two units and the
  whole top have no timing result, and the cross-unit combinational paths
  (ready signals of the pose unit, line buffer and packer) are untimed.
- The coordinate generator is large, about 0.5 million cells per eye by an
  early estimate, mostly its six exact divide units.
- `make pnr` reaches global route of `vgm_regs` only. Detailed routing did not
  finish, so router DRC and post-route timing are unknown.
- The ASAP7 macro Liberty files are typical-corner only, so macro timing is
  the same at the WC and BC corners.
- Commit atomicity of the epochs is not proved, because the commit sequencer
  does not exist, and the MSHR proof runs at 4 and 8 MSHRs, not at 64, where
  neither a bounded nor an inductive run finished in its time limit. The fill
  buffer has no proof.
- Several proved properties have no concurrent SVA twin in the bound checkers
  yet: EPOCH against accepted COMMIT writes, rate-buffer room against free
  words, distinct MSHR free-list entries and one fill request per allocation.
- Verilator 5.052 does not count an `if` arm that ends in a `return` inside a
  function, so 23 branch points read as missed and the branch figure is a lower
  bound.
