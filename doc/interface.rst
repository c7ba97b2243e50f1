Aflao-VPP interface specification
=================================

Aflao-VPP composes up to eight source layers into one output surface,
memory to memory. Software writes a job descriptor into memory and rings a
doorbell over APB. The block fetches and checks the descriptor, walks the
output in 64x32 tiles, runs one pass per contributing slot through an FP16
blender, and writes the finished tiles back over AXI. This document is what a
verification engineer needs: the ports, the registers, the descriptor, the
memory formats, the processing rules and the outcome wherever requests meet.
The processing model is the one configured by the VIC 5.1 configuration types
header (its SlotConfig, OutConfig, ClearRectStruct, TNRConfig and FilterConfig
structures and its enums); field names are kept where the meaning is kept.

Builds
------

===================== ============ ============
parameter             large        small
===================== ============ ============
slots                 8            4
pixels per clock      4            2
AXI data width        256 bits     128 bits
TNR                   yes          no
sparse mesh warp      yes          no
surface cache         64 KB        32 KB
miss tracker entries  32           16
===================== ============ ============

The BUILD register reports these values. A descriptor that asks for a feature
the build lacks fails its configuration check with code FEATURE.

Ports
-----

All ports are synchronous to ``clk`` (600 MHz). ``DW`` is the AXI data width.

============ === ====== ======================================================
port         dir width  description
============ === ====== ======================================================
clk          in  1      core clock, shared by APB and both AXI ports
rst_n        in  1      synchronous reset, active low, at least 16 cycles
paddr        in  12     APB4 byte address of a 32-bit register
psel         in  1
penable      in  1
pwrite       in  1
pwdata       in  32
pstrb        in  4      byte strobes of a write; bytes not strobed keep their value
pprot        in  3      ignored
prdata       out 32
pready       out 1      high in the access phase (no wait states), low in reset
pslverr      out 1      refused doorbell or misaligned doorbell address
arvalid      out 1      AXI4 read manager
arready      in  1
arid         out 9      see "AXI IDs"
araddr       out 40
arlen        out 8      at most 256 bytes per burst
arsize       out 3      always the bus width
arburst      out 2      always INCR
arcache      out 4      0011
arprot       out 3      000
rvalid       in  1
rready       out 1      high whenever out of reset
rid          in  9
rdata        in  DW
rresp        in  2
rlast        in  1
awvalid      out 1      AXI4 write manager
awready      in  1
awid         out 4      0 to 15
awaddr       out 40
awlen        out 8      at most 256 bytes per burst
awsize       out 3      always the bus width
awburst      out 2      always INCR
awcache      out 4      0011
awprot       out 3      000
wvalid       out 1
wready       in  1
wdata        out DW
wstrb        out DW/8   partial beats carry their strobes
wlast        out 1
bvalid       in  1
bready       out 1      high whenever out of reset
bid          in  4
bresp        in  2
irq          out 1      level, high while IRQ_STATUS is not zero
============ === ====== ======================================================

Bursts never cross a 4 KB boundary. W data of a burst is only sent once its
AW has been issued or in the same cycle, and the AW is only issued when the
whole burst's data is inside the block, so the write channel never waits on
the block. Every outstanding transaction has an ID that no other outstanding
transaction on the same channel uses.

AXI IDs
~~~~~~~

=============================== ==================================================================================
``arid``                        reader
=============================== ==================================================================================
``{0, entry[4:0], burst[2:0]}`` cache line fill ``entry`` of the miss tracker, burst number 0 to 7 within the line
``{1, 0000, tag[3:0]}``         descriptor and table reads
``{1, 0001, tag[3:0]}``         sparse mesh points
``{1, 0010, tag[3:0]}``         TNR previous frame
``{1, 0011, tag[3:0]}``         TNR previous alpha
``{1, 0100, tag[3:0]}``         TNR apron
=============================== ==================================================================================

A cache line row is split into two bursts where it crosses a 4 KB boundary,
so a line needs up to eight bursts (32Bx8: eight rows; 64Bx4: four rows of up
to two bursts; 128Bx2 and 256Bx1: up to four and two bursts). All bursts of a
line have distinct IDs and a miss tracker entry is freed only when every
burst of its line has returned.

