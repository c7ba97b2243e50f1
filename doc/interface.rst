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
whole burst's data is inside the block. An AW is issued in the first cycle in
which ``awvalid`` shows it. While an issued AW still has data to send,
``wvalid`` is never low for more than two cycles in a row, so the first W beat
of a burst follows its AW by at most two cycles when the W channel was idle.
Every outstanding transaction has an ID that no other outstanding transaction
on the same channel uses.

AXI IDs
~~~~~~~

=============================== ==================================================================================
``arid``                        reader
=============================== ==================================================================================
``{0, entry[4:0], burst[2:0]}`` cache line fill ``entry`` of the miss tracker, burst number 0 to 7 within the line
``{1, 0000, tag[3:0]}``         descriptor and table reads
``{1, 0001, tag[3:0]}``         sparse mesh points
``{1, 0010, tag[3:0]}``         TNR previous frame, plane 0
``{1, 0011, tag[3:0]}``         TNR previous alpha
``{1, 0100, tag[3:0]}``         TNR apron with tags 0 to 7, chroma planes of the previous frame with tags 8 to 15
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
must reset the block alone first aborts and waits until QUEUE_STATUS.ACTIVE
and ABORTING both read 0. During reset no port accepts a transfer
(``pready``, ``arvalid``, ``awvalid``, ``wvalid``, ``rready`` and ``bready``
are low). An APB access that starts in the first cycle after ``rst_n`` rises
completes normally and sees the reset values.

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
resets to all ones, so nothing interrupts until software unmasks it. An event
that sets an ``IRQ_RAW`` bit in the cycle in which a W1C write clears it
leaves the bit set. Software clears ``IRQ_RAW`` before it drains the report
queue, so that a report arriving in between raises the interrupt again.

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
pending copy and checks it. Once the running job has completed, the pending
job's tables (see "Tables") are loaded. Only the tables a job enables are
fetched. A job starts when its tables have been loaded: it then leaves the
queue, QUEUE_STATUS.ACTIVE is set and LAST_CYCLES starts counting. In that
cycle the pending copy becomes the active configuration, which does not
change until the job completes. A job that fails its checks or its table
load never starts (LAST_CYCLES 0) and holds its queue place until it is
reported.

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
  CLEAR_RECT is a job-level check.
* The target and every destination rectangle lie inside the output image; the
  sub-frame lies inside the target; a source rectangle lies inside its slot
  image (right and bottom at most width and height).
* Images fit their padded surfaces, and a plane's pitch holds a padded row.
* Subsampled formats: for a 4:2:0 slot the integer parts of the source corners
  and the destination corners are even in x and y; for 4:2:2 in x. For a
  subsampled output the target and sub-frame edges are even in memory
  coordinates, as "Output formats" states.
* Formats outside the supported list give FORMAT; other reserved codes
  (geometry mode 0, filter mode 3, FP16 mode 3, bit pad 3, alpha fill 3, 6
  and 7, blend factor codes beyond the menus, output hub codes 1 and 4 to 7)
  give RESERVED_ENUM, and line shape codes above 3 give LINE_SHAPE.
* Scale steps of an enabled scale-mode slot are at least one and at most
  0x40000 (4:1). 2D convolution requires steps of exactly 0x10000.
* DESTINATION alpha fill requires an output format whose alpha occupies
  whole bytes (the four ARGB8 orders and FP16 RGBA).
* TNR requires the target to equal the output image, sub-frames off and no
  output flip or transpose; its further checks are listed under "TNR
  checks".
* FP16 sources require the YUV matrix and EOTF off.
* Filter modes and lengths (FILTER_TAPS): mode 1 (LDC) only with the warp
  modes (``GeoTranMode`` 2 and 3), modes 0 and 2 only with scale mode, and
  modes 1 and 2 only with ``FilterLengthX`` and ``FilterLengthY`` both 2.
* Color chain (code COLOR_CHAIN): a slot's L'M'S' to ICtCp, tone map,
  ICtCp to L'M'S' and inverse PQ stages require its PQ stage; OCSC1 requires
  the OETF; the FP16 RGBA output requires ``OutgSrcSel`` OCSC0. LUT modes 2
  and 3 and transfer selections 3 give RESERVED_ENUM. Reserved LUT modes and
  transfer selections are checked only for enabled stages.
* Plane addresses and pitches are multiples of 32 bytes.
* A mesh slot's ``MeshAddr`` is a multiple of 32 bytes and its
  ``SparseWarpMapSfcPad`` a multiple of 4 (ALIGNMENT); its regions add up to
  the destination rectangle and the pad holds a row of points (MESH_CONFIG),
  as "Sparse mesh" states.
* In the small build, slots 4 to 7 must be disabled, and TNR and the mesh
  mode are not available. An enabled slot 4 to 7 fails at slot level with
  FEATURE, naming the slot.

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
waiting is dropped, and ``REPORT_STATUS.LOST`` stays set until the next pop.
Software that retires jobs in doorbell order reads the queue.
``LAST_CYCLES`` counts from the cycle the job starts to the cycle it
completes. ``ERR_SLOT_VALID`` is clear for READ_BUS and WRITE_BUS. An aborted
job reports ``ERR_CODE`` 0 (NONE) without a slot.

An error response (SLVERR or DECERR) on a pixel, mesh or TNR read, or on a
write, ends the job in bus error with code READ_BUS or WRITE_BUS. A write to
``CTRL.ABORT`` ends the running job as aborted and discards every queued job;
discarded jobs are not reported one by one, and ``IRQ_RAW.ABORTED`` is set if
anything was ended or discarded. Error and abort take the same path: the tile
scheduler issues the remaining passes of the tile it has started and then no
more, passes already issued (up to eight, which can reach two tiles ahead)
run to the end, and writes not yet issued on AXI are dropped. An AW waiting
behind one that ``awready`` is holding has not been issued, so it is dropped
as well, while the held AW stays on the port and its data follows. No AW is
first offered, and no table read issued, later than 16 cycles after the
abort's APB write or the error response, except that table reads already
queued behind an AR that ``arready`` holds (at most four) follow it when
``arready`` rises. The job completes when every
started tile has drained and no read or write is outstanding. An aborted job
can still read for a few thousand cycles while its issued passes finish, and
it writes only bursts whose AW was issued. Read data that
returned with an error is used as if it were valid. After an error or abort
the output inside the target is undefined; memory outside it is untouched.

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
abort during a table load                   load stopped, reads in flight dropped, job discarded
error response during a table load          load stopped, job ends in bus error TABLE_BUS
job whose curve differs from the last job's every pixel uses the new job's curve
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
the write cache's channel enables (the write arbiter weights take their place),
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
S1.30; m8 is S3.28. Perspective is used with ``GeoTranMode`` 2.

The block computes the position in integers, in the steps below, and the
result is bit exact. The m values are taken as signed integers,
Xh = 2 (x - DstLeft) + 1 and Yh = 2 (y - DstTop) + 1, and sat33 clamps to
[-2^32, 2^32 - 1].

1. U = m0 Xh + m1 Yh + 2^11 m2 and V = m3 Xh + m4 Yh + 2^11 m5 are u and v in
   units of 2^-25, and W = m6 Xh + m7 Yh + 2^3 m8 is w in units of 2^-31.
   All three are exact (they fit in 49 bits).
2. Affine (``IPTMode`` 0): Pu = sat33(floor(U / 2^9)) and
   Pv = sat33(floor(V / 2^9)). The remaining steps apply to perspective.
3. If W <= 0 the pixel is invalid (see "Warp footprints"). Otherwise
   e = floor(log2 W), from 0 to 47, and the mantissa is
   M = floor(W 2^(23 - e)), so 2^23 <= M < 2^24.
4. The seed is R0 = SEED[k], where k = floor(M / 2^14) - 512 (bits 22:14 of
   M) and SEED[k] = round(2^23 / (1025 + 2 k)). For example SEED[0] = 8184,
   SEED[1] = 8168 and SEED[511] = 4098.
5. One Newton step gives D = 2^36 - M R0 and
   R1 = 2^11 R0 + floor(R0 D / 2^25), the reciprocal of M / 2^23 in units of
   2^-24 (R1 < 2^24).
6. Su = sat33(floor(U 2^(22 - e))) and Sv = sat33(floor(V 2^(22 - e))),
   which is an arithmetic right shift by e - 22 when e > 22 and a left shift
   otherwise.
7. Pu = floor(Su R1 / 2^24) and Pv = floor(Sv R1 / 2^24).

Pu and Pv are u / w and v / w in units of 2^-16 source pixels. A position
that saturates in step 2 or 6 keeps its sign and lies at least 2^15 pixels
from the origin, so it is outside every source rectangle.

Sparse mesh
~~~~~~~~~~~

