..
   ============================================================================
   interface.rst : Vignemale-LSR interface specification
   ============================================================================

#########################################
Vignemale-LSR Interface Specification
#########################################

1. Description
==============

Vignemale-LSR is a dual-eye late-stage reprojection and display compression
engine. For each eye it reads a tiled RGB10A2 eye buffer over a shared AXI4
read master, maps every output pixel through a lens-distortion mesh and a
per-band homography, filters the source bilinearly, cuts each output line into
four slices and codes every slice line into one fixed-size chunk on a 64-bit
AXI4-Stream. The block runs on one clock and one asynchronous active-low reset.

Eye 0 and eye 1 are identical and independent except for the shared register
block, pose port and memory port. Wherever this document says "the eye", the
rule applies to each eye separately.

2. Ports
========

2.1 Port List
-------------

The ports of ``vgm_lsr_top`` are listed in the following table. Every output is
driven from a flop except ``pose_ready`` (section 9.2), and every input is
sampled on the rising edge of ``clk``.

===========================  =====  =====  ==========================================
Port                         Dir    Width  Description
===========================  =====  =====  ==========================================
``clk``                      in     1      Clock, 333 MHz in the reference flow
``rst_n``                    in     1      Asynchronous reset, active low
``s_axil_awvalid``           in     1      AXI4-Lite write address valid
``s_axil_awready``           out    1      AXI4-Lite write address ready
``s_axil_awaddr``            in     12     Byte address, bits 1:0 ignored
``s_axil_awprot``            in     3      Ignored
``s_axil_wvalid``            in     1      Write data valid
``s_axil_wready``            out    1      Write data ready
``s_axil_wdata``             in     32     Write data
``s_axil_wstrb``             in     4      Byte strobes
``s_axil_bvalid``            out    1      Write response valid
``s_axil_bready``            in     1      Write response ready
``s_axil_bresp``             out    2      OKAY (0) or SLVERR (2)
``s_axil_arvalid``           in     1      Read address valid
``s_axil_arready``           out    1      Read address ready
``s_axil_araddr``            in     12     Byte address, bits 1:0 ignored
``s_axil_arprot``            in     3      Ignored
``s_axil_rvalid``            out    1      Read data valid
``s_axil_rready``            in     1      Read data ready
``s_axil_rdata``             out    32     Read data
``s_axil_rresp``             out    2      OKAY (0) or SLVERR (2)
``irq``                      out    1      Interrupt, level, active high
``m_axi_arvalid``            out    1      AXI4 read address valid
``m_axi_arready``            in     1      Read address ready
``m_axi_arid``               out    9      Read ID (section 6.3)
``m_axi_araddr``             out    40     Byte address
``m_axi_arlen``              out    8      Beats minus one, 1 or at most 15
``m_axi_arsize``             out    3      Always 5 (32 bytes)
``m_axi_arburst``            out    2      Always INCR (1)
``m_axi_arcache``            out    4      Always 4'b0011
``m_axi_arprot``             out    3      Always 3'b000
``m_axi_rvalid``             in     1      Read data valid
``m_axi_rready``             out    1      Read data ready, high whenever the reset has ended
``m_axi_rid``                in     9      Read ID
``m_axi_rdata``              in     256    Read data
``m_axi_rresp``              in     2      OKAY, EXOKAY, SLVERR or DECERR
``m_axi_rlast``              in     1      Last beat of a burst
``pose_valid``               in     1      Pose transfer valid
``pose_ready``               out    1      Pose transfer ready
``pose_eye``                 in     1      Target eye
``pose_band``                in     8      Target band
``pose_seq``                 in     16     Sequence number
``pose_coeff``               in     288    h00 to h22, coefficient 3i+j in bits 32(3i+j)+31:32(3i+j)
``m_axis_eye0_tvalid``       out    1      Eye 0 panel stream valid
``m_axis_eye0_tready``       in     1      Eye 0 panel stream ready
``m_axis_eye0_tdata``        out    64     Chunk bytes, byte k of a beat in bits 8k+7:8k
``m_axis_eye0_tkeep``        out    8      Valid bytes
``m_axis_eye0_tlast``        out    1      Last beat of a chunk
``m_axis_eye0_tuser``        out    24     Chunk markers, first beat only (section 7.4)
``m_axis_eye1_*``            ...    ...    Eye 1 panel stream, same as eye 0
===========================  =====  =====  ==========================================

2.2 Handshakes
--------------

Every valid/ready interface transfers on a rising edge where both are high. A
source never lowers valid and never changes its payload while valid is high and
ready is low. The block never waits for ready before raising valid. Ready
outputs of the block may depend on the same-cycle valid and payload only where
the following table says so.

==============  ========================================================================
Interface       Ready behavior
==============  ========================================================================
AXI4-Lite AW    ``awready`` and ``wready`` are registered and independent
AXI4-Lite AR    ``arready`` is registered
AXI4 R          ``rready`` is high in every cycle after the reset ends
Pose            ``pose_ready`` depends combinationally on ``pose_eye`` and ``pose_band``
Panel streams   ``tvalid`` never depends on ``tready``
==============  ========================================================================

2.3 Reset
---------

``rst_n`` is asserted asynchronously and released synchronously inside the
block through a two-flop synchronizer, so the logic leaves reset on the second
rising edge of ``clk`` after ``rst_n`` rises. The ready outputs
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``m_axi_rready``
and ``pose_ready`` are held low for one more cycle and rise after the third
rising edge, where the reset ends. No transfer is taken in the cycle in which
the release reaches the logic, so a release that reaches some flops a cycle
late cannot split a handshake. The block has a single clock domain, so this
reset covers every unit.

While the logic is in reset, every valid and ready output is low:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``,
``s_axil_rvalid``, ``m_axi_arvalid``, ``m_axi_rready``, ``pose_ready`` and both
``tvalid``. No transfer is accepted or presented on any port and ``irq`` is low.
A reset discards all traffic in flight. A reset of the block resets the
interconnect's read path with it, as ARESETn does, so no R beat of a read issued
before the reset returns after it. The read IDs of section 6.3 are reused from
the first fill after the reset, and a beat of an earlier read would otherwise
be taken for the new fill. Each texel cache clears its tags before its first
lookup after the reset (section 6.5).

Every register returns to its reset value, and so do the pending bank and both
active banks (section 8.5), so the shadow, pending and active copies of every
shadowed register agree. Both eyes are disabled, no commit is pending, the epoch
is zero and each eye's frame tag restarts, so the first frame after ENABLE has
tag 0. A flip armed before the reset is dropped, and a low address word written
before it is lost. The pose tables are empty and every pose table's last
sequence number is marked as absent, so the first transfer to each eye is in
sequence. The current homography of each eye resets to the identity (section
5.2).

The first cycle after the reset ends, the first in which the ready outputs are
high, accepts an access like any other. Its writes reach the shadow registers,
and a COMMIT then finds both eyes disabled and is applied at once.

3. Register Map
===============

3.1 Access
----------

The registers are 32 bits wide at word addresses. Bits outside a register's
listed fields read as zero and ignore writes. Reads and writes may be issued
back to back, and AW and W may arrive in the same cycle or in either order. A
write takes effect in the cycle in which the later of its address and data is
accepted or, while the previous write response waits, in the cycle in which
that response is taken. A read returns the register's value in the cycle in
which its address is accepted. A read accepted in the cycle in which a write to
the same register takes effect therefore returns the value before the write.
Outside the WC registers, a write with a byte strobe low leaves that byte
unchanged. An access to an address not listed below completes with SLVERR, and
a read of such an address returns zero. A write to a read-only register is
ignored with OKAY. A COMMIT written while another is pending completes with
SLVERR (section 8.5). Access types are RW (read and write), RO (read only), W1C
(write one to clear), WC (any write clears, whatever its byte strobes) and W1
(a one triggers an action, reads as zero).

3.2 Register Classes
--------------------

Registers belong to one of the classes below. A read of a shadowed register
returns the shadow copy that software wrote, which need not be the value in use.

================  ======================================================================
Class             Takes effect
================  ======================================================================
Shadowed          Through the pending bank at the eye's next frame rollover after COMMIT (section 8.5)
Live per band     Eye-buffer base, at the flip band (section 8.4)
Live per frame    At the eye's next frame rollover, without COMMIT (section 8.6)
Status            Read only, updated by the hardware
================  ======================================================================

3.3 Global Registers
--------------------

The global registers are listed in the following table.

=======  ==================  ======  ============  ===========  ==============================================
Offset   Name                Access  Reset         Class        Fields
=======  ==================  ======  ============  ===========  ==============================================
0x000    ID                  RO      0x56474D4C    Status       Block identifier
0x004    VERSION             RO      0x00010000    Status       Major 31:16, minor 15:0
0x008    CTRL                W1      0x00000000    n/a          0 COMMIT
0x00C    STATUS              RO      0x00000000    Status       0 COMMIT_PENDING, 1 COMMIT_DONE (section 8.5)
0x010    IRQ_STATUS          W1C     0x00000000    Status       Bits in section 3.5
0x014    IRQ_ENABLE          RW      0x00000000    Live         Same bits as IRQ_STATUS
0x018    EPOCH               RO      0x00000000    Status       Commits taken by both eyes
0x01C    COMMIT_ERRORS       WC      0x00000000    Status       COMMIT refused while pending, saturating
0x020    W_MIN               RW      0x00001000    Shadowed     Minimum w', unsigned 16.16
=======  ==================  ======  ============  ===========  ==============================================