Reset
~~~~~

``rst_n`` resets the whole block: the registers, the queue and every unit.
The integrator must reset the interconnect side of both AXI ports together
with the block, because the block does not remember a transaction across
reset: a write burst cut by reset is never completed and a read response
that arrives after reset would be taken for a new request's. Software that
must reset the block alone first aborts and waits for QUEUE_STATUS.ACTIVE to
fall. During reset no port accepts a transfer (``pready``, ``arvalid``,
``awvalid``, ``wvalid``, ``rready`` and ``bready`` are low). An APB access
that starts in the first cycle after ``rst_n`` rises completes normally and
sees the reset values.

Registers
---------

Registers are 32 bits wide at the byte offsets below. Reads of unmapped
offsets return 0 without an error; writes to read-only registers are ignored.
W1C bits clear where a 1 is written.

.. include:: regmap_tables.rst.inc
   :start-after: Register fields
   :end-before: Error codes

Interrupts: ``IRQ_RAW`` collects events; ``IRQ_STATUS`` reads
``IRQ_RAW & ~IRQ_MASK``, and writing ones to either clears those
``IRQ_RAW`` bits. ``irq`` is high while ``IRQ_STATUS`` is not zero. The mask
resets to all ones, so nothing interrupts until software unmasks it.

Warnings: each of the six stages has three sticky bits, set when an FP16 value
at that stage is positive infinity, negative infinity or NaN. ``IRQ_RAW.WARN``
is set when any ``WARN`` bit changes from 0 to 1.

Jobs
----

Doorbell and queue
~~~~~~~~~~~~~~~~~~

A write to ``DOORBELL`` queues a job whose descriptor is at
``{DOORBELL_HI, DOORBELL}``. The address must be 32-byte aligned; otherwise
the write gets ``pslverr`` and nothing is queued. The queue holds four jobs
that have not started. A doorbell write to a full queue gets ``pslverr``, the
job is not queued, ``REFUSED`` counts it and ``IRQ_RAW.REFUSED`` is set. Each
accepted doorbell takes the next 16-bit sequence number, shown beforehand in
``QUEUE_STATUS.NEXT_SEQ`` (0 after reset).

Fetch, checks and tables
~~~~~~~~~~~~~~~~~~~~~~~~

While a job runs, the front end fetches the next queued descriptor into a
pending copy and checks it. When the running job has completed, the pending
copy becomes the active configuration in one cycle, and the active
configuration does not change until that job completes. The new job's tables
(see "Tables") are fetched after the previous job has completed and before
the new job reads any pixel. Only the tables a job enables are fetched.

The configuration checks are listed with their codes below. All are
evaluated; the job reports the lowest code among the job-level checks, or, if
none fails, the lowest code of the lowest-numbered failing slot (with
``ERR_SLOT_VALID`` set). A job that fails a check, or gets an error response
on its descriptor or table reads, reads no pixel and writes nothing. The
running job is never affected by the next job's fetch or checks.

.. include:: regmap_tables.rst.inc
   :start-after: Error codes
   :end-before: Descriptor fields

Checks in detail:

* Rectangles must be in order (left < right, top < bottom): the target, the
  sub-frame when ``SubFrameEn``, every enabled slot's source and destination
  rectangles, and every clear rectangle selected by an enabled slot's mask.
* The target and every destination rectangle lie inside the output image; the
  sub-frame lies inside the target; a source rectangle lies inside its slot
  image (right and bottom at most width and height).
* Images fit their padded surfaces, and a plane's pitch holds a padded row.
* Subsampled formats: for a 4:2:0 slot the integer parts of the source corners
  and the destination corners are even in x and y; for 4:2:2 in x. The same
  holds for the target and sub-frame when the output is subsampled.
* Formats outside the supported list give FORMAT; other reserved codes
  (geometry mode 0, filter mode 3, FP16 mode 3, bit pad 3, alpha fill 3, 6
  and 7, blend factor codes beyond the menus, output hub codes 1 and 4 to 7)
  give RESERVED_ENUM, and line shape codes above 3 give LINE_SHAPE.