With ``GeoTranMode`` 3 (large build only) the source position comes from a
mesh of points at ``MeshAddr``. A point is 8 bytes, the source x and then y,
each S17.14 in source pixels with pixel centers at half integers, like u / w.
Point (i, j) is at ``MeshAddr + 8 (j SparseWarpMapSfcPad + i)``. The mesh
starts at the destination rectangle's top-left pixel.

Along x the destination rectangle is split into regions. With
``NonFixedPatchEn`` 0 there is one region as wide as the rectangle with
spacing 2^s0, s0 = ``log2HorSpace_0``. With ``NonFixedPatchEn`` 1 there are
``HorRegionNum`` + 1 regions, region r being ``horRegionWidth[r]`` + 1 pixels
wide with spacing 2^sr, sr = ``log2HorSpace_r``, and the widths must add up to
the rectangle's width. The spacing field cannot encode anything outside 1 to
128 pixels. Region r has n_r = ceil(W_r / 2^sr) cells and owns point columns
c_r to c_r + n_r, where c_0 = 0 and c_(r+1) = c_r + n_r, so the last column
of a region is the first of the next. The mesh has N = c_last + n_last + 1
point columns. A last cell narrower than 2^sr still uses the weights of a
full cell. Rows are the same with ``VerRegionNum``, ``verRegionHeight`` and
``log2VerSpace_r``.

For the destination pixel (x, y), let dx = x - DstLeft, let r be the region
that holds dx, starting at pixel B_r, and t = dx - B_r. The pixel lies in
point column i = c_r + floor(t / 2^sr) with weight a = t mod 2^sr, and
likewise in point row j with weight b and spacing 2^ty. With P00, P10, P01
and P11 the x values (then the y values) of points (i, j), (i + 1, j),
(i, j + 1) and (i + 1, j + 1) as signed integers in units of 2^-14,

  Q = (P00 (2^sx - a) + P10 a) (2^ty - b) + (P01 (2^sx - a) + P11 a) b

is exact in units of 2^-(14 + sx + ty), where sx and ty are the log2
spacings of the pixel's column region and row region. Then
Pu = sat33(floor(Q 2^(2 - sx - ty))), and Pv likewise from the y values.

Mesh reads use the ``arid`` range of the mesh. For each pass the block reads
point rows j(top) to j(bottom) and point columns i(left) to i(right), where
top, bottom, left and right are the first and last rows and columns of the
pass's pixels in the slot's destination rectangle. It also reads row
j(bottom) + 1 when the spacing of the region holding the bottom row is above 1, and
column i(right) + 1 likewise, because a point of weight zero is never needed.
Each row is rounded out to whole 32-byte words and read in bursts of at most
256 bytes that never cross 4 KB. ``MeshAddr`` must be a multiple of 32 and
``SparseWarpMapSfcPad`` a multiple of 4 (ALIGNMENT otherwise).
``SparseWarpMapSfcPad`` must be at least N, and with ``NonFixedPatchEn`` 1 the
regions must add up to the destination rectangle (MESH_CONFIG otherwise).
Reads therefore stay inside the mesh's point rows of ``SparseWarpMapSfcPad``
points each. ``SparseWarpMapWidth`` and ``SparseWarpMapHeight`` are not used.
An error response on a mesh read ends the job with READ_BUS. The mesh of a
pass is read while earlier passes run, so a mesh surface that changes during
the job gives undefined results.

Tables
------

Curves
~~~~~~

A curve (EOTF and tone curve per slot, the job's PQ, inverse PQ and OETF
curves) follows the VSSLUT surface structure of the VIC 5.1 configuration
types header: four 8-byte header words, then 513 entries (1,025 for the tone
curve) of 8 bytes holding R, G and B as 16-bit values and 2 unused bytes.
Channel 0 uses the R field, channel 1 the G field and channel 2 the B field;
the tone curve uses only G. Header word c (0, 1, 2) holds sixteen 3-bit fields
lns_0 to lns_15 in bits 47:0 for channel c, and word 3 is ignored. Segment k
has n_k = 2^lns_k intervals and its entries start at base_k, the sum of n_j
over the segments j < k. N is the number of intervals of the table (512, or
1,024 for the tone curve), so entry N is the end of the curve.

=========== ============== ======== ======= =========================
curve       input          B        result  valid entries
=========== ============== ======== ======= =========================
EOTF        code, 16 bits  12       FP32    ``EotfValidEntryNum``
PQ (FITP)   light          20       P       all 513
tone        code, 24 bits  20       P       ``ToneMapValidEntryNum``
inverse PQ  code, 24 bits  20       FP32    all 513
OETF        light          20       code    all 513
=========== ============== ======== ======= =========================

EOTF and inverse PQ entries are FP16; PQ, tone and OETF entries are U0.16.
The result formats are described under "Input color": FP32 is a linear-light
value, P a PQ-domain value with 24 fraction bits and code a 16-bit output
code.

A code address is taken from a fixed-point value v with W fraction bits (16
for a source code, 24 for a P value). Let m = v for v >= 0; for v < 0,
m = -v with mirroring enabled and m = 0 without. If m >= 2^W the lookup is at
the end (index N, fraction 0). Otherwise the segment is k = m[W-1:W-4] and
the position f = m[W-5:0], a B-bit number, so the sixteen segments split
[0, 1) evenly.

A light address is taken from an FP32 value x and the curve's normalization
factor F (``FitpLutFpNorm`` or ``OetfFpNorm``, an integer read as U0.32).
NaN gives m = 0. For a negative x (sign bit set) m = -x with mirroring and
0 without; otherwise m = x. Then U = floor(m F), computed exactly; an infinite
m or U >= 2^32 looks up the end. The segments are octaves: U < 2^17 is
segment 0 with f = 8 U, and otherwise, with p the position of the leading
one of U (17 to 31), the segment is k = p - 16 and
f = floor((U - 2^p) 2^(20 - p)), a 20-bit number. Segment 15 therefore
covers [2^31, 2^32), segment 1 covers [2^17, 2^18) and segment 0 covers
[0, 2^17) evenly.

From k and f, with s = f n_k, the index is i = base_k + (s >> B) and the
fraction r = s mod 2^B. In direct mode (``EotfVssLutMode`` or
``OetfVssLutMode`` 1) the index is instead (m + h) >> 8 for a code address
and (U + 2^16 h) >> 24 for a light address, where h is 128 when
``EotfDirectRound`` or ``OetfDirectRound`` is set and 0 otherwise, and r = 0.
The end rule comes first, so in direct mode too an address at the end
(m >= 2^W, or an infinite m or U >= 2^32) takes index N. Let L be the last
valid index: valid entries minus one, capped at N, with a count of 0 meaning
N. The entries used are e0 = entry[min(i, L)] and e1 = entry[min(i + 1, L)].

