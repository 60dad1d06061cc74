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
``m_axi_arid``               out    8      Read ID (section 6.3)
``m_axi_araddr``             out    40     Byte address
``m_axi_arlen``              out    8      Beats minus one, 1 or at most 15
``m_axi_arsize``             out    3      Always 5 (32 bytes)
``m_axi_arburst``            out    2      Always INCR (1)
``m_axi_arcache``            out    4      Always 4'b0011
``m_axi_arprot``             out    3      Always 3'b000
``m_axi_rvalid``             in     1      Read data valid
``m_axi_rready``             out    1      Read data ready, high whenever out of reset
``m_axi_rid``                in     8      Read ID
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

==============  ===========================================================
Interface       Ready behavior
==============  ===========================================================
AXI4-Lite AW    ``awready`` and ``wready`` are registered and independent
AXI4-Lite AR    ``arready`` is registered
AXI4 R          ``rready`` is high in every cycle out of reset
Pose            ``pose_ready`` depends combinationally on ``pose_eye``
Panel streams   ``tvalid`` never depends on ``tready``
==============  ===========================================================

2.3 Reset
---------

``rst_n`` is asserted asynchronously and released synchronously inside the
block through a two-flop synchronizer, so the logic leaves reset on the second
rising edge of ``clk`` after ``rst_n`` rises. The block has a single clock
domain, so this reset covers every unit.

While the logic is in reset, every valid and ready output is low:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``,
``s_axil_rvalid``, ``m_axi_arvalid``, ``m_axi_rready``, ``pose_ready`` and both
``tvalid``. No transfer is accepted or presented on any port and ``irq`` is low.
A reset discards all traffic in flight. The memory system must not return R
beats for requests issued before the reset, so the environment resets the
interconnect together with the block.

Every register returns to its reset value. Both eyes are disabled, the epoch is
zero, the pose tables are empty and every pose table's last sequence number is
marked as absent, so the first transfer to each eye is in sequence. The current
homography of each eye resets to the identity (section 5.2).

3. Register Map
===============

3.1 Access
----------

The registers are 32 bits wide at word addresses. Reads and writes may be
issued back to back, and AW and W may arrive in the same cycle or in either
order. A write with a byte strobe low leaves that byte unchanged. An access to
an address not listed below completes with SLVERR, and a read of such an
address returns zero. A write to a read-only register is ignored with OKAY. A
read issued in the same cycle as a write to the same register returns the value
before the write. Access types are RW (read and write), RO (read only), W1C
(write one to clear), WC (any write clears) and W1 (a one triggers an action,
reads as zero).

3.2 Register Classes
--------------------

Registers belong to one of the classes below.