* Scale steps of an enabled scale-mode slot are at least one and at most
  0x40000 (4:1). 2D convolution requires steps of exactly 0x10000.
* DESTINATION alpha fill requires an output format whose alpha occupies
  whole bytes (the four ARGB8 orders and FP16 RGBA).
* TNR requires the target to equal the output image, sub-frames off and no
  output flip or transpose.
* FP16 sources require 1-tap filters and the YUV matrix and EOTF off.
* Plane addresses and pitches are multiples of 32 bytes.
* In the small build, slots 4 to 7 must be disabled, and TNR and the mesh
  mode are not available.

Running, completion and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job ends in one of four states: done, config error, bus error or aborted.
Jobs end and are reported strictly in doorbell order: a queued job whose
check or descriptor read has failed is reported only after every earlier job
has ended. When a job ends, ``LAST_STATUS``, ``LAST_TAG`` and
``LAST_CYCLES`` change together in one cycle and the matching ``IRQ_RAW`` bit
(DONE, ERROR or ABORTED) is set. ``LAST_STATUS.SEQ`` names the job, so
software can match reports to doorbells. The LAST registers hold only the
latest report, so when two jobs end within a few cycles (a done job followed
by a queued job that failed its checks) the first one is overwritten there.
Every report is also pushed, in the same cycle, into an eight-entry report
queue: ``REPORT_STATUS``, ``REPORT_TAG`` and ``REPORT_CYCLES`` show the
oldest unread report (``REPORT_STATUS.VALID`` set), ``QUEUE_STATUS.REPORTS``
counts the waiting ones, and writing 1 to ``REPORT_POP`` drops the oldest. A
pop and a report in the same cycle both take effect, so a pop makes room even
when eight are waiting. Otherwise a report that arrives while eight are
waiting is dropped, and ``REPORT_STATUS.LOST`` stays set until the next pop. Software that retires jobs in doorbell order
reads the queue. ``LAST_CYCLES`` counts from the
cycle the job becomes active to the cycle it completes; it is 0 for a job
that never became active.

An error response (SLVERR or DECERR) on a pixel, mesh or TNR read, or on a
write, ends the job in bus error with code READ_BUS or WRITE_BUS. A write to
``CTRL.ABORT`` ends the running job as aborted and discards every queued job;
discarded jobs are not reported one by one, and ``IRQ_RAW.ABORTED`` is set if
anything was ended or discarded. Error and abort take the same path: the tile
scheduler issues the remaining passes of the tile it has started and then no
more, passes already issued (up to eight, which can reach two tiles ahead)
run to the end, writes not yet issued on AXI are dropped, and the job
completes when every started tile has drained and no read or write is
outstanding. An aborted job can therefore still read for a few thousand
cycles, and it writes nothing that was not already issued. Read data that returned with an error is used as if it were
valid. After an error or abort the output inside the target is undefined;
memory outside it is untouched.

The next job runs normally after any of these ends.

Requests that meet
~~~~~~~~~~~~~~~~~~

=========================================== =====================================================
case                                        outcome
=========================================== =====================================================
doorbell write to a full queue              refused with ``pslverr``, counted, IRQ_RAW.REFUSED
abort while a descriptor is being fetched   the fetch completes and the job is discarded
abort with jobs queued                      all queued jobs are discarded, none is reported
abort with no job running or queued         no effect, no interrupt
doorbell during an abort                    queued normally; runs after the aborted job completes
error on a queued job's descriptor or table reported after every earlier job, in doorbell order
two slots reading one surface               they share cache lines; results as if read separately
overlapping source and destination surfaces result undefined (not checked)
back-to-back jobs                           each job sees every write of the jobs before it
APB access in the first cycle after reset   completes normally with reset values
two slots writing one output pixel          slot order decides: the higher slot blends last
=========================================== =====================================================

Descriptor
----------