With interpolation off (the curve's ``Interp`` bit clear) r is taken as 0.
Floors below are of signed values.

* P result: y = 256 e0 + floor(((e1 - e0) r 2^(20 - B) + 2^11) / 2^12).
* code result: y = e0 + floor(((e1 - e0) r 2^(20 - B) + 2^19) / 2^20).
* FP32 result: with E0 and E1 the exact values of e0 and e1 times 2^24
  (integers), V = 2^B E0 + (E1 - E0) r and y = RNE(V / 2^(24 + B)) rounded to
  FP32. A zero result is +0. When e0 or e1 is infinite or NaN, y is e0
  widened to FP32 exactly (a NaN keeps its sign and payload).

When the address came from a negative value with mirroring, the result is
negated: -y for P and code results and y with its sign bit flipped for FP32
results.

For example, with lns_k = 5 in every segment (512 even intervals), the 16-bit
code address m = 0x1234 gives k = 1, f = 0x234, s = 0x4680, i = 32 + 4 = 36
and r = 0x680.

Table loading
~~~~~~~~~~~~~

A curve is fetched when its stage is enabled in an enabled slot (EOTF in
either mode, tone curve), or in any enabled slot (PQ and inverse PQ, whatever
their transfer selection), or for the output (OETF). A read error on a table
read, or an abort, during the load of a job's tables stops the load within the
bound of "Running, completion and status": no table read is issued after that
bound, the reads already issued are waited for and their data is dropped, and
no table word is written after the cycle of the error response or of the
abort. The job then ends in bus error with code TABLE_BUS, with ``ERR_SLOT``
naming the slot of a per-slot curve (``ERR_SLOT_VALID`` set) and
``ERR_SLOT_VALID`` clear for a job curve, or is discarded with the other
queued jobs on abort. Tables are left partly written, which is harmless
because every job loads every table that it enables before it reads a pixel,
and a job never uses a curve loaded for another job.

Scaler coefficients
~~~~~~~~~~~~~~~~~~~

The scaler coefficient table of a slot is 64 rows of 32 bytes: rows 0 to 31
hold the horizontal filter for phases 0 to 31 and rows 32 to 63 the vertical
filter. A row holds ten signed 16-bit coefficients (S10 values, sign
extended) that sum to 256; an N-tap filter uses the first N. It is fetched
only for scale-mode slots with a filter of more than one tap, and used only
when ``FilterOverride`` is 1.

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

Surface cache
~~~~~~~~~~~~~

Each slot reads its planes through the surface cache in lines of 256 bytes
shaped by ``SlotCacheWidth``: 0 is 32 bytes by 8 rows, 1 is 64 by 4, 2 is
128 by 2 and 3 is 256 by 1. The shape changes speed only, never a result.
At job start the cache's ways (16 in the large build, 8 in the small build)
are divided among the shapes in use. A stream is one plane of an enabled slot
(one for the RGB and FP16 formats, two for semi-planar and three for planar
YUV), counted per slot even when slots share a surface. Every shape with a
stream gets one way, and each remaining way in turn goes to the shape with
the largest streams / (ways + 1), the lower shape code winning a tie. For
example, seven NV12 slots of shape 0 and one ARGB8 slot of shape 3 give
fifteen ways to shape 0 and one to shape 3, and in the small build three NV12
slots against one ARGB8 slot give seven and one. With seven ARGB8 slots of
shape 0 against one of shape 3, shape 3 gets two ways.

Source sampling
~~~~~~~~~~~~~~~

In scale mode (``GeoTranMode`` 1) the destination offset d along the axis that
maps to source X is x - DstLeft, or DstRight - 1 - x with ``SlotFlipX``; with
``SlotTranspose`` source X follows the destination Y axis instead (y - DstTop,
or DstBottom - 1 - y with the flip). Source Y is handled the same way. The
source position is p = SrcLeft + d StepX + ((StepX - 0x10000) >>> 1) in
U14.16, with integer part i = p >> 16 and phase p[15:11] (0 to 31). In this
coordinate column i has its center at i, so the sample point lies phase / 32
of the way from column i to column i + 1. Source Y gives the row j and its
phase the same way, with SrcTop and StepY.

The taps of an axis depend on its filter length (``FilterLengthX`` for
columns, ``FilterLengthY`` for rows):

====== ================================= ==========================
length taps (columns)                    coefficients
====== ================================= ==========================
1      i, or i + 1 when the phase >= 16  none
2      i, i + 1                          k = 0, 1 from the left
5      i - 2 to i + 2                    k = 0 to 4 from the left
10     i - 4 to i + 5                    k = 0 to 9 from the left
====== ================================= ==========================

Every tap is clamped on its own to the source box, columns to
[floor(SrcLeft), ceil(SrcRight) - 1] and rows to
[floor(SrcTop), ceil(SrcBottom) - 1], so near an edge several taps read the
edge pixel. The taps are then filtered as "Filters" describes.

For example, at 2:1 (StepX = 0x20000) with SrcLeft = 0, destination offset 3
gives p = 0x68000, so i = 6 and the phase is 16. A 5-tap filter takes
columns 4 to 8 with the phase-16 coefficients, and a 1-tap filter takes
column 7.

When ``SrcMaskPixelFillMode`` is 1, a pixel outside the source rectangle
takes the slot's override color instead, and its taps are not used. The
rectangle's fields are its edges while p has its pixel centers at integers,
so the pixel is inside when p + 1/2 (p + 0x8000) lies in [SrcLeft, SrcRight)
and the position along source Y plus 1/2 lies in [SrcTop, SrcBottom). For
example, at 2x up (StepX = 0x8000) from a source rectangle with edges 0 and
16, destination offset 0 has p = -1/4, so p + 1/2 = 1/4 is inside and the
pixel is not filled, while offset 32 has p + 1/2 = 16.25 and is filled.

Filters
~~~~~~~

The resampler filters each slot's taps in the mode chosen by
``PxlgFilterMode``: 0 separable polyphase (scale mode), 1 the 4x4 LDC filter
(warp modes) and 2 the 5x5 convolution (scale mode at 1:1). Components are
filtered one at a time, alpha included, with the same coefficients. A
component is the 20-bit word that unpack delivers: for fixed-point formats a
signed code in which 65535 means 1.0, for FP16 formats the FP16 value. Every
mode takes every source format.

**Tap sums.** Each filter is built from tap sums T(c, s) of taps s_k with S10
coefficients c_k. For fixed-point sources

    T(c, s) = sat(floor((sum c_k s_k + 128) / 256)),

where sat() saturates to the 20-bit range [-524288, 524287]. For FP16 sources
T is computed in block floating point:

1. Taps whose coefficient is 0 take no part. If no tap is left, T is +0.
2. If a tap left is NaN, or the products c_k s_k include both +Inf and -Inf,
   T is NaN (0x7E00). Otherwise, if a tap left is infinite, T is the infinity
   of sign(c_k) sign(s_k).
3. Every finite tap is m 2^(e - 25) with an 11-bit integer m (the hidden bit
   and the 10 fraction bits, or just the fraction for a subnormal) and e the
   biased exponent (1 for subnormals). E is the largest e among the taps.
4. Each tap is aligned to E with four guard bits and truncated toward minus
   infinity: A_k = floor(sign_k m_k 2^(4 - (E - e_k))), a 16-bit signed value.
5. S = sum c_k A_k is exact, and T is S 2^(E - 37) rounded once to FP16,
   to nearest with ties to even. An exact zero is +0, subnormal results are
   kept and a magnitude that rounds past 65504 gives an infinity.

**Coefficients.** ``FilterOverride`` (filter section) chooses the
polyphase coefficients of every scale-mode slot. When it is 0 the defaults
are used: the 2-tap filter of phase f is (256 - 8 f, 8 f), and the 5- and
10-tap filters come from the tables below, for the band of the axis' step
(StepX for the horizontal pass, StepY for the vertical pass): 1:1 for a step
up to 0x10000, 2:1 up to 0x20000 and 4:1 above. When it is 1, the slot's
scaler coefficient table is used (see "Tables"): row f for the horizontal
pass and row 32 + f for the vertical pass, coefficient k from the first N.
Every coefficient of the descriptor and the tables is the signed value of
bits 9:0 of its 16-bit field.

**Polyphase mode (0).** The horizontal pass runs first. For each tap row r_j
of the vertical filter it gives h_j = T(cx, row r_j at the column taps), with
cx the horizontal coefficients of the phase. The vertical pass then gives
T(cy, h_0 .. h_{N-1}). An axis with a 1-tap filter does no arithmetic: its
pass passes the one tap unchanged, so a 1-tap by 1-tap slot outputs the source
pixel, subject only to the final clamp. The h_j are 20-bit words of the same
kind as the source (a saturated code, or FP16 rounded once), so the horizontal
pass rounds once and the vertical pass rounds once. The output clamp under
"Bypass and clamp" applies to the vertical pass's result only. For example, a
fixed-point h_j of 170000 enters the vertical sum as 170000, and only the
final result is clamped to 163837 when ``PxlgOutputClampMode`` is 0.

**LDC mode (1).** Warp passes filter each pixel with 4x4 taps, the block
that "Warp footprints" places around the source position, with the phases
given there. The phase-f coefficients are GeoFilterCoeff[f][k] for f up to
16 and GeoFilterCoeff[32 - f][3 - k] above, the same for both axes and every
component. The horizontal pass filters the four rows with the X phase and the
vertical pass filters the four results with the Y phase, as in mode 0.

**2D convolution (2).** The slot is in scale mode at 1:1 with 5-tap filters
on both axes. The center tap is (i, j), the phases are ignored, and the 25
taps at columns i - 2 to i + 2 and rows j - 2 to j + 2 are clamped as in
scale mode. Tap (a, b), with a and b the column and row offsets from the
center, takes the coefficient named by abs(a) and abs(b):

============ ============ ============ ============
abs(a)       abs(b) = 0   abs(b) = 1   abs(b) = 2
============ ============ ============ ============
0            c0           c1           c3
1            c1           c2           c4
2            c3           c4           c5
============ ============ ============ ============

with c0 to c5 from ``GeoFilterCoeff2D``. With S = sum C P over the 25 taps,
F = ``FilterAdjustFactor`` (256 means 1.0) and L = ``Log2CoeffSum``, a
fixed-point component becomes g = floor((F S + 2^(7 + L)) / 2^(8 + L)),
saturated to 20 bits. For an FP16 source S is the block floating point sum of
step 5 above and g is F S 2^(E - 37 - L) rounded once to FP16.

Bit c of ``EdgeEnhanceEn`` turns component c (0 R or V, 1 G or Y, 2 B or U)
into edge enhancement, which adds a cored and limited g to the center pixel P:
d = 0 when abs(g) < ThreshLow, otherwise d = g clipped to [-ThreshHigh,
ThreshHigh], or d = g when ``FilterThreshHigh`` is 0. The output is P + d,
saturated to 20 bits. ThreshLow and ThreshHigh are ``FilterThreshLow`` and
``FilterThreshHigh`` times 16 for fixed-point sources, and the same fields
divided by 4096 for FP16 sources, where g and d stay exact and P + d is
rounded once to FP16 (P counts as a tap for E and the special values, and
takes part as its aligned value A). Alpha and components without the bit get
g.

**Bypass and clamp.** With ``PxlgFilterBypassEn`` every mode outputs one tap
with no arithmetic: the 1-tap choice of each axis in modes 0 and 1 (tap 1 of
the block below phase 16, else tap 2) and the center tap in mode 2. For
fixed-point sources the output of every mode, the bypass and 1-tap by 1-tap
slots included, is finally clamped by ``PxlgOutputClampMode``: 0 to
[-98303, 163837], which is [-1.5, 2.5), and 1 to [0, 65535]. FP16 outputs
keep their whole range.

.. include:: rsmp_coef_tables.rst.inc

Warp footprints
~~~~~~~~~~~~~~~

In the warp modes (``GeoTranMode`` 2 and 3) each destination pixel gets the
sample point sx = Pu - 2^15, sy = Pv - 2^15 in units of 2^-16 source pixels,
so that integer values fall on pixel centers as p does in scale mode. The
slot's flips, transpose and scale steps are not used. Along x,
r = sx + 2^10 is the point rounded to the nearest 1/32 pixel,
i = floor(r / 2^16), and the phase is bits 15:11 of r. The 4-tap LDC filter
takes columns i - 1 to i + 2 with the coefficients of that phase, and rows
follow from sy in the same way. For example sx = 0x2_7C00 (2.484375) gives
r = 0x2_8000, columns 1 to 4 and phase 16.

Outside the source rectangle the scale-mode rules hold, per tap and per
pixel:

* A tap column or row outside the source box [floor(SrcLeft),
  ceil(SrcRight) - 1] x [floor(SrcTop), ceil(SrcBottom) - 1] is replaced by
  the nearest one inside it.
* With ``SrcMaskPixelFillMode`` 1 a pixel takes the slot's override color
  unless sx + 1/2 lies in [SrcLeft, SrcRight) and sy + 1/2 in
  [SrcTop, SrcBottom).
* A perspective pixel with W <= 0 is invalid and takes the override color
  whatever ``SrcMaskPixelFillMode`` says.

A quad of PPC pixels is read as one 8x5 footprint when the 4x4 tap blocks of
its pixels fit in one: after each pixel's first tap column is clamped to
[floor(SrcLeft) - 3, ceil(SrcRight) - 1], the first columns span at most 4,
and the first rows, clamped likewise, span at most 1. Otherwise the quad is
split into as many footprints as it needs, at most PPC, and each footprint
takes one clock. At four pixels per clock a quad fits for any rotation up to
19 degrees at 1:1, and for horizontal minification up to 4:3.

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
UNPACK warnings record infinities and NaNs seen before this handling, in
exactly the source pixels that the filter taps of covered, unfilled
destination pixels read (after clamping to the source box): the taps of the
polyphase filter or the 5x5 block of the convolution in scale mode, and the
4x4 block of LDC taps in warp mode. With ``PxlgFilterBypassEn`` that is the
one tap the bypass outputs (see "Filters").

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

Input color takes every source component as a 20-bit word and works in three
number domains:

* code: a fixed-point source value v, the signed 20-bit code itself (65535
  means 1.0; negative values and values above 1 are kept);
* FP32: a linear-light value in IEEE binary32, used from the EOTF to the PQ
  stage and from the inverse PQ to the end;
* P: a PQ-domain value, a signed 28-bit integer p meaning p / 2^24.

The stages run in the order of the table below, each enabled by its slot bit
or bypassed. A bypassed stage passes its input unchanged. Alpha passes every
stage unchanged apart from the domain change.

================== ================= ====== ======= ==============================
stage              enable            input  output  with
================== ================= ====== ======= ==============================
YUV to RGB         ``FmtMatEn``      code   code    ``FmtMatCoeff``
EOTF               ``EotfEn``        code   FP32    EOTF curve
domain change      always            code   FP32    F(v), alpha too
RGB to LMS         ``FitpCsc0MatEn`` FP32   FP32    ``FitpCsc0MatCoeff``
PQ                 ``FitpLutEn``     FP32   P       PQ curve
L'M'S' to ICtCp    ``FitpCsc1MatEn`` P      P       ``FitpCsc1MatCoeff``
tone map           ``ToneMapEn``     P      P       tone curve
ICtCp to L'M'S'    ``BitpCsc0MatEn`` P      P       ``BitpCsc0MatCoeff``
inverse PQ         ``BitpLutEn``     P      FP32    inverse PQ curve
LMS to RGB         ``BitpCsc1MatEn`` FP32   FP16    ``BitpCsc1MatCoeff``
output             always            FP32   FP16    RNE to FP16
================== ================= ====== ======= ==============================

The domain change turns a code v (color and alpha) into F(v) = RNE(v / 65535)
rounded to FP16 and held exactly in FP32, so 65535 gives exactly 1.0 and
-98303 gives -1.5; FP32 values (after the EOTF) and FP16 sources pass. The
output rounds an FP32 value to FP16 with round to nearest even; a magnitude
of 65520 or more gives an infinity. A NaN keeps its sign and the upper ten
bits of its payload; if those are all zero, the result is the quiet NaN with
the top payload bit set. With every stage bypassed a code
therefore becomes F(v), and FP16 sources pass unchanged.

The PQ and inverse PQ stages look up the job's curves when their transfer
selection (``FitpLutTfsel``, ``BitpLutTfsel``) is 0 or 1. The two values
work alike, as the curve itself holds PQ or HLG. Selection 2 (direct)
replaces the curve by a scaling:

* PQ, direct: the light address of x with ``FitpLutFpNorm`` gives U as in
  "Curves" (NaN and negative values without mirroring give 0), and the
  result is p = floor(U / 256), or 2^24 for a lookup at the end. A value that
  was mirrored gives -p. ``FitpLutInterp`` has no effect.
* inverse PQ, direct: the code address of p gives m as in "Curves" (the end
  is not applied, so m is the magnitude itself). With S the FP16 value of
  ``BitpLutFpScale``, the result is y = RNE(m S / 2^24) rounded to FP32,
  computed exactly, with a zero result as +0, and y with its sign bit flipped
  when mirrored, as for a curve.
  An infinite or NaN S gives S widened to FP32, like a non-finite curve
  entry. ``BitpLutInterp`` has no effect.

With ``BitpCsc1MatEn`` set, a finite FP16 result of LMS to RGB whose
magnitude is below T 2^-13, where T is ``BitpCsc1NoiseThreshold`` (U3.3 in
units of 1/1024), becomes +0 before the handling mode and the warnings.
T = 0 disables this.

Channels 0, 1 and 2 are R, G and B (L, M, S; Cp, I, Ct, as in the VSSLUT
surface structure), so the ICtCp matrices produce Cp in row 0, I in row 1
and Ct in row 2. The configuration check rejects (code COLOR_CHAIN) a slot
that enables the L'M'S' to ICtCp, tone map or ICtCp to L'M'S' stage, or the
inverse PQ, without the PQ stage, or the PQ stage without the inverse PQ, so
a stage never receives a value of another domain. FP16 sources may not enable
the YUV matrix or the EOTF (code FP16_FILTER).

Matrices
~~~~~~~~

Coefficients C[i][j] are signed 32-bit integers read as S5.16 (65536 means
1.0); output i uses row i, inputs x0 to x2 and the offset column j = 3.

A fixed-point matrix (code or P values, W = 20 or 28 bits) computes
a = C[i][0] v0 + C[i][1] v1 + C[i][2] v2 + 65536 C[i][3]
exactly and gives floor((a + 32768) / 65536), saturated to the W-bit signed
range. An offset of 65536 therefore adds 1.0 on the code's or the P value's
own scale (65536 codes, or 2^16 / 2^24 of a P value).

A floating-point matrix (FP32 inputs) computes C[i][0] x0 + C[i][1] x1 +
C[i][2] x2 + C[i][3] exactly, each coefficient meaning C / 65536, and rounds
once with round to nearest even: to FP32 for RGB to LMS and to FP16 for LMS to
RGB and OCSC0. A result of magnitude 65520 or more becomes an infinity in
either format, as an FP16 overflow would. For FP32 the test is on the result
rounded to FP32, so an exact sum just below 65520 that rounds to 65520 also
gives an infinity. An exact zero is +0. If an input is NaN, an infinite input
meets a zero coefficient, or two products are opposite infinities, the output
is NaN (0x7E00 in FP16, 0x7FC00000 in FP32); otherwise an infinite product
gives that infinity.

Tone map
~~~~~~~~

The tone map works on the P values I (channel 1), Ct (channel 2) and Cp
(channel 0). Let t = min(max(I, 0), 2^24 - 1). The tone curve, looked up
with the code address of I (so a negative I reads entry 0 and I >= 2^24 the
end, without mirroring), gives T. The output I is T.

The ratio R (U1.16) follows ``ToneMapCcFactormode``, with
Q(a, b) = floor(65536 a / b):

==== ========================== ===============================================
mode ratio                      when the divisor is 0
==== ========================== ===============================================
0    Q(min(t, T), max(t, T))    65536
1    Q(T, max(t, T))            65536
2    min(Q(T, t), 131071)       65536 if T = 0, else 131071
3    65536
==== ========================== ===============================================

Here T is taken as max(T, 0). For a region with weights w0, w1 (U1.8) and
threshold h (U0.8) the factor is
G = floor((w0 R + w1 max(R - 256 h, 0) + 128) / 256), a U3.16 value. With
x = t >> 10 (14 bits) and the region bounds ``Tmo_lt_end``,
``Tmo_mt_start``, ``Tmo_mt_end`` and ``Tmo_ht_start`` read as 16-bit
integers, the factor is chosen by the first rule that holds:

* x <= lt_end: the low-tone factor G_lt;
* x < mt_start: the blend of G_lt and G_mt with d = mt_start - lt_end and
  a = ((x - lt_end) floor(2^24 / d)) >> 8;
* x <= mt_end: G_mt;
* x < ht_start: the blend of G_mt and G_ht with d = ht_start - mt_end and
  a = ((x - mt_end) floor(2^24 / d)) >> 8;
* otherwise the high-tone factor G_ht.

A blend of Ga and Gb is Ga + floor(((Gb - Ga) a + 32768) / 65536). The
outputs are Ct' = floor((Ct G + 32768) / 65536) and Cp' likewise, both
saturated to the 28-bit range.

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
alpha. Colors are the results of the output color stage that ``OutgSrcSel``
selects (see "Output color").

For an n-bit fixed-point component the formatter takes an FP16 value v (NaN
gives 0), clamps it to [0, 1] and rounds q = v (2^n - 1), computed exactly,
with ``OutGRoundMode``: 0 truncates, 1 rounds half away from zero, 2 rounds
half to even and 3 rounds stochastically. A code c is clamped to [0, 65535]
and gives q = c (2^n - 1) / 65535 with the same modes. This quotient is never
a tie because 65535 is odd, so modes 1 and 2 agree on codes. Alpha is always
FP16 at the formatter. FP16 outputs store the FP16 values after
``OutGFp16HandleMode`` and are not rounded.

Stochastic rounding gives code = floor(q + r / 65536), computed exactly, so
the code never exceeds 2^n - 1. The noise r is a 16-bit hash of the seed
S = ``OutGRandomSeed``, the pixel's image coordinates (x, y) in memory order,
after output flip and transpose (the coordinates that address it in plane
0), and the component index c: 0 for R or V, 1 for G or Y, 2 for B or U and
3 for alpha. The hash works on a 32-bit word h, with logical shifts and
arithmetic modulo 2^32:

.. code-block:: text

   h = {x[13:0], y[13:0], c[1:0], 2'b00} ^ {S, S}
   three times:
     h = h ^ (h << 13)
     h = h ^ (h >> 17)
     h = h ^ (h << 5)
     h = h + 0x9E3779B9
   r = h[31:16]

For example, S = 0 at (0, 0) gives r = 0x2DC7 for R, and S = 0x1234 at
(5, 7) gives r = 0xA1C8 for G. Every component of a pixel takes its own r,
alpha included. Chroma samples of a YUV output are rounded on the luma grid,
with the coordinates of the luma pixel they come from, before downsampling.

Output formats
~~~~~~~~~~~~~~

``OutPixelFormat`` takes the RGB formats 31 to 34, 40 and 121 and every YUV
code of "Pixel formats", with the memory layouts given there. Any other code
gives FORMAT. A YUV output writes G as Y, B as U (Cb) and R as V (Cr), the
mapping unpack uses, so the RGB to YUV matrix belongs to the output color
stages (usually OCSC1). Alpha is not written, and the bits of a 16-bit sample
that do not hold the value are written as zero.

The output image is W x H pixels in composition coordinates, like the
target, with W = ``OutImgWidth`` + 1 and H = ``OutImgHeight`` + 1. In memory
it is Wm x Hm, which is W x H, or H x W with ``OutTranspose``. The
composition pixel (x, y) is written at memory column and row (mx, my):
``OutTranspose`` swaps x and y, then ``OutFlipX`` replaces mx by Wm - 1 - mx
and ``OutFlipY`` replaces my by Hm - 1 - my. Chroma pairs, siting, plane
sizes, pitches and the corner rule below are all in memory coordinates. The
sample (or chroma pair) in column c and row r of plane p starts at byte
``OutPlane<p>Addr + r OutPlane<p>Pitch + c b``, with b as for sources, and
the chroma planes hold Wm x Hm, ceil(Wm / 2) x Hm or ceil(Wm / 2) x
ceil(Hm / 2) samples for 4:4:4, 4:2:2 and 4:2:0.

Every component is first quantized to the format's depth n (8, 10, 12 or 16)
at its own pixel, as "Alpha fill and output" describes. Chroma is then
downsampled on each subsampled axis (x for 4:2:2 and 4:2:0, y for 4:2:0).
Chroma sample k of an axis comes from the quantized samples 2k and 2k + 1 of
that axis, and the siting of the axis (``OutChromaLocHoriz`` for x,
``OutChromaLocVert`` for y) picks the result:

====== ===========================================
siting chroma sample k
====== ===========================================
0      sample 2k
1      mean of samples 2k and 2k + 1
2      sample 2k + 1
3      RESERVED_ENUM on a subsampled axis
====== ===========================================

Means are taken on the n-bit codes and round half up: (a + b + 1) >> 1 when
one axis takes the mean, (a + b + c + d + 2) >> 2 when both do. For example,
a 4:2:0 output with siting 1 on x and 2 on y gives chroma (k, j) =
(U(2k, 2j + 1) + U(2k + 1, 2j + 1) + 1) >> 1. The siting of an axis that is
not subsampled is ignored.

Each plane is written with byte strobes, and only inside the target and the
sub-frame: plane 0 at the pixels inside, the chroma planes at the chroma
samples whose luma pairs are inside. No other byte is written, at any width,
start column or pitch. For instance a 4:2:2 output whose target covers
memory columns 6 to 13 of a row writes luma bytes 6 to 13 and chroma samples
3 to 6 of that row.

A chroma pair never straddles the edge of the target, the sub-frame or a
tile. The check (ODD_CORNER) therefore requires, on every subsampled memory
axis, that both edges of the target, and of the sub-frame when
``SubFrameEn`` is set, fall on even memory positions. An edge e that is
flipped on its way to memory lies at N - e, N being Wm for the x axis and
Hm for y, so there e must have the parity of N; an edge that is not flipped
must be even. Tile edges then fall on even memory positions as well, because
the tile grid starts at the target's corner. The memory x axis takes the
target's left and right edges, or
its top and bottom with ``OutTranspose`` (and the memory y axis the other
two). For example, a 4:2:2 output with ``OutFlipX`` and Wm = 101 needs odd
left and right edges: the target from 1 to 101 covers memory columns 0 to
99. With an odd Wm a subsampled output never writes the last memory column,
nor, for 4:2:0 with an odd Hm, the last memory row, although the chroma
planes have room for them.

A YUV output uses the padded sizes ``OutLumaSfcWPad`` and ``OutLumaSfcHPad``
for plane 0 and ``OutChromaSfcWPad`` and ``OutChromaSfcHPad`` for planes 1
and 2, in samples minus one. The image must fit them (IMAGE_SIZE):
Wm - 1 and Hm - 1 at most the luma padding, and the chroma size minus one
(Wm - 1 or floor((Wm - 1) / 2), Hm - 1 or floor((Hm - 1) / 2)) at most the
chroma padding. Every plane the format uses needs an address and a pitch that
are multiples of 32 bytes and a pitch that holds a padded row, (padding + 1) b
bytes (ALIGNMENT). The RGB and FP16 formats do not use the padded sizes, and
their pitch must hold Wm pixels. DESTINATION alpha fill with a YUV output gives
ALPHA_FILL.

Output color
~~~~~~~~~~~~

Drained pixels pass OCSC0, the OETF and OCSC1, each enabled by its
``OutConfig`` bit or bypassed, and ``OutgSrcSel`` picks the stage whose
result goes to the formatter (``TnrSrcSel`` the one for TNR). Alpha passes
unchanged.

================ ================= ======== ======================================
stage            enable            input    output
================ ================= ======== ======================================
OCSC0            ``OCsc0MatrixEn`` FP16     FP16, matrix ``OCsc0MatCoeff``
OETF             ``OetfEn``        FP16     code, OETF curve
OCSC1            ``OCsc1MatrixEn`` code     code, matrix ``OCsc1MatCoeff``
================ ================= ======== ======================================

The matrices are computed as in "Input color" (OCSC0 takes its FP16 inputs
as FP32 values and OCSC1 is a fixed-point matrix on 20-bit codes, 65535
meaning 1.0). The OETF takes the light address of its FP16 input with
``OetfFpNorm``, and its result is a code saturated to [0, 65535], so a
mirrored negative input gives 0. Before the OETF lookup, a
finite x of magnitude below T 2^-13, where T is ``OetfNoiseThreshold``
(U3.3 in units of 1/1024), becomes +0. T = 0 disables this. The configuration check rejects
(code COLOR_CHAIN) OCSC1 without the OETF, and the FP16 RGBA output format
with ``OutgSrcSel`` other than OCSC0. The value at the formatter is therefore
a code when ``OutgSrcSel`` is OETF or OCSC1 with the OETF enabled, and FP16
otherwise. With ``OutGInputU16`` set, an FP16 value at the formatter of a
fixed-point output format is taken bit for bit as a U0.16 code (the
background then being programmed in U0.16), and is a code for the clamp and
the formatter from there on. The bit has no effect on the FP16 RGBA format,
on codes, on alpha or on the TNR input.

With ``OutGClampEn`` each color component is clamped to
[``OutGClamp*Min``, ``OutGClamp*Max``] (R, G, B limits for channels 0, 1, 2)
before the formatter: a code against the limits as U0.16 codes,
an FP16 value for the FP16 RGBA format against the limits as FP16 values, and
an FP16 value for a fixed-point format against F(limit). The result is
max(min_c, min(max_c, value)) with the limit's own value where it applies;
NaN passes unchanged and -0 compares equal to +0.

FP16 special values
~~~~~~~~~~~~~~~~~~~

A stage that applies a handling mode changes its FP16 or FP32 outputs after
recording them: KEEP leaves them, SET_ZERO turns every infinity and NaN into
+0, CLIP turns -Inf into -65504 (0xFBFF), +Inf into 65504 (0x7BFF) and NaN
into +0. An FP32 special value is recorded as its FP16 kind.

============ ===================== ====================== ==========================
WARN field   recorded on           handling mode          when
============ ===================== ====================== ==========================
UNPACK       FP16 source values    ``SCFp16HandleMode``   every FP16 source
FITP_CSC0    RGB to LMS outputs    ``SCFp16HandleMode``   stage enabled
BITP_CSC1    LMS to RGB outputs    ``SCFp16HandleMode``   stage enabled
BLENDER      blended components    none                   see "Blender"
OCSC0        OCSC0 outputs         ``OutGFp16HandleMode`` stage enabled
OUTPUT       FP16 formatter inputs ``OutGFp16HandleMode`` FP16 RGBA output
============ ===================== ====================== ==========================

The color-stage warnings count the three color components of the pixels that
a pass or a drain carries. Lanes masked off are not counted, nor, in input
color, lanes filled with the override color. With the FP16 RGBA
output format, OUTPUT counts every written component, alpha included; other
formats record no OUTPUT warning.
Elsewhere FP16 specials follow the rules above: a light address reads entry
0 for NaN and the end for an infinity, and FP16 curves skip interpolation next
to a non-finite entry. F never produces a special value.

Features specified here and not built yet are listed in the known issues.

Temporal noise reduction
------------------------

With ``TnrEn`` set (large build only), every drained pixel also goes to the
TNR unit, which filters the composed frame against the previous TNR frame and
writes two more surfaces: the TNR frame, in ``TnrOutFormat`` at the
``TnrOutPlane`` fields, and the alpha surface at ``AlphaAddr``. The next job
of a sequence normally passes this job's TNR frame and alpha surface as its
``PrevPlane`` fields and ``PrevAlphaAddr``. The main output is written as
without TNR.

Input and surfaces
~~~~~~~~~~~~~~~~~~

TNR works on the whole output image, W = ``OutImgWidth`` + 1 by
H = ``OutImgHeight`` + 1, which is why it requires the target to equal the
image. Its input at pixel (x, y) is the R, G and B value of the stage named by
``TnrSrcSel``. With ``OetfEn`` set and ``TnrSrcSel`` OETF or OCSC1, that value
is already a code, and TNR clamps it to [0, 65535] (OCSC1 can give
negative codes or codes above 65535). Otherwise the stage
carries FP16, and TNR turns each value v into a 16-bit code: NaN and
negative values give 0, values of 1.0 and above give 65535, and otherwise
the code is v x 65535 rounded to nearest, ties to even (0.5 gives 32768).
Alpha is not used.

TNR always works at full resolution on three channels of 16-bit codes,
whatever the TNR frame's format. Channel 1 (G, or Y) is the luma channel, and
channels 0 and 2 (R and B, or V and U) are chroma channels: each uses the
luma or chroma parameters below. For a YUV TNR frame the output color stages
are expected to deliver Y, U and V in G, B and R (usually through OCSC1),
the mapping the main output uses, and TNR filters them as they come.

=================== ==============================================================
surface             layout
=================== ==============================================================
TNR frame           ``TnrOutFormat``, in the planes at ``TnrOutPlane<p>Addr``
                    with ``TnrOutPlane<p>Pitch`` (see "TNR frame formats")
previous frame      same format, in the planes at ``PrevPlane<p>Addr`` with
                    ``PrevPlane<p>Pitch``
alpha               16 bits per pixel, little-endian, at ``AlphaAddr`` with
                    ``AlphaPitch``; bits 10:0 hold the alpha as U1.10 (0 to
                    1024), bits 15:11 are zero
previous alpha      same layout at ``PrevAlphaAddr`` with ``AlphaPitch``; bits
                    15:11 are ignored
apron scratch       ``8 x ApronPitch`` bytes at ``ApronAddr`` (see "Tiles, lag and apron")
=================== ==============================================================

The alpha surface keeps two bytes per pixel in every format. Alpha runs from
0 to 1024 and so needs 11 bits, which do not fit a byte, and a two-byte
container keeps every pixel whole inside a 32-byte word.

The previous frame gives P_c, three 16-bit codes per pixel of the image, as
"TNR frame formats" describes. With replication an n-bit code k reads back
as the 16-bit code whose rounding to n bits gives k again.

Outside the image, the current frame, the previous frame and the previous
alpha take the value of the nearest pixel inside (edge replication). Below,
C_c(x, y) is channel c of the current input code, P_c(x, y) the unpacked
previous code, PA(x, y) the previous alpha, and ``>>`` an arithmetic shift.

Rounding
~~~~~~~~

ROUND(t, k) below is t / 2^k rounded to an integer by the rule that the step
names, one of three:

* TRUNC(t, k) rounds toward zero;
* AFZ(t, k) rounds to nearest, ties away from zero;
* RNE(t, k) rounds to nearest, ties to even.

``TnrAlphaRoundMode`` 0 uses TRUNC for the alpha calculation (steps 2 and 4)
and AFZ for the temporal blend (step 8); mode 1 uses AFZ and RNE.
``TnrBetaRoundMode`` picks the same pairs for the beta calculation (step 5)
and the spatial blend (step 7).

Per-pixel steps
~~~~~~~~~~~~~~~

Every pixel (x, y) of the image goes through these steps. Fields are the TNR
section's integers (U1.10 values run from 0 to 2047, 1024 meaning 1.0).

Two precision modes change the codes that enter the steps. With
``PowerSave8BEn`` set, every C_c and P_c has its low eight bits cleared
(v & 0xFF00), as the unit then assumes 8-bit data. Otherwise, with
``LegacyModeEn`` set, they have their low four bits cleared (v & 0xFFF0), and
steps 7 and 8 also clear the low four bits of s_c and o_c, so the unit
carries 12-bit values throughout. With both clear the codes are used as
they are.

1. **SAD.** For each of the nine offsets (i, j) with i, j in {-1, 0, 1},
   d_c = abs((C_c(x+i, y+j) >> 4) - (P_c(x+i, y+j) >> 4)), a 12-bit
   difference.
   With wL = ``SadWeightLuma`` and wC = (32 - wL) >> 1 (0 when wL > 32), the
   weighted SAD is S = sum over the nine offsets of wL d_1 + wC (d_0 + d_2),
   and m = min(4095, (S x ``SadMultipler``) >> 8).

2. **Alpha LUT.** With k = m >> 9 and f = m mod 512, and L_n the low 11 bits
   of ``AlphaLutValue[n]``, a0 = L_k + ROUND((L_(k+1) - L_k) f, 9), with the
   alpha calculation rounding, then a0 = min(a0, 1024). With
   ``AlphaSmooth`` set, the value used from here on is
   ROUND(a0(x-1, y) + 2 a0(x, y) + a0(x+1, y), 2) with the alpha calculation
   rounding, where a0(x-1, y) and a0(x+1, y) come from steps 1 and 2 run at
   those pixels. At the image's sides that pixel lies outside, and its steps
   read the edge-replicated C and P (so a0(-1, y) is not simply a0(0, y)).

3. **Clamp and cap.** For the luma channel, b = min(max(a0, ``AlphaMinLuma``),
   ``AlphaMaxLuma``) when ``AlphaClip`` is set, else a0; then b = min(b, 1024).
   With ``AlphaTempRestrict`` set, e = min(b, PA(x, y) + K), else e = b. The
   cap K is ``AlphaTempIncCap``, plus, with ``AlphaFastRecoverLutEn`` set, the
   recovery term of the previous alpha: with a = min(PA(x, y), 1024),
   k = a >> 7, f = a mod 128 and R_n the low 11 bits of
   ``AlphaRecoverLutValue[n]``, that term is
   R_k + ROUND((R_(k+1) - R_k) f, 7) with the alpha calculation rounding
   (R_8 alone when k = 8). ``AlphaFastRecoverLutEn`` has no effect without
   ``AlphaTempRestrict``. The chroma channels do the same with ``AlphaMinChroma`` and
   ``AlphaMaxChroma``, giving their own e. The luma e is the value written to
   the alpha surface at (x, y).

4. **IIR scale.** alpha = min(1024, ROUND(e x ``AlphaScaleIir``, 10)), with the
   alpha calculation rounding, per luma and chroma.

5. **Beta.** beta = ``BetaMax`` if alpha >= ``BetaX1``; otherwise ``BetaMin`` if
   alpha <= ``BetaX2``; otherwise ``BetaMax`` - ROUND((``BetaX1`` - alpha) x
   ``BetaCalcStep``, 5) with the beta calculation rounding, clamped to
   [0, 1024]. Beta is also limited to 1024 in the first two cases.

6. **Bilateral filter.** See the next section; it gives F_c from the 5x5
   neighbourhood of C_c.

7. **Spatial blend.** With ``BetaBlend`` set,
   s_c = C_c(x, y) + ROUND(beta (F_c - C_c(x, y)), 10) with the spatial blend
   rounding; otherwise s_c = C_c(x, y). ``LegacyModeEn`` then clears the
   low four bits (unless ``PowerSave8BEn`` is set).

8. **Temporal blend.** With ``AlphaBlend`` set,
   o_c = s_c + ROUND(alpha (P_c(x, y) - s_c), 10) with the temporal blend
   rounding; otherwise o_c = s_c. The results stay in [0, 65535].
   ``LegacyModeEn`` then clears the low four bits (unless ``PowerSave8BEn`` is
   set).

9. **Output.** The codes o_c go to the TNR frame as "TNR frame formats"
   describes.

Steps 2 to 5 use the luma values for channel 1 and the chroma values for
channels 0 and 2.

TNR frame formats
~~~~~~~~~~~~~~~~~

``TnrOutFormat`` takes every code that ``OutPixelFormat`` takes: the four
ARGB8 orders, A2R10G10B10, FP16 RGBA and every YUV code of "Pixel formats"
(semi-planar and planar 4:4:4, 4:2:2 and 4:2:0 at 8, 10, 12 and 16 bits).
Any other code gives FORMAT. The TNR frame is W x H pixels with no flip or
transpose, so memory coordinates are image coordinates. Its planes, sample
containers and layout are those of "Pixel formats": 10- and 12-bit samples
are MSB-aligned in semi-planar formats and LSB-aligned in planar ones, and
the bits that do not hold the value are written as zero.

For a fixed-point format of depth n (8 for ARGB8, 10 for A2R10G10B10, 8, 10,
12 or 16 for YUV) each o_c becomes an n-bit code by rounding
q = o_c (2^n - 1) / 65535, computed exactly. ``TnrOutGRoundMode`` 0
truncates, and 1 and 2 round to nearest (they never meet a tie, since 65535
is odd). Mode 3 gives floor(q + r / 65536) with the noise r of "Alpha fill
and output", taken with ``OutGRandomSeed``, the pixel's coordinates (x, y)
and c as the component index (0 for R or V, 1 for G or Y, 2 for B or U).
With n = 16, q = o_c in every mode. An RGB frame writes alpha as all ones.

A YUV frame writes Y from channel 1, U from channel 2 and V from channel 0.
Its chroma is rounded to n bits at every pixel first and then downsampled on
each subsampled axis (x for 4:2:2 and 4:2:0, y for 4:2:0) by the siting
table and the rounding of "Output formats", with ``TnrOutChromaLocHoriz``
for x and ``TnrOutChromaLocVert`` for y. For example, an NV12 frame with
siting 0 on both axes writes U(k, j) as the rounded U of pixel (2k, 2j),
and with siting 1 on both as (a + b + c + d + 2) >> 2 over the four rounded
U values of pixels 2k and 2k + 1 in rows 2j and 2j + 1.

An FP16 RGBA frame writes each channel as o_c / 65535 rounded to FP16 (to
nearest, ties to even) and alpha as 1.0 (0x3C00). ``TnrOutGRoundMode`` does
not apply to it.

The previous frame is read in the same format, from the ``PrevPlane``
fields, and turned back into 16-bit codes per pixel:

#. Samples of a fixed-point format are widened as under "Unpack", with
   ``TnrBitDepthUpConvMode`` in place of the slot's ``BitDepthUpConvMode``:
   0 replicates for RGB formats and zero-pads for YUV formats (as the VIC 5.1
   configuration types header states for this field), 1 always pads and 2
   always replicates. U goes to channel 2, V to channel 0 and Y to channel 1.
#. An FP16 value v becomes a code as TNR's input does: NaN and negative
   values give 0, 1.0 and above (+Inf included) give 65535, and otherwise
   the code is v x 65535 rounded to nearest, ties to even. Alpha is ignored.
#. The chroma of a subsampled frame is upsampled to the luma grid as
   "Chroma upsampling" describes, with the 2-tap (bilinear) filter on every
   subsampled axis, the siting ``TnrOutChromaLocHoriz`` and
   ``TnrOutChromaLocVert``, the frame's whole chroma planes as the chroma box
   (columns 0 to W / 2 - 1, and rows 0 to H / 2 - 1 for 4:2:0), the output
   clamp [0, 65535] and no 8-bit clamp. It filters vertically first, with
   that section's rounding, and then horizontally.

P_c is the result. Outside the image P_c takes the value of the nearest
pixel inside, after upsampling. ``PowerSave8BEn`` and ``LegacyModeEn`` then
act on P_c as "Per-pixel steps" describes.

Bilateral filter
~~~~~~~~~~~~~~~~

The filter of channel c at (x, y) weighs the 25 values v = C_c(x+i, y+j),
i and j from -2 to 2, with the table of the channel's class (luma c0 to c5 in
``BilateralDomainCoeffTable`` bytes 0 to 5, chroma in bytes 6 to 11; range
tables and shifts likewise). The domain coefficient is picked by distance:

.. code-block:: text

   c5 c4 c3 c4 c5
   c4 c2 c1 c2 c4
   c3 c1 c0 c1 c3
   c4 c2 c1 c2 c4
   c5 c4 c3 c4 c5

This is the symmetric form, coefficient index by i^2 + j^2 (0, 1, 2, 4, 5, 8
give c0 to c5). The reference's drawing differs in three corners; we use the
symmetric one.

* Domain weight D = the coefficient when ``BilateralDomain`` is set, else 256.
* Range weight R = table[min(63, abs((v >> 4) - (C_c(x, y) >> 4)) >> shift)]
  when ``BilateralRange`` is set, else 256, with the 64-entry range table
  and ``BilateralRange*Shift`` of the class.
* Tap weight w = (D x R) >> 8, from 0 to 256.

With Wsum = sum of w (at most 6,400) and Ssum = sum of w v, F_c = C_c(x, y)
when Wsum is 0. Otherwise F_c = min(65535, (Ssum x r1 + 2^(23+e)) >> (24+e)),
where r1 approximates 2^24 / (Wsum / 2^e) by a 128-entry table and one
Newton step, exactly as follows:

* e = floor(log2 Wsum), from 0 to 12, and n = Wsum << (12 - e), from 4096
  to 8191;
* i = (n >> 5) mod 128 and r0 = T[i] = floor((2^25 + b) / (2 b)) with
  b = 257 + 2 i (so T[0] = 65281 and T[127] = 32832);
* d = 2^29 - n r0, then r1 = (r0 (d >> 10)) >> 10.

r1 never exceeds 2^24 and is low by at most 1.8e-5 relative, so F_c can fall
one 16-bit code below the rounded weighted mean. For example, Wsum = 1 gives
n = 4096, i = 0, r0 = 65281, d = 269,479,936 and r1 = 16,776,961, so a lone
weight on the value 65535 gives F_c = 65534.

Tiles, lag and apron
~~~~~~~~~~~~~~~~~~~~

TNR handles the image in the tiles of the composition but lags them by two
pixels, because a 5x5 window needs pixels of the tiles to the right and
below. For tile (tx, ty) it produces the pixels with
max(0, tx - 2) <= x < tx + 62 and max(0, ty - 2) <= y < ty + 30; a tile at
the right edge of the image extends its columns to W and one at the bottom
extends its rows to H. Each pixel of the image is produced exactly once.

The two columns on the left come from the four columns of the previous tile
kept on chip. The rows above come from the apron scratch surface, which holds
two bands of four rows of the composed input (before the precision masks of
"Per-pixel steps"), eight bytes per pixel. Every
tile that has a tile below it (ty + 32 < H) writes its input rows ty + 28 to
ty + 31 into band q mod 2, where q = ty / 32 is its tile row, and the tile
below reads them back from there. Row r (0 to 3) of band b holds pixel x at

``ApronAddr + (4 b + r) x ApronPitch + 8 x``

as the R, G and B codes in 16-bit little-endian fields at bytes 0, 2 and 4,
with zero in bytes 6 and 7. A tile row writes exactly the pixels 0 <= x < W
of its band, each once, and nothing else in the scratch surface, so after a
job band b holds the last tile row q with q mod 2 = b and a tile row below
it (an image of 32 rows or fewer writes no apron). A tile reads
the 32-byte words of band (q - 1) mod 2 that hold its columns tx to
min(tx + 64, W) - 1, for all four rows, and it issues these reads only once
every write of the TNR client up to the last apron write of the tile above
has its B response, or has been dropped by an abort or error.

Reads, writes and their order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TNR reads plane 0 of the previous frame, the previous alpha and the apron
through their own read IDs, and the chroma planes of a YUV previous frame
under the apron's IDs (see "AXI IDs"). It reads only 32-byte words that hold
image samples, in every plane of the previous frame and in the previous alpha
(rows 0 to H - 1 of plane 0, rows 0 to H / 2 - 1 of a 4:2:0 chroma plane,
and words holding the samples of columns 0 to W - 1), and words of the apron
scratch surface. The TNR frame and apron writes go through the write
DMA's TNR client and the alpha surface through its alpha client, arbitrated
with the output client by the weights ``WeightOut``, ``WeightTnr`` and
``WeightAlpha``. The write DMA sends one burst at a time to the AW channel
and picks it from the clients that have a burst ready, in the order output,
TNR, alpha. A client keeps the grant for up to weight + 1 bursts in a row
(1 to 8); then the next ready client after it in that order, wrapping
around, takes over. A client with no burst ready is passed over at once, and
a client that pauses keeps its count until another client is granted, so
no client gets more than weight + 1 bursts in a row while another waits. The weights change the shares of the write channel
under contention, never a result. TNR writes every byte of the TNR frame's
planes that holds an image sample, and every byte of the alpha surface that
holds an image pixel, exactly once, with strobes and partial beats as the main
output. It writes no other byte of those surfaces, whatever the padding or
pitch. The order of
writes across the output, TNR frame, alpha and apron surfaces is free. The
surfaces of one job must not overlap one another or any source, and the
result is undefined otherwise.

Abort, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~

An error response on a TNR read ends the job in bus error (READ_BUS); the
data is used as if valid. Abort and errors take the common path: tiles
already started reach TNR, TNR processes them, and its writes that have not
been issued are dropped, which also releases any apron read waiting for
them. The job completes once TNR holds no tile and no TNR read or write is
outstanding, so the next job always starts. After an abort or error the TNR
frame, alpha and apron surfaces are undefined. Reset clears all TNR state.

TNR checks
~~~~~~~~~~

These job-level checks apply when ``TnrEn`` is set, besides the ones above.

============= ===================================================================
code          rule
============= ===================================================================
FEATURE       the build has TNR
TNR_CONFIG    target equal to the output image, ``SubFrameEn`` clear, no output
              flip or transpose
FORMAT        ``TnrOutFormat`` is one of the formats of "TNR frame formats"
IMAGE_SIZE    for a YUV TNR frame, W - 1 and H - 1 are at most
              ``TnrOutLumaSfcWPad`` and ``TnrOutLumaSfcHPad``, and the chroma
              size minus one (W - 1 or W / 2 - 1, H - 1 or H / 2 - 1) at most
              ``TnrOutChromaSfcWPad`` and ``TnrOutChromaSfcHPad``
ODD_CORNER    for a YUV TNR frame, W is even for 4:2:2 and 4:2:0 and H is even
              for 4:2:0
RESERVED_ENUM ``TnrSrcSel`` is not a reserved hub code,
              ``TnrBitDepthUpConvMode`` is not 3, and a subsampled axis of a
              YUV TNR frame does not have siting 3
ALIGNMENT     alpha and apron addresses and pitches are multiples of 32 bytes,
              the alpha pitch holds 2 W bytes and the apron pitch 8 W; every
              plane that the format uses, of the TNR frame and of the previous
              frame, has an address and a pitch that are multiples of 32 bytes
              and a pitch that holds W pixels (4 W bytes for RGB, 8 W for
              FP16) or, for YUV, a padded row of (padding + 1) b bytes
============= ===================================================================

The padded sizes ``TnrOutLumaSfcWPad``, ``TnrOutLumaSfcHPad``,
``TnrOutChromaSfcWPad`` and ``TnrOutChromaSfcHPad`` are in samples minus one
and apply to the TNR frame and the previous frame alike. b is the size of a
sample or chroma pair, as in "Pixel formats". RGB and FP16 frames do not use
the padded sizes, and planes that the format does not use are not checked.

A rotated camera in a TNR job is turned by its slot's own ``SlotFlipX``,
``SlotFlipY`` and ``SlotTranspose``.

Performance
-----------

The large build sustains four pixels per clock per pass: for four
overlapping ARGB8 layers at 1:1 on a 512x256 frame, with 200 cycles of read
latency and read data withheld a quarter of the time, the target is at least
3.5 pixel-layers per clock. The same target holds for four overlapping 8-bit
4:2:0 layers at 1:1 or upscale.

With TNR on, the unit takes one output quad per clock. Each pixel then also
reads the previous frame (4 bytes for ARGB8, 1.5 for 8-bit 4:2:0), the
previous alpha (2 bytes) and about 1 byte of apron, and writes the TNR frame,
the alpha and the apron, so a TNR job is often bound by the read bus rather
than by TNR. For a 512x256 copy at 1:1 with 200 cycles of read latency and
read data withheld a quarter of the time, the target is at least 3.5 pixels
per clock with an 8-bit 4:2:0 source and an 8-bit 4:2:0 TNR frame, about 6
bytes read per pixel. The ARGB8 copy reads about 11 bytes per pixel, which
bounds it near 2 pixels per clock. The ``tnr_perf_nv12`` and ``tnr_perf``
tests of ``make test`` report the two rates.

In scale mode a pass whose slot uses the polyphase filter goes through the
strip buffer when each source axis has 5 or 10 taps or a step of at most its
number of taps, and always when an axis has 10 taps (a bypassed filter counts
as one tap per axis). Each source row of such a pass is filtered
horizontally once, and the vertical filter takes one quad per clock, so the
resampler's side runs at up to PPC pixels per clock and the source reads set
the rate of downscales.

The other scale passes (1 or 2 taps on an axis whose step is larger, and the
5x5 convolution) take one footprint per clock. A quad takes one footprint
when the tap blocks of all its lanes fit one 8x5 footprint, and otherwise as
many as it needs, like a warp quad. With whole-number steps and no transpose
the large build takes these footprints per quad:

====== ====== ============
step   1 tap  2 taps
====== ====== ============
2:1    1      strip buffer
4:1    2      2
====== ====== ============

The small build takes one
footprint per quad in each of these cases. Downscales read more source bytes
per output pixel, so the source reads usually set a lower rate.

A warp quad whose pixels' tap blocks fit one footprint (see "Warp
footprints") takes one clock, so perspective, affine and mesh passes run at
PPC pixels per clock, and a quad split into n footprints takes n clocks. The
mesh reads add to the source reads. With 200 clocks of read latency, at most
64 reads in flight, read data never withheld and no other reads on the bus,
a mesh slot with 64Bx4 lines that turns a 512x256 ARGB8 source by 4 degrees
in 64x32 passes measures these pixels per clock:

======= =============== =========== =====================================
spacing geometry engine whole block passes that wait on the mesh at start
======= =============== =========== =====================================
1       2.31            2.0         all
4       3.97            3.6         none
16      3.97            3.7         none
======= =============== =========== =====================================

The geometry engine's figures are from its own testbench, which reads only
the mesh. At spacing 1 the mesh is 8 bytes per pixel. The mesh reads are
limited to 16 bursts of at most 256 bytes in flight, about 20 bytes per
clock at that latency, so the walk waits on the mesh throughout such a pass.
In the whole block the source lines add about 5 bytes per pixel on the same
read bus, which is then busy on more than 80 % of the clocks and sets the
rate. At spacing 4 and 16 the source reads set it: a 64Bx4 line is read as
four bursts of two beats, and 64 reads in flight return about 0.63 beats per
clock, which is what 3.6 pixels per clock of this warp take. At spacing 4
the mesh bursts take some of those 64 places as well.