3.4 Eye Registers
-----------------

Eye e has the registers below at offset 0x100 + 0x100 e. Counters are 32 bits,
saturate at all ones and clear on any write.

=======  ==================  ======  ============  ===========  ==============================================
Offset   Name                Access  Reset         Class        Fields
=======  ==================  ======  ============  ===========  ==============================================
0x00     EYE_CTRL            RW      0x00000000    Shadowed     0 ENABLE, 1 BORDER_MODE
0x04     H_TOTAL             RW      0x00000681    Shadowed     11:0 cycles per line (1665)
0x08     V_TOTAL_90          RW      0x000008AE    Shadowed     11:0 lines per frame at 90 Hz (2222)
0x0C     V_TOTAL_72          RW      0x00000ADA    Shadowed     11:0 lines per frame at 72 Hz (2778)
0x10     ACTIVE              RW      0x08700870    Shadowed     11:0 h_active, 27:16 v_active (2160)
0x14     JOB_LEAD            RW      0x000009C4    Shadowed     15:0 cycles (2500)
0x18     SRC_SIZE            RW      0x0A8C0A8C    Shadowed     11:0 width, 27:16 height (2700)
0x1C     SRC_PITCH           RW      0x000002A3    Shadowed     15:0 tiles per tile row (675)
0x20     BUF_BASE_LO         RW      0x00000000    Live band    31:6 address 31:6, held until BUF_BASE_HI
0x24     BUF_BASE_HI         RW      0x00000000    Live band    7:0 address 39:32, a write arms a flip
0x28     MESH_BASE_LO        RW      0x00000000    Live frame   31:5 address 31:5, held until MESH_BASE_HI
0x2C     MESH_BASE_HI        RW      0x00000000    Live frame   7:0 address 39:32, a write takes both
0x30     MESH_PITCH          RW      0x00000460    Shadowed     15:5 row pitch in bytes (1120)
0x34     LIVE_CTRL           RW      0x00000000    Live frame   0 BPP10, 1 REFRESH72
0x38     BORDER_COLOR        RW      0x00000000    Live frame   29:0 RGB, R in 9:0
0x3C     FLIP_LEAD           RW      0x00000000    Shadowed     23:0 cycles, 0 the next band boundary
0x40     LOOKAHEAD           RW      0x00000003    Shadowed     3:0 lines
0x44     FLIP_STATUS         RO      0x00000000    Status       7:0 flip band, 8 FLIP_PENDING
0x48     MISSED_LINES        WC      0x00000000    Status       Lines that missed their slot
0x4C     POSE_REJECTS        WC      0x00000000    Status       Pose transfers rejected
0x50     FILL_ERRORS         WC      0x00000000    Status       Fill responses with SLVERR or DECERR
0x54     MESH_ERRORS         WC      0x00000000    Status       Mesh bursts with SLVERR or DECERR
0x58     FLIP_REPLACED       WC      0x00000000    Status       Flips replaced before taken
0x5C     FRAME_CRC           RO      0x00000000    Status       CRC-32 of the last complete frame
0x60     FRAME_COUNT         RO      0x00000000    Status       Frames completed on the stream
0x64     POISONED_PIXELS     WC      0x00000000    Status       Pixels given the border color for a poisoned line
0x68     DROPPED_FRAMES      WC      0x00000000    Status       Whole frames dropped by the packer past its stall bound
=======  ==================  ======  ============  ===========  ==============================================

MISSED_LINES counts every line that misses its slot (section 9.1). Such a line
goes out as copy-above chunks, unless its frame is later dropped by the packer
(section 7.5), in which case it is counted but never sent.

POISONED_PIXELS counts the pixels of sent lines that output the border color in
at least one channel because that channel's footprint read a poisoned cache
line (section 6.3). The line buffer counts such pixels per half as it accepts
their pairs, and at the encode slot of line L it adds the count of line L to
the counter only if the line is coded. A missed line adds nothing, even when
its pixels read poisoned lines, so the counter can grow by up to H_ACTIVE in
one cycle. FRAME_COUNT saturates but is not cleared by a write.

3.5 Interrupt Bits
------------------

IRQ_STATUS and IRQ_ENABLE share the bit assignment below. A status bit is set
by its event and cleared by writing one. An event in the same cycle as the
clearing write leaves the bit set. ``irq`` is the OR of IRQ_STATUS AND
IRQ_ENABLE, registered.

=====  ================================
Bit    Event
=====  ================================
0      Eye 0 line missed
1      Eye 1 line missed
2      Eye 0 pose rejected
3      Eye 1 pose rejected
4      Eye 0 fill error
5      Eye 1 fill error
6      Eye 0 mesh error
7      Eye 1 mesh error
8      Commit taken by both eyes
9      COMMIT refused while pending
=====  ================================

4. Data Formats
===============

4.1 Eye Buffer
--------------

A texel is a 32-bit little-endian word with R in bits 9:0, G in bits 19:10 and
B in bits 29:20. Bits 31:30 are ignored. The buffer is stored as 4x4 tiles of 64
bytes. Tile (tx, ty) starts at byte base + 64 (ty × pitch + tx), where pitch
is SRC_PITCH in tiles, and texel (x, y) is word 4 (y mod 4) + (x mod 4) of tile
(x / 4, y / 4). The source width and height (SRC_SIZE) are at most 2700, the
base is 64-byte aligned and pitch must be at least ceil(width / 4).

4.2 Distortion Mesh
-------------------

The mesh has one vertex per 32x32 output pixels. Vertex (r, c) belongs to output
position (32c, 32r) and lies at byte mesh_base + r × MESH_PITCH + 16c. An eye
with h_active × v_active output pixels reads ceil(h_active / 32) + 1 columns and
ceil(v_active / 32) + 1 rows (69 by 69 at 2160 × 2160, 9 by 9 at 256 × 256).
The mesh base and pitch are 32-byte aligned. A vertex is stored as follows,
little endian.

======  ========  ======  ==========================================
Bytes   Field     Format  Meaning
======  ========  ======  ==========================================
3:0     u         s15.16  Green source x in texels
7:4     v         s15.16  Green source y in texels
9:8     du_red    s7.8    Red x offset from green
11:10   dv_red    s7.8    Red y offset from green
13:12   du_blue   s7.8    Blue x offset from green
15:14   dv_blue   s7.8    Blue y offset from green
======  ========  ======  ==========================================

4.3 Pose Transfer
-----------------