The descriptor is 5,632 bytes, 32-byte aligned, little-endian. Multi-byte
fields are little-endian; bit fields are numbered within their 32-bit word.
Reserved bits must be zero and are ignored. Sections: header at 0x000,
output at 0x040, clear rectangles at 0x140, TNR at 0x180, filter at 0x300 and
eight slots of 0x240 bytes from 0x400. Addresses are 64-bit fields of which
bits 39:0 are used.

Fields of the reference structures that are not here: block-linear kinds and
heights, system-cache hints, CRC and Sobel outputs (not part of this block),
the output's padded sizes (the output plane pitches take their place), the
write cache's channel enables (the write arbiter weights take their place),
and the filter override bits and curve indices (coefficient tables and curves
always come from memory, through the table pointers).

.. include:: regmap_tables.rst.inc
   :start-after: Descriptor fields

Rectangles
~~~~~~~~~~

Left and top are inclusive, right and bottom exclusive. Destination, target,
sub-frame and clear rectangles are whole pixels (U14 in 16-bit fields);
source rectangles are U14.16. Image and padded sizes hold the size minus one.
Clear rectangle ``i`` applies to slot ``s`` when bit ``i`` of the slot's
``ClearRectMask`` is set.

Perspective matrix
~~~~~~~~~~~~~~~~~~

``PerspectiveMatrix`` holds nine signed 32-bit values m0 to m8, row major.
For the destination pixel (x, y) let X = x - DstLeft + 0.5 and
Y = y - DstTop + 0.5. Then u = m0 X + m1 Y + m2, v = m3 X + m4 Y + m5 and
w = m6 X + m7 Y + m8 (w = 1 when ``IPTMode`` is 0, affine), and the source
position is (u / w, v / w) in source pixels, with pixel centers at half
integers. Formats: m0, m1, m3, m4 are S7.24; m2, m5 are S17.14; m6, m7 are
S1.30; m8 is S3.28. Perspective is used with ``GeoTranMode`` 2 and the 4-tap
LDC filter. (Not built yet.)

Sparse mesh
~~~~~~~~~~~

With ``GeoTranMode`` 3 the source position comes from a mesh of points at
``MeshAddr``. A point is 8 bytes, the source x and y as S17.14 each; point
(i, j) is at ``MeshAddr + 8 (j SparseWarpMapSfcPad + i)``. The destination
rectangle is split into up to four regions per axis (``HorRegionNum``,
``VerRegionNum`` hold the count minus one) of ``horRegionWidth`` and
``verRegionHeight`` pixels (minus one); inside region r the points sit every
2^log2HorSpace_r pixels across and 2^log2VerSpace_r pixels down, starting at
the region's first pixel, and the point at the region's far edge is shared
with the next region. A pixel's position is the bilinear interpolation of the
four surrounding points. (Not built yet.)

Tables
------

Curves (EOTF per slot, tone curve per slot, and the job's PQ, inverse PQ and
OETF curves) follow the VSSLUT surface structure of the reference: four 8-byte
header words, then 513 entries (1,025 for the tone curve) of 8 bytes holding
R, G and B as 16-bit values and 2 unused bytes. Header word c (0, 1, 2 for R,
G, B) holds sixteen 3-bit fields lns_0 to lns_15 in bits 47:0; the input range
[0, 1) of that channel is split into sixteen equal segments and segment k has
2^lns_k intervals. The entries of segment k start at the sum of the
intervals of the segments before it. An input t (U0.16) picks segment k = t[15:12]
and f = t[11:0]; with n = 2^lns_k, the entry index is base_k + (f n >> 12)
and the fraction (f n) mod 4096. With interpolation the output is
e0 + (((e1 - e0) fraction + 2048) >> 12), otherwise e0. Indices past the
last valid entry use the last valid entry; with mirroring a negative input
uses its magnitude and negates the output.

The scaler coefficient table of a slot is 64 rows of 32 bytes: rows 0 to 31
hold the horizontal filter for phases 0 to 31 and rows 32 to 63 the vertical
filter. A row holds ten signed 16-bit coefficients (S10 values, sign
extended) that sum to 256; an N-tap filter uses the first N. It is fetched
only for scale-mode slots with a filter of more than one tap.

Pixel formats
-------------