================  ======================================================================
Class             Takes effect
================  ======================================================================
Shadowed          At the eye's next frame rollover after COMMIT (section 8.1)
Live per band     Eye-buffer base, at the flip band (section 8.2)
Live per frame    At the eye's next frame rollover, without COMMIT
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
0x00C    STATUS              RO      0x00000000    Status       0 COMMIT_PENDING, 1 COMMIT_DONE
0x010    IRQ_STATUS          W1C     0x00000000    Status       Bits in section 3.5
0x014    IRQ_ENABLE          RW      0x00000000    Live         Same bits as IRQ_STATUS
0x018    EPOCH               RO      0x00000000    Status       Applied commits
0x01C    COMMIT_ERRORS       WC      0x00000000    Status       COMMIT written while pending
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
0x20     BUF_BASE_LO         RW      0x00000000    Live band    31:6 address 31:6
0x24     BUF_BASE_HI         RW      0x00000000    Live band    7:0 address 39:32, a write arms a flip
0x28     MESH_BASE_LO        RW      0x00000000    Live frame   31:5 address 31:5
0x2C     MESH_BASE_HI        RW      0x00000000    Live frame   7:0 address 39:32
0x30     MESH_PITCH          RW      0x00000460    Shadowed     15:5 row pitch in bytes (1120)
0x34     LIVE_CTRL           RW      0x00000000    Live frame   0 BPP10, 1 REFRESH72
0x38     BORDER_COLOR        RW      0x00000000    Live frame   29:0 RGB, R in 9:0
0x3C     FLIP_LEAD           RW      0x0000D020    Shadowed     23:0 cycles (53280)
0x40     LOOKAHEAD           RW      0x00000003    Shadowed     3:0 lines
0x44     FLIP_STATUS         RO      0x00000000    Status       7:0 flip band, 8 FLIP_PENDING
0x48     MISSED_LINES        WC      0x00000000    Status       Lines sent as copy-above
0x4C     POSE_REJECTS        WC      0x00000000    Status       Pose transfers rejected
0x50     FILL_ERRORS         WC      0x00000000    Status       Fill responses with SLVERR or DECERR
0x54     MESH_ERRORS         WC      0x00000000    Status       Mesh bursts with SLVERR or DECERR
0x58     FLIP_REPLACED       WC      0x00000000    Status       Flips replaced before taken
0x5C     FRAME_CRC           RO      0x00000000    Status       CRC-32 of the last complete frame
0x60     FRAME_COUNT         RO      0x00000000    Status       Frames completed on the stream
=======  ==================  ======  ============  ===========  ==============================================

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
8      Commit done
9      Commit error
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
3. The transform is (U, V, W)(c) = H (Qx(c), Qy(c), 1), with H the band's
   homography.
4. The horizontal interpolation is (U, V, W) = ((32 − b) (U, V, W)(c) +
   b (U, V, W)(c + 1)) / 32.
5. The channel is valid when W ≥ W_MIN × 2^-16 and W > 0. Otherwise it is
   invalid and its output is the border color component.
6. A valid channel has the 16.8 coordinate codes cu = floor(256 U / W + 1/2)
   and cv = floor(256 V / W + 1/2), each saturated to [−2^23, 2^23 − 1].

The result is exact, so any correct implementation gives the same codes. The
hardware computes steps 1 to 4 in wide fixed point without loss and decides
the rounding of step 6 by the sign test at the midpoint.

5.3 Homography Selection
------------------------

Every line of band b uses H_b, the homography selected at the band's job issue
(section 9.2). Per-line interpolation between H_{b−1} and H_b is not built yet.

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

The ID assignment is listed below. Each ID has at most one burst outstanding,
and R beats of different IDs may arrive interleaved and in any order.