A pose transfer carries one homography H with (u', v', w') = H (u, v, 1), for
source positions (u, v) in texels. Each coefficient is a 32-bit two's
complement integer h, and its value is h × 2^-f with the fraction bits f of the
following table. The formats keep at least 20 significant bits over the range
that head motion produces.

============================  ====  =======================================
Coefficients                  f     Range
============================  ====  =======================================
h00, h01, h10, h11, h22       28    ±8
h02, h12                      16    ±32768 texels
h20, h21                      40    ±2^-9 per texel
============================  ====  =======================================

The identity is h00 = h11 = h22 = 0x10000000 with the other coefficients zero.

5. Warp
=======

5.1 Raster and Pairs
--------------------

Output pixels are produced in pairs (x, x + 1) with x even, line by line. The
output size h_active × v_active has h_active a multiple of 16 of at least 64
and at most 2160, and v_active a multiple of 16 of at most 2160. The lower bound
keeps every coded slice line within its chunk (section 10.2).

5.2 Coordinates
---------------

For output pixel (x, y) and channel k (R, G or B) the source coordinate is
defined exactly in rational arithmetic. Let r = floor(y / 32), a = y mod 32,
c = floor(x / 32) and b = x mod 32.

1. The channel position of vertex (r, c) is P = (u, v) 2^-16 for green, plus
   (du, dv) 2^-8 of the red or blue offsets for red or blue.
2. The vertical interpolation is Q(c) = ((32 − a) P(r, c) + a P(r + 1, c)) / 32.
3. The transform is (U, V, W)(c) = H (Qx(c), Qy(c), 1), with H the line's
   homography H_line of section 5.3.
4. The horizontal interpolation is (U, V, W) = ((32 − b) (U, V, W)(c) +
   b (U, V, W)(c + 1)) / 32.
5. The channel is valid when W ≥ W_MIN × 2^-16 and W > 0. Otherwise it is
   invalid and its output is the border color component.
6. A valid channel has the 16.8 coordinate codes cu = floor(256 U / W + 1/2)
   and cv = floor(256 V / W + 1/2), each saturated to [−2^23, 2^23 − 1].

The result is exact, so any correct implementation gives the same codes. The
hardware computes steps 1 to 4 in wide fixed point without loss and decides
the rounding of step 6 by the sign test at the midpoint. It transforms with
16 H_line, whose coefficients carry four more fraction bits than the pose
format, so its U, V and W are 16 times the values above. The quotients are
unchanged, and the validity test compares 16 W with 16 W_MIN × 2^-16.

The divide normalizes W, takes an estimate k of floor(256 U / W) from a
reciprocal of W's leading bits, and picks k or k + 1 by the sign of
512 U − (2k + 1) W. That choice is correct whenever the estimate lies within
1/2 code of 256 U / W. The first two errors in the following table are
relative to the quotient and the others are absolute. An unsaturated quotient
is below 2^23 codes, so the budget holds for every code that is not
saturated. Larger quotients saturate, and the same errors keep k at or beyond
the saturation limit.

=========================================================  ============
Error source                                               Bound, codes
=========================================================  ============
W truncated to its leading 27 bits M (relative 2^-26)      1/8
Reciprocal R of M, 28 bits, with abs(R M − 2^54) < 2 M     1/8
U and V truncated to 30 bits after the shift of W          1/16
Estimate row bits below 2^-7 code left out                 1/8
Total                                                      7/16
=========================================================  ============

The sign test itself is exact. Since 256 U / W lies within 1/2 code of an
estimate whose floor is k, it lies between k − 1/2 and k + 3/2, and the
difference D = 512 U − (2k + 1) W lies strictly between −2W and 2W. The
generator holds W as a positive integer of at most 79 bits (16 W in units of
2^-66), so D in the same units is below 2^80 in magnitude. D is therefore
fully determined by its residue modulo 2^81, and bit 80 of that residue is its
sign. The test forms only those 81 bits, from the low 60 bits of U and from W
times −(2k + 1) in radix-4 Booth digits, which are reduced to a carry-save
pair and added for the top bit alone. The coordinate generator's checker
asserts on every coordinate that is neither invalid nor saturated that D,
computed from the whole of U, lies strictly between −2W and 2W, and that the
carry-save pair sums to D modulo 2^81.

The reciprocal takes a 10-bit seed from the mantissa's leading 7 fraction
bits and two Newton-Raphson steps. With m = M × 2^-26, abs(1 − m r1) is below
2^-15 after the first step, so the second step keeps m r1 only modulo 2^36
and the residual only to 2^-30, and multiplies it by r1 rounded down to
2^-14. The estimate multiplier takes R in radix-4 Booth digits, 15 rows, and
leaves out every row bit and negation bit below 2^-7 code, so it is low by
less than 16 × 2^-7 code. The coordinate generator's checker asserts the
reciprocal bound on every valid W and the estimate bound on every estimate.

5.3 Homography Selection
------------------------

Line l (0 to 15) of band b uses

    H_line = H_prev + (H_b − H_prev) (l + 1) / 16

where H_b is the homography selected at the band's job issue (section 9.2) and
H_prev the one selected for band b − 1. For band 0 and for the flip band
(section 8.4) H_prev is H_b, so every line of those bands uses H_b and
homographies of two different eye buffers are never blended. Line 15 of every
band uses H_b.

Each coefficient of 16 H_line is a 36-bit two's complement integer with the
fraction bits of section 4.3 plus four, so the division by 16 is exact. The pose
unit delivers the sixteen lines of a band in order, each with its 16 H_line.

5.4 Texel Sampling
------------------

The coordinate codes split into integer and fraction parts x0 = cu >> 8,
fx = cu mod 256, y0 = cv >> 8 and fy = cv mod 256 (arithmetic shift). The
footprint is t00 = (x0, y0), t01 = (x0 + 1, y0), t10 = (x0, y0 + 1) and
t11 = (x0 + 1, y0 + 1), and channel k reads component k of each texel. In clamp
mode (BORDER_MODE = 0) each texel index is clamped to [0, width − 1] or
[0, height − 1]. In border mode a texel outside the buffer reads as the border
color component. A footprint entirely outside the buffer in border mode makes no
memory access.

5.5 Filter
----------

The output component is

    out = ((256 − fx)(256 − fy) t00 + fx (256 − fy) t01 + (256 − fx) fy t10
    + fx fy t11 + 32768) >> 16

which is exact in 27-bit unsigned arithmetic and is always in [0, 1023].

5.6 Prefetch Trace
------------------

The coordinate generator sends each eye's texel cache a trace of the source
tiles that the coming output lines will read, so that the cache can fetch them
before the pixels arrive. A trace line is cut into segments of 16 output
pixels, and segment k covers pixels 16k to 16k + 15. The segment index field
has room for the 270 segments of a 2160-pixel line cut into 8 pixels, a build
option of the coordinate generator that the shipped configuration does not
use. For each segment and
channel the trace gives an inclusive tile range, lo to hi in both tile
coordinates, that contains the tiles of every footprint of the segment's
pixels (section 5.4).

The range is computed from the homogeneous values at the segment's end points
x = 16k and x = min(16k + 16, h_active) with a short reciprocal. With u the
estimated source column of an end point, the end point contributes texels
floor(u − 1/4) to floor(u + 1/4) + 1, which is the footprint widened by a
quarter texel on each side, and likewise in v. The segment's range is the
union over both end points, in tiles, limited to the buffer's tiles 0 to
ceil(width / 4) − 1 and 0 to ceil(height / 4) − 1. Because u / W is monotonic
between the end points, which lie in one mesh cell, the range contains every
footprint of the segment whenever W ≥ 1/4 at both end points. A range one tile
too wide costs an early fill, while one too narrow costs a demand miss. The
widening covers the error of the short divide, which stays below 3/16 texel
while W ≥ 1/4.

A channel's chan_valid bit is cleared when W is below W_MIN × 2^-16 at either
end point, when a mesh row of the segment's cell was read with an error, or in
border mode when the unlimited range lies entirely outside the buffer. Near
W_MIN the short divide may clear a channel whose end points are just valid. In
clamp mode the limited range is always inside the buffer.

Trace segments leave on ``coord_cache_trace_valid``, ``cache_coord_trace_ready``
and ``coord_cache_trace`` (trace_seg_t), whose fields are listed in the
following table. A line's segments are sent in order, and the segments of two
lines are never interleaved. A line may be given up before its last segment
(section 5.7).

============  =====  ==================================================================
Field         Bits   Meaning
============  =====  ==================================================================
frame_tag     2      Frame of the traced line
flip          1      Traced in the armed next buffer
restart       1      First line of a trace run, probed in full
line          12     Output line
segment       9      Segment index k
last_segment  1      Last segment of the line, k = h_active / 16 − 1
chan_valid    3      Channel has a range
range         3×40   Per channel lo.tx, lo.ty, hi.tx, hi.ty, 10 bits each
============  =====  ==================================================================

5.7 Lookahead and Flip Trace
----------------------------

The lookahead trace runs LOOKAHEAD lines ahead of the line that the pixel path
is setting up, one line at a time in raster order, across the frame boundary
into the next frame's first lines. While the pixel path is on the last line of
a frame the blanking counts as one line, so lines 0 to LOOKAHEAD of the next
frame are traced without waiting for its band 0. The trace keeps running while
the pixel output is blocked, and a line that the pixel path has already reached
is skipped. Line l
of an issued band is traced with that line's homography (section 5.3). A line
of a band that has not been issued is traced with the pose unit's newest
accepted homography (``pose_coord_peek_hom``) when ``pose_coord_peek_valid`` is
high, and otherwise with the newest line homography received. Such a line uses
the newest band's output size and W_MIN, and the source size, border mode,
pitch and buffer of its own frame. Before any band of a frame has reached the
coordinate generator, these are the values taken at the frame's rollover, so
the next frame's first lines, traced in the blanking, use the next frame's
size, pitch and buffer even when a commit at that rollover changed them. No
line of the armed flip band is traced by the lookahead before the band issues,
because the band's buffer and homography are not known to it until then.
From the issue on, the lookahead traces the band's lines in the new buffer
with their own line homographies. The first lookahead line traced after reset, the first traced
in band 0 of a frame and the first traced in the band at which a flip takes
effect set restart.

A frame's first lines are traced before its band 0 issues, with the newest pose
then accepted. When ``pose_coord_peek_hom`` changes after a line of band 0 was
begun and before band 0 issues, the lookahead gives up the line it is tracing
and starts over at line 0 of that frame with restart, so a raster start or a
late pose never leaves band 0 warmed with an older homography.

The flip trace warms the first line of the flip band fb (``timing_flip_band``)
and nothing more. While ``timing_flip_valid`` and ``pose_coord_flip_valid`` are
both high, it traces line 16 fb in full in the buffer ``timing_flip_src`` with
``pose_coord_flip_hom``, every segment with flip set and the line with restart
set. ``pose_coord_flip_valid`` rises with the first pose for the flip band or a
later band that is accepted after the flip band is fixed (section 9.4), and the
line is traced once for it. Every ``pose_coord_flip_new`` before the band
issues traces the line again with the newer pose. A line in progress at such a
pulse, or when either input falls, is given up at the next 32-pixel column
boundary, and no flip line starts while either input is low. The homography of
the old buffer is never used for a flip line. The flip band belongs to the
newest band's frame when it lies after that band and to the next frame
otherwise.

A flip line waits until the mesh row buffer holds its rows (section 8.3). The
buffer can hold rows up to three ahead of the pixel path's first row, so the
flip band's first line can be traced once it is less than 64 lines ahead of
the pixel path. Lines are traced whole, one at a time. When a lookahead line
and the flip line can both start, the kind that did not start last goes, so
the flip line waits for at most one lookahead line and the lookahead for at
most one flip line. The flip trace keeps at most four of its segments queued
at the port, so a lookahead line that follows a flip line waits behind no more
than four segments.

6. Memory Interface
===================

6.1 Texel Fills
---------------

A fill reads one 64-byte tile as a two-beat INCR burst of 32-byte beats at a
64-byte aligned address. The first beat carries bytes 31:0 of the tile (texels
0 to 7) and the second bytes 63:32. A fill is issued once per miss, and two
requests to one tile while its fill is outstanding produce one fill.

6.2 Mesh Reads
--------------

A mesh row is read in INCR bursts of 32-byte beats of at most 16 beats that
never cross a 4 KiB boundary. The rows needed by a band are read ahead of its
lines (section 8.3).

6.3 IDs and Responses
---------------------

Each eye has 128 read IDs for its texel fills. A fill takes a free read ID when
its address is issued and frees it with the last beat of its burst, so an eye
has at most 128 fills outstanding. The ID assignment is listed in the following
table. Each ID has at most one burst outstanding, and R beats of different IDs
may arrive interleaved and in any order.

===========================  ========================================
ARID                         Requester
===========================  ========================================
{0, eye, id[6:0]}            Texel fill under read ID id of the eye
{1, eye, 3'b000, slot[3:0]}  Mesh burst of the eye's fetch slot
===========================  ========================================

A fill response with SLVERR or DECERR on either beat counts one FILL_ERRORS
and sets the eye's fill-error interrupt bit, whether the fill was made for a
pixel or ahead of one by prefetch. The tile is then poisoned in the eye's
cache. Every channel whose footprint reads a texel of a poisoned tile from the
cache outputs the border color component, and each pixel with at least one
such channel counts once in POISONED_PIXELS when its line is sent.
Texels that read as the border color in border mode do not count as read. A
tile stays poisoned until its cache line is replaced, and a later fill of the
same tile decides for the reads that follow it. A mesh burst with an error
counts one MESH_ERRORS and sets the mesh-error bit, and every channel of a
pixel whose cell uses the affected row is invalid (border color).

Address requests are arbitrated by deadline slack. Each eye reports the cycles
left until the encode slot of the line that its warp is on, the eye with less
slack wins, ties alternate, and an eye's mesh request goes ahead of its own
fills.

Fills made for the flip prefetch (section 6.4) are the exception. Such a fill
is issued only in a cycle in which no mesh burst and no demand or lookahead
fill of either eye waits for the address channel, whatever the slacks. Among
flip fills alone the slack rule applies. A flip fill can therefore wait for as long as the other
requests keep the address channel busy, and a fill of the same eye allocated
after it may be issued before it. Flip fills hold at most 32 of an eye's read
IDs at a time.

6.4 Prefetch
------------

Besides demand misses, each eye's texel cache issues fills for tiles that the
prefetch engine names. The coordinate generator traces every output line
LOOKAHEAD lines ahead of the pixel path, and the first line of an armed flip
band in the new buffer (section 5.7). For each segment of the line (8 or 16
output pixels, at most 270 segments) and each channel, the trace carries the
inclusive tile range that the channel's footprints cover, or no range when the
channel lies outside the buffer. The engine keeps the ranges of the previous
trace line per segment and channel, in two separate stores: one for the
lookahead trace of the current buffer and one for the flip trace of an armed
next buffer.

A line of a store begins with a segment 0, or with a segment of another line
or frame than the store's line in progress. The store's previous line is the
line begun before it, as far as it was accepted. For segment s of a line, the
previous range of channel k is the range of segment s and channel k on the
store's previous line. It is void in the following cases:

- the segment, or an earlier segment of the same line, carries the restart
  flag;
- the store's previous line had no segment s;
- the line is the store's first line after reset.

The segment probes the tiles that lie in the new range of any of its channels
and in the previous range of none of them, each tile once. Every tile of a
previous range was chosen once since the last restart, so a tile that passes
from one channel's range to another's is not probed again. A lookahead
segment s also skips the tiles that segment s − 1 of the same line chose by
this rule, when segment s − 1 was the segment accepted just before it. The
tiles removed are those that segment s − 1 chose before its own neighbour
rule was applied. Flip segments never use this neighbour rule, because their
probes can be cancelled.

A probe is one aligned 2x2-tile window of one channel with a need bit per bank,
so it names up to four tiles of one segment, at most one per bank. The engine
walks each channel's added tiles window by window and sends every window that
names a tile as one probe. Probes of one trace follow the order in which its
segments were accepted. Each trace has its own input queue and its own walker,
so a lookahead segment never waits behind flip segments. When a lookahead probe
and a flip probe are both ready, the kind that did not go last goes, so while
both traces have tiles to probe their probes reach the tag stage alternately.
``prefetch_tag_probe_frame`` gives the frame tag of the probe's segment, so
that the tag stage can map a lookahead probe of the next frame to that frame's
buffer.

A lookahead segment is skipped, and makes no probe, when the data stage has
already reached its line in the cycle in which the segment is accepted,
because demand has looked up the line's tiles by then. The line counts as
reached when the last pair that left the data stage before that cycle carries
the segment's frame tag and a line at or after the segment's line, or carries
the frame tag that follows the segment's. A skipped segment leaves the stored
ranges of its index unchanged, so the next line is compared with an older line
and probes a superset of its added tiles. Where the previous ranges would be
void (the restart cases above), a skipped segment voids the stored ranges
instead. The segment after a skipped one does not use the neighbour rule. A
segment accepted before its line is reached is probed in full, and flip
segments are never skipped.

The following table gives the probe flags by trace.

==================  ===========  =====  =====================================
Trace               Next buffer  Pin    Store
==================  ===========  =====  =====================================
Lookahead           0            0      Lookahead store
Flip                1            1      Flip store, every line with restart
==================  ===========  =====  =====================================

The tag stage looks probes up in a probe port of its own, through its own copy
of the tag RAMs, beside the port of the pixel pairs. A probe therefore never
takes a lookup cycle from the pairs, and hits are served at one pair per clock
whatever the prefetch does. A probe's hits change nothing. A missing tile
allocates a line and issues its fill like a demand miss, in a cycle in which
the pair port makes no allocation in the same bank. The fill holds a read ID
(section 6.3) and one of the eye's 320 fill slots, which takes its beats and
is held until the line has been written into the cache. A probe takes no
entry of the request queue, so a full request queue does not stop prefetch.
A probe allocation needs the following:

- a free read ID and a free fill slot beyond the two of each that are kept
  for demand misses;
- a free entry of the probe write queue (128 lines), in which a probe line
  waits until the data stage has served every pixel pair that entered the
  request queue before it;
- for a flip probe, fewer than 64 fill slots held by the eye's flip fills and
  a read ID within the flip limit of section 6.3.

A probe that lacks any of them waits in the probe port, looks its tiles up
again in every cycle and drops nothing. Once allocated, a flip fill waits for
the address channel as section 6.3 states.

While a flip is armed, and until the release below, every valid line that
carries the armed buffer's number is pinned, whichever flip probe, lookahead
probe or pixel pair allocated it. Victim choice skips pinned ways where
another way is left, so a pin never stalls a lookup. A missing tile of a flip
probe in a set that already holds four pinned lines is dropped. Apart from
such tiles, prefetch drops only the flip segments of a flip whose signals have
fallen (below) and the probes whose buffer has no number (section 6.5).

A flip segment is probed only if the eye's flip was armed when the segment was
accepted and the flip signals have not fallen since. When they fall, the rest
of the flip segment being probed and every flip segment queued are dropped,
and at most two flip probes already queued still reach the tag stage. Dropped
segments still update the flip store.

Pinned lines are released together. The flip signals fall when the flip band's
job issues, and from then on the engine watches line 16b of the flip band b on
the pairs leaving the data stage. It releases every pin in the cycle after any
of the following events:

- the last pair of line 16b leaves the data stage;
- a pair of lines 16b + 1 to 16b + 15 leaves the data stage, which covers a
  first line cut short by a missed deadline;
- a second flip band issues while line 16b is still watched.

A flip replaced while it is armed moves the watch to the new flip band. A flip
band whose lines never reach the data stage keeps its pins until the next flip
band issues.

6.5 Buffer Numbers
------------------

Each eye's cache tells the buffers in use apart by a 2-bit buffer number in
every tag, and a lookup hits only a line with its own buffer's number. The
buffers in use are the one still read by queued pixel pairs of an older band,
the current one and an armed next one. The job issue of a flip band withdraws
every buffer but the flip's, and a raster start withdraws every buffer. A flip
that another flip replaces withdraws its buffer as well, unless that buffer is
the current one or a band in flight still reads it, because the renderer may
then write it. Only
the pixel pairs of bands issued before the withdrawal keep the old number of a
withdrawn buffer, while they are still to come, queued or in the cache. A
withdrawn buffer that a flip or a raster start names again is newly armed, even
while such pairs hold its old number. A number is given to a newly armed buffer
only after the last pixel pair that used it has left the cache, and the cache
then clears every line that carries it (the scrub), one set of each bank per
cycle in which that bank's tags are not written. Every lookup under a number
being scrubbed waits until the scrub is done, whether it comes from a pixel
pair, a lookahead probe or a flip probe. A pixel therefore never reads a tile
of a withdrawn buffer, and the scrub is visible only as latency at the cache
input. A reset starts the same scrub over every line, and the first lookups
after the reset wait for it.

Arming the pending or the current buffer again at the same address changes
nothing at the cache, so that buffer is not newly armed. The renderer must
therefore not write a buffer that is armed or read by a band in flight or
still to come.

A buffer is named by its base and pitch. The cache keeps the number of each
frame in flight and selects it by frame tag, as for other per-frame values.
A lookahead probe is looked up under the number of its own frame, which is
taken at that frame's rollover for the buffer of its band 0 and then follows
the frame's pixel pairs. A commit that changes SRC_PITCH therefore takes
effect for the probes of the next frame's first lines, traced in the blanking,
while the pixel pairs of the current frame's last band still use the old
pitch. A flip probe is looked up under the number of the armed buffer. A probe
whose buffer has no number is taken and dropped. That is a flip probe while no
flip is armed or before the armed buffer has been given a number, and a
lookahead probe of a frame whose buffer has none yet.

7. Panel Stream
===============

7.1 Chunks
----------

Every active line of an enabled eye produces four chunks, slice 0 to slice 3,
and the lines of a frame go out in order. A chunk holds exactly bpp × W bits,
with W = h_active / 4 the slice width, so 8W / 8 = W bytes at 8 bpp and
10W / 8 bytes at 10 bpp. A chunk starts on a beat boundary. Chunk byte n goes in
beat floor(n / 8) at byte lane n mod 8. TKEEP is all ones on every beat but the
last, which has TKEEP bits 0 to m − 1 set for its m valid bytes, and TLAST is
high on the last beat only. Chunks of one eye follow each other without other
data between them.

7.2 Timing
----------

The four chunks of line L are presented after the line's slice data has been
coded, 2W cycles after the encode slot of line L plus the encoder latency, or at
once for a missed line. Chunks wait for TREADY behind earlier chunks. Every line
is owed its four chunks whatever TREADY does, within the bound of section 7.5.

7.3 Frame CRC
-------------

FRAME_CRC holds the CRC-32 (IEEE 802.3 polynomial 0x04C11DB7, reflected, initial
value and final XOR all ones) of every valid byte of the eye's last complete
frame in stream order, TKEEP bytes only. It is updated when the frame's last
beat is accepted and reads zero until the first frame completes. The CRC
covers exactly the bytes sent. A dropped frame (section 7.5) sends none and
leaves FRAME_CRC unchanged, and so does a frame cut short, whose last beat is
never sent. Each start of frame restarts the CRC.

7.4 TUSER
---------

TUSER is valid on the first beat of a chunk and zero on every other beat. Its
fields are listed below.

=======  ===============  =============================================
Bits     Field            Meaning
=======  ===============  =============================================
0        start_of_frame   Line 0, slice 0
1        start_of_line    Slice 0
3:2      slice            Slice index
4        copy_above       Chunk is a copy-above chunk
5        bpp10            0 for 8 bpp, 1 for 10 bpp
9:6      epoch            Low 4 bits of the frame's epoch
21:10    line             Output line number
23:22    reserved         Zero
=======  ===============  =============================================

7.5 Stalls and Dropped Frames
-----------------------------

The packer queues its line commands as runs. A run is a sequence of
consecutive lines of one frame with the same copy-above flag. It holds the
frame tag, its next and last line, the chunk size, the bit rate, the epoch and
the start-of-frame and end-of-frame markers. A line joins the newest run when
it continues it and otherwise takes a free run. A new frame always starts a new
run, so chunks of the next frame keep their own start of frame, bit rate and
epoch while they wait behind a stall. The packer holds eight runs, and a run is
free again once its last line has begun.

The line buffer codes a line only while a run is free (section 9.1), so a
coded line always finds room and its chunks never stay behind in the encoders.
A copy-above line that can neither join the newest run nor take a free one
overflows the queue, and its frame is dropped whole:

* the frame's runs already queued are drained without output, and the chunks
  of its coded lines are read from the encoders and discarded;
* its later lines are discarded as they arrive;
* ``pack_regs_frame_dropped`` pulses for one cycle, one cycle after the
  overflowing line, and the eye's DROPPED_FRAMES counter counts one;
* the next frame's line 0 ends the drop and is queued, or overflows in turn
  and drops that frame.

The stream then goes on with the chunks queued before the dropped frame, and
the next chunk after them is a start of frame, where the decoder starts
afresh. A frame whose chunks have already begun on the stream when it
overflows is cut after the line being sent, counted as dropped, and has no
FRAME_CRC.

While TREADY is low no run is freed. The frame in progress when the stall
begins adds at most two runs (its coded lines and its copy-above lines), the
first frame start adds at most two and every later frame start one. From at
most two queued runs, which holds whenever the stream keeps up with the lines,
TREADY can therefore stay low across three frame starts without a dropped
chunk. This is the packer's stall bound, and it covers every stall of up to two
full frames (2 × V_TOTAL × H_TOTAL cycles). A longer stall drops whole frames
once a line finds no free run. Every frame start takes a run, so a stall across
more than eight frame starts always drops frames.
A stream that drains more slowly than lines arrive, with copy-above lines
between coded ones, takes a run at every change of the flag and can reach the
bound sooner.

8. Frame Timing and Configuration
=================================

8.1 Raster
----------

Each eye counts its raster in clock cycles. A line lasts H_TOTAL cycles and a
frame V_TOTAL lines, V_TOTAL_90 or V_TOTAL_72 by REFRESH72. Lines 0 to
v_active − 1 are active and the rest is vertical blanking. The encode slot of
line L is the first cycle of raster line L. That slot is the deadline of line L.
H_TOTAL must be at least 2W + 64 and JOB_LEAD at most the blanking time minus 16
lines.

ENABLE is shadowed, so it changes only through a COMMIT (section 8.5). When a
disabled eye takes a bank with ENABLE set, its raster starts in the next cycle
at the first line of vertical blanking, with a frame rollover in its first
cycle. An enabled eye that takes a bank with ENABLE clear at a rollover issues
no further band jobs, finishes the frame and stops at its first blanking line.
If it takes a bank with ENABLE set before that line, it stops there all the
same and starts again in the next cycle.

8.2 Bands and Jobs
------------------

A band is 16 active lines, so a frame has v_active / 16 bands. The job of band b
issues JOB_LEAD cycles before the encode slot of line 16b. Band 0 therefore
issues in the previous frame's blanking. The job issue of the frame's last band
is the frame rollover: from that cycle the eye's next band to issue is band 0
of the next frame, the live-per-frame registers and any pending commit are taken
for the next frame, and the mesh fetcher starts on the next frame's rows if
the bank taken has ENABLE set. A rollover that takes ENABLE clear starts no
mesh fetch, because the frame it prepares never runs. At every rollover, a raster start included, the texel cache also takes the buffer
that the next frame's band 0 will read, with the pitch of the next frame, so
that lookahead probes of its first lines are made in that buffer before its
first pixel pair arrives (section 6.5).

A raster configuration (H_TOTAL, V_TOTAL_90, V_TOTAL_72, ACTIVE, JOB_LEAD and
REFRESH72) taken at a rollover applies from the first active line of the next
frame, and the blanking before it runs with the old one. A change of REFRESH72
therefore changes the length of the next frame's blanking, not the current one,
and the band jobs of the next frame are timed from the old blanking and the new
JOB_LEAD and H_TOTAL. At a raster start the first blanking runs with the bank
that starts the eye.

8.3 Mesh
--------

The rows needed by each line are read ahead of it into a buffer of four rows.
Two rows serve the line that the pixel path is setting up, and the others hold
the rows ahead of it, so the prefetch trace (section 5.7) can read the rows of
lines up to LOOKAHEAD lines ahead, including the next frame's rows 0 and 1
during a frame's last band. A row is released once the pixel path has moved past
it and the trace no longer reads it. The rows of one frame are requested at a
time, and the next frame's once every row of the current one has been
requested. If the pixel path requests a line of the next frame first, the rows
of the current frame not yet requested are dropped, and rows already requested
keep their places until their last beat has arrived. The next frame's mesh is
read from the mesh base taken at the frame rollover, so a MESH_BASE write while
a band is in flight takes effect for the next frame as a whole. The base taken
is the last whole address (section 8.6).

8.4 Flips
---------

Writing BUF_BASE_HI arms a flip to the address {BUF_BASE_HI, BUF_BASE_LO}. The
flip is armed in the cycle after the write takes effect, the arming cycle. The
flip band is the first band whose job issues at least FLIP_LEAD cycles after the
arming cycle, with a FLIP_LEAD of zero taken as one. It is fixed in the arming
cycle and shown in FLIP_STATUS with FLIP_PENDING from the next cycle, so every
read accepted after the write's response has been taken sees it. Every band from
the flip band on reads the new buffer. A flip band beyond the current frame's
last band is band 0 or a later band of the next frame. A flip armed while
another is pending replaces it with a new flip band and counts FLIP_REPLACED. A
flip armed in the cycle of a band's job issue does not count that issue, and a
flip armed in the issue cycle of the pending flip band leaves that flip taken
and is not counted. A flip armed in the cycle of a rollover is timed with the
FLIP_LEAD of the frame that the rollover ends. Bands of a frame whose rollover
has not come yet are timed with the JOB_LEAD and H_TOTAL of the bank that the
eye would take at a rollover in the arming cycle.

FLIP_LEAD must be at most the frame time minus 17 cycles, and a flip band that
falls past a rollover must be one of bands 0 to 6 of that frame. The timing
checker flags an arming outside this range.

FLIP_LEAD resets to zero, so a flip is taken at the next band boundary. Such a
flip starts cold, and the first lines of the flip band can miss their
deadlines. A lead that covers the warm-up of the flip prefetch (section 6.4)
lets the flip band's first line find its tiles in the cache. The later lines of
the band are then fetched by the lookahead and by demand. Flip fills use only
the read beats that other reads leave spare (section 6.3), within the flip
limits of section 6.4, so the warm-up depends on the traffic of both eyes. At
full size with a chromatic barrel mesh and both eyes flipping together, the
budget gives about 12 to 17 line times under rotations of up to 20 degrees
between poses, and 19 to 27 line times in the barrel bands of an unrotated warp
(bands 7 to 14 and 121 to 127), where demand and lookahead leave the fewest
spare beats. These are estimates, not measured figures. A FLIP_LEAD of three
band times (79,920 cycles) covers them when the pose source sends the flip
band's first pose within one line time of the flip band being fixed. A later
pose shortens the warm-up by its delay, because the flip trace starts with that
pose.

Software flips an eye in the following order:

1. After the renderer's fence on the new buffer, it writes BUF_BASE_LO and then
   BUF_BASE_HI, which arms the flip.
2. It reads FLIP_STATUS for the flip band.
3. Within one line time (H_TOTAL cycles) of that read, it sends a pose for the
   flip band computed for the new buffer. A flip band in the next frame takes
   poses only after the eye's rollover (section 9.2), so that pose is sent
   within one line time of the rollover instead. The flip trace starts with
   this pose (section 5.7).
4. It refines the pose on later bands with newer poses as usual. A newer pose
   for the flip band or a later band, accepted before the flip band issues,
   restarts the flip trace with that pose.

A flip armed in an eye's start cycle or in the cycles after it follows the
same rule, with the first frame's bands timed from the start cycle (section
8.1). An eye started by a COMMIT is never armed in its start cycle, because the
COMMIT took the write of the cycle before it. An eye enabled again while it
stops starts in the cycle after its stop instead, and a BUF_BASE_HI write in
the cycle before that arms a flip in the start cycle.

The eye-buffer base in use when an eye starts is the last whole address
written. FLIP_PENDING clears when the eye starts, unless a flip is armed in the
start cycle.

8.5 Commit and Epochs
---------------------

The shadowed registers exist in three copies. Software reads and writes the
shadow copy. A COMMIT accepted while no commit is pending copies the shadow
registers of both eyes, with W_MIN, into the pending bank in its own cycle. Each
eye then takes the pending bank into its active bank, the configuration of the
frames it starts, as follows:

* an eye whose active bank has ENABLE clear takes it at once, in the COMMIT's
  cycle;
* an enabled eye takes it at its first frame rollover after the COMMIT's cycle,
  for the frame that rollover prepares, so a COMMIT in the cycle of a rollover
  is taken at the following one.

An eye that has not taken the pending bank yet runs with its active bank. When
the second eye takes it, the commit is applied: EPOCH increments, COMMIT_PENDING
clears, COMMIT_DONE sets and interrupt bit 8 sets. COMMIT_PENDING is set from
the cycle after an accepted COMMIT until then, and an accepted COMMIT that is
not applied in its own cycle clears COMMIT_DONE. With both eyes disabled a
COMMIT is applied at once, and its write response already finds it done.

A COMMIT written while COMMIT_PENDING is set, which includes the cycle in which
the last eye takes the pending bank, completes with SLVERR. It changes no bank,
counts one COMMIT_ERRORS and sets interrupt bit 9. Writes to the shadow
registers are allowed at any time and reach only the next accepted COMMIT.

Every frame carries the epoch of the bank it was started with, the number of
commits its eye had taken at the frame's rollover. An eye that has taken a
pending commit therefore runs with EPOCH + 1 until the other eye takes it too.
The low 4 bits of a frame's epoch travel with each of its band jobs, pixel
pairs, line commands and chunks, and appear in TUSER (section 7.4).

8.6 Live Registers and Frame Tags
---------------------------------

MESH_BASE_LO and MESH_BASE_HI, LIVE_CTRL (BPP10 and REFRESH72) and BORDER_COLOR
are live per frame. Each eye samples them at every frame rollover together with
its active bank, without a COMMIT and without a new epoch. A 40-bit address
(BUF_BASE or MESH_BASE) takes effect whole. A write of the low word is held in
its register and joins the address only when the upper word is written, so a
rollover or an eye start between the two writes uses the previous whole
address.

Each eye numbers its frames with a 2-bit frame tag that starts at 0 and
advances at every rollover, whether or not a commit is taken there. Every
per-frame value travels with the data of its frame, except the texel cache's
buffer number and the trace's source size, which the next frame's first lines
need before its first band arrives. The rollover copies the active bank and
the live registers into the eye's timing unit, which hands them on as follows:

* every band job carries the frame tag, the epoch, the output size, W_MIN and
  the source descriptor with pitch, size, border mode and border color;
* the mesh fetcher takes the mesh base and pitch with the frame tag and epoch
  at a rollover that takes ENABLE set;
* the texel cache takes the buffer base and pitch of the next frame's band 0
  with the frame tag at the rollover and keeps a buffer number for each of
  the two frames in flight, which the lookahead probes of a frame select by
  their frame tag (section 6.5);
* the prefetch trace takes the source size and border mode with the frame tag
  at the rollover for the next frame's lines traced before its bands arrive
  (section 5.7);
* every encode slot carries the line's frame tag, epoch and bit rate from the
  raster copy, which is replaced only at the first active line of the next
  frame.

A value taken at a rollover therefore never reaches the frame still being
encoded. In particular the last band of the old frame, whose lines are slotted
after the rollover, keeps the old bit rate, epoch and border color.

9. Band Deadlines and Poses
===========================

9.1 Deadline and Copy-Above
---------------------------

The warp writes line L into half L mod 2 of the eye's line buffer. That half is
free from the encode slot of line L − 1, or from the start of vertical blanking
for lines 0 and 1, until the slot of line L. At the slot, if every pair of line
L has been written, the four encoders code it. Otherwise, or when any encoder's
rate buffer lacks room for a full chunk, or when the packer has no free run
(section 7.5), the line is missed. A missed line goes out as four copy-above
chunks, counts one MISSED_LINES, sets the eye's line-missed interrupt bit, and
the rest of its pairs are dropped.

Pairs of a missed line that have already entered the texel cache are still
served by its data stage, because later pairs rely on the cache writes they
make, and the line buffer then discards them. At most 520 such entries remain
(512 in the request queue, 7 in the stages ahead of it and the pair offered at
the deadline). Each takes one data-stage cycle, plus one for every fill line
beyond the first that the entry allocated, and waits for its own fills as any
entry does. A line that follows
a miss therefore loses up to 520 cycles of its line time to hits of the missed
line, and at full size it keeps at least 1,145 of its 1,665 cycles. A line
that needs more than that after a miss is missed as well. The cache testbench
case ``cache_dr29_recovery`` measures the cycles lost behind a full queue of
hits.

A pair is written when its line and 2-bit frame tag match an open half. A pair
of a later line of the frame being slotted, or of the frame that follows it,
waits until its half opens. Every other pair is taken at once and discarded.
These are pairs of a line whose slot has passed and pairs of an older frame, so
a pair delayed past the next frame's first slot never stalls the warp path.
The frame that follows is named by the frame tag given with the start of
vertical blanking, because the tag skips a value when an eye stops and is
enabled again. Tags are compared modulo 4, so the rule holds for pairs up to
two frames old. The line buffer takes no pair in a slot or blanking-start
cycle.

9.2 Pose Acceptance and Selection
---------------------------------

A transfer with ``pose_valid`` and ``pose_ready`` high is taken. A transfer for
an eye whose active bank (section 8.5) has ENABLE low is taken and dropped,
without a count or interrupt, so the port never waits on a disabled eye. A
transfer for an enabled eye is rejected, counted in POSE_REJECTS and sets the
eye's pose-rejected interrupt bit when any of these holds:

* its sequence number is not newer than the eye's last accepted one, with
  newer meaning (seq − last) mod 2^16 in [1, 32767];
* its band is below the eye's next band to issue, or is the band whose job
  issues in that cycle (a frame's last band at its rollover included);
* its band is not below v_active / 16, taken from the frame being prepared or,
  while the eye's raster is stopped, from the ACTIVE register.

Otherwise it is written in one cycle into the eye's eight-entry table and
becomes the eye's last accepted sequence number. The new entry removes every
entry of its eye whose band is the same or later, because the new one would
always be selected before them. The entries of a table therefore have rising
bands, and the newest holds the highest. The rejection is reported on
``pose_regs_reject`` of the eye, a one-cycle pulse in the cycle after the
transfer.

After reset the last sequence number of each eye is absent. In the first cycle
that an eye's ENABLE is seen high, after reset or after it was low, the eye's
table is emptied and its last sequence number is marked absent. The first
transfer to the eye after either event is therefore in sequence whatever its
number, because the pose source may be anywhere in its sequence. A transfer in
that cycle is stored after the table is emptied, and a band issued in that
cycle selects no entry. An eye's ENABLE is first seen high in the cycle after
the COMMIT that enables it. That is the start cycle of its raster (section
8.1), except for an eye enabled again while it stops, which starts in the cycle
after its stop, so a transfer between that COMMIT and the stop is judged and
stored for the restarted frame. An eye that takes ENABLE clear at a rollover
is seen disabled from the next cycle, so a transfer in the rollover cycle is
judged as for an enabled eye.

After the reset ends, ``pose_ready`` is low only while the eye named by
``pose_eye`` is enabled, is not in its first enabled cycle, holds eight
entries, and ``pose_band`` is above the band of every entry, so the transfer
would remove none. It depends on ``pose_eye`` and ``pose_band`` in the same
cycle. A band-0 pose sent in every
blanking cycle therefore never waits, and each one replaces the last.

At the job issue of band b, among the entries accepted before that cycle, the
one with the highest sequence number and a band of at most b becomes H_b, and
every entry with a band of at most b is retired. If none qualifies, H_b is
H_{b−1}, which for band 0 is the last homography of the previous frame.

9.3 Line Homographies
---------------------

For every band job the pose unit sends the coordinate generator sixteen line
homographies, line 0 to line 15 of the band. Line l of band b uses

    H_line = H_prev + (H_b − H_prev) (l + 1) / 16

where H_prev is the homography selected for the band issued before b. H_prev
is H_b itself for band 0 and for the band at which a flip takes effect
(``band_job_t.flip``), because homographies of two different eye buffers are
never blended. Each coefficient is sent as the exact integer H_line × 16, a
36-bit two's complement value with four fraction bits more than the
coefficient's format of section 4.3. Line 15 of every band is 16 H_b.

Lines leave on the ``pose_coord_line_valid`` and ``coord_pose_line_ready``
handshake, each with its band job and line index (``coord_line_t``). A band's
first line is offered in the fourth cycle after its job issue and, while the
generator takes them, one line follows per cycle, also across bands. Each eye
holds the lines of four bands, so at most four bands of lines, counting the
band whose job issues, may be owed to the generator. Bands issue one band time
apart, so this holds whenever the generator keeps within three bands of the
issue. The two eyes are independent.

9.4 Prefetch Homographies
-------------------------

The pose unit gives each eye's coordinate generator two further homographies
for the prefetch trace, listed in the following table. Both are 32-bit
coefficients in the format of section 4.3 and change one cycle after the
transfer or event that sets them.

==========================  ======================================================
Output                      Value
==========================  ======================================================
``pose_coord_peek_valid``   High from the second cycle out of reset
``pose_coord_peek_hom``     The newest stored entry, or the last selected H_b when
                            the table has been emptied since the last store, and
                            the identity after reset
``pose_coord_flip_valid``   A pose for the armed flip has been stored
``pose_coord_flip_hom``     The newest such pose
``pose_coord_flip_new``     One-cycle pulse for each such pose
==========================  ======================================================

A flip is armed while ``timing_flip_valid`` is high, with its band in
``timing_flip_band``. A stored transfer is a pose for the flip when its band is
at or after the flip band and the flip band lies in the frame the transfer
targets, that is at or after the eye's next band to issue (band 0 in the
rollover cycle). A transfer in the flip band's issue cycle does not count.
``pose_coord_flip_valid`` clears when ``timing_flip_valid`` falls, which it
does once the flip band has issued, and when ``timing_flip_band`` changes
because a newer flip replaced the armed one.

10. Codec
=========

Every slice line is coded on its own into one chunk of exactly bpp × W bits,
with W the slice width. The line is cut into groups of three pixels, and each
group is coded in one of three modes: predicted, midpoint or flat. A rate
controller picks the quantizer of each group from the bits spent so far, and a
budget guard keeps enough bits back that the rest of the line always fits.
Encoder and decoder run the same state from the same bits, so a decoder that
follows this section reproduces the encoder's reconstruction exactly. All
state except the above line restarts at every slice line.

10.1 Color Transform
--------------------

Each pixel's 10-bit R, G and B are transformed losslessly by YCoCg-R:
Co = R − B, t = B + (Co >> 1), Cg = G − t, Y = t + (Cg >> 1), with arithmetic
shifts. Y is in [0, 1023], and Co and Cg are in [−1024, 1023]. The inverse is
t = Y − (Cg >> 1), G = Cg + t, B = t − (Co >> 1), R = B + Co, with each result
clamped to [0, 1023].

The three components are coded alike. Their ranges and constants are listed
in the following table, with k the component index used below.

===  =========  ==============  ========  ===========
k    Component  Range           Midpoint  Depth d
===  =========  ==============  ========  ===========
0    Y          0 to 1023       512       10
1    Co         −1024 to 1023   0         11
2    Cg         −1024 to 1023   0         11
===  =========  ==============  ========  ===========

10.2 Chunk Layout
-----------------

A chunk is a bit string written from the most significant bit of each byte to
the least, byte 0 first. Every multi-bit field is written most significant bit
first. The chunk starts with an 8-bit header whose first bit is the copy-above
flag and whose other seven bits are zero. A copy-above chunk is the header 0x80
followed by zeros.

A coded chunk (header 0x00) continues with the groups of the slice line in
order. Pixels 3g, 3g + 1 and 3g + 2 form group g, so a line has
G = ceil(W / 3) groups, and the last group holds the remaining n_g of one to
three pixels (n_g = 3 for every other group). Each group is a mode code
followed by the fields of its mode (section 10.5). The bits after the last group
are zero up to the end of the chunk. Because of the budget guard of section
10.8 the groups never need more than bpp × W − 8 bits, for any W that is a
multiple of 4.

10.3 Quantizer
--------------

Each group g has a quantization parameter qp_g from 0 to 12 (section 10.7),
and each qp selects a power-of-two step 2^s per component, with shift sY for Y
and a larger or equal shift sC for Co and Cg. The chroma offset sC − sY is part
of the table below. At qp 12 a midpoint group codes one bit per component, which sets the
reserve of the budget guard (section 10.8).

===  ====  ====
qp   sY    sC
===  ====  ====
0    0     0
1    0     1
2    1     2
3    2     3
4    3     4
5    4     5
6    5     6
7    6     7
8    7     8
9    7     9
10   8     9
11   8     10
12   9     10
===  ====  ====

Write h(s) = 2^(s−1) for s > 0 and h(0) = 0, and let >> be an arithmetic shift
(rounding toward minus infinity). Two quantizers are used:

* Predicted: for a source value x and prediction p, the residual is
  q = (x − p + h(s)) >> s and the reconstruction is p + q × 2^s, clamped to the
  component's range. q is not clamped.
* Midpoint: for a source value x and the component's midpoint m, the residual
  is q = (x − m) >> s and the reconstruction is m + q × 2^s + h(s). q always
  fits d − s bits in two's complement, and the reconstruction is always in
  range.

In both cases the error is at most h(s) in magnitude.

10.4 Prediction
---------------

Each component of pixel i is predicted from the reconstructed values of the
same component in the same slice: the left pixel a (pixel i − 1 of the line
being coded), the above pixel b and the above-left pixel c (pixels i and i − 1
of the above line). The rules are applied in this order:

* no above line and i = 0: the midpoint;
* no above line: a;
* i = 0: b;
* otherwise MED: min(a, b) if c ≥ max(a, b), max(a, b) if c ≤ min(a, b), and
  a + b − c otherwise.

The left pixel is always the final reconstruction of pixel i − 1, whatever
mode its group was coded in. The above line is the last coded (not
copy-above) line of the same frame and slice. Line 0 of a frame has none, and a
line whose coded lines above were all copy-above has none.

The left reference L_g of group g is the reconstructed pixel 3g − 1 for g > 0.
For g = 0 it is pixel 0 of the above line, or the midpoints (512, 0, 0) when
there is no above line.

10.5 Modes and Variable-Length Coding
-------------------------------------

The three modes, their codes and their costs in bits are listed in the
following table. P(Δ) is the length of a size prefix.

==========  ====  ==========================================  =====================================
Mode        Code  Fields                                      Cost
==========  ====  ==========================================  =====================================
Predicted   0     per component: size prefix, n_g residuals   1 + Σ_k (P(size_k − prev_k) + n_g × size_k)
Midpoint    10    per component: n_g residuals of d − s bits  2 + n_g × ((10 − sY) + 2 × (11 − sC))
Flat        11    none                                        2
==========  ====  ==========================================  =====================================

**Predicted mode** codes each pixel with the predicted quantizer at qp_g and
the prediction of section 10.4. The size of a residual q is 0 for q = 0 and
otherwise the smallest n with −2^(n−1) ≤ q ≤ 2^(n−1) − 1, so −1 has size 1,
1 and −2 have size 2, and sizes run up to 12. The size of component k of the
group, size_k, is the largest size of its n_g residuals. The fields are, for
Y, then Co, then Cg: the size prefix of Δ = size_k − prev_k, then the n_g
residuals of the group's pixels in order, each in size_k bits of two's
complement (no bits for size 0). The size prefix is a single 0 for Δ = 0, and
otherwise m ones, a zero and a sign bit (0 for Δ > 0, 1 for Δ < 0), where m is
the magnitude of Δ, so P(0) = 1 and P(Δ) = m + 2.

**Midpoint mode** codes each pixel with the midpoint quantizer at the group's
midpoint qp (section 10.8), whose shifts sY and sC set the field widths 10 − sY
for Y and 11 − sC for Co and Cg. The fields are, for Y, then Co, then Cg, the
n_g residuals of the group's pixels in order.

**Flat mode** has no fields. Every pixel of the group is reconstructed as the
left reference L_g.

The previous size prev_k is a state of the line that starts at 0 for every
component at group 0. After a predicted group it becomes the group's size_k,
after a midpoint group the field width that component k used in the group
(10 − sY or 11 − sC at the group's midpoint qp), and after a flat group 0.

The encoder chooses the mode of group g from its source pixels as follows:

1. Flat if every component of every pixel of the group is within the predicted
   quantizer's dead zone of the left reference at qp_g, that is
   (x − L_g + h(s)) >> s = 0 with s the component's shift at qp_g.
2. Otherwise predicted if its cost is at most the guard limit of section 10.8
   and at most the cost of a midpoint group at the group's midpoint qp.
3. Otherwise midpoint.

This is the mode of lowest cost, because flat (2 bits) is cheaper than any
predicted group (at least 4 bits) or midpoint group (at least 5 bits), and
where predicted and midpoint cost the same, predicted is taken. Both errors are
bounded by the same h(s), so the choice never trades quality for bits.

10.6 Decoder and Copy-Above
---------------------------

The decoder keeps the same above line per slice and the same line state as
the encoder: qp, fullness, used bits and previous sizes. For each group it
computes qp_g, the guard limit and the midpoint qp exactly as the encoder
does, reads the mode code and fields, and reconstructs every pixel as the
encoder does. It outputs the inverse transform of the reconstruction. A
predicted group whose cost exceeds the guard limit, a size outside 0 to 12 or
a nonzero header or padding bit is a stream error.

A copy-above line outputs the above line unchanged, or mid-gray (Y = 512,
Co = Cg = 0) if there is none, and leaves the above line unchanged. The next
coded line predicts from the same above line as the copy-above line did, and
on a frame's first line it predicts as a first line.

10.7 Rate Control
-----------------

The controller models a virtual buffer whose fullness F counts the bits spent
minus bpp bits for every pixel coded. The header is not counted. With cost_g the
bits of group g as coded, mode code included, F_0 = 0 before group 0 and
F_{g+1} = F_g + cost_g − bpp × n_g after group g.

qp_g uses F_{g−1}, the fullness before group g − 1, with F_{−1} = 0, so the
encoder has a whole group time to form it. The base qp is the
number of thresholds of the bit rate's table that F_{g−1} reaches
(F_{g−1} ≥ T_j). The thresholds are listed in the following table.

=====  ======================================================
bpp    T_1 to T_12 (bits)
=====  ======================================================
8      −192, −144, −104, −56, 8, 8, 32, 56, 104, 128, 128, 192
10     −160, −136, −40, −16, 8, 16, 40, 56, 88, 112, 128, 192
=====  ======================================================

The activity step refines the base qp by the texture of the group. When there
is an above line, the activity A is the largest minus the smallest Y of the
above line over pixels max(0, 3g − 1) to 3g + n_g − 1, and the step is −1 for
A < 38 and +1 otherwise. Without an above line the step is 0. qp_g is the base
qp plus the step, clamped to 0 to 12. A smooth group thus gets a finer step,
where its bits are cheap, and a textured group a coarser one.

Not every value of qp_g occurs in practice. Equal thresholds skip a base qp
(5 and 10 at 8 bpp), and the fullness seldom passes the upper thresholds,
because a group of three pixels never costs more than a midpoint group at qp_g,
which is below 3 × bpp from qp 9 up at 8 bpp and from qp 8 up at 10 bpp.
Coverage of the quantizer is therefore counted on the qp each group is coded
at, which is qp_g for predicted and flat groups and the midpoint qp for
midpoint groups. The guard reaches every qp up to 12 through the midpoint qp.

10.8 Budget Guard
-----------------

The guard keeps back, for every group still to be coded, the cost of a
midpoint group at qp 12. With B = bpp × W the chunk size in bits, write
M(qp, n) for the midpoint cost of n pixels at qp (section 10.5), so
M(12, n) = 2 + 3n, and let R_g be the sum of M(12, n_j) over the groups
j ≥ g, with R_G = 0. U_g is the bits used before group g, header included, so
U_0 = 8 and U_{g+1} = U_g + cost_g.

The limit of group g is B − U_g − R_{g+1}. A predicted group is allowed only if
its cost is at most the limit. The midpoint qp of group g is the smallest
qp' ≥ qp_g with M(qp', n_g) ≤ limit, which is qp_g itself unless the line is
short of bits. A flat group always fits.

The limit is never below M(12, n_g), because U_g + R_g ≤ B holds before
group 0 for every W that is a multiple of 4 and every mode choice keeps it, so
the midpoint qp always exists and the coded groups never pass B. On content
that overruns its rate, the guard turns groups into midpoint groups with
coarser steps until the line ends within its chunk.

10.9 Implementation Constraints
-------------------------------

The rules above are integer and use no divide. The tables are the qp table (13
entries), the two threshold tables (12 entries each) and the reserve R_g, which
can be kept as a count that falls by M(12, n_g) per group.

At one pixel every two cycles a group takes six cycles. The only loop from one
pixel to the next is a pixel's final reconstruction feeding the next pixel's
prediction as a. Within a group the predicted quantizer runs on the candidate
reconstruction of the pixel before. The residual q of the group's third pixel
can be formed in the first of its two cycles, so its size, the predicted cost
and the mode choice can be settled in the second, and the group's final
reconstruction, which is a selection among the predicted, midpoint and flat
results, is known before the next group's first pixel is predicted. Nothing
else in the choice depends on the group's own reconstruction. The midpoint
residuals, the flat test, the midpoint qp and the guard limit depend only on
the source, qp_g, L_g, U_g and R_{g+1}, which are all known at the start of
the group or one cycle later, and qp_g depends only on F_{g−1}, which is known
a full group before it is needed.

The activity of group g needs the above line's Y up to pixel 3g + 2 at the
start of the group, so the above line is read one group ahead. The fullness
stays within ±bpp × W and the used bits within bpp × W, which is 14 bits
signed and 13 bits at W = 540.

A group adds at most 151 bits, and the last group's bits are known in its
last cycle, so a line's chunk can be complete a fixed number of cycles after
its last pixel. The padding is all zeros and can be supplied on read instead
of written.

10.10 Test Set and Quality
--------------------------

The codec's tables were tuned on a fixed test set of lavfi content, the
case list ``codec_set`` of the test cases, rendered at 256 × 256 (W = 64) and at
2160 × 32 (W = 540). It stands for rendered eye buffers: smooth shading and
gradients, grain and dither of a few LSB on smooth content, text, zone plates
and test scenes. Full-scale noise, alternating extremes and a noise slice next
to a flat one are adversarial cases for the chunk bound, listed apart
(``codec_adversarial``) and reported apart. The PSNR of an image is taken over R,
G and B with peak 1023, and the quality figure is the mean of the per-image
PSNR.

The model's figures in dB on the test set, at each slice width and bit rate,
are listed in the following table.

==============  =========  ==========  =========  ==========
Image           W 64, 8    W 64, 10    W 540, 8   W 540, 10
==============  =========  ==========  =========  ==========
grad_linear     55.61      61.33       69.51      72.46
grad_radial     66.32      71.60       76.28      80.28
grad_circular   55.86      61.54       70.53      73.40
grad_sky        60.03      62.59       68.32      70.28
dither_ramp     57.97      61.40       68.05      70.38
grain_radial    60.34      64.74       67.69      73.82
grain_gray      61.49      66.23       70.72      75.75
grain_scene     14.67      17.90       17.89      21.54
text_dark       34.78      38.86       43.35      46.75
text_light      38.03      44.91       51.81      56.34
text_gradient   33.12      40.52       47.90      51.44
zone_low        47.32      52.94       56.84      63.17
zone_mid        29.34      33.32       37.82      42.03
zone_high       24.60      27.57       31.30      34.34
scene_testsrc2  27.76      37.07       43.02      45.73
scene_mandel    27.29      30.57       35.91      41.99
scene_bars      57.47      61.75       68.63      71.17
Mean            44.24      49.11       54.45      58.29
Target          40         46          40         46
==============  =========  ==========  =========  ==========

Two rendering effects are part of the fixed set. The lavfi geq filter wraps
values outside the 10-bit range instead of clipping them, so ``grain_scene``
carries impulse noise wherever the grain meets a saturated pixel, and it is the
weakest item. Its random() terms give the same value to R, G and B, so the
grain items and the adversarial noise item are gray, without chroma noise.
The model tests add full-scale color noise of their own for the chunk bound.

11. Concurrent Requests
=======================

The outcome of requests that meet on one resource is listed in the following
table.

=============================================  ===================================================
Requests                                       Outcome
=============================================  ===================================================
Pose accepted in the issue cycle of its band   Rejected as late and counted
Pose accepted in another band's issue cycle    Stored, not visible to that issue
COMMIT in the rollover cycle                   Taken at the next rollover
COMMIT while a commit is pending               SLVERR, no bank changes, counted in COMMIT_ERRORS
COMMIT in the cycle the last eye takes a bank  SLVERR, as while pending
Rollover between the two words of an address   Previous whole address used
Flip armed in a band-issue cycle               That issue does not count toward FLIP_LEAD
Register written and read in one cycle         Read returns the old value
Event and W1C clear of its bit in one cycle    Bit stays set
Counter event and clearing write in one cycle  Counter reads zero after the write
Two misses on one tile                         One fill, both requests served from it
Two channels of one pair on one tile           One fill, both channels served from it
Prefetch probe and pixel miss on one tile      One fill
Lookahead and flip probes both ready           Taken in turn
Pair and probe misses in one bank and cycle    Pair allocates first, probe waits
Probe without read ID, slot or queue entry     Probe waits, drops no tile
Flip probe miss in a set of four pinned lines  Tile dropped
Flip fill and another read both waiting        Other read issued first (section 6.3)
Fill move and read of one channel array        Data-stage read first, that channel's move waits
Lookup under a buffer number being scrubbed    Lookup waits until the scrub is done
Reset with fills outstanding                   No R beat of a read issued before the reset returns
=============================================  ===================================================