An RGB format name lists components from the most significant bits of a
little-endian word. YUV formats keep luma and chroma in separate planes:
plane 0 holds luma (or the packed RGB pixels), plane 1 the interleaved U, V
pairs of a semi-planar format or the U samples of a planar one, and plane 2
the V samples of a planar format.

=============== ============= =====================================================================
format          codes         memory layout
=============== ============= =====================================================================
A8B8G8R8        31            bytes R, G, B, A
A8R8G8B8        32            bytes B, G, R, A
B8G8R8A8        33            bytes A, R, G, B
R8G8B8A8        34            bytes A, B, G, R
A2R10G10B10     40            32-bit word: A [31:30], R [29:20], G [19:10], B [9:0]
A16B16G16R16_F  121           8 bytes: R, G, B, A as FP16
Y8 / U8V8       61, 63, 67    luma bytes; chroma byte pairs, U then V
Y8 / U8 / V8    69, 70, 72    luma, U and V bytes
Y10 / U10V10    75, 77, 81    16-bit samples, value in bits 15:6; chroma pairs U then V
Y10 / U10 / V10 83, 84, 86    16-bit samples, value in bits 9:0
Y12 / U12V12    92, 94, 98    16-bit samples, value in bits 15:4; chroma pairs U then V
Y12 / U12 / V12 100, 101, 103 16-bit samples, value in bits 11:0
Y16 / V16U16    116, 117, 118 16-bit samples; chroma pairs U then V
Y16 / U16 / V16 126, 128, 125 16-bit samples
=============== ============= =====================================================================

The three codes of a YUV row are its 4:4:4, 4:2:2 and 4:2:0 variants, in
that order. Code 128 (planar 4:2:2 at 16 bits) is our own, because the
reference has no code for it. Samples of more than 8 bits are 16-bit
little-endian words, and the bits that do not hold the value are ignored.
The layouts are those of ffmpeg's nv24, nv16 and nv12, p410, p210 and p010,
p412, p212 and p012, and p416, p216 and p016 for the semi-planar rows, and of
yuv444p, yuv422p and yuv420p and their 10-, 12- and 16-bit little-endian
variants for the planar rows.

The sample (or chroma pair) in column x and row y of plane p starts at byte
``PlaneAddr[p] + y PlanePitch[p] + x b``, where b is the size of a sample
(1 or 2 bytes) or of a pair (2 or 4 bytes). With W = ``SlotImgWidth`` + 1 and
H = ``SlotImgHeight`` + 1, the chroma planes hold W x H samples for 4:4:4,
ceil(W / 2) x H for 4:2:2 and ceil(W / 2) x ceil(H / 2) for 4:2:0. Chroma
column k belongs to luma columns 2k and 2k + 1 (rows likewise for 4:2:0).
``SlotLumaSfcWPad`` and ``SlotLumaSfcHPad`` give the padded size of plane 0,
``SlotChromaSfcWPad`` and ``SlotChromaSfcHPad`` that of planes 1 and 2, each
in samples minus one. ``SlotChromaLocHoriz`` and ``SlotChromaLocVert`` give
the chroma siting: 0 co-sited with even luma, 1 halfway between even and odd
luma, 2 co-sited with odd luma.

The checks under "Fetch, checks and tables" cover every plane that a format
uses, with the chroma padded size for planes 1 and 2 and b as the bytes per
sample or pair. A YUV slot also fails with RESERVED_ENUM when a subsampled
axis has siting 3 or a ``ChromaUpLengthX`` (or ``Y``) of 0 or 3. Siting and
``ChromaUpLength`` of an axis that is not subsampled are ignored.

Reads
~~~~~

The block reads a plane only inside its padded size: rows 0 to the padded
height minus one, and in each row the bytes from 0 up to the end of the
32-byte word that holds the last byte of the padded width. Everything else,
including the rest of the pitch, may be a guard region. Reads of one slot may
reach any pixel of its padded planes, not just the source rectangle.

Processing
----------

Tiles and passes
~~~~~~~~~~~~~~~~