===========================  ====================================
ARID                         Requester
===========================  ====================================
{0, eye, mshr[5:0]}          Texel fill of MSHR mshr of the eye
{1, eye, 2'b00, slot[3:0]}   Mesh burst of the eye's fetch slot
===========================  ====================================

A fill response with SLVERR or DECERR on either beat counts one FILL_ERRORS
and sets the eye's fill-error interrupt bit, whether the fill was made for a
pixel or ahead of one by prefetch. The tile is then poisoned in the eye's
cache. Every channel whose footprint reads a texel of a poisoned tile from the
cache outputs the border color component, and each pixel with at least one
such channel is reported to the register block once as a poisoned pixel.
Texels that read as the border color in border mode do not count as read. A
tile stays poisoned until its cache line is replaced, and a later fill of the
same tile decides for the reads that follow it. A mesh burst with an error
counts one MESH_ERRORS and sets the mesh-error bit, and every channel of a
pixel whose cell uses the affected row is invalid (border color).

Address requests are arbitrated by deadline slack. Each eye reports the cycles
left until the encode slot of the line that its warp is on, the eye with less
slack wins, ties alternate, and an eye's mesh request goes ahead of its own
fills.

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
once for a missed line. Chunks wait for TREADY behind earlier chunks.

7.3 Frame CRC
-------------

FRAME_CRC holds the CRC-32 (IEEE 802.3 polynomial 0x04C11DB7, reflected, initial
value and final XOR all ones) of every valid byte of the eye's last complete
frame in stream order, TKEEP bytes only. It is updated when the frame's last
beat is accepted and reads zero until the first frame completes.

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

When ENABLE is set, the eye's raster starts at the first line of vertical
blanking with a frame rollover in its first cycle. When ENABLE is cleared, the
eye issues no further band jobs after its next frame rollover, finishes the
frame and stops at its first blanking line.

8.2 Bands and Jobs
------------------

A band is 16 active lines, so a frame has v_active / 16 bands. The job of band b
issues JOB_LEAD cycles before the encode slot of line 16b. Band 0 therefore
issues in the previous frame's blanking. The job issue of the frame's last band
is the frame rollover: from that cycle the eye's next band to issue is band 0
of the next frame, the live-per-frame registers and any pending commit are taken
for the next frame, and the mesh fetcher starts on the next frame's rows.

A raster configuration (H_TOTAL, V_TOTAL, ACTIVE, JOB_LEAD) taken at a rollover
applies from the first active line of the next frame, and the blanking before it
runs with the old one.

8.3 Mesh
--------

The rows needed by each line are read ahead of it into a buffer of three rows.
The next frame's mesh is read from the mesh base taken at the frame rollover, so
a MESH_BASE write while a band is in flight takes effect for the next frame as a
whole.

8.4 Flips
---------

Writing BUF_BASE_HI arms a flip to the address {BUF_BASE_HI, BUF_BASE_LO}. The
flip band is the first band whose job issues at least FLIP_LEAD cycles after the
arming write. It is shown in FLIP_STATUS with FLIP_PENDING from the cycle after
the write, and every band from it on reads the new buffer. A flip armed while
another is pending replaces it with a new flip band and counts FLIP_REPLACED. A
flip armed in the cycle of a band's job issue does not count that issue.

8.5 Commit and Epochs
---------------------

Writing COMMIT copies every shadowed register into the pending bank and sets
COMMIT_PENDING. Each enabled eye takes the pending bank at its next frame
rollover, a disabled eye at once, and when both have taken it COMMIT_PENDING
clears, COMMIT_DONE sets and EPOCH increments. A COMMIT written while one is
pending completes with SLVERR, changes nothing and counts COMMIT_ERRORS. A
COMMIT that lands in the cycle of a rollover is taken at the following one.

In this release the shadow and pending banks are not built. The shadowed
registers drive the eyes directly and are sampled at each frame rollover, a
COMMIT write increments EPOCH and sets COMMIT_DONE at once, COMMIT_PENDING
stays low, and the epoch field of every chunk is zero.

9. Band Deadlines and Poses
===========================

9.1 Deadline and Copy-Above
---------------------------

The warp writes line L into half L mod 2 of the eye's line buffer. That half is
free from the encode slot of line L − 1, or from the start of vertical blanking
for lines 0 and 1, until the slot of line L. At the slot, if every pair of line
L has been written, the four encoders code it. Otherwise, or when any encoder's
rate buffer lacks room for a full chunk, the line is missed. A missed line goes
out as four copy-above chunks, counts one MISSED_LINES, sets the eye's
line-missed interrupt bit, and the rest of its pairs are dropped.

9.2 Pose Acceptance and Selection
---------------------------------

A transfer with ``pose_valid`` and ``pose_ready`` high is taken. It is rejected,
counted in POSE_REJECTS and sets the eye's pose-rejected interrupt bit when any
of these holds:

* its sequence number is not newer than the eye's last accepted one, with
  newer meaning (seq − last) mod 2^16 in [1, 32767];
* its band is below the eye's next band to issue, or equals it in that band's
  issue cycle;
* its band is not below v_active / 16, taken from the frame being prepared or,
  while the eye's raster is stopped, from the ACTIVE register.

Otherwise it is written in one cycle into the eye's eight-entry table and
becomes the eye's last accepted sequence number. ``pose_ready`` is low only
while the table of the eye named by ``pose_eye`` holds eight entries.

At the job issue of band b, among the entries accepted before that cycle, the
one with the highest sequence number and a band of at most b becomes H_b, and
every entry with a band of at most b is retired. If none qualifies, H_b is
H_{b−1}, which for band 0 is the last homography of the previous frame.

10. Codec
=========

10.1 Color Transform
--------------------

Each pixel's 10-bit R, G and B are transformed losslessly by YCoCg-R:
Co = R − B, t = B + (Co >> 1), Cg = G − t, Y = t + (Cg >> 1), with arithmetic
shifts. Y is in [0, 1023], and Co and Cg are in [−1024, 1023]. The inverse is
t = Y − (Cg >> 1), G = Cg + t, B = t − (Co >> 1), R = B + Co, with each result
clamped to [0, 1023].

10.2 Chunk Layout
-----------------

A chunk is a bit string written from the most significant bit of each byte to
the least, byte 0 first. It starts with an 8-bit header whose first bit is the
copy-above flag and whose other seven bits are zero. A copy-above chunk is the
header 0x80 followed by zeros.

A coded chunk continues with the groups of the slice line. Pixels 3g, 3g + 1
and 3g + 2 form group g, and the last group holds the remaining one to three
pixels. A group is one mode bit (0 predicted, 1 midpoint) followed by, for each
of its pixels, the Y field of nY bits, then the Co and Cg fields of nC bits,
each in two's complement. Zero padding fills the chunk to bpp × W bits.

10.3 Quantizer
--------------

The field widths and quantizer steps depend only on the bit rate, as listed in
the following table.

====  ===  ===  =====  =====
bpp   nY   nC   qpY    qpC
====  ===  ===  =====  =====
8     3    2    3      5
10    5    2    2      5
====  ===  ===  =====  =====

For a component with field width n, a residual e is quantized with shift s as
q = (e + h) >> s with h = 2^(s−1) for s > 0 and h = 0 for s = 0, then clamped
to [−2^(n−1), 2^(n−1) − 1]. The clamp is recorded when it changes q. The
reconstruction is the reference value plus q × 2^s, clamped to the component's
range.

In predicted mode the reference is the prediction p of section 10.4, e = x − p
and s is the component's qp. In midpoint mode the reference is the midpoint
(512 for Y, 0 for Co and Cg), e = x − midpoint and s = d − n with d = 10 for Y
and 11 for Co and Cg.

10.4 Prediction
---------------

Each component is predicted from the reconstructed values of the same
component, left a, above b and above-left c, in the slice:

* no above line and no left pixel: the midpoint;
* no above line: a;
* no left pixel: b;
* otherwise MED: min(a, b) if c ≥ max(a, b), max(a, b) if c ≤ min(a, b), and
  a + b − c otherwise.

The above line is the last coded (not copy-above) line of the same frame and
slice. Line 0 of a frame has none, and a line whose coded lines above were all
copy-above has none.

10.5 Mode Rule
--------------

Group 0 of a slice line is coded in predicted mode. Group g > 0 is coded in
midpoint mode if group g − 1 was coded in predicted mode and clamped at least
one residual, and in predicted mode otherwise. The decoder reads the mode bit
and needs no rule.

10.6 Decoder
------------

The decoder keeps the same above line per slice. It reconstructs every pixel
exactly as the encoder does and outputs the inverse transform of the
reconstruction. A copy-above line outputs the above line unchanged, or mid-gray
(Y = 512, Co = Cg = 0) if there is none, and leaves the above line unchanged.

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
Flip armed in a band-issue cycle               That issue does not count toward FLIP_LEAD
Register written and read in one cycle         Read returns the old value
Event and W1C clear of its bit in one cycle    Bit stays set
Counter event and clearing write in one cycle  Counter reads zero after the write
Two misses on one tile                         One fill, both requests served from it
Two channels of one pair on one tile           One fill, both channels served from it
Prefetch probe and pixel miss on one tile      One fill
Fill move and read of one channel array        Data-stage read first, that channel's move waits
=============================================  ===================================================