The tile grid starts at the target's top-left corner, in composition
coordinates before output flip and transpose; tiles are 64x32. A tile's box is
the tile intersected with the target, and with the sub-frame when
``SubFrameEn`` is set. Exactly the pixels inside tile boxes are written, each
once; memory outside the target (and the sub-frame) is never written. Tiles
that miss the sub-frame are skipped.

Slots blend in slot order within each pixel. A slot covers the pixels of its
destination rectangle that are not inside any clear rectangle selected by its
mask. A pixel covered by no slot takes the background.

Source sampling
~~~~~~~~~~~~~~~

In scale mode (``GeoTranMode`` 1) the destination offset d along the axis that
maps to source X is x - DstLeft, or DstRight - 1 - x with ``SlotFlipX``; with
``SlotTranspose`` source X follows the destination Y axis instead (y - DstTop,
or DstBottom - 1 - y with the flip). Source Y is handled the same way. The
source position is p = SrcLeft + d StepX + ((StepX - 0x10000) >>> 1) in
U14.16, with integer part i = p >> 16 and phase p[15:11]. A 1-tap filter
samples column i + 1 when the phase is 16 or more, else i. An N-tap filter
(N = 2, 5, 10) samples columns i - floor((N - 1) / 2) + k for k = 0 to N - 1
with the coefficients of the phase. Samples are clamped to the source box
[floor(SrcLeft), ceil(SrcRight) - 1], or, when ``SrcMaskPixelFillMode`` is 1,
a pixel whose position p lies outside [SrcLeft, SrcRight) takes the slot's
override color. Filtered values are (sum c_k s_k + 128) >> 8, clamped to
[0, 65535].

Unpack
~~~~~~

Every source pixel leaves the unpack unit as four 20-bit components in the
order R (V), G (Y), B (U), A, as in the reference's VSSLUT surface structure.
For fixed-point formats (RGB and YUV) a component is a signed two's-complement
code meaning code / 65535, so 1.0 is 65535. Codes straight from memory lie in
[0, 65535]; only upsampled chroma can leave that range. For FP16 RGBA the
component holds the FP16 bit pattern in bits 15:0 and zeros above.

An n-bit sample v is widened to 16 bits by zero padding, v << (16 - n), or by
MSB replication:

====== ========================
n      MSB replication
====== ========================
2      0x5555 v
8      257 v
10     (v << 6) | (v >> 4)
12     (v << 4) | (v >> 8)
16     v
====== ========================

``BitDepthUpConvMode`` 0 replicates for RGB formats and zero-pads for YUV
formats, 1 always pads and 2 always replicates. A format without alpha gets
alpha 65535, and so does every YUV format. Y goes to the G component, U to B
and V to R. FP16 sources keep their FP16 values, after the slot's
``SCFp16HandleMode``: KEEP leaves them, SET_ZERO turns every infinity and NaN
into +0, CLIP turns -Inf into -65504, +Inf into 65504 and NaN into +0. The
UNPACK warnings record infinities and NaNs seen before this handling.

Chroma upsampling
~~~~~~~~~~~~~~~~~

A YUV slot is sampled as a 4:4:4 image on the luma grid. For the luma pixel
in column x and row y of the source box (see "Source sampling"), the luma
component is the luma sample, and U and V are the chroma planes filtered to
that position, first vertically and then horizontally. An axis that is not
subsampled is not filtered: U and V are the chroma samples of column x (or
row y). RGB and FP16 slots have no chroma step, and their components leave
unpack as widened.

A subsampled axis uses the siting s (``SlotChromaLocHoriz`` for x,
``SlotChromaLocVert`` for y) and the length ``ChromaUpLengthX`` (or ``Y``).
For luma column x let Q = 2 x - s, the chroma position in quarter samples.
Then p = Q & 3 is the phase and:

* a 2-tap filter (length 1) reads chroma columns j and j + 1 with
  j = Q >> 2, and weights 256 - 64 p and 64 p;
* a 5-tap filter (length 2) reads chroma columns m - 2 to m + 2 with
  m = (Q + 2) >> 2, and weights c[p][0] to c[p][4].

Shifts of negative values round towards minus infinity. Rows are found the
same way from y. With siting 0, for example, an even luma column x takes
phase 0 (Q = 2 x) and an odd one phase 2, halfway between chroma columns
(x - 1) / 2 and (x + 1) / 2. With siting 1 the phases are 3 and 1.

The 5-tap weights c are S10 values. Without ``CupsCoeffOverride`` they are
the four-tap chroma interpolation filters of H.265 at quarter phases, scaled
to a sum of 256 (the VIC 5.1 configuration types header gives no defaults):

===== ===== ===== ===== ===== =====
p     c0    c1    c2    c3    c4
===== ===== ===== ===== ===== =====
0     0     0     256   0     0
1     0     -16   216   64    -8
2     -16   144   144   -16   0
3     -8    64    216   -16   0
===== ===== ===== ===== ===== =====

With ``CupsCoeffOverride`` set, c[p][k] is ``CupsFilterCoeff[p][k]`` of the
slot: the 16-bit field at slot offset 0x1E0 + 2 (5 p + k), of which bits 9:0
are taken as a signed value and bits 15:10 are ignored. The weights need not
sum to 256. The override applies to 5-tap filters of both axes; 2-tap filters
are always bilinear.

Taps outside the chroma box take the nearest sample inside it. The chroma box
is the part of the chroma planes that the source box covers: columns
floor(SrcLeft) >> 1 to (ceil(SrcRight) - 1) >> 1 and rows likewise when the
axis is subsampled (4:4:4 axes use the source box as it is). Taps therefore
never reach beyond the source rectangle's chroma, whatever the padded size.

The arithmetic, with chroma samples S widened as under "Unpack":

#. Vertical: for each chroma column t that a horizontal tap needs,
   V(t) = (sum over k of w_k S(t, row_k) + 128) >> 8, saturated to
   [-524288, 524287]. Without vertical subsampling V(t) = S(t, y).
#. Horizontal: C = (sum over k of w_k V(col_k) + 128) >> 8. Without
   horizontal subsampling C = V(x).
#. Clamp: with ``CupsOutputClampMode`` 0, C is clamped to
   [-98303, 163837] (the reference's [-1.5, 2.5)); with 1 to [0, 65535].
#. With ``Cups8bClamp`` set, every component of a YUV slot except alpha
   keeps only its upper bits: r = ((C + 128) >> 8) << 8, then r is lowered by
   256 if it lies above the clamp range and raised by 256 if it lies below.

Luma passes steps 3 and 4 as well, where only step 4 can change it. A 4:4:4
slot therefore differs from its widened samples only through
``Cups8bClamp``.

Chroma reads and rates
~~~~~~~~~~~~~~~~~~~~~~

Every footprint read of a YUV slot reads luma, and chroma comes from windows
of five chroma rows by 32 samples or pairs (16 pairs for semi-planar formats
of 10 to 16 bits) of each chroma plane. The unit keeps the last two windows
of each plane and reads a new one only when a footprint needs chroma outside
both. A footprint whose taps need more than five chroma rows (5-tap vertical
upsampling of 4:2:0 over four or five luma rows) needs two windows stacked.
The surface cache takes one read per clock, and the upsampler handles up to
three luma rows of a footprint per clock.

A pass at 1:1 or upscale reads new windows when its chroma rows change,
about two per plane for a 64-pixel tile row. With 2-tap vertical upsampling
of 4:2:0 at 1:1 that happens once in eight luma rows. With 5-tap it happens
once in two luma rows, or on every luma row with vertical siting 0, where
even and odd luma rows center on different chroma rows. A semi-planar slot
then spends up to 2 of every 18 read slots on chroma and a planar one up to 4
of every 20.

A warp quad reads its footprint and, in the worst case, one window per
chroma plane, or two per plane with 5-tap vertical upsampling. Its lanes'
taps span four or five luma rows, which take two clocks in the upsampler.

================================================ ============== ================
warp quad in one footprint (large build)         reads, worst   pixels per clock
================================================ ============== ================
RGB                                              1              4
YUV with its chroma in kept windows              1              2
semi-planar, 2-tap vertical or not subsampled    2              2
semi-planar 4:2:0, 5-tap vertical                3              1.3
planar, 2-tap vertical or not subsampled         3              1.3
planar 4:2:0, 5-tap vertical                     5              0.8
================================================ ============== ================

Input color
~~~~~~~~~~~

With every stage bypassed, a fixed-point code c becomes the FP16 value
RNE(c / 65535), correctly rounded to nearest even, so 65535 gives exactly
1.0. FP16 sources pass unchanged. Alpha is converted the same way.

Blender
~~~~~~~

Factors are integers F from 0 to 65536 meaning F / 65536. An FP16 alpha a is
turned into a factor by A16(a) = floor(clamp(a, 0, 1) 65536 + 1/2), NaN
giving 0. K1 and K2 (U0.16) widen to k + (k >> 15), so 0xFFFF means exactly
1.0. The product of two factors is (x y + 32768) >> 16 and one minus x is
65536 - x. The menus, with the reference's codes:

==== ================== ================== ================== ==================
code SrcFactC           DstFactC           SrcFactA           DstFactA
==== ================== ================== ================== ==================
0    K1                 K1                 K1                 K2
1    K1 dstA            K2                 K2                 1 - K1 srcA
2    1 - K1 dstA        K1 dstA            1 - K1 dstA        0
3    K1 srcA            1 - K1 dstA        0                  1
4    0                  1 - K1 srcA
5                       0
6                       1
==== ================== ================== ================== ==================

srcA is the source alpha, or ``OverrideA`` when ``UseOverrideA`` is set
(OverrideA becomes the FP16 value RNE(k' / 65536) with k' = k + (k >> 15)).
``UseOverrideR``, ``G`` and ``B`` replace the source component with the FP16
override; a pixel filled because it lies outside the source takes all four
overrides. dstA and dst are the values composed so far; for the first slot to
reach a pixel they are the background: ``BackgroundR``, ``G``, ``B`` as FP16
and alpha RNE(k' / 65536) of ``BackgroundA``.

Each output component is RNE_FP16(fs src + fd dst), computed exactly and
rounded once: color with the C factors, alpha with the A factors. An exact
zero is +0. If an operand is NaN, a product is infinity times zero, or the
two products are opposite infinities, the result is NaN (0x7E00); otherwise
an infinite product gives that infinity, and a finite sum beyond the FP16
range rounds to an infinity as round-to-nearest-even does. Subnormals are
kept. ``MaskR``, ``G``, ``B`` and ``A`` keep the destination component. The
BLENDER warnings record infinities and NaNs among the blended, unmasked
components.

Each pixel also keeps a fill alpha. When slot ``AlphaFillSlot`` blends the
pixel, the fill alpha becomes RNE(((K1' A16(srcA) + 32768) >> 16) / 65536) as
FP16; otherwise it is the background alpha.

Alpha fill and output
~~~~~~~~~~~~~~~~~~~~~

``AlphaFillMode`` chooses the output alpha: 0 OPAQUE gives 1.0; 1 BACKGROUND
gives the background alpha; 2 DESTINATION leaves the alpha bytes in memory
unwritten; 4 COMPOSITED gives the blended alpha; 5 SOURCE_ALPHA gives the fill
alpha. Colors are the blended values.

With OCSC0, OETF and OCSC1 bypassed (``OutgSrcSel`` OCSC0) the formatter takes
the FP16 values. For an n-bit fixed-point component, NaN gives 0, the value is
clamped to [0, 1] and code = round(v (2^n - 1)) is computed exactly with
``OutGRoundMode``: 0 truncates, 1 rounds half away from zero, 2 rounds half to
even. FP16 outputs store the FP16 values after ``OutGFp16HandleMode``.

Features specified here and not built yet are listed in the known issues.

Performance
-----------

The large build sustains four pixels per clock per pass: for four
overlapping ARGB8 layers at 1:1 on a 512x256 frame, with 200 cycles of read
latency and read data withheld a quarter of the time, the target is at least
3.5 pixel-layers per clock. The same target holds for four overlapping 8-bit
4:2:0 layers at 1:1 or upscale.
