Aflao-VPP design
================

This is the microarchitecture as a new colleague needs it: what each unit
does, how data and control move between them, and the rules that keep the
hazards away. The interface specification (``doc/interface.rst``) says what
the block does; this document says how.

Overview
--------

Everything runs on ``clk`` with the synchronous active-low ``rst_n``. The
units form one in-order pipeline from the tile scheduler to the write DMA;
the only reordering in the block is of AXI read responses, which the read DMA
routes by ID. Units talk through SystemVerilog interfaces with modports
(``rtl/if/``) that carry valid/ready streams of the payload structs in
``afl_pkg``. Every unit registers its stream outputs (``afl_skid``), so no
combinational path crosses a unit boundary.

.. code-block:: text

   front end --cfg_bus--> every unit           status_bus <-- every unit
   tile scheduler -> geometry -> surface cache -> unpack/CUPS -> resampler
        -> input color -> blender -> output color/formatter -> write DMA
   read DMA: cache fills, descriptor/table reads, mesh and TNR clients

The front end owns the active configuration (``afl_cfg_if.cfg``, the whole
descriptor as ``afl_desc_t``) and drives ``job_start``, ``job_active`` and
``stop``. Units index per-slot fields with the slot number that rides with
each pass or quad; the fields hold still for the whole job, so a slot lookup
is a plain mux. Units report progress, idleness, bus errors and FP16 warnings
on ``afl_status_if``, each through its own modport.

Two builds come from one source: ``rtl/afl_vpp_small.f`` defines
``AFL_BUILD_SMALL`` and ``afl_pkg`` derives the slot count, pixels per clock
(PPC), AXI width, cache size and tracker size from it. The small build ties
off TNR with ``afl_tnr_tieoff``.

Job front end
-------------

``afl_job_frontend`` holds the APB register file (``afl_fe_apb_regs``), the
doorbell queue with sequence numbers (``afl_fe_doorbell``), a shared read
client for descriptors and tables (``afl_fe_reader``), the configuration
checks (``afl_fe_cfg_check``), surface ids (``afl_fe_surface_ids``), the table
loader (``afl_fe_table_loader``) and the job state (``afl_fe_job_ctrl``).
The register file decodes reads and its write selects in the APB setup
phase, because APB holds the address through the access phase, so the
address port reaches only registers.

A queued job goes through fetch, check, surface ids, then waits. When the
running job has completed, the loader fetches the new job's tables and writes
them on the table bus, and then the pending bank is copied into the active
bank in one cycle and ``job_start`` pulses. Because tables load only after
completion, no unit ever sees a table change under a running job. An abort
or the first table read error cancels both the loader's walk and the
reader's table command, including one the reader takes in the cycle of the
cancel, so no further table burst is requested. Bursts already requested
keep their tags and their space in the beat FIFO until they return, and
their data is dropped. A descriptor fetch is never cancelled. The checks
run as a job-level pipeline and a per-slot pipeline (one slot per cycle),
then a priority pick of the lowest code. A failed job is held until every
earlier job has been reported, so reports follow doorbell order. Each report
updates the LAST registers and is pushed into an eight-entry report queue in
the register file, a flop array rather than ``afl_fifo`` because a pop must
make room for a push in the same cycle.

Completion is ``sched_done``, every started tile drained
(``tile_drained`` count equals ``tiles_issued``), write DMA idle, no pixel
read outstanding and TNR idle, for two consecutive cycles. The two-cycle rule
covers the cycle in which the last segment has left the formatter but the
write DMA's idle flag has not yet fallen.

Error and abort share one path: ``stop`` rises, the scheduler finishes the
passes of the tile it has started and sets ``sched_done``, the write DMA drops
writes not yet issued and completes their fences, and the pipeline drains. A
started tile always gets its last pass, so the blender always drains it and
no accumulator is left half composed.

Tile scheduler
--------------

``afl_tile_sched`` walks tiles in raster order from the target's top-left
(``afl_sched_walk``), clips the tile to the target and sub-frame, intersects
each enabled slot's destination rectangle, culls empty passes and passes
inside one masked clear rectangle, and issues one pass per cycle. The clip
and cull steps are registered separately to keep the 16-bit compares short.
A tile with no pass gets a background pass. Passes in flight are limited to
``PASS_CREDITS``; the blender returns a credit per pass.

Geometry engine
---------------

The engine is a chain of pipelines, each moving as one and stalling only at
its end:

======================= ======================================================
module                  job
======================= ======================================================
``afl_geom_setup``      per pass: walk bounds, first scale position,
                        increments, the pass's path and its walked source rows
``afl_geom_walk``       one quad of PPC pixels per clock, row quads in raster
                        order or column quads column by column
``afl_geom_warp``       a source position for every lane (scale, matrix or
                        mesh)
``afl_geom_fp``         lane mask, first taps, phases and fill flags
``afl_geom_items``      items of strip passes, one marker per footprint pass,
                        and the footprint passes' quads on to the split
``afl_geom_split``      one or more footprint requests per quad, and their
                        records
``afl_geom_strip_walk`` the source rows of a strip pass as segment records
``afl_geom_req_merge``  footprint requests and segment records in pass order
======================= ======================================================

Skid buffers (``afl_skid``) sit between the walk, the warp stage, the
footprint stages and the items, so no ready path crosses more than one of
these pipelines. In particular the mesh gate's ready, which depends on the
point buffer, reaches neither the walk nor the perspective pipeline.

Setup takes seven stages for the walk bounds, the source position of the
first quad (a multiply split over two stages), the increments per lane, quad
and row, and the strip path's window (see "Strip passes" below). The walk
then needs only U14.16 adds. Every quad of a pass, including background
quads and quads without lanes, flows on to the blender; quads that need no
pixels carry ``nofetch``.

Perspective and affine
~~~~~~~~~~~~~~~~~~~~~~

``afl_geom_persp`` evaluates the three matrix rows exactly, once per quad.
Each 32-bit coefficient times the 18-bit half-pixel coordinate is split into
two 16x18 products, so a quad needs twelve of them, and the other lanes add
multiples of twice the X coefficient. The four terms of a lane meet in two
carry-save stages and one add split into halves over two clocks, because a
49-bit carry chain does not fit a clock. Each lane then has its own divide in
``afl_geom_persp_lane``. ``afl_recip`` finds W's leading one, looks up a
13-bit seed in a 512-entry table (``afl_recip_seed``, a constant table
written by ``sw/recip_seed.py``) and does one Newton step with two 12x13 and
two 13x14 products. U and V are shifted by the exponent, saturated to 33
bits and multiplied by the 24-bit reciprocal in four 17x12 partial products
each. An affine slot takes the same path with the exponent forced to 31,
which is the plain shift by 9 of the specification, and skips the multiply.
The whole position path is 22 clocks deep and takes a quad every clock, so
perspective and affine run at four pixels per clock.

The Newton step leaves a relative error of about 2^-20 in the reciprocal, so
a position of 4,096 pixels is off by about 1/250 pixel. The unit testbench
``tb_afl_geom_warp`` measures it (see "Geometry accuracy" below).

Sparse mesh
~~~~~~~~~~~

The mesh needs point rows ahead of the walk, so every mesh pass is also
handed, as it enters the engine, to ``afl_geom_mesh_fetch``. That module runs
the pass box's corners through ``afl_geom_mesh_map`` (the region search of
the specification) to get the pass's first and last point rows and columns,
pushes a plan (first row slot, first row, first word) for the interpolation,
and then gives each point row the next of 20 row slots of the point buffer.
A row is read in bursts of up to eight words that never cross 4 KB, with the
mesh client's 16 tags used in turn. A slot is ready when all its words are
in.

The point buffer is four 1R1W banks of 90 words of 256 bits (four points per
word), indexed by row slot parity and word parity. Each bank takes its write
enable and address from registers of its own in the fetch, looked up from
the arriving response tag a clock early, so no register drives the pins of
all four banks. A slot holds 17 words,
which is the 65 points a 64-pixel pass spans at spacing 1. Any quad needs at
most five consecutive points from each of two consecutive rows, which lie in
two consecutive words, so one read of each bank serves the whole quad.

In ``afl_geom_warp`` the first segment maps every quad into the mesh (six
stages), and a mesh quad may only leave it when both of its rows are ready.
That gate is the only place the mesh can stall the walk. When a quad moves to
a new point row, the row above is released, and the last quad of a pass
releases the pass's last rows, so the fetch runs as far ahead as 20 slots
allow, into the next pass. Points of weight zero are never read: at spacing
1 on an axis the extra column or row past the pass is left out, which saves
a one-word burst per row and a row per pass. At spacing 1 a point row lasts 16 clocks of walk,
so the buffer holds 18 rows (288 clocks) ahead of the walk; at spacing 2^s
it holds 2^s times as much, up to the end of the pass and into the next one.
At spacing 1 the reads are what limits the walk, because the mesh client has
16 tags of at most eight words each in flight, and with 200 clocks of latency
``tb_afl_geom_warp`` measures 2.31 pixels per clock there and 3.97 at
spacings 4 and 16, where no pass waits on the mesh at its start.
The interpolation reads the banks, picks each lane's four points (and the low
halves of their differences, so that no carry chain spans 33 bits) and computes
the bilinear sum exactly in seven stages with three small multiplies (33x8,
33x8, 43x8) per lane and axis, then floors it to 2^-16.

Footprint requests
~~~~~~~~~~~~~~~~~~

``afl_geom_fp`` turns positions into first taps and phases: scale positions
as the specification's scale rule says, warp positions rounded to the nearest
1/32 pixel with the first of four taps one column left. A slot whose
polyphase filter is bypassed gets 1x1 blocks at the 1-tap choice, whatever
its lengths. First taps are
clamped to within one block of the source box (for example
[floor(SrcLeft) - 3, ceil(SrcRight) - 1] for the 4x4 warp block). This
changes no sample, because the cache clamps every tap to the box, but it lets
lanes far outside the source share a footprint. The fill test compares
each position with the source rectangle's edges less half a pixel, which
stage 1 takes off the bounds, so that the compare stage has no add.

``afl_geom_split`` then cuts the quad. Each clock it takes the remaining lane
with the leftmost block, the lanes whose blocks end within the footprint's
eight columns of it, the topmost of those, and the ones among them whose
blocks end within its five rows. Those lanes form one request; the quad stays
until no lane is left, stalling the stages before it. The comparisons
between every pair of lanes are registered the clock before, so the loop
itself is a few gates of one-hot logic. Without transpose, at 1:1 and for
upscales, a quad with filters of up to five taps is always one request, and a
warp quad is one request for rotations up to 19 degrees at 1:1.

Only 1-, 2- and 5-tap scale filters, the 4x4 warp block and the 5x5
convolution reach the split, so every lane's block fits one footprint.
Passes with a 10-tap filter run on the strip path. A quad without live lanes
(a background pass, or every lane filled or cleared) stays one plain record.

The request's clamp box is the source box cut down to the span of the
request's own taps. The cache replaces columns and rows outside it by the
nearest inside, which gives clamping at the source edge, and it fetches only
lines that the taps touch. Without the cut, a 1:1 quad's 8x5 window reached
four rows below and one line to the right of what it needed, and four layers
read 1.55 times their pixels.

The record (``afl_src_pkg::afl_src_rec_t``, 192 bits) holds the destination
quad in compact form and the plan for the resampler:

================ ===============================================================
field            meaning
================ ===============================================================
``warp``         the slot is in a warp mode: 4x4 taps per lane, LDC filter
``part_lanes``   lanes filtered from this request's footprint
``part_last``    last request of the quad; the quad leaves the resampler after it
``col``, ``row`` first tap column and row of each lane in the footprint
``phase_x/y``    phase of each lane, 0 to 31
``transpose``    scale lanes run along the source Y axis
================ ===============================================================

Every request of a quad carries the same destination part, except that
``pass_end`` is set only on the quad's last request, and the requests of a
quad follow each other. The unpack stage also reads the plan, to raise FP16
warnings only for pixels under live taps.

Strip passes
~~~~~~~~~~~~

A scale pass runs on the strip path (see "Strip buffer" below) when its slot
uses the polyphase filter, it is not a background pass, and each source axis
has 5 or 10 taps or a step of at most its tap count. A bypassed filter counts
as one tap on each axis. A pass with a 10-tap axis always runs on the strip
path, even when its other axis has one or two taps at a larger step, because
the footprint path has no 10-tap filter; such a pass walks rows that no tap
reads and is slower than it needs to be. Every other pass (warp,
convolution, background, and 1- or 2-tap axes at larger steps) stays on the
footprint path. The setup decides this once per pass.

The setup also finds the source rows the pass walks. For N vertical taps let
T(d) be the first tap row of destination line d (a destination row, or a
destination column under transpose), as ``afl_geom_fp`` computes it, clamped
to [top - N + 1, bottom] of the source box. T only rises or only falls along
the pass, so the pass's lowest and highest lines give its range, and the
walked rows are lo = T_min clamped to the box to hi = T_max + N - 1 clamped
to the box, rows = hi - lo + 1. The filter's tap offset and the 1-tap
rounding are folded into the base position, so each of the two lines costs
one multiply and one add in the stages that already compute the first
position. For example, a 32-row pass at 2:1 with 5 taps from source row 0
has p(d) = 2d + 0.5, so T(0) = -2 and T(31) = 60, and it walks rows 0 to 64
(65 rows). With ``SlotFlipY`` the rows are counted from hi down
(``descend``).

Every context leaves the setup to the destination walk and to the order
FIFO of ``afl_geom_req_merge``, and a strip pass's context also enters a
two-entry queue in front of ``afl_geom_strip_walk``, which walks the rows as
segment records. Each of the three takes the context in its own clock, and
the setup moves on once all have it. The destination walk can therefore run
up to three strip passes ahead of the source-row walk, and the source-row
walk one pass ahead of the destination walk. The second matters for speed.
The destination walk sends a pass's items only as fast as the vertical
stage takes them, so if the source-row walk had to wait for it, the next
pass's reads would go out only as the current pass ends, and every pass
would wait a whole read latency for its first band. At 1:1 with four
layers (``perf_4layer``) that wait cost about half the rate.

A transposed strip pass is walked in column quads: lane l is pixel
(x, y + l), the columns go from left to right and each column from top to
bottom. The four lanes then share one source row, as the vertical stage
needs, and a column of the pass is a destination line. Column quads are
aligned to the tile (y - tile_y is a multiple of PPC), so a tile column
takes exactly eight quads of a ring row in the large build. The setup gives
these passes their own first position and lane offsets, because their lanes
step along source X. Every other pass is walked in row quads as before.

``afl_geom_items`` routes the quads by path. A strip pass's quad becomes an
item for the resampler's vertical stage. A footprint pass's quads go on to
the split, and its first quad also sends a marker item (``foot``) in the same
clock, so the resampler learns the pass's path before any of its footprint
quads can arrive. The item fields are:

============== ===============================================================
field          value
============== ===============================================================
``first``      T(d) - lo, or hi - T(d) with ``descend``
``span``       N - 1
``rows``       the pass's walked rows
``hand_back``  the rows below the lowest tap of the pass's next quad, clamped
               to [0, rows]; ``rows`` on the pass's last quad
``pass_last``  the pass's last quad, also ``dest.pass_end``
``nofetch``    no lane is live (every lane outside the pass, cleared or
               filled), or rows is 0
``quad``       (x >> PPC_W) - (tile_x >> PPC_W), or (y - tile_y) >> PPC_W for
               a column quad (see "Strip buffer")
``phase``      the Y phase of lane 0
``dest``       the quad with its lane mask and fill flags per pixel
============== ===============================================================

``one``, ``descend``, ``fp16`` and ``clamp_unit`` come from the slot, and a
marker carries only ``foot``, ``nofetch``, the slot and the first quad's
destination without lanes. An item waits in a hold register until the next
quad of its pass reaches the stage before, because that quad's lowest tap
gives its ``hand_back``. Within a line this is the line's own lowest tap,
and on a line's last quad it is the next line's. The pass's last item leaves
without waiting, so the hold costs no clock.

``afl_geom_req_merge`` keeps one bit per pass in a 16-entry order FIFO. The
head entry picks the split or the source-row walk until the pass's last
request (``pass_end`` of a footprint record, the walk's last record), and
the next pass's source is picked in the following clock, so a change of path
costs no clock. The item stream and the request stream wait on each other
only through bounded queues (the order FIFO, the context queue and the
resampler's own), and each stream carries its passes in order, so a stall on
either side only ever waits for an earlier pass.

``tb_afl_geom`` drives random passes over random slots of both paths, with
flips, transpose, every tap count, steps from 1/4 to 4, clear rectangles and
fill, under random stalls on the pass input and both outputs, and resets
with passes of both paths in flight. It checks
every footprint request and every item against its own model of the walk,
the position rule and the window rule, and counts each strip pass's bands
(records with ``band_last``) against its window, which checks the source-row
walk's rows and the pass order of the request stream.

Geometry accuracy
~~~~~~~~~~~~~~~~~

``tb_afl_geom_warp`` compares every position at the output of
``afl_geom_warp`` bit for bit with the integer steps of the interface
specification, and measures it against the specification's formula in double
precision (SystemVerilog ``real``). It covers a 4096x2160 destination
through every ninth row, all 4,096 columns of each (983,040 pixels per case),
which resolves 0.1 % many times over. The cases are two head-pose
reprojections, a 5-degree rotation and a keystone for perspective, a 30-degree
rotation with scaling and a small correction for affine, and barrel and
pincushion meshes at spacings 1, 8, 32 and 128 and with 4x4 regions of mixed
spacings. A matrix whose W reaches zero inside the frame checks invalid and
saturated positions bit for bit and is left out of the figures. The
testbench also checks every request's tap blocks and phases against the
positions, and one affine case (40 degrees at 2.5:1) makes most quads split.
The run prints one ``PERF`` line per mode and the mesh rates at 200 clocks
of read latency. In the large build (``make test TESTS=tb_afl_geom_warp``):

=========== ====================== ================ ===================
mode        pixels within 1/64     worst error      requests per quad
=========== ====================== ================ ===================
perspective 100.000 %              0.0046 pixel     1.000 to 1.041
affine      100.000 %              0.000015 pixel   1.000 to 1.960
mesh        100.000 %              0.000015 pixel   1.000
=========== ====================== ================ ===================

Surface cache
-------------

The cache holds 256-byte lines in one of four shapes in 16 single-port banks
of 32-byte words. ``afl_cache_addr`` clamps the window, splits it into word
columns and rows and produces up to ten line lookups with their sets.
``afl_cache_tags`` compares each set against the one line that falls in it,
then allocates at most one miss per clock, preferring a free way and else an
unreferenced, settled one; a line with references or a fill in flight is
never replaced. A request leaves for the latency FIFO in the clock that
allocates its last miss, so a request with one miss takes one clock like a
hit. The next request is looked up in that same clock and finds the line
being allocated by its tag. Only if it has another line in that set does it
wait a clock, because the victim may be the way it would hit. The allocation
(tag, valid and fill flags and first reference) is written to the line state
one clock later from a register, which keeps the decode of 256 tag entries
out of the allocate path. In that clock a lookup ignores the old tag of the
way being written and compares its lines with the new tag instead. The
allocate stage never reads a set whose write is still pending, because the
lines of one request fall in distinct sets and the next request waits as
above. Reference counts rise at lookup and fall when the data stage issues
the read. A request for a line whose fill is still in flight finds its
tag and simply waits for it, so misses merge here and the read DMA's miss
tracker only ever sees distinct lines. ``afl_cache_ways`` assigns ways to
shapes at job start, one per shape in use and the rest in proportion to
streams. It registers each slot's shape and plane count at the start and
sums the streams a clock later, so no configuration input reaches the sum
in the same clock.

The request then waits in the 384-entry latency FIFO
(``afl_cache_latency_fifo``, RAM-backed) while its fills are in flight.
The FIFO is three FIFOs side by side, each with a third of the entry, so
that each copy of the pointers and read enable drives only nine macros.
With 200 clocks of read latency a line fill takes 250 to 350 clocks on
average from allocation to its last word at the rates of ``perf_warp``, and
up to about 430, so 256 entries,
the first size, left the data stage waiting on fills on about 12 % of the
clocks of a 4 pixel-per-clock warp.
``afl_cache_data`` issues requests in order once all their lines are valid,
reads the up to fifteen words from distinct banks in one cycle and assembles
the 8x5 footprint of up to 8 bytes per pixel. ``afl_cache_fill_buf`` takes
one fill beat per cycle and queues up to 16 words. Each clock it writes the
oldest word whose bank the oldest request leaves alone, or else the oldest
word if its bank is not read. Written words leave the queue in order, and a
line turns valid when its last word leaves. Once 14 words wait, the oldest is
written whatever the data stage reads. Consecutive warp quads read nearly the
same banks for many clocks, so when only the oldest word could be written,
the queue filled and reads lost about 12 % of the clocks to fill writes in
``perf_warp``.
Fill requests (``afl_cache_fill_req``) are clipped to the plane's padded
width and height, so the cache never reads outside a plane.

Bank and set placement follow the plan: bank = (word column + 3 x row) mod 16,
the set of 256Bx1 and 32Bx8 lines is the bank of their first word, 128Bx2 and
64Bx4 lines use half the unreduced first-word bank, and lines whose set has
bit 3 set use bank address ``{way, word index XOR 1}``. The unit testbench
checks exhaustively that no two lines of a way collide and that the lines of
every footprint fall in distinct sets.

Read DMA
--------

``afl_rd_tracker`` gives each line fill one of 32 entries (16 small) and
walks the line's rows, one burst per row, two where a row crosses 4 KB. The
ID is ``{0, entry, burst}`` with a burst counter, so a line has up to eight
distinct IDs and an entry is freed only when all its bursts have returned.
Each burst remembers where its first beat lands, so beats of different bursts
may interleave. On the 128-bit bus a word takes two beats: lower halves wait
in a RAM indexed by ``{entry, burst}`` until their upper half arrives, and the
pair goes to the cache on consecutive cycles.

Once the bus has returned the last beat of a line's last burst, the cache
sees ``line_done`` in the next clock on the 256-bit bus. On the 128-bit bus
the line's last pair may wait behind the pair queue, so the bound there is
6 + 2 x (4 x entries + 8) clocks, 150 with 16 entries. The bound checker
asserts both in every simulation, and ``make formal`` checks the first (see
"Formal proofs" below).

``afl_rd_dma`` arbitrates round robin between the tracker and the clients
(descriptor and tables, mesh, three TNR clients), registers AR, and routes R
by ID. Every client reserves room for its data before its request goes out,
so ``rready`` stays high.

Unpack, chroma upsampler and resampler
--------------------------------------

``afl_unpack_fmt`` extracts components from the footprint bytes for the four
ARGB8 orders, A2R10G10B10, FP16 RGBA and YUV luma, widens them by MSB
replication or zero padding and applies the FP16 special-value mode.

A segment record of the strip path (its top bit, the strip bit, set) carries
no plan, and no unit between the geometry engine and the resampler reads a
plan field of one. Unpack therefore raises no warning for a segment.
Instead it passes every pixel's +Inf, -Inf and NaN flags, taken before the
slot's handling mode, beside the components (``special``), and the
resampler's vertical stage raises them once it knows which lanes read them
(see "Strip buffer" below). The vertical stage's warnings come back to
unpack, which merges them into its own UNPACK pulses. A segment record
without ``take`` is nofetch and passes the cache and unpack like any other
nofetch record, with no flags.

YUV chroma does not come with the luma footprint. ``afl_geom_planes`` sits
between the geometry engine and the cache and works out, for every luma
request of a YUV slot, which chroma columns and rows the upsampler's taps
reach from the luma columns and rows inside the request's clamp box. Unpack
keeps two chroma windows per component (``afl_cups_window``), each five
chroma rows by 32 samples, and the planes stage keeps a mirror of their
positions. When neither window covers a request, the planes stage replaces
the older one by issuing a window read ahead of the luma request, one per
chroma plane, and two stacked ones when the taps need more than five chroma
rows. A window read is an ordinary footprint request on plane 1 or 2 whose
footprint columns are 8 bytes wide (4 bytes for 8-bit planar chroma), so one
read brings 32 samples of a row (16 pairs for 10- to 16-bit semi-planar
chroma). Its record carries the window number and the chroma box relative to
the window. The luma request carries ``afl_cups_side_t`` beside its record:
which windows it uses, where its column 0 and row 0 sit relative to them, and
which footprint columns and rows lie inside the clamp box. Both sides change
window state in request order, so they always agree, and a window is written
only after every older luma footprint has taken its taps.

A window read does not wait for that. Unpack takes it off its input at once
and records its chroma box, so the plan of the next luma footprint already
sees the new window, while the samples wait in a holding register of
``afl_cups_window``. They are written in the clock in which the footprint
ahead leaves the unpack register for the upsampler. A warp footprint spends
two clocks in the upsampler, so the window read of the next one is hidden
behind them. When the read waited at the input instead, it cost the
upsampler a clock, and an NV12 warp with 2-tap chroma reached 1.78 pixels
per clock in ``perf_warp_yuv`` (now 1.83).

For example, an NV12 pass at 1:1 with 2-tap upsampling starts a 64-pixel tile
row with two window reads, one for chroma columns 0 to 31 and one from column
28 on, and the next seven luma rows find their chroma in those two windows.

Only taps with a non-zero weight count when the planes stage sizes a window,
and a 5-tap window starts one chroma row above the first row it needs when the
rows allow it. With the default 5-tap filter and siting 0, an even luma row
needs one chroma row and the odd row below it needs four, starting one row
higher. Before these two rules every luma row of such a pass refilled both
windows, and four NV12 layers at 1:1 with 5-tap upsampling reached 3.48
pixel-layers per clock; with them they reach 3.58.

``afl_cups_plan`` turns the side field into taps: for each footprint column
the five window columns and weights, relative to a span of nine columns that
covers the whole footprint, and for each footprint row the five rows of the
two stacked windows and their weights. The first tap and the weights of each
column and row depend only on the slot and the footprint's position, so
``afl_cups_axes`` works them out in the clock after the input skid buffer
and registers them with the footprint. The plan then only clamps them to the
chroma box of the kept window, in the next clock. Window reads pass the same
register in order, so a plan always sees the box of the last window read
ahead of it. A 2-tap filter and an axis without
subsampling use the same five-tap frame with zero weights, which keeps one
datapath. ``afl_cups`` gathers the span from the windows and runs three
``afl_cups_row`` engines, each of which filters one footprint row: vertically
over the nine columns, then horizontally for the eight columns, in six stages
with one multiply or one sum each. Every product of an engine is an
``afl_mul`` instance, 90 of 16 x 10 bits (unsigned sample, signed weight)
and 80 of 20 x 10 bits (both signed). A footprint takes one clock per three rows
inside its clamp box (one for a 1:1 or 1-tap quad, two for a warp quad).
A strip segment is a luma request like any other. Its clamp box holds the
band's rows and the segment's columns cut to the source box, so the planes
stage sizes its chroma windows from them, and a band of one to three rows
takes one clock. A segment that lies wholly outside the source box has the
edge column as its clamp box, and every one of its columns takes that
column's chroma.
Rows outside the clamp box repeat the nearest computed row, like the luma
the cache repeats there. Items of RGB and FP16 slots bypass the engines once
they are empty, which only costs a few clocks where passes change between
YUV and other slots.

``afl_resampler`` has two paths. Separable scale passes with a polyphase
filter run on the strip path (see "Strip buffer" below). The footprint path
takes the rest (warp and LDC, the 5x5 convolution, background passes, and
1- or 2-tap axes whose step exceeds their taps), and filters every lane from
a tap block of at most 5x5 that the geometry engine places inside the
request's footprint. A quad whose blocks do not all fit one 8x5 footprint
comes as several requests, each serving some of its lanes
(``part_lanes``), and the resampler gathers the lanes and emits the quad
after the request marked ``part_last``. Lanes that no request serves leave
as zero. The footprint path moves as one pipeline of 22 stages that
advances when its output skid buffer has room, so it takes one request per
clock.

``afl_rsmp_setup`` spends three stages per request. It reads the slot's
fields, looks up the coefficients of every lane and cuts each lane's block
out of the footprint, and its last stage registers the blocks. Coefficients
come from the default sets (the constant table ``afl_rsmp_coef_pkg``,
written by ``sw/rsmp_coef.py``), from the slot's override table in
``afl_rsmp_coef``, from the LDC table in the descriptor or from the
convolution kernel, which gives each block row its own coefficients. In
scale mode all lanes of a quad share the phase of one axis (the vertical
one, or the horizontal one when transposed), so the override store has PPC +
1 copies: one per lane for the lane's own axis and one for the shared axis,
addressed with the phase of the first served lane. Each copy keeps the
first five coefficients of a table row in two RAMs, the first 64-bit table
word and the first coefficient of the second, so the words can arrive in
any order.

``afl_rsmp_block`` is the filter of one component of one lane, so the large
build has sixteen of them. Its first stage finds the largest exponent and
the special values of each block row and of the whole block. Each row then
goes through ``afl_rsmp_dot`` and ``afl_rsmp_round``. The dot aligns the
taps and multiplies them, reduces the products to two words with carry-save
adders in one clock, and adds the two words in the next two clocks, the low
17 bits first and then the high 16 bits with the low half's carry. No carry
chain is then longer than 17 bits, and the latency is that of a tree of
two-input adds (five clocks for five taps and six for ten, where the sixth
only holds the sum). For separable filters the row results are rounded
to 20-bit words and run through one more dot of five taps and rounding down
the column, whose result then waits a clock to meet the convolution's.
For the convolution all rows are aligned to the block's exponent, their
exact sums are added, scaled by the adjust factor and rounded once, and the
edge enhancement works on the exact gain for FP16 sources and on the
rounded code for fixed-point ones. The five row sums are reduced to two
36-bit words by carry-save adders in the clock after the dots and added in
halves of 18 bits over the next two clocks, like the dot's own last add, so
the row totals drive only three levels of full adders before a register.
The adjust factor then multiplies the block sum as two 18 x 9 partial
products (``afl_mul``), registered and summed in the next clock. Both
changes take the clock that the convolution used to spend waiting for the
separable result at the end, so the block's latency is unchanged. The last stage picks the separable,
convolution or bypass result and applies the output clamp. In scale mode
the geometry engine places a bypass slot's blocks as 1-tap blocks, so the
bypass takes the block's first tap there.

The unit testbench ``tb_afl_resampler`` drives random blocks, phases,
split quads, override tables and FP16 values with large, tiny and special
exponents through every footprint mode and filter length of up to five
taps. Between these footprint passes it sends strip passes of every tap
count, as segment records and destination items that a small generator
makes from the strip path's record rules (bands, nofetch records, split pairs,
flips, transpose, empty passes), each footprint pass announced by a marker
item. It compares each quad, pixels and record, with its own model of the
interface specification's "Filters" section, which reads the default
coefficients from the specification's tables. Strip quads of FP16 slots
also fill random lanes, and every UNPACK pulse of the vertical stage is
compared with the specials that the model finds under the taps of the
quad's covered, unfilled lanes.

Block floating point keeps the multipliers at 20 x 10 bits: an FP16 tap
aligned to its sum's exponent is an 11-bit mantissa with four guard bits and
a sign, which fits the same signed 20-bit operand as a fixed-point code.
Sums of ten products still fit 33 bits, and the rounding stage takes up to
48 bits so the enhanced convolution value needs no second rounding. Every
add, multiply, exponent compare and shift has a stage of its own.

The cost is the price of filtering every lane from its own block: 480
multipliers of 20 x 10 bits in the large build (25 for the rows and 5 for
the column per lane and component) and 240 in the small build, plus the
two 18 x 9 partial products of the adjust factor per block. These are
the resampler's only multiplies, so none is wider than 20 x 10 bits. The
components of a lane get the same coefficients, and synthesis would join
their equal registers into one that drives the products of all four. Each
``afl_rsmp_dot`` therefore holds its own coefficient register, marked
``keep``, so a register drives the five (or ten) products of its own dot
and nothing else. The strip path's horizontal and vertical stages use the
same dot and get the same copies. Filters of
ten taps run on the strip path only, so the footprint path has no wide
pairs, row groups or second half of the column.

On the footprint path, scale-mode rates follow from the requests per quad. At four pixels per
clock a quad's blocks span 3 steps plus the taps, so 1:1 and upscales fit
one request with 1-, 2- and 5-tap filters, 2:1 fits one request with
1- and 2-tap filters and two with 5 taps, and 4:1 needs two requests with
1 and 2 taps and four with 5 taps. We counted exactly these ratios of
requests to quads at the resampler's input in runs of the four-layer
throughput test changed by hand to these steps and filters (output 256x128
at 2:1 and 128x64 at 4:1, not in the test list). Those runs gave the
pixel-layer rates below, which the source reads limit rather than the
filters:

======= ======= ======= =======
step    1 tap   2 taps  5 taps
======= ======= ======= =======
1:1     3.725           1.890
2:1     2.636   1.385   0.761
4:1     1.279   0.672   0.314
======= ======= ======= =======

All used 256Bx1 lines (the 1:1 1-tap figure is the throughput test itself,
at 512x256). At 1:1 with 5 taps a tile's two-pixel apron reaches a third
256-byte line in every row, and with four layers the neighbouring tiles'
lines no longer fit the cache. The same run with 64Bx4 lines gives 3.064.
These runs date from before the strip path. Of the cases in the table, only
1- and 2-tap axes at steps above their taps still take the footprint path.

Strip buffer
~~~~~~~~~~~~

The strip path splits a separable scale pass into two stages with a ring of
rows between them. The horizontal stage filters every source row of the
pass once, at the pass's destination columns, and writes the results into
the ring. The vertical stage then builds each destination quad from the
ring rows that its taps reach. A source row is read from the cache once per
pass instead of once per destination row that uses it, and a 10-tap filter
needs no wide pairs or row groups. ``afl_rsmp_strip`` holds the ring and the
vertical stage, ``afl_rsmp_horiz`` is the horizontal stage, and
``afl_rsmp_taps`` is the ten-tap filter of one component that both use,
and ``afl_rsmp_strip_path`` puts them behind a coefficient lookup.
``afl_resampler`` feeds it through a record expander and merges its quads
with the footprint path's (see "Records, items and pass order" below).

Rows are counted from the first source row that the pass walks, and with
``SlotFlipY`` the walk runs from the bottom of the window up (transpose
changes which destination axis source rows follow, not which flip turns
them), so the destination walk always meets rows in
increasing count. The horizontal stage writes a band of one to five rows at
a time, a pair of quads of one row per clock (``strip_beat_t``): for each
quad pair of the pass it writes that pair in every row of the band, then
moves on. A band takes the next ring rows in turn, its first beat waits
until all of them are free, and its rows become readable when its last beat
is written. With transpose a ring row holds the pass's destination rows
instead of its columns, so the same ring serves column quads.

The tile grid starts at the target's corner, which need not be a multiple of
PPC, but row quads start at multiples of PPC in composition x, so a 64-pixel
tile can touch 17 row quads. A ring row therefore holds TILE_W / PPC + 1
quads (17 in the large build, 33 in the small one), and pair p is quads 2p
and 2p + 1. Row quads are counted from the tile's left edge rounded down to
a quad, q = (x >> PPC_W) - (tile_x >> PPC_W). Column quads are counted from
the tile's top, q = (y - tile_y) >> PPC_W, and use only the first eight
(sixteen in the small build). For example, a tile at x = 318 in the large build covers columns
318 to 381, which lie in the row quads at x = 316 to 380, ring quads 0 to
16. The lanes of quad 0 left of the tile lie outside every pass box of the
tile, so they are never blended.

The horizontal stage takes the source rows as footprints of a band, eight
columns by the band's rows, which we call segments. Every band row keeps a
window of its last four segments (32 columns), so a result is computed as
soon as the segment that holds its last tap has been taken. A plan
stream (``strip_plan_t``) drives it, one plan a clock: ``take`` shifts the
next segment into every row's window, and ``write`` filters one band row
for the eight lanes of a quad pair, each lane from its own window column
(``offset``) with its own ten coefficients, and sends the pair on as a
strip beat. A segment that completes no result gets a plan with ``take``
alone, and one that completes several pairs gets several plans per row, at
most eight results a clock. Four segments hold any 25 consecutive columns.
A pair at 4:1 with 10 taps can span up to 38 columns, so the plan then
writes its two quads one at a time (``quad_en``), and a quad spans at most
23. For example, at 2:1 with 10 taps the pair of destination columns 8 to
15 reads source columns 12 to 35 of the pass; its last tap arrives with
segment 4 (columns 32 to 39), and the window then holds columns 8 to 39.
The horizontal results are not clamped, as the specification's "Filters"
section requires.

Destination quads reach the vertical stage on a stream of their own
(``strip_item_t``):

============== ==============================================================
field          meaning
============== ==============================================================
``first``      row of tap 0, before clamping, signed
``span``       taps minus one (0, 1, 4 or 9); tap k reads row first + k
``descend``    tap k reads row first - k instead, for a flipped walk
``rows``       rows of the pass; tap rows are clamped to [0, rows - 1]
``hand_back``  rows below this one are not read again by the pass
``pass_last``  last quad of the pass, hands back every row of the pass
``quad``       quad address in the ring row
``coef``       the ten vertical coefficients of the quad's phase, zero past the span
``one``        1-tap filter or bypass: tap 0 passes unchanged
``nofetch``    no taps, the quad leaves with zero pixels
``fp16``       the rows hold FP16 values, summed in block floating point
``clamp_unit`` output clamp to [0, 65535] instead of [-1.5, 2.5)
``dest``       destination record, passed on with the quad
============== ==============================================================

A quad waits in the head register until the ring holds every row up to its
highest tap and up to its ``hand_back``, and the last quad of a pass waits
for all the pass's rows. It then reads its quad address in all twelve rows,
and the next clock picks each tap's row by its slot, (slot of row 0 +
row) mod 12. The column filter classifies the ten taps, sums them with
``afl_rsmp_dot`` and rounds them with ``afl_rsmp_round`` exactly as the
column of ``afl_rsmp_block`` does, then applies the output clamp, so a quad
leaves twelve clocks after its read. The whole unit moves as one pipeline
under its output skid buffer and takes a quad every clock while rows are in.

Ring ownership is two counts. The writer counts rows written. The reader
keeps the count at the start of its pass and the rows handed back within
it. A band may start only if the rows held (written minus handed back)
plus its own rows fit in twelve. A hand-back takes effect on the clock edge
at which the quad reads the RAMs, and the writer sees it a clock later, so
a row is always read before its slot is written again.

At a pass boundary the last quad hands back all of the pass's rows, the
pass start moves on by ``rows`` and row 0 of the next pass sits in slot
(slot + rows) mod 12. The writer does not wait for the boundary: it fills
the next pass's first rows as soon as slots are free, so the vertical stage
starts the next pass without a bubble. A tile boundary is a pass boundary.
A quad reads only rows of its own pass, all written after every row of the
passes before it, so nothing of one pass reaches the next. A pass without
rows (a background pass, or one whose lanes are all filled) has ``rows`` 0
and only ``nofetch`` quads. An abort changes nothing here, because the
scheduler finishes every tile it has started and both streams finish their
passes. Reset clears the counts and the pipeline. The RAMs are not reset,
and no row counts as written afterwards, so their contents are never read.

The ring cannot deadlock as long as a band of b rows with N vertical taps
keeps b <= 13 - N, the walk starts at the first row the pass reads, and the
last quad of each destination row hands back the rows below the next
destination row's lowest tap. The vertical stage waits for the band that
holds its quad's highest tap h. It then holds no row below its quad's lowest
tap, which is at least h - N + 1, so that band, starting at h at the latest,
needs at most N - 1 + b rows in the ring. The geometry engine's walk sends
bands of at most min(5, 12 - N) rows (two for 10 taps), one row fewer than
this rule allows, so that a band can start while a whole destination row's
taps are held. Across passes
the writer only ever waits for rows that the current pass hands back, and
the last quad of a pass hands back everything.

The rates were worked out for a 64x32 pass of the large build. The vertical
stage takes a quad a clock, 512 clocks per pass. The horizontal stage spends
one clock per band row on every pair (or split quad) that a segment
completes, and one clock per band on a segment that completes nothing, so a
pass takes rows x writes per row + bands x idle segments clocks. An 8-column
footprint of a band of b rows feeds it for b clocks or more, so the cache
sees a request every few clocks. The read bus delivers 24 bytes a clock
with a quarter of the R beats withheld, which is 6 / (step x * step y)
ARGB8 pixels a clock.

======================= ========= ============ ========== ================= ===================
case (10 x 10 taps)     window    writes a row idle segs. horizontal clocks read bound (px/clk)
======================= ========= ============ ========== ================= ===================
1:1                     73 x 41   8            2          356               6
1.5x upscale            52 x 31   8            1          259               13.5
1:1 transposed          41 x 73   4            2          342               6
2:1 in x only           137 x 41  8            9          454               3
2:1                     137 x 73  8            9          809               1.5
4:1                     265 x 137 16           17         2,974             0.375
======================= ========= ============ ========== ================= ===================

The block gives at most four pixels a clock, so at 1:1 and for upscales the
vertical stage sets the rate (2,048 pixels in 512 clocks), and for every
downscale the source reads set it, since the horizontal stage needs fewer
clocks than the read bound allows (683 clocks at 2:1 in x, 1,365 at 2:1 and
5,461 at 4:1). These are worked out, not measured.

The ring RAMs are two banks per row, for even and odd quads, so that the
horizontal stage can write two quads a clock. A bank is nine words of
four pixels of 20-bit components and their 3-bit special flags (332 bits)
in the large build and seventeen words of 166 bits in the small one. At
2,988 and 2,822 bits the RAM wrapper keeps every bank in flops, 71,712
bits in all in the large build (see "RAM macros" below).

``afl_rsmp_phase_coef`` looks up the coefficients that the plans and the
quads carry, one row per port and clock, for eight horizontal lanes and one
vertical quad in the large build. It gives the default row of the axis'
filter length and step band or, with ``FilterOverride``, the slot's table row
(f for the horizontal pass, 32 + f for the vertical pass), and zeros every
coefficient past the filter's taps, which the strip stages rely on. Each port
has its own copy of the slot tables, as in the footprint path.
``afl_rsmp_strip_path`` joins everything: it takes plans and quads with
phases and a slot (``strip_phase_plan_t``, ``afl_strip_item_t``), looks up
their coefficients in two clocks and hands them to the two stages, so the
geometry engine never carries coefficients. ``tb_afl_rsmp_phase_coef`` checks
every port against the specification's rules and default tables under random
lengths, steps, slots and override.

The strip path has 480 multipliers of 20 x 10 bits in the large build (320
in the horizontal stage, 160 in the vertical stage) and 240 in the small
build.

FP16 warnings
^^^^^^^^^^^^^

The specification raises UNPACK only for source pixels that a tap of a
covered, unfilled destination pixel reads. A segment cannot know that,
because whether a source pixel is read depends on lanes that the vertical
stage meets much later, and clear rectangles can cut any lane of any quad.
So we carry the flags down the strip path and decide at the end.

Each horizontal result in the ring has three flags (+Inf, -Inf, NaN), the
OR of the flags of the source pixels under its horizontal taps. The record
expander keeps the flags of the last four segments of every band row, 32
columns like the horizontal stage's windows. A record that takes a segment
keeps that segment's flags beside the window while it is the head, so its
plans see them as the newest eight columns, and they are shifted into the
window as the head leaves. A plan's lane then takes the flags of window columns ``offset`` to ``offset``
+ N - 1 of its band row, with N the slot's horizontal taps, or 1 for a
1-tap filter or bypass. Taps with a zero coefficient count too, as in the
specification. The flags leave the expander with the plan and follow it
through the coefficient lookup.

The flags do not pass through the horizontal stage. A 16-entry FIFO in
``afl_rsmp_strip_path`` takes the flags of each plan with ``write`` as it
enters the stage and hands them out with the stage's beats, one per write
in the same order. Sixteen is every beat the stage can hold (two in its plan
skid buffer, twelve in its pipeline and two in its output skid buffer), so
the FIFO never stalls a plan that the stage would take, and the strip rates
are unchanged. The ring writes the flags of each lane in the same word as
its pixels.

The vertical stage reads them with the taps. In the clock that picks the
tap rows it also ORs the flags of taps 0 to ``span`` of every lane, and the
next clock raises the OR over the lanes set in ``dest.lanes`` (covered and
not cleared) and clear in ``dest.fill`` as a one-clock pulse, once per quad
that is not ``nofetch``. ``afl_rsmp_strip_chk`` asserts that a pulse only
follows an FP16 quad with such a lane whose flags are set, and
``afl_rsmp_strip_path_chk`` that every beat finds its flags in the FIFO and
that the FIFO is never what holds a plan back.
For example, a NaN in a source row that only a cleared lane's taps reach is
stored in the ring with that lane's result but never raised, and a NaN
under an unread tap column of a 2:1 pass never reaches any result's flags.

Records, items and pass order
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Segment records reach the resampler on the same input as footprint
requests, in pass order, and the record's top bit (``strip``) sends them to
the record expander ``afl_rsmp_expand`` instead of the footprint pipeline.
Both share the input skid buffer. A record that takes a segment passes its
footprint on to the horizontal stage, keeps its FP16 flags in the
expander (see "FP16 warnings" above), and every record becomes plans, one a
clock:

=================== ============================================================
record              plans
=================== ============================================================
take and write      one per band row, ``band_row`` 0 to ``band_rows`` - 1, ``take`` on the first
write only          the same, without ``take`` (a nofetch record)
take only           one, with ``take``
neither             none: the record of a pass without rows is dropped
=================== ============================================================

``band_last`` goes on the last row's plan of a record marked ``band_last``.
With ``SlotFlipY`` the walk numbers ring rows from the bottom of the window
while footprint rows still run top to bottom, so the expander reverses the
first ``band_rows`` rows of the footprint before it goes on. Band row 0 is
then footprint row ``band_rows`` - 1, and band rows always count in ring
order. For example, a descending band of three rows holds ring rows r,
r + 1 and r + 2 in footprint rows 2, 1 and 0.

Destination items come on their own input (``strip_in``), one stream for
all passes in pass order. A strip pass sends its quads, which go to the
vertical stage, and a footprint pass sends a single marker (``foot``). Each
marker, and the first item of each strip pass, pushes an entry that names
the pass's path into an eight-entry pass-order FIFO. The output takes quads
from the path that the FIFO's head names until that path's quad with
``pass_end``, then pops the entry, so the quads of two passes never mix.
A skid buffer after that choice registers the output port. Strip quads
leave with their record unpacked as usual, and column quads keep
``quad.column``.

Nothing an earlier pass needs can wait behind a later one. The footprint
pipeline stops as a whole when its output is not taken, which happens while
the head names an earlier strip pass, and a footprint record then waits in
the shared input skid buffer. Records come in pass order, so every segment
of the earlier pass has already gone to the expander, and the items of that
pass were taken ahead of the later pass's marker. A full pass-order FIFO
only holds the first item of a new pass, after all items of the passes
before it. The checker (``afl_resampler_chk``) asserts that the FIFO never
overflows and that each path sends quads only while the head names it.
``afl_rsmp_strip_chk`` asserts that a pass ends on a band boundary: at its
last quad, the count where its rows end must be one of the last thirteen
counts at which a band ended.

The geometry engine does not send segment records or items yet. Until it
does, ``afl_strip_item_stub`` in the top forks the scheduler's pass stream
and sends one marker per pass, so every pass runs on the footprint path.

``tb_afl_rsmp_horiz`` drives random passes of every tap count, step from
1/4 to 4 columns per result and flip through the horizontal stage, in
random bands, with pairs split where they do not fit the window, FP16 rows
with specials and random stalls on both inputs and the output, and checks
every beat against its own tap model of the specification.

``tb_afl_rsmp_strip`` drives random passes of 1, 2, 5 and 10 taps with
steps from 1/4 to 4 rows per destination row, ascending and descending
walks, rows clamped at both ends, random bands within the rule above,
partial quad ranges, FP16 rows with specials, background passes and random
stalls on both inputs and the output, with a reset in the middle of one
round. It checks every quad against its own model of the specification's
tap sums and the output clamp. ``tb_afl_rsmp_strip_path`` drives
``afl_rsmp_strip_path`` with phases under random slot lengths, steps and
override tables, random flips on both axes and a reset in the middle of
three passes, and checks each quad against the specification's
coefficients and two passes, which catches a horizontal result that is
clamped or rounded differently.

Input color
-----------

``afl_in_color`` is one fixed-length chain of ten stages under the output
buffer's ready. Each stage (``afl_in_color_stage``) holds the quad's record
and values beside its arithmetic and, at its last register, takes either the
computed color or the values that came in, so a bypassed stage costs no
extra logic in the arithmetic and every stage has one latency. The chain is
168 clocks deep. Delays of ``LUT_LATENCY`` clocks and more (EOTF, PQ, tone
map and inverse PQ) wait in RAM delay buffers (``afl_delay_ram``), where every clock
enable writes one row and reads the row written a fixed number of enables
earlier. Each buffer is two RAMs side by side with their own pointer
registers, so a pointer drives the address pins of half the macros. The shorter ones are flop chains. Behind the domain change alpha is
an FP16 code with its upper half zero, so only its low 16 bits are carried.

===================== ========================= =======
stage                 module                    clocks
===================== ========================= =======
YUV to RGB            ``afl_mat34_fixed`` (20)  7
EOTF                  ``afl_lut_lane``          20
domain change         ``afl_fp16_from_code``    8
RGB to LMS            ``afl_mat34_float``       13
PQ                    ``afl_lut_lane``          20
L'M'S' to ICtCp       ``afl_mat34_fixed`` (28)  7
tone map              ``afl_in_color_tone``     51
ICtCp to L'M'S'       ``afl_mat34_fixed`` (28)  7
inverse PQ            ``afl_lut_lane``          20
LMS to RGB            ``afl_mat34_float``       13
===================== ========================= =======

The unit registers the slot settings, ``job_start`` and ``job_active`` where
they enter, and every stage reads its settings from those registers, so no
configuration port reaches arithmetic or an address. The unit therefore sees
each job a clock late, which no quad can notice. A job's settings hold still
until it completes, and it completes only when every quad has left the
block, so quads of two jobs are never in the unit at once.

Registers that would drive the multipliers of several lanes are copied.
Every lane has its own copy of each matrix and of the tone map's region
settings, and each PQ lane its own copy of the PQ settings, because the
normalization goes straight into the lane's first products. The copies are
marked ``keep`` so that synthesis does not merge them again. The matrices
register their own operands, so the segment registers in front of them feed
only those and their waits.

Number formats. We started with FP16 between the stages and 16-bit PQ
values, and a quick NumPy estimate of the accuracy job (random 10-bit PQ
RGB through BT.2100 ICtCp, a tone curve and a PQ OETF) put only about 92 % of
the output codes within one code of double precision. The losses are in
bright, saturated colors whose darkest channel is near zero after LMS to RGB:
that channel is a difference of large terms, and the PQ OETF is steep near
zero. FP32 linear light from the EOTF to the PQ stage and 24 fraction bits
in the PQ domain bring the same estimate to 99.998 %, so that is what the
specification uses. FP16 remains the format of the blender and of every
warning.

Matrices. Both matrices keep to three rules that synthesis needs at
600 MHz: every multiply wider than 16 x 18 bits is built from partial
products of ``afl_mul`` that are registered before they are summed, no carry
chain in a stage is longer than 32 bits, and the leading-one search and the
normalizing shift of a wide sum get stages of their own. Only the latency
changed when they were brought under these rules, and every result stayed
the same bit for bit.

``afl_mat34_fixed`` registers its inputs and coefficients first. It splits
each input into an unsigned lower and a signed upper half (10 and 10 bits for
codes, 14 and 14 for P values) and each S5.16 coefficient into an unsigned
lower and a signed upper 16-bit half, so a product is four partial products
of at most 14 x 16 bits. The next stage reduces the twelve partial products
of a row, the offset and the rounding half to a sum and a carry word, the
two stages after it add the low and then the high half (27 or 31 bits each),
and the last one saturates by comparing the bits above the result's sign
with the sign. It takes 6 clocks.

``afl_mat34_float`` spends its first stage on the coefficient magnitudes (a
32-bit negate each), on decoding the inputs and on the direction and size of
each input's placing shift. Zero, NaN and infinite inputs get a zero
significand there. The significand is split in two 12-bit halves and the
coefficient magnitude in two 16-bit halves, and the four partial products are
summed over the next two stages, the 44 bits above the lowest partial product
in two 22-bit halves. The second of these stages also places the product in a
94-bit accumulator in units of 2^-60, which holds every value that can reach
it exactly (curve results are multiples of 2^-44 and below 2^16). A negative
term is placed inverted and its +1 joins the carry-save sum of the next
stage. The carry-save sum is then added in five segments of at most 21 bits,
one per stage, with the carry registered between them. Beside it the same
segments form the sum less one, as the pair ``~(x ^ y)`` and
``(x | y) << 1`` of the sum and carry words ``x`` and ``y``, and invert it,
which gives the negated sum without a wide negate or a third operand. Each
negated segment then carries one bit like the sum's, and takes the top bit
of ``x | y`` of the segment below it from a register. The stage after the
last segment picks the magnitude by the sign of the sum. That stage also finds the highest one
of each segment. The next stage picks the highest segment that holds a one
and shifts the magnitude left by a multiple of 16, and the one after shifts
by the rest. A single rounding to FP32 or FP16 follows. The FP32 overflow
test is made on the value before its rounding increment (either the value
reaches 65520 or it is one below and rounds up), so the compare runs beside
the increment. It takes 13 clocks. Before these rules, synthesis placed a
54-bit and a 94-bit add, and later the 101-bit negate, on the worst paths of
the colour units.

Each matrix kind was also synthesized alone, behind ``syn/afl_syn_mat34_float.sv``
(an FP32 matrix and a wide FP16 one on the same ports) and
``syn/afl_syn_mat34_fixed.sv`` (28-bit components), at a4ba17d and, with
the same wrappers, on the matrices before the change (217dcba):

=========================== ======= ========== ============ ========== ====== =======================================================
make target                 commit  slack (ps) netlist (ps) area (um2) flops  latest path by the estimate (start to end)
=========================== ======= ========== ============ ========== ====== =======================================================
``synth-large-mat34_float`` 217dcba 36         -86          9,028      8,455  u_fp32.value_q[1] to u_fp32.high_q[159]
``synth-large-mat34_float`` a4ba17d 34         -658         14,244     15,241 ``en`` to u_fp16.term_q[0][1][19]
``synth-large-mat34_fixed`` 217dcba 3          -229         3,098      2,038  ``in_value[19]`` to u_matrix.low_q[0][0][43]
``synth-large-mat34_fixed`` a4ba17d 16         -81          3,743      2,795  u_matrix.bypass_q[72] to u_matrix.high_high_q[2][2][28]
=========================== ======= ========== ============ ========== ====== =======================================================

The float matrices' latest path starts at the wrapper's clock enable port,
which carries the whole port delay and drives every register. The fixed
matrix's is a 14 x 16 partial product from the input register, which
synthesis merged with the first bypass register. The netlist figures are
the unbuffered fan-out of the input registers into the partial products
(the two float matrices share their first stage in this wrapper, so each of
those registers drives twice as many multipliers as in a unit). The
segment adds are on none of the paths that the runs report. Both kinds
met the clock alone before the change as well, so these runs show only that
no path inside the matrices misses, not what the units will reach. The new
stages cost 58 % more area and 80 % more flops in the float matrices and
21 % and 37 % in the fixed matrix. By a count of the registers in the RTL,
most of the float matrix's new flops hold the four add stages and the
partial products.

The LMS to RGB matrix is built with a wider accumulator (``WIDE_INPUT``):
101 bits in units of 2^-64. The direct inverse PQ scaling can hand it
multiples of 2^-48 (a subnormal ``BitpLutFpScale``) and values up to 2^19 (a
saturated P value times 65504 / 2^24), which the 94-bit form would round or
wrap. RGB to LMS keeps the 94-bit form because its inputs never leave the
old range, and its first stage was the unit's worst path.

Segmented LUT lane. ``afl_lut_lane`` is shared by all five curves and the
OETF. Code addresses take the segment from the top four bits; light
addresses first form U = floor(m F) with a 24x32 multiply in four partial
products and find the octave with a leading-one search. The segment's size
and first entry come from the channel header (``afl_lut_capture`` works out
the first entries one segment per clock while the header is loaded). The
lane reads both neighbours in one clock from a copy (``afl_lut_bank``) that
keeps entry i in RAM i mod 8 at word i / 8 and the end entry (512 or 1,024)
in a register. Each of these RAMs is 64 or 128 words of 16 bits, small enough to
be flops, so instead of the copy per lane and channel of the plan we keep one
copy per channel and give its flop arrays a read port per lane
(``afl_ram_nr1w``). A read port is a word multiplexer, far cheaper than three
more copies, and it cuts the curve storage to a quarter (PQ, inverse PQ and
OETF 3 x 3 x 513 x 16 bits, working sets 2 x 4 x 513 x 16 plus 2 x 1,025 x
16 bits). Neighbours always sit in different RAMs, a table load can write
single entries in whatever order the table reads return (bursts are
reordered by ID, and the first version, which gathered groups of eight, lost
the entries of groups split across two bursts), and a working-set copy
writes all eight RAMs at once. Interpolation is a subtract, a multiply by
the fraction and an add, and FP16 curves interpolate exactly in integers and
round once to FP32.

Every mode has the same latency of 19 clocks, and the RAMs are read between
stages 6 and 7 whatever the address. Every multiply wider than 16 x 18 bits
is made of ``afl_mul`` partial products that are registered before they are
summed, and the normalization of an FP32 result has stages of its own.
Synthesis builds adds as ripples of full adders at about 55 ps a bit, and a
28-bit add alone filled the clock in the first trial, so we split every wide
add where its carries run through at most 24 bits. Bits that only one
operand reaches carry nothing and do not count. The table shows the two
longest parts, a light address and an FP32 result. A code address is formed
in stage 1 and waits three clocks, and P and code results are ready at stage
13 and wait six.

===== ================================================= ==========================
stage light address, then FP32 result                   longest step
===== ================================================= ==========================
1     four 12 x 16 partial products of significand and  12 x 16 multiply
      normalization
2     one carry-save row, low 34 bits of the product    22-bit carry
3     high 22 bits of the product                       22-bit carry
4     U by the exponent, octave and position            56-bit and 32-bit shifts
5     index and fraction                                11-bit add
6     neighbours and bank addresses                     11-bit compare
7     RAM read
8     entries
9     entry magnitudes, difference in carry-save form   one carry-save row
10    low half of the difference                        21-bit add
11    high half of the difference                       21-bit add
12    six partial products, three 14-bit pieces of the  14 x 10 multiply
      difference by two halves of the fraction
13    carry-save sum of the start and the products,     four carry-save rows,
      low 26 bits of V                                  20-bit carry
14    middle bits of V, low bits of -V                  26-bit increment
15    high bits of V, middle bits of -V                 19-bit add
16    high bits of -V, magnitude and its nonzero bytes  19-bit increment
17    shift by whole bytes                              64-bit shift
18    shift by bits, exponent, round and sticky bits    64-bit shift, 8-bit add
19    rounding, special values and mirror               31-bit increment
===== ================================================= ==========================

The negate of a negative V runs one part behind the sum, so it costs no
stage of its own. The leading one is then found on the magnitude, first the
byte and after the coarse shift the bit. P and code results take a 17-bit
difference in stage 9, two 17 x 10 partial products in stage 10, and in
stage 11 a carry-save sum of the products, the start and the rounding half,
whose low 20 bits are added there. Stage 12 adds the rest, and stage 13
mirrors.

The PQ and inverse PQ lanes are built with ``SCALING``, which adds the
direct transfer selection (``FitpLutTfsel`` or ``BitpLutTfsel`` 2) without a
stage of its own. For PQ the light address U is already there at stage 4, so
floor(U / 256), or 2^24 at the end, rides beside the lookup and replaces the
interpolated value just before the mirror. For inverse PQ we reuse the FP32
interpolation. The first entry is taken as 0, the difference as m with the
sign of S, and the fraction as the 11-bit significand of S, so the existing
multiply gives m times that significand exactly. The exponent bias of the
final rounding, normally the constant for 2^-44, becomes E + 78 for the
exponent field E of S (1 for a subnormal). A non-finite S takes the path of a
non-finite entry and is widened. The only new logic on an existing path is a
2:1 select in stage 9 of the FP32 lane and in stage 13 of the P lane.

The lanes were also synthesized alone, one of each kind with its curve copy
and registered inputs (``syn/afl_syn_lut_lane.sv``, ``make
synth-large-lut_lane``). With ``SYNTH_KEEP=afl_ram_nr1w`` the run builds the
partial products once for all their places, as the input colour run does,
and reports the timing of the whole. Both forms meet the clock. The netlist
figures come from high fan-out registers that are not yet buffered (the
exponent's shift amount, and the fraction and difference registers at the
partial products).

======= ========== ============ ========== ====== ==================================================================================
commit  slack (ps) netlist (ps) area (um2) flops  latest path by the estimate (start to end)
======= ========== ============ ========== ====== ==================================================================================
b62d257 -3         -192         31,839     57,922 g_lane[0].u_lane.g_float.value_second_q[28] to g_lane[0].u_lane.g_float.value_q[55]
a4e7bd1 2          -133         31,707     57,684 in_value_q[142] to g_lane[4].u_lane.g_light.partial_q[111]
a4e7bd1 48 (kept)  -482         31,700     57,684 g_lane[2].u_lane.g_fixed.delta_q[0] to g_lane[2].u_lane.g_fixed.high_q[26]
======= ========== ============ ========== ====== ==================================================================================

The first row was run with the wrapper of a4e7bd1 on the lane with 28-bit
and 32-bit adds, which 28c2856 splits. The row marked kept is the run
with ``SYNTH_KEEP=afl_ram_nr1w``. In the second row synthesis reports that a
build for speed would have about 594 ps to spare, so the 2 ps are what it
left after trading time for area. Most of the flops (49,152) are the flop
arrays of the five curve copies.

Curve store. EOTF and tone curves differ per slot, and the lanes can only
read small copies, so ``afl_in_color_curves`` keeps every slot's curves in
single-port stores, eight per curve kind by entry index modulo eight (EOTF
8 x 520 x 48 bits, tone 8 x 1,032 x 16 bits), and two working sets (three
EOTF copies and one tone copy each, read by all lanes). A working set holds
both curves of one slot. Each of the eight store pairs (one EOTF and one tone
store, nine macros) has its own copy address and read request registers, kept
apart through synthesis, so no copy register drives the pins of every store.
While a pass runs on one set, the curves of the slot expected next (the next
enabled slot that uses a curve, in slot order, wrapping) are copied into the
other, one store word per clock into every copy at once, so a copy takes 129
clocks against the 512 of a full pass. A set is only overwritten when no
quad that uses it is between the input and the end of the tone map (a count
per set, and the set that the quad waiting at the input hits, because its
count only rises a clock after the grant), and a copy is skipped when a set
already holds the slot. When the
guess is wrong, the quad waits at the input for a copy of its own slot; that
happens in tiles where a slot is culled and costs up to 129 clocks. Tags are
cleared at every job start and whenever no job is active, and a copy never
runs outside a job, so a new job's table writes never meet a copy on the
store's single port.

Tone map. ``afl_in_color_tone`` looks up I in the tone curve, then works out
the ratio of the mapped and original I with ``afl_quotient``, a 19-clock
pipeline that settles one quotient bit per stage by compare and subtract.
We chose that over a reciprocal table with Newton steps because the ratio
must be the exact floor of the quotient and a 17-bit quotient costs 17
narrow subtractors per lane, no more than the multipliers of a Newton step,
with nothing to prove about its error. The three region factors are formed
in parallel and blended across the gaps with ``floor(2^24 / d)``, which
``afl_in_color_tone_setup`` works out for every slot bit by bit after each
job start. The gaps themselves are registered in the clock after the start,
so the division reads no configuration port, and the inverses are ready 28
clocks after the start. The chroma products are split in two halves like the
matrices. The map keeps the matrices' two rules as well. The ratio and its
excess over each region's threshold are registered before the region
products, and the difference of the two blended factors before the blend
product. The rounding halves of the blend and chroma sums are added in the
product stages, so each later stage holds a single add.

Every product of the map is built from registered partial products of
``afl_mul``. The blend weight (gap times inverse) is a 17 x 16 and a 17 x 9
product summed a clock later, which leaves it time before the blend needs
it. The region products take the ratio and the excess in a 9-bit and an
8-bit part. The blend difference is split into 10-bit halves, and each
chroma value into 14-bit halves times the factor's 10-bit and 9-bit parts,
with a copy of the factor register for each chroma component. Their sums never carry through more than 31 bits in a stage. The low
16 bits and the rounding half only give a carry of up to 3, which is
registered beside the sum of the upper bits and added in the next stage.
For example, the chroma sum takes the carry out of 16 bits of four partial
products in one stage, and its 31-bit upper sum plus that carry in the next.
The map takes 31 clocks more than the LUT lane (``TONE_LATENCY``, 50 with
the 19-clock lane), two more than before the split.

The item pipeline of the map carries the item's values, its region pick,
the blend weight and its slot index, but no region settings. The weights and
thresholds are selected by slot from the registered settings a clock before
their stage, and the ratio mode at the ratio stage, which is valid because a
job's settings hold still while any of its quads is in the unit. Each lane
keeps its own weight and threshold registers (``keep``). They hold the same
values in every lane, and merged into one they drove the products of all
four lanes.

Domain change. ``afl_fp16_from_code`` extends the code-to-FP16 trick to
signed 20-bit codes: three shifted copies of the magnitude give c / 65535 to
within 2^-43, and because the quotient is an integer or repeats every 16 bits
with both a zero and a one in each period, that is enough for correct
rounding. The sum is formed in two adds of 21 and 20 bits after the negate,
each in its own stage. Its leading one is found in 16-bit segments in the
next stage, and the segment and the position within it give the exponent
and a coarse shift by whole segments, followed by a fine shift of up to 15
places and the rounding, each in its own stage (seven clocks in all).

Warnings and handling. The FITP CSC0 and BITP CSC1 stages record their raw
results for the lanes that carry pixels (not filled from the override) and
then apply the slot's ``SCFp16HandleMode`` in the stage's last register.
Before that, the LMS to RGB result goes through its noise threshold
(``BitpCsc1NoiseThreshold``). The threshold of every slot is turned into an
FP16 magnitude pattern in a register, so the item's slot selects 15 bits for
one compare behind the matrix's output register, away from the matrix's own
stages. For example, T = 12 gives 12 x 2^-13 = 0x1600, and a result of
0x15FF or less in magnitude becomes +0. Infinities and NaN lie above every
pattern and are never cleared.

Unit tests. Three unit testbenches compare the colour arithmetic bit for bit
with the reference model, and each places every parameter set that the
design uses. Every result is compared in the clock where it is due after
exactly the block's latency in enabled clocks, while ``en`` is held low in
phases of none to three quarters of the clocks. The matrix, the curve
settings and the slot change with every item, so a block must carry them
with the item. The counts below are those of seed 1 at 879454a
(``make test TESTS=unit:in_color``).

========================== ================================== ==========================================
testbench                  blocks                             vectors
========================== ================================== ==========================================
``tb_afl_mat34``           fixed matrix at 20 and 28 bits,    186,816 products, a third of them drawn
                           float matrix to FP32, to FP16 and  patterns (ties, exact cancellation, negated
                           to FP16 with ``WIDE_INPUT``        powers of two, carries, 65520)
``tb_afl_lut_lane``        the five lanes (EOTF, PQ, tone,    200,000 lookups per lane over four curve
                           inverse PQ, OETF) with their banks layouts, 30 % at chosen entries
``tb_afl_in_color_tone``   tone map, gap setup and a          640,000 items over 16 rounds of curves and
                           1,024-interval bank                slot settings
========================== ================================== ==========================================

The corner values are the ones where such blocks usually go wrong: signed
zeros, FP16 subnormals and the smallest and largest normals, infinities and
NaNs with payloads, coefficients of 0, plus and minus one step and the two
S5.16 extremes, fixed-point saturation and its rounding halves. The lanes get
the first and last valid entries, the end entry, fractions of 0, a half and
all ones, octave and segment boundaries of U, and direct scalings with zero,
subnormal and non-finite ``BitpLutFpScale``. The tone map gets I at the
region bounds and the curve's ends, bounds that touch or are reversed,
straight curves that give T = t, 2t and t / 2 exactly, and chroma at the
28-bit limits.

Inputs stay within what can reach each block. Float matrix inputs are
multiples of 2^-44 below 2^16, or for the wide form multiples of 2^-48 below
2^19. A light address gets finite values below 65520 only, because the
matrix in front of it gives an infinity from there on. Outside these ranges
the blocks do not follow the model. For example, a sum near 2^36 from wide
inputs near 2^20 and the largest coefficients comes out as the infinity of
the wrong sign, and the lane reads the end of the curve for x = 5.2e8 with
F = 8, where U is below 2^32.

Blender
-------

``afl_blender_lane`` computes the factors (U1.16) and, per component, one
``afl_fp16_dot2``: the exact sum of the two products, rounded once to FP16.
``afl_blender_acc`` holds two accumulators of PPC lane RAMs each (80 bits:
FP16 RGBA and the fill alpha), with pixel (x, y) in lane (x + y) mod PPC so a
row quad or a column quad reads in one cycle, and per-pixel covered bits in
flops, cleared in one cycle at a tile's first pass. An uncovered pixel reads
as the background.

The blend port takes row quads and column quads (``quad.column``, lane l at
pixel (x, y + l)), which the resampler sends for a transposed pass on the
strip path. Row quads start at a multiple of PPC in composition x, and column
quads at a multiple of PPC rows below the tile's top, which differs from
composition y when the target's top is not a multiple of PPC. Both kinds read and write in one cycle
through the same lane rotation, so a pass of column quads blends at one quad
per clock like a pass of row quads.

Hazards: a quad whose pixels are still being written by the 14-stage blend
pipeline waits. The in-flight compare looks at the buffer and the position.
Two quads of one kind meet only at equal positions, because all row quads of
a tile share one alignment and so do all column quads. A row quad at
(x0, y0) and a column quad at (x1, y1) meet when x1 - x0 and y0 - y1 both
lie in [0, PPC), taken modulo the tile as the lane addresses are, whatever
their lane masks. For example, in a tile at (0, 0) the row quad at (8, 5)
and the column quad at (10, 4) share pixel (10, 5). A pass never meets its own quads, so a quad
waits only behind the last 14 quads of an earlier pass, which takes short
passes or a narrow tile box at the target's edge. A tile claims a buffer only when that buffer's
previous drain has finished. ``afl_blender_drain`` reads the finished buffer
at PPC pixels per clock, row quads in raster order, or column quads in
column-major order when the output is transposed, and applies the alpha-fill
mode. Blending and draining run at full rate at the same time.

Output color and formatter
--------------------------

``afl_out_color`` registers the job's output settings and the TNR enable as
they enter, so that no configuration port drives arithmetic or an address.
The settings hold still for a whole job, and the first quad of a job is
drained long after ``job_start``, so the extra clock is never seen. Job
constants worked out from the settings (image sizes in memory order, the
OETF threshold, the address unit's lane steps) are registered once more.

It runs OCSC0 (``afl_out_ocsc0``, the FP16 version of the
float matrix, with the output's FP16 handling and the OCSC0 warnings), the
OETF (``afl_out_oetf``: the noise threshold, then a light-address LUT lane
per lane and channel on its own job curve) and OCSC1 (``afl_out_ocsc1``, the
20-bit fixed matrix on the OETF codes). The OETF saturates its codes to
[0, 65535] before OCSC1 and the item take them, which only changes the
result of a mirrored negative input (a negative lookup becomes 0). The
output hub picks the output and TNR sources; ``afl_out_clamp`` applies
``OutGClampEn`` there, with the limits converted to FP16 by
``afl_fp16_from_u16`` for FP16 values going to a fixed-point format. Whether
the formatter sees a code or FP16 is one job-constant flag. ``OutGInputU16``
sets it for every fixed-point format, so the FP16 bits of an OCSC0 result
are clamped and quantized as a U0.16 code (0x3C00, FP16 1.0, becomes code
15360, about 0.234). The flag never reaches alpha or the TNR tap.

The three colour stages take the latencies of the shared arithmetic from
``afl_color_pkg`` and add their own clocks, and each stage module checks the
sum at elaboration:

===== ========================= =================================================
stage latency                   own clocks
===== ========================= =================================================
OCSC0 ``MAT_FLOAT_LATENCY + 2`` FP16 to FP32 widening, FP16 handling and warnings
OETF  ``LUT_LATENCY + 2``       noise threshold and widening, saturation
OCSC1 ``MAT_FIXED_LATENCY``     none
===== ========================= =================================================

The widening has a stage of its own because a subnormal input needs a
leading-one search and a shift. Every stage of the unit moves on one enable,
so no buffer or credit count is sized by the depth of the pipeline, and a
deeper matrix or LUT lane only lengthens the item delays beside it. Each
lane of OCSC1 multiplies by its own copy of the coefficients, and each OETF
lookup takes its own copy of the normalization and mode bits, because one
register would otherwise drive the first products of every lane. The copies
are marked keep.

``afl_out_quantize`` rounds every component to n bits (2, 8, 10, 12 or 16)
in three stages. An FP16 value below 1.0 is s 2^(e - 25) with an 11-bit
significand s, so q = s (2^n - 1) 2^(e - 1) / 2^24 is exact. The first stage
multiplies s, or a code c, by 2^n - 1 with one shift and subtract, and the
second shifts the FP16 product left by e - 1 (by 24 for 1.0, from s = 1),
which leaves the code and remainder in its upper and lower bits. NaN and
negative values are zeroed in the second stage. A code gives X = c (2^n - 1),
below 2^32, and with X = 65536 a + b we have X / 65535 = a + (a + b) / 65535.
Since a + b stays below 2 x 65535, the quotient is a or a + 1 and needs no
divider. Both inputs reach the rounding stage as a quotient with 16 fraction
bits in the same place. Round to nearest looks at the half bit, and
stochastic rounding adds the noise r to the fraction bits and rounds up on
the carry. For a code that carry is exact too, because a remainder R gives
R / 65535 + r / 65536 >= 1 exactly when R + r >= 65536.

``afl_out_dither`` makes the noise for the 16 components of a quad. It takes
the quad's position from the OETF's item, delayed so that the noise meets
the quantizer's rounding stage, turns it into memory coordinates as
``afl_out_addr`` does (low 14 bits only) and runs the three hash rounds, one
per stage, each three xor-shifts and a 32-bit add.

``afl_out_addr`` applies output transpose and flips to addresses. The flips
mirror within the memory image, which is the output image with its width and
height swapped when transposed, and ``afl_out_color`` keeps those two
sizes in registers for the addresses and the noise. ``afl_out_pack`` packs
bytes and strobes, and ``afl_out_emit`` merges lanes into 32-byte word
segments for the write DMA and pulses ``tile_drained`` once per tile.

YUV outputs
~~~~~~~~~~~

A YUV output is quantized like the RGB formats, one code per component at
every pixel, and the chroma is then downsampled by ``afl_out_chroma`` in two
stages between the quantizer and the packer. We rely on the drain order
there: every quad is a run along one memory row (row quads, or column quads
when transposed), and the rows of a tile come one after another. A horizontal
pair is therefore two neighbouring lanes, or the last lane of the quad before
and lane 0 of this one, which a one-sample carry covers. Which lanes open a
pair follows from the parity of the quad's first coordinate along the row,
flipped when ``OutFlipX`` meets an odd image width. The first stage forms the
pair's sum for siting 1 or picks the sited sample, and keeps one result per
pair, in the lane that closes it.

For 4:2:0 the first row of a pair writes its horizontal results into a row
store (``afl_ram_1r1w``, 16 x 68 bits in the large build and 32 x 34 in the
small one, so flops) at the quad's place in the row, which is the quad's
coordinate divided by PPC, modulo 64 / PPC. Both rows of a pair cover the
same columns of the same tile, so the second row finds its partner at the
same place. It reads the store as it enters the first stage while the quad
ahead may be writing the same entry, and that write is forwarded. The second
stage adds the two rows, or picks one, and rounds once. First rows leave
with no chroma.

``afl_out_addr`` computes the start of the run in each plane: plane 0 at the
quad's first memory column, the chroma planes at the chroma column of the
first pair closed in the quad and at the chroma row, each with its own two
16x16 row products. No carry chain in the unit is longer than 32 bits. The
column base (plane base plus column bytes) is added in two 20-bit halves and
its carry is registered. The low 20 bits of the row offset, column base and
lane step are then summed in one stage with their carry registered, and the
high 20 bits in the next. The lane steps (pitch times the lane index) are job
constants formed over two clocks. A run that falls starts at
``last_x - (PPC - 1) - x``, and that first term is a job constant too, so
only one subtract follows the coordinate. The packer writes a run into its
first word and the word after it. That word address is formed in the
address unit's last stage, from the registered low half and its carries,
because an increment of the whole 35-bit word address would be one more
long carry chain. ``afl_out_pack`` lays out each plane's elements (luma
samples, U and V pairs or single samples) and rotates each run into at most
two words, as for the RGB formats. The strobes come from the lanes for
plane 0 and from the closed pairs for the chroma planes, so partial words at
the target's edges need nothing more.

The write side keeps up with two or three planes because ``afl_out_emit``
keeps one held word per plane. Each plane merges its runs into its own word
and sends it when the next run moves on, and a round robin passes the
planes' segments to the single write client. A run that starts a new word
finishes that word at once, because the row moves away from it, so it leaves
in the same cycle as the held word it displaces. Each plane's queue (four
entries) takes two segments a clock, so a plane never needs a second cycle
for a quad. A quad is taken once every plane has finished with
it. ``tile_drained`` is raised once every plane has drained the tile, counted
per plane because a plane can finish a small tile before another plane has
sent the last segment of the tile before.

The limit is the write client, which takes one 32-byte segment a clock. A
plane writes at most 16 bytes per quad (4:4:4 pairs at 16 bits in the large
build), so long rows stay well below it, but every row of a tile ends in
partial words. The unit testbench drains every YUV format at full rate on a
192x64 image with the target from (2, 2) to (190, 62) and ``OutFlipX``
(``OutFlipY`` on every other format), once along rows and once down columns.
Every run takes the quads plus the pipeline's 60 or 61 cycles (2,880 or
2,881 for 2,820 quads in the large build, 5,700 or 5,701 for 5,640 in the
small one, at b327d21 with the deeper matrices and LUT lane), except planar
4:4:4 at 10, 12 and 16 bits down columns in the large build, which takes
3,063 cycles. There a memory row of a tile is
30 or 28 pixels, which spans three words in each of the three planes, nine
segments for about eight quads. With rows that start on a 16-pixel boundary
the same formats keep the drain rate.

TNR
---

TNR runs beside the formatter on the output hub's tap and works tile by
tile, two pixels behind the composition. A tile is opened into one of three
fetch slots as soon as the walk of the tile three before it has finished,
which starts its reads. The intake writes its tapped quads into one of two
current-frame slots once the walk two tiles before it has finished. The
walker takes a tile once it is complete and its reads are in, and feeds one
output quad per clock to a fixed-latency arithmetic pipeline. Nothing in
that pipeline stalls: the walker issues only when the result FIFO has room
for everything in flight.

=================== ============================================================
module              job
=================== ============================================================
``afl_tnr``         edge registers, tile opening, slot table, fence count, idle
                    status
``afl_tnr_fetch``   row ranges and first addresses of a tile, apron gate,
                    previous-frame chroma reads on the apron's client
``afl_tnr_rd_rows`` one reader: bursts of up to eight words that never
                    cross 4 KB, its own range of tags, per-tag word counters
``afl_tnr_intake``  FP16 to 16-bit codes, window writes, apron segments
``afl_tnr_window``  the window RAMs
``afl_tnr_walk``    output walk, previous-frame decode and chroma upsampling,
                    side buffers, clamping to the image
``afl_tnr_core``    precision masks, ``afl_tnr_sad``, per lane ``afl_tnr_alpha``,
                    three ``afl_tnr_bilateral`` and three ``afl_tnr_blend``;
                    n-bit codes or FP16 values, row addresses of the planes
``afl_tnr_sad``     SAD and alpha LUT at the six positions of a quad
``afl_tnr_writer``  result FIFO, ``afl_tnr_format``, four ``afl_tnr_pack`` word
                    packers (three planes and alpha), TNR client shared with
                    the apron writes
``afl_tnr_format``  bytes of each plane, chroma downsampling
=================== ============================================================

Windows
~~~~~~~

The current-frame window of a tile is 36 rows of 17 quads: four apron rows
above the tile's 32 rows, and one quad left of its 16. The tile's own rows
sit in five RAM banks by window row mod 5, so the five rows of a 5x5 window
are read in one cycle, and the apron rows sit in four banks of their own
because their writes come from the read DMA while the intake writes the
others. The previous frame is kept as raw words in three banks by row mod 3,
and the previous alpha in one bank, one word per 16 pixels. Plane 0 of the
previous frame (packed RGB pixels or luma) takes at most eight words of a
tile row, so only an FP16 frame's 16 words overflow. Its words 8 to 15 go
to the chroma banks, which an FP16 frame does not otherwise use.

The left quad of a window is the previous tile's last quad. The walker
captures it from its own reads into side buffers (current, previous and
alpha) when it reads the last quad of each row, so no second write port is
needed. Row j of the side buffer is overwritten only once the walk has
passed row j, which is the last time the current tile reads it.

Each output quad needs window quads k and k + 1. The walker reads quad k + 1
of every row bank per clock and keeps quad k from the clock before; at the
start of a row quad k comes from the side buffer. Rows and columns outside
the image are then replaced by the nearest inside one within the eight
columns held, which gives the edge replication of the specification without
more reads. A tile at the right edge walks 17 quads per row and one at the
bottom two more rows.

Previous frame in other formats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chroma planes of a YUV previous frame are read through the apron's
client, because the previous-frame client is already busy with one short
burst per row and its 16 tags. The apron reader keeps tags 0 to 7, one for
each of its eight bursts a tile, and the chroma reader takes tags 8 to 15. A planar frame's U and V planes are started one after the other on
the same reader, and each returned beat carries its plane.

For 4:2:0 the chroma rows of a tile are those that its luma rows reach with
the 2-tap filter, clamped to the image: from floor((2 ylo - s) / 4) to
floor((2 yhi - s) / 4) + 1, about 19 rows for the 35 luma rows. The other
formats read the same rows as luma. On a subsampled x axis each row reads
one word more than the tile's own chroma, except at the right edge, because
the horizontal filter of the tile's last pixel reaches the next tile's first
chroma column. For NV12 that is three words a row instead of two.

The chroma window has three row banks, and each is split by plane (U or
pairs, V) and by the parity of the word within the row, 12 RAMs in all. A
quad's chroma may sit in two neighbouring words, and the parity split reads
both in one clock. The walker reads chroma rows at the same clock as luma
and decodes over three stages that the current frame and alpha wait out:

#. Samples are cut out of the words and widened. The left neighbour of a
   subsampled quad's chroma (column 2k - 1) is the last column of the quad
   before, kept per row bank, or at k = 0 that of the tile before, kept per
   walker row like the other side buffers. Columns past the image take the
   image's last column.
#. The vertical 2-tap filter, per luma row, from the two banks that hold its
   chroma rows and the phase of that row.
#. The horizontal 2-tap filter per pixel, with taps at chroma columns
   2k - 1 to 2k + 2.

The side buffers then hold decoded codes (three channels of 16 bits per
pixel) rather than raw pixels, so the edge replication after upsampling is
the same clamp as before.

Arithmetic
~~~~~~~~~~

The motion measure (``afl_tnr_sad``) serves the whole quad in 6 stages:
differences, channel weights, the sum of nine, the multiplier, the LUT
segment and the interpolation. It works at six positions, the four pixels
and one more on each side, because alpha smoothing needs a0 of both
neighbours. The differences and channel terms are formed once per window
column (3 rows by 8 columns) and every position sums the nine terms of its
own three columns, so the six positions take 24 channel terms where four
separate units used to take 36. The previous-frame window already has the
eight columns that the outer positions need. At the image's sides the
walker's clamped columns give the edge replication of C and P, so a0 at
x = -1 or x = W is computed like any other.

Each lane's alpha unit (``afl_tnr_alpha``) takes a0 of its pixel and its two
neighbours after stage 6 and adds five stages: smoothing, clamp and cap,
IIR, beta slope and beta select, 11 in all. While the SAD runs, the previous
alpha goes through the cap pipeline (recovery LUT segment of
min(PA, 1024), its 12 x 7 product, K with the rounded recovery term, then
PA + K), and the sum waits three stages for the clamp, which therefore only
compares. Without fast recovery, K is ``AlphaTempIncCap`` alone.

The precision masks (0xFF00 for power save, 0xFFF0 for legacy) are applied
to every code at the core's input, so the window and the apron hold the
input as it came. Legacy mode also clears the low four bits of the spatial
and temporal blend results at the end of the blend's first two stages.

The options added no RAM. Synthesized again after them (``make
synth-large-tnr``), the unit has 832 more flops (62,933) and 1,848 um2 more
area, and meets the clock by the estimate with 8 ps to spare. Its latest
path is still in the bilateral filter. The netlist figure went from -447 to
-430 ps, its worst path running from the configuration port to the beta
slope of the alpha unit. With the TNR frame formats (ae49664) the unit has
85,149 flops, 153,938 um2 and 176 RAM macros, and meets the clock with
10 ps to spare on a path from the centre register into the spatial blend.
Its netlist figure is -1,110 ps, between two metadata registers of the
walk (``a_meta_q`` into ``m_meta_q``).

The bilateral filter also takes 11 stages: range index, tap
weights, 25 products, two adder levels, normalization, seed lookup, the
Newton error term, the Newton product, the quotient halves and the final
round. The normalization is the specification's table and Newton step, so
the result is bit-exact without a divider; the quotient multiply
(30 x 25 bits) is split into two halves summed in the last stage. The blend
takes five stages, and the n-bit code (n of 8 to 16) uses floor(x / 65535) =
(x + (x >> 16) + 1) >> 16, which holds for x below 2^32. Its last stage adds
32768 (to nearest), the noise (stochastic) or 0 (truncate) to the remainder
and rounds up on the carry out of 16 bits. The noise comes from an
``afl_out_dither`` for the core's four lanes and three channels, fed from
the position four stages before that. The FP16 value o / 65535 takes the
same quotient on o shifted up to 16 significant bits and then by 11 more,
which gives the 11-bit significand, and the exponent is the position of the
leading one. It never meets a tie, since 65535 is odd, and codes below 4
are subnormals, 256 o exactly. With the output stage the core is 17 stages
deep.

Writes and the apron
~~~~~~~~~~~~~~~~~~~~

The formatter turns a result quad into one chunk per plane: four packed
pixels, four FP16 pixels or four luma samples for plane 0, and for a YUV
frame four chroma samples or pairs (4:4:4) or two (4:2:2 and 4:2:0). Output
columns of a tile start at an even x, so a chroma pair never straddles two
quads. For 4:2:0 the even row's horizontal sums wait in a buffer of 32
entries indexed by the quad's column, and the odd row writes the chroma row.
The right-edge tile has 17 quads a row, which a 16-entry buffer would fold
onto its first.

A chunk of up to 32 bytes lands at any byte offset and may straddle two
words, so each packer keeps one open word, sends it when the next chunk
passes its end and flushes it at the end of the row. A straddle at the end
of a row finishes two words at once, which a two-in, one-out segment queue
absorbs. At four bytes per pixel a row of a tile is about nine segments,
which leaves room on the TNR client for the 64 apron segments of a tile. The
three planes and the apron take turns round robin. An FP16 frame fills a
word every clock, the whole client, so its rate also depends on the apron
getting its turns.

The intake writes the bottom four input rows of every tile that has a tile
below to the apron band, one word per quad, and marks the tile's last apron
segment as a fence. Fences complete in order on the TNR client, also when
an abort or error drops the writes, so the fetch of tile T waits for
T - C + 1 completed fences, C being the tiles per row. Because band q mod 2
is reused two tile rows later, the intake also holds a tile's apron writes
until the walk of the previous tile has begun, which means every earlier
apron read has returned. This only matters for images one tile wide.

Registers at the edge
~~~~~~~~~~~~~~~~~~~~~

Everything that enters TNR from another unit is registered before any of
its logic reads it. We do this for the unit's own layout, where every input
has an early delay of 20 ps while the clock reaches the TNR registers about
490 ps late at WC. A short path from an input then needs nearly that much
hold delay. With the settings going straight into the row address products
and the bilateral weights, the hold buffers landed in cones with only a few
picoseconds of setup left, and repairing hold broke setup. An input that
ends at a register after at most a multiplexer or a handshake gate has the
whole period for setup, so hold repair pads only those short paths.

====================== ==================================================
input                  register
====================== ==================================================
job settings           ``settings_q``, loaded on every clock: the TNR
                       section of the descriptor, the image size, the
                       OETF enable, the TNR source and the rounding seed
``job_start``          ``start_q``, which is the unit's clear
``job_active``         ``active_q``
read responses         valid, data, tag, last and error of each of the
                       three read clients, one register each
read request ready     the control of the request's ``afl_skid``
segment ready          the control of the segment's ``afl_skid`` (TNR and
                       alpha clients)
TNR fence completion   one register ahead of the fence count
tap                    the intake's own skid buffer, as before
====================== ==================================================

The settings and the job controls are delayed together, so in the first
clock of a job the unit sees exactly the new job's settings, as it did at
the port, and back-to-back jobs see the same sequence one clock later. The
bound checker asserts that the registered settings hold still from the
registered start to the end of the job. The alpha client never carries a
fence, so its fence completion is not read.

Each lane of the core keeps its own copy of the bilateral enables, domain
coefficients and range shifts, because a chroma domain coefficient would
otherwise weight up to eight taps in each of eight filters (two channels in
four lanes), 64 multiplier inputs. The copies trail the edge registers by
one clock. That is safe because no quad reaches the core in the clock of a
job start, which the checker also asserts.

Each stage adds a clock of latency and the rates hardly move. At 53d8374
the unit testbench gives 3.591 and 3.753 pixels per clock (``make test``),
and at the top ``tnr_perf`` gives 2.042 and ``tnr_perf_nv12`` 2.837
(``make regress``), against 2.037 and 2.847 without the edge registers.

Synthesized with the edge registers, the unit meets the clock by the
estimate at both sizes. The large run was made at 8c3593c and the small one
at 53d8374, which differ only in the checker.

======================== ========== ============ ========== ============ ======= =======
run                      slack (ps) netlist (ps) area (um2) of it macros flops   cells
======================== ========== ============ ========== ============ ======= =======
``make synth-large-tnr`` 4          -1,110       137,704    45,955       90,239  639,403
``make synth-small-tnr`` 6          -737         117,951    28,893       86,484  622,411
======================== ========== ============ ========== ============ ======= =======

The latest path by the estimate runs in the bilateral filter at both sizes,
from ``u_bilateral.save_q[31]`` to ``u_bilateral.sum_q[6][29]`` (lane 0,
channel 1 in the large run, lane 2, channel 0 in the small one). The
netlist figure of the large run is the walk's ``a_meta_q`` into
``m_meta_q``, as at ae49664. The large area is 16,234 um2 below that of
ae49664 although the unit has 5,090 more flops, which we have not looked
into.

In the large netlist each of the 2,157 configuration bits with a load
drives the D pin of one register and nothing else, and so does every data,
tag and last bit of the read responses. ``job_start``, ``job_active``, the
response valids and the fence completion pass one AND gate (the
synchronous reset) and each ready one gate into its skid buffer's control.
Each tap data bit reaches the intake's skid buffer through its data
multiplexer. No logic reads a response's error bit, so it has no load. The
small build has no TNR, so its TNR enable is a constant 0 there and
synthesis removes the tile opening and, behind it, the tap's data, the
fence count and the use of ``job_active``. Its netlist reads 2,081
configuration bits, each into one register.

Abort, errors and idle
~~~~~~~~~~~~~~~~~~~~~~

TNR does not look at ``stop``. Started tiles still reach it, it processes
them, and the write DMA drops what it cannot issue. A tile opened ahead of
the last one delivered fetches and is then left in its slot. TNR reports
idle when every received tile has been walked, the pipeline and writer are
empty, no read is outstanding and the edge registers and skid buffers hold
nothing. The registered ``job_start`` clears its counters.

Note that ``active_q`` still stands for one clock after the front end has
ended the job. No tile can be opened in that clock: the front end ends a job
only after two clocks in which every unit reported idle, and an idle fetch
is ready for a tile, so any tile the unit could open would have been opened
before then and kept it busy. Nothing arrives in that clock either, because
no read is outstanding. The checker asserts that between jobs the edge
registers are empty, no read response reaches the unit and no tile is
opened. A reset clears the valid bits of the edge registers and skid
buffers with the rest of the unit's control state.

Rate
~~~~

The unit testbench measures 3.59 pixels per clock on a 512x256 ARGB8 frame
with taps at full rate and 200 cycles of read latency, and 3.76 with NV12
frames, whose previous frame and chroma take fewer and shorter bursts. The previous-frame reads
of a tile (35 bursts of 256 bytes, 16 tags) take about three latencies,
which is why they start three tiles ahead; with two fetch slots the rate was
3.35. What remains is the coupling of intake and walk through the two
current-frame slots: the intake of a tile waits for the walk two tiles
back, so every cycle the walk spends beyond 512 per tile (setup, the 17th
quad of the right-edge tiles, the two extra rows at the bottom) stalls the
tap.

At the top level (``tnr_perf``) a 512x256 ARGB8 copy with TNR reaches about
2.0 pixels per clock (2.042 with the edge registers), and the read bus sets
that rate. With ``+stall_profile``
the R channel carries a beat on 70 % of the job's cycles and is withheld with
data owed on another 27 %, so it is busy on 97 % of them. By the beat count a
pixel reads 11.3 bytes. By the surfaces that is about 4 of source, 4.4 of previous
frame (35 rows for a 32-row tile), 2.1 of previous alpha (34 rows) and 0.9 of
apron. With data withheld a quarter of the time the bus gives 24 bytes per
clock, which caps the rate near 2.1. The source path only follows: the
cache's oldest request waits on a line fill on 47 % of the cycles, and a
fill takes 406 cycles on average against 200 of latency, because it queues
behind the TNR reads on the same channel. Keeping the previous frame and
alpha rows across tile rows would save the 0.5 bytes of re-read rows, about
4 %.

Write DMA
---------

Each client has an ``afl_wr_gather``: it merges segments to the same word,
builds bursts of up to 256 bytes that never cross 4 KB, and closes a burst on
a gap, on a fence or after 16 idle cycles. ``afl_wr_issue`` arbitrates the
clients weighted round robin, allocates one of 16 AWIDs and issues AW only for
a burst whose data is buffered; ``afl_wr_wsend`` sends the W beats in AW
order. Each burst's W order entry is held back until its AW has shown on
``awvalid``: a counter of AWs offered but not yet handed to the sender
releases the entries, so the first beat follows its AW by one cycle, or two
when its last word has only just arrived. ``afl_wr_fence`` reports a fence
once every write up to it has its B response or was dropped. While ``stop``
is high, strobes are cleared at the input and unissued bursts are
discarded. The second entry of the two-entry AW stage has never been
offered, so on ``stop`` it is dropped too: its order entry goes to the
sender as a discard, and its AWID and fence count are released through the
B stage in a cycle without a B response.

RAMs
----

Arrays above 4,096 bits go through ``afl_ram_sp`` and ``afl_ram_1r1w`` to the
ASAP7 macros; smaller arrays are flops. The wrappers tile an array from the
macro whose tiling has the least footprint with a 2 um placement halo around
every macro, except that a tiling within a tenth of that footprint wins if it
needs fewer macros. Each macro costs pin access and power straps that the
halo does not show. The footprints are the LEF sizes, held in
``afl_ram_pkg``.

=============================== ================================ ==========
RAM                             organization                     bits
=============================== ================================ ==========
surface cache data              16 banks x 128 x 256, one port   512 K
cache latency FIFO              384 x 493, 1R1W                  189 K
mesh point buffer               4 banks x 90 x 256, 1R1W         92 K
scaler coefficient copies       5 x 512 x (40 + 10), 1R1W        128 K
tile accumulators               2 x 4 lanes x 512 x 80, 1R1W     320 K
read DMA half-word store        128 x 129, 1R1W (small build)    16 K
TNR current window              5 banks x 256 x 192, 1R1W        240 K
TNR apron rows                  4 banks x 48 x 192, 1R1W         36 K
TNR previous frame              3 banks x 288 x 256, 1R1W        216 K
TNR previous chroma, U          6 banks x 144 x 256, 1R1W        216 K
TNR previous chroma, V          6 banks x 72 x 256, 1R1W         108 K
TNR previous alpha              408 x 256, 1R1W                  102 K
TNR result FIFO                 32 x 454, 1R1W                   15 K
=============================== ================================ ==========

The TNR RAMs come to about 930 K against the plan's 150 K. The current
window is kept for two tiles and the fetched surfaces for three, so that
the drain fills one slot while the walker reads another and the reads have
two tile times to return, and the previous frame is read for all 35 rows of
a tile instead of being kept across tile rows.

The latency FIFO entry is wider than planned (the plan assumed about 50 K)
because it carries the bank addresses and line slots next to the record. The
section on synthesis explains why the bank addresses stay in front of the
FIFO.

Synthesis
---------

We synthesize for ASAP7 at the slow corner (RVT standard cells at SS, and the
``fakeram`` and ``fakeregfile`` macros with their own Liberty files) and time
at 1,666 ps. The large build is too big to take whole in a few minutes, so
each unit is synthesized alone behind a wrapper in ``syn/`` that turns its
interfaces into flat ports; the small build is synthesized whole. One SDC
(``syn/afl_vpp.sdc``) serves both. It has the one clock, and on every port but
the clock and the reset a late delay of a fifth of the period and an early
delay of 20 ps. The reset is left untimed before placement, because until
then it is one unbuffered net to every control register.

Two slack figures come out of each run. The slack in the tables is the
synthesis estimate of the layout. It counts wires, the buffers at the ports
and the clock tree, whose depth an input path gains, and it times the
buffers that it leaves to placement on wide nets. Synthesis aims at exactly this figure and spends
any time left on area, so a unit that meets the clock shows a few
picoseconds to spare rather than hundreds. The netlist figure times the
netlist as written, with ideal clocks and no buffering yet. There the
high fan-out selects and enables (the read enable of the cache's latency
FIFO macros, the blender's factor selects, the mesh, curve and accumulator
RAM addresses) are still
single small cells, and paths from ports carry the whole port delay, so it
is much lower. It shows where layout repair has the most work, not whether
the clock is met.

The table is of one ``make synth`` call at cacb645, on eight cores, which
took 42 minutes of wall clock and 9.3 GB at its peak (the small build
whole). The call makes every netlist that ``make pnr`` lays out: each unit
at the large build's sizes, the units that layout takes at the small build's
sizes, and the small build whole, whose netlist ``make gate`` runs. Every
run met the clock. Since then the surface cache's way counter and the
resampler's ports have changed (52df15a). Their small-build rows below are
of ``make synth-small-cache`` and ``make synth-small-resampler`` on that
RTL; their large-build rows and the small build whole have not been
synthesized again, and ``make synth`` has not been run whole on the current
RTL. The other runs' RTL is unchanged since cacb645.

===== =============== ========== ============ ========== ============ =======
build unit            slack (ps) netlist (ps) area (um2) of it macros flops
===== =============== ========== ============ ========== ============ =======
large front end       71         -136         46,703     1,147        97,716
large tile scheduler  0          23           1,934      0            2,503
large geometry        3          -309         41,650     4,403        57,221
large chroma windows  21         -60          2,132      0            3,013
large surface cache   3          -295         76,103     29,445       39,890
large read DMA        10         -38          2,005      0            3,366
large unpack and CUPS 30         -226         78,363     0            68,891
large resampler       48         -373         326,138    40,728       350,999
large input color     9          -1,333       325,328    30,686       391,986
large blender         72         -243         36,033     17,612       23,785
large TNR             4          -1,110       137,704    45,955       90,239
large output color    24         -188         90,415     0            111,480
large write DMA       26         -48          6,200      1,731        8,432
small front end       85         -163         45,609     688          96,763
small geometry        57         -106         18,601     0            30,758
small surface cache   8          -383         73,783     31,709       33,937
small unpack and CUPS 1          -277         78,241     0            68,891
small resampler       28         -814         182,432    9,907        234,723
small input color     34         -1,334       196,690    15,809       268,938
small output color    0          -281         54,370     0            74,631
small build whole     1          -1,330       655,559    79,657       771,008
===== =============== ========== ============ ========== ============ =======

The thinnest margins are the tile scheduler's (0 ps, an issue flag into the
walk's row end), the small output colour's (0 ps, OCSC0's float matrix from
its significand register into a partial product) and the small build
whole's (1 ps, the perspective lane's reciprocal product, as in the large
geometry engine). Output colour now meets the clock in the large build with
24 ps, since the fixed matrix adds the high half of its sum for both values
of the low half's carry beside the low half. The input colour estimate is
9 ps in the large build, on the tone map's weight, and its netlist figure
is still the fixed matrix's input register, which synthesis merges with the
first register of its bypass delay and which then drives 122 loads before
layout buffers it. The front end's and the write DMA's latest paths are as
before (the mesh region check and the gather's segment skid). The thirteen
large units add up to 1,170,709 um2 and 1,249,521 flops.

The small blender is not in ``make synth``, because layout takes the
blender at the large build's sizes (see "Layout"). Run alone on the same
RTL, ``make synth-small-blender`` misses by 14 ps (28,548 um2, 15,065
flops), on the FP16 dot's signed sum (``aligned_q`` into ``magnitude_q``),
while the small build whole, which holds the same blender, meets. A trial
that added the high halves of that sum and both differences for either
carry beside the low halves gave -9 ps at the small build's sizes and 13 ps
at the large build's, where the current RTL has 72, and was not kept.

Before this call each unit was its own ``make synth-<build>-<unit>`` call on
a commit with the same RTL of that unit. The sets below are of older RTL.

Every row of the next set was measured on the RTL of commit ae49664, which has the
strip path with every separable filter on it and the TNR frame formats. The
set was started as one ``make -j3 -k synth``. The machine ran out of memory
during the resampler and TNR runs and stopped them, so those two were run
again alone on the same RTL (``make synth-large-resampler`` and ``make
synth-large-tnr``). Areas include the macros. The rows marked (+) are extra
runs of parts that also sit in a unit above: the strip path alone (``make
synth-large-strip``, inside the resampler) and the strip walk (``make
synth-large-strip_walk``, inside the geometry engine). They are left out of
every total.

===== =============== ========== ============ ========== ============ ======= ===========================================================================================================================
build unit            slack (ps) netlist (ps) area (um2) of it macros flops   RAM macros
===== =============== ========== ============ ========== ============ ======= ===========================================================================================================================
large front end       11         -209         46,694     1,147        97,716  5 fakeregfile_64x64
large tile scheduler  0          23           1,934      0            2,503   none
large geometry        30         -302         41,584     4,403        57,153  16 fakeregfile_128x64
large chroma windows  21         -60          2,132      0            3,013   none
large surface cache   13         -303         76,044     29,445       39,888  64 fakeram7_128x64, 27 fakeregfile_128x64
large read DMA        10         -38          2,005      0            3,366   none
large unpack and CUPS 17         -475         76,642     0            68,451  none
large resampler       -4         -303         303,142    40,728       319,722 148 fakeregfile_128x64
large input color     -148       -307         283,145    30,686       301,686 48 fakeram_512x8, 44 fakeregfile_32x46, 24 fakeram_256x64, 10 fakeregfile_64x64
large blender         21         -218         35,699     17,612       23,113  64 fakeregfile_128x64
large TNR             10         -1110        153,938    45,955       85,149  154 fakeregfile_128x64, 12 fakeregfile_64x64, 10 fakeregfile_32x46
large output color    54         -329         68,861     0            82,276  none
large write DMA       15         -44          6,193      1,731        8,422   21 fakeregfile_32x46
small whole (*)       -59        -836         622,724    79,492       710,246 135 fakeregfile_128x64, 72 fakeram_64x20, 47 fakeregfile_32x46, 24 fakeram7_128x64, 16 fakeram7_64x256, 9 fakeregfile_64x64
large strip path (+)  1          -306         140,482    0            177,597 none
large strip walk (+)  30         2            2,650      0            4,395   none
===== =============== ========== ============ ========== ============ ======= ===========================================================================================================================

The latest path of each run by the estimate:

===== =============== ========== ============================================================================================================================================
build unit            slack (ps) latest path (start to end)
===== =============== ========== ============================================================================================================================================
large front end       11         u_check.slot1_q[600] to u_check.mesh_regions_bad2_q
large tile scheduler  0          issue_pass_q[0] to u_walk.y_end_q[16]
large geometry        30         u_warp.g_mesh.u_mesh.step_5[38] to u_warp.g_mesh.u_mesh.horiz_6[376]
large chroma windows  21         u_in_skid.out_data_q[273] to next_x1_1[11]
large surface cache   13         u_tags.held_lookup_q[467] to u_tags.way_q[26]
large read DMA        10         u_tracker.u_line_queue.g_flop.rd_ptr_q[1] to u_tracker.row_addr_q[27]
large unpack and CUPS 17         u_cups.vertical_q[51] to u_cups.g_row[1].u_row.product_1[1240]
large resampler       -4         g_lane[2].g_comp[3].u_block.g_row[3].u_dot.total_q[0] to g_lane[2].g_comp[3].u_block.pair_high_7[32]
large input color     -148       g_lane[3].g_channel[1].u_inverse_pq.g_float.fraction_q9[2] to g_lane[3].g_channel[1].u_inverse_pq.g_float.low_q[40]
large blender         21         g_lane[0].u_lane.source_q[4][19] to g_lane[0].u_lane.g_component[1].u_dot2.product_q[26]
large TNR             10         u_core.g_lane[0].center_q[10][33] to u_core.g_lane[0].g_channel[2].u_blend.spatial_q[15]
large output color    54         u_oetf.out_code[0] to u_ocsc1.g_lane[0].u_matrix.low_q[0][0][31]
large write DMA       15         g_client[1].u_gather.word_q[6] to g_client[1].u_gather.u_seg_skid.out_data_q[72]
small whole (*)       -59        u_resampler.g_lane[1].g_comp[0].u_block.g_row[2].u_dot.coef_q[21] to u_resampler.g_lane[1].g_comp[2].u_block.g_row[2].u_dot.product_q[2][28]
large strip path (+)  1          u_horiz.g_lane[0].g_comp[0].u_row.u_dot.coef_q[31] to u_horiz.g_lane[0].g_comp[2].u_row.u_dot.product_q[3][28]
large strip walk (+)  30         u_walk.pair_base_e[3] to u_walk.sweep_base_f[33]
===== =============== ========== ============================================================================================================================================

Eleven of the thirteen large-build units meet the clock. Input colour
misses by 148 ps and the resampler by 4 ps, and the small build taken whole
misses by 59 ps. The thirteen units add up to 1,098,014 um2 (171,707 um2 of
it macros) and 1,092,458 flops. The small build whole took 1,086 s of
processor time, 75 minutes of wall time at a load of 20 to 35, and
8.6 GB at its peak. Input colour and output colour give the same figures as
their runs at 69b81f0, because their RTL has not changed since.

The resampler row holds both paths, the footprint path without its 10-tap
machinery and the strip path with its coefficient lookup and record
expander. With a tree of two-input adds in ``afl_rsmp_dot`` it missed the
clock by 166 ps on a 33-bit add of a horizontal lane's ten-tap sum (-955 ps
in the netlist, 304,763 um2 and 323,765 flops, at d60b139). In the last full
run, before the strip path joined it, the resampler gave 142,833 um2 and
138,860 flops. The strip path alone behind ``syn/afl_syn_strip.sv``
(``make synth-large-strip`` at 22cf713) gave -23 ps on the same kind of add.
A run with each level of the adder tree only as wide as its sums gave
-104 ps on a second-level add of a horizontal lane, so that change was not
kept.

The dot now reduces its products to two words in carry-save form and adds
them in a low half of 17 bits and a high half of 16 bits over two clocks,
at the same latency. The resampler then missed by 8 ps (-325 ps in the
netlist, 298,010 um2 and 311,975 flops, at a024c2b) on the footprint
block's first stage, where a chain of ten compares found the largest
exponent of the block. That stage and the first stage of the ten-tap filter
now merge their tap classes as balanced trees, and the resampler met the
clock with 1 ps to spare (at c4b4eb4), with a netlist figure of -314 ps from
the input skid buffer into the record expander's pixel register.

With every separable filter on the strip path (ae49664) the resampler grew
to 303,142 um2 and 319,722 flops, and it misses by 4 ps. The latest path
runs in the footprint block, from a row's dot total (``total_q``) into the
high half of the block's pair sum (``pair_high_7``). The netlist figure of
-303 ps is in the strip path's horizontal stage. It starts at the
coefficient register of one component's dot and ends in the products of
another component of the same lane, so the netlist drives several
components' products from one coefficient register. The strip path alone
meets the clock with 1 ps to spare on a path of the same kind (coefficient
of component 0 into the products of component 2), and its netlist figure is
-306 ps.

The footprint block now reduces its row totals in carry-save form before the
block sum, computes the adjust factor as registered partial products, and
every dot keeps its own coefficient register (see "Unpack, chroma upsampler
and resampler"). On that RTL (cd3d28b) ``make synth-large-resampler`` meets
the clock with 21 ps to spare, at 304,031 um2 (40,728 um2 of it macros) and
327,616 flops. The latest path now stays inside one dot of the strip path's
vertical stage, from its own coefficient register into its products, and
the netlist figure is -312 ps, from the record expander's head register into
the strip path's coefficient lookup. The flops grew by 7,894, mostly for
the coefficient copies.
The same RTL at the small build's sizes (``make synth-small-resampler``)
meets the clock with 15 ps to spare, at 170,353 um2 (9,907 um2 of it
macros) and 219,330 flops, on a path from a horizontal dot's own
coefficient register into its products. Its netlist figure of -702 ps runs
from the record expander's slot register into the default coefficient
lookup of the plans, a high fan-out select that is left to layout repair.
The strip path alone (``make synth-large-strip``, same RTL) meets the clock
with 1 ps to spare, at 141,494 um2 and 181,077 flops, again from a vertical
dot's own coefficient register into its products. Its netlist figure rose
from -306 ps to -184 ps, now on the rounding of a vertical result.

Unpack now hands each strip segment pixel's FP16 flags on to the resampler
(see "FP16 warnings" under "Strip buffer"), 120 bits more in each of the
four registers that hold a footprint on its way out. ``make
synth-large-unpack`` at 0973a0c meets the clock with 2 ps to spare (-333 ps
in the netlist, 77,075 um2 and 68,929 flops). Its latest path is of the same
kind as before, from ``u_cups.vertical_q`` into a row engine's first
products, so the flags are not on it. ``make synth-large-resampler`` at
a0ef47d missed by 1 ps on a footprint block path (-345 ps in the netlist,
304,056 um2 and 323,754 flops). Its netlist figure ran from the input skid
buffer into the expander's flag windows, whose enable then depended on
the incoming record's ``take``. The head's flags are now kept apart and shifted
in as the head leaves, so that enable comes from the head register, but the
resampler has not been synthesized again since.

With both changes together (016e52a) ``make synth-large-resampler`` meets
the clock with 31 ps to spare, at 309,420 um2 (40,728 um2 of it macros),
331,853 flops and 1,871,940 cells. The latest path is inside one dot of
the horizontal stage, from its own coefficient register into its products.
The netlist figure (-310 ps) runs from the item skid buffer into the strip
path's default coefficient lookup.

The input colour unit is timed a little differently. Its LUT banks hold 112
copies of the flop array ``afl_ram_nr1w``, and built flat its run did not
finish in the time we had, so its run (and the small build's) keeps that
module whole and builds it once for all copies (``SYNTH_KEEP`` in the
Makefile). Synthesis then reports the lower of its estimate and a timing of
the whole design with the estimate's wires and ideal clocks, which is the
stricter of the two.

In the round before this set we changed structure rather than tuning, and
synthesized each changed unit once on its new RTL. Input colour and output
colour were run at 69b81f0, which holds the matrix and LUT lane changes that
output colour shares. The set at ae49664 is the first run of the unpack,
cache and front-end units with that round's changes (the plan front, the
split latency FIFO and the APB write selects). All three still meet the
clock.

The tone map's gaps are now registered in the clock after the job start, so
the gap setup's division reads no configuration port, and that path has left
the list. At e5d0128 input colour missed by 182 ps, by the timing of the
whole, on the first stage of the RGB-to-LMS matrix (``afl_mat34_float``). There the
domain change's value register fans out to six 24 x 16 products, whose
inputs the estimate times at 718 ps. This is the path that missed by 72 ps
in an earlier round. It was not attempted again in this round, and we have
not checked whether the 51 new delay macros lengthened the estimate's wires
on it. The netlist figure went from -7,086 ps to -323 ps, because the copy
addresses of the curve stores are now counted in a register per store pair
instead of a multiply-add that fed every store. The worst netlist path was
then a coefficient register of the ICtCp-to-L'M'S' matrix into its half
products, because each coefficient's magnitude is still formed in the
matrix's first stage. With the delay buffers in two halves (af8280d) the
unit misses by 186 ps on exactly that kind of path, a coefficient register
of the L'M'S'-to-ICtCp matrix into its first half products, with -363 ps in
the netlist. The two paths are within a few picoseconds of each other, and
both need the matrix modules to take coefficient magnitudes and decoded
inputs from registers a stage earlier.

As a first step each lane now loads its own copy of the four wide matrices
(RGB to LMS, L'M'S' to ICtCp, ICtCp to L'M'S' and LMS to RGB) as the segment
settings are loaded, so a coefficient bit drives one lane's products instead
of four, and the copies are marked keep. The floating-point matrix also
multiplies the input's significand with its leading one as it comes and
clears the products of zero, NaN and infinite inputs afterwards, so the
exponent decode is no longer in front of the multipliers. Latency and
results are unchanged. At 4dc0e0d the unit misses by 181 ps (-341 ps in the
netlist, 278,846 um2, 294,399 flops). The fixed-point matrices have left the
list, and the latest path is now a coefficient copy of the LMS-to-RGB matrix
through the 32-bit negate that forms its magnitude into a high half product.
The netlist figure is the tone map's item register into its linear value. The
next step is to form the magnitudes and signs of the floating-point matrices'
coefficients in registers a clock before the products, which changes the
matrix's ports and is shared with output colour.

In the second attempt the matrices, the tone map and the LUT lane were
brought under two rules: every multiplier takes both operands straight from
registers, and every add of 32 bits or more sits alone in its stage. The
floating-point matrix keeps its ports and gains a first stage that forms the
coefficient magnitudes and decodes the inputs (9 clocks instead of 8, in
output colour too), and the leading one of its sum is found beside the
negate instead of behind it. The tone map registers the ratio's excess over
each region threshold and the blend difference before their products (42
clocks instead of 40), and the rounding halves of its sums are added in the
product stages. The LUT lane forms the entry difference as one add, and works
out the normalizing shift and the exponent beside its leading-one search. The
YUV matrix now has a copy per lane like the other four. Every change was
compared bit for bit with the previous RTL in simulation, on random and
directed operands, besides the unit and colour tests. The runs were made
with ``make synth-large-in_color``, except the last row, which comes from
the ``make synth`` set above:

======= ========== ============ ========== ======= =================================================================================
commit  slack (ps) netlist (ps) area (um2) flops   latest path by the estimate (start to end)
======= ========== ============ ========== ======= =================================================================================
4dc0e0d -181       -341         278,846    294,399 g_lane[2].rgb_matrix_q[37] to g_lane[2].u_rgb.high_q[79]
224e896 -175       -289         281,855    300,323 g_lane[0].u_tone.item_q[32][29] to g_lane[0].u_tone.nonlinear_q[25]
3746f84 -162       -245         281,604    301,626 g_lane[3].ictcp_matrix_q[211] to g_lane[3].u_ictcp.high_q[1][2][42]
5baeb10 -194       -281         284,599    304,967 g_segment[4].u_stage.out_value[431] to g_lane[3].u_ictcp.high_low_q[2][1][29]
69b81f0 -148       -307         283,145    301,686 g_lane[3].g_channel[1].u_inverse_pq.g_float.fraction_q9[2] to g_lane[3].g_channel[1].u_inverse_pq.g_float.low_q[40]
e182124 -181       -344         282,945    302,694 g_lane[1].g_channel[2].u_inverse_pq.g_float.fraction_q9[2] to g_lane[1].g_channel[2].u_inverse_pq.g_float.high_low_q[30]
ae49664 -148       -307         283,145    301,686 g_lane[3].g_channel[1].u_inverse_pq.g_float.fraction_q9[2] to g_lane[3].g_channel[1].u_inverse_pq.g_float.low_q[40]
======= ========== ============ ========== ======= =================================================================================

224e896 holds the matrix changes and 3746f84 adds those of the tone map and
the LUT lane. 5baeb10 also split the fixed-point matrix's inputs in halves,
so that each product became four multiplies of at most 14 x 17 bits. That
was 32 ps worse, now from the item's value register into the new products,
and 69b81f0 takes it back. At 69b81f0 the unit still misses, by
148 ps, and the latest path has moved out of the matrices into the inverse
PQ lane's interpolation, a 22 x 21-bit half product of the entry difference
and the fraction whose operands already come from registers. Splitting that
fraction in halves as well (e182124) was 33 ps worse on the same kind of
path and was taken back in 5e50678, whose RTL is that of 69b81f0. In both
trials the products got narrower, but each operand register fed twice as
many of them, which we take to be why. The netlist
figure is the domain change's leading-one register into its FP16 result
(``afl_fp16_from_code``). The changes cost 4,299 um2 and 7,287 flops
(1.5 % and 2.5 %) against 4dc0e0d, most of them the float matrices' new
first stage, the YUV matrix copies and the two tone-map clocks. The largest
delay line left in flops is the tone map's item pipeline, which carries the
item's values and region settings through its 42 stages.

A third attempt followed the closure rule to the letter: every multiply of
the unit wider than 16 x 18 bits became partial products of ``afl_mul``,
registered before the next stage sums them, the matrices registered their
inputs once per row, and each lane kept its own copy of the PQ
normalization. The unit grew by 15 clocks to 141, and every block was
compared bit for bit with the RTL above on 80,000 random operands with
their corner values. ``make synth-large-in_color`` then missed by 170 ps on
the LMS-to-RGB matrix's 101-bit negate (302,214 um2, 337,405 flops), and
``make synth-small-in_color`` by 36 ps on an ICtCp-to-L'M'S' partial
product. Two variants did worse. A copy of every matrix operand bit for
each partial product it feeds, with the negate formed from a prefix OR,
missed by 170 ps (large) and 164 ps (small) on the fixed-point matrices'
partial products. Without the copies it missed by 189 and 107 ps. Output
colour, which shares the matrices and the LUT lane, missed by 183 ps and
206 ps with those two variants, from its configuration port into the output
address and hub registers, with about 17 % more flops than at ae49664. The
large build is the product, and the attempt made both its colour units
worse, so none of it is in the RTL. At this depth a 12 x 16 or 14 x 16
partial product from a register fills the period by the timing of the
whole, and each operand copy adds flops and clock tree. The next step is
narrower partial products on the paths that lead, with copies only where a
register feeds more than one row.

The fourth attempt is a new pipeline for the unit's arithmetic with the same
numerics, every result bit-identical and only the latencies changed. The
matrices and the LUT lane were rebuilt under the rules above (see
"Matrices" and "Segmented LUT lane"), and the tone map, the domain change and
the configuration registers as described under "Input color". The tone map
and the domain change were compared bit for bit with the previous RTL in
simulation, the tone map on about 330,000 random items with corner values
in each of five runs and the domain change on every code and 200,000 random
ones with random clock enables. The unit is now 166 clocks long, and the
rates did not change (``perf_4layer`` 3.730 and ``color_curves_4layer``
3.536 pixel-layers per clock at c337c1a, against 3.731 and 3.536). The runs were
made with ``make synth-large-in_color`` and ``make synth-small-in_color``:

======= ===== ========== ============ ========== ======= ===================================================================================
commit  build slack (ps) netlist (ps) area (um2) flops   latest path by the estimate (start to end)
======= ===== ========== ============ ========== ======= ===================================================================================
211c764 large -93        -1,290       308,931    358,840 g_lane[0].u_tone.weight1_q[3] to g_lane[2].u_tone.nonlinear_q[25]
211c764 small -40        -1,290       188,809    252,240 seg_cfg[4][4387] to g_lane[1].g_channel[0].u_pq.g_light.low_q[38]
c0c2148 large -58        -1,308       323,020    389,155 g_lane[3].u_back.high_sum_q[0] to g_lane[3].u_back.sum_q[0][61]
c0c2148 small 31         -1,302       195,921    267,384 g_lane[1].u_ictcp.bypass_q[15] to g_lane[1].u_ictcp.high_high_q[1][0][28]
00a7024 large -180       -1,341       320,984    385,755 g_lane[0].u_rgb.sum_q[557] to g_lane[0].u_rgb.negated_carry_q[16]
00a7024 small 36         -1,333       194,855    265,684 g_lane[1].u_back.bypass_q[71] to g_lane[1].u_back.high_high_q[1][2][29]
c337c1a large 18         -1,331       322,120    385,831 g_lane[0].u_tone.inverse_q[2] to g_lane[0].u_tone.weight_low_q[15]
c337c1a small 35         -1,166       195,085    265,722 g_lane[1].u_yuv.bypass_q[42] to g_lane[1].u_yuv.low_low_q[0][2][24]
======= ===== ========== ============ ========== ======= ===================================================================================

211c764 holds the new tone map, domain change and matrices with the LUT lane
as it was. Its large run missed on a region product of the tone map, from a
weight register of lane 0 into a product of lane 2. The weights are equal in
every lane, so synthesis had merged the four lanes' registers into one.
Each lane now keeps its own weights and thresholds (``keep``), and the
region products are split into a 9-bit and an 8-bit part. The small run
missed on the PQ normalization, a single segment register that went straight
into the first products of all twelve PQ lanes. Each PQ lane now loads its
own copy. c0c2148 adds the new LUT lane and these two changes, and
00a7024 the LUT lane's adds in segments of at most 24 bits.

At c0c2148 the small build meets the clock by 31 ps and the large build
misses by 58 ps. At 00a7024 the figures are 36 ps and -180 ps. The two
latest paths of those large runs are carry chains inside the matrices: the
31-bit upper sum of ``afl_mat34_fixed`` after its registered low carry
(``high_sum_q`` to ``sum_q``), and a 26-bit segment of the negated sum in
the LMS-to-RGB ``afl_mat34_float``. Each is a ripple of about 30 full adders
at 50 ps or more. The second attempt, c337c1a, builds the tone map's region
partial products from ``afl_mul`` as well and gives each chroma component
its own copy of the factor, which drove four partial products (56 multiplier
inputs). Both builds then meet the clock, the large one by 18 ps on the
blend weight's 17 x 16 partial product and the small one by 35 ps on a
partial product of the YUV matrix. The matrices are the same in the last
three commits, and their carry chains led by 58 and 180 ps in two of them and
are not among the latest in the third. That swing between runs of nearly
the same design is synthesis's own, so those chains are still the paths
closest to the period, and a later run may miss on them again. No path of
the domain change or the configuration registers is among the latest. The
netlist figure of every run is a fixed matrix's input register, which
synthesis merges with the first bypass register, into its partial products
(122 loads before layout buffers them). The runs from c0c2148 on give their
estimate in the log only when the latest path crosses the borders of kept
modules, because the summary step does not read such a path, and the make
target then fails.

The unit grew from 283,145 um2 and 301,686 flops (ae49664) to 322,120 um2 and
385,831 flops in the large build (c337c1a), 14 % and 28 % more. Most of it
is the matrices' and LUT lanes' registered partial products and segment
carries, and the longer flop waits beside the matrices and the domain
change. The tone map's item pipeline lost its region settings (96 bits in
each of 42 stages and four lanes, 16,128 flops), a little less than the
registered slot settings take (about 2,300 bits read for each of eight
slots). The matrices' carry chains are the next to shorten, in segments of
about 20 bits.

Output colour met the clock with 37 ps to spare once the output addresses
were summed in two 20-bit halves with a registered carry, and its netlist
figure went from -321 ps to -267 ps. Its latest path was then an OETF lane's
first half product. With the shared matrix and LUT lane changes (69b81f0,
and again at ae49664) it meets the clock with 54 ps to spare, on the OETF
lane's code into the low half products of OCSC1, and its netlist figure is
-329 ps, from the float matrix's input register into its low half products.

The shared matrices and LUT lane were then rebuilt with registered partial
products and sums of at most 32 bits a stage (the float matrix takes 12
clocks instead of 9, the fixed one 6 instead of 5 and the LUT lane 19
instead of 13). Before taking them in we brought output colour's own logic
under the same rules, so that the configuration path of the earlier attempt
could not come back: the settings are registered as they enter, OCSC0 widens
its inputs in a stage of its own, the address unit adds its column base and
lane steps in halves and forms the packer's next word, and the OCSC1
coefficients and the OETF settings have a copy per lane (see "Output color
and formatter"). A full-rate drain now takes the quads plus 60 or 61
clocks instead of 48 or 49. Every change was compared bit for bit with the unit of 217dcba,
with its own matrices and LUT lane, on random jobs of both builds. The runs
are ``make synth-large-out_color`` and ``make synth-small-out_color``:

======= ===== ========== ============ ========== ======= ===========================================================================================
commit  build slack (ps) netlist (ps) area (um2) flops   latest path by the estimate (start to end)
======= ===== ========== ============ ========== ======= ===========================================================================================
b327d21 large 16         -276         88,767     108,282 u_oetf.g_lane[1].g_channel[1].u_lane.g_fixed.delta_q[0] to u_oetf.g_lane[1].g_channel[1].u_lane.g_fixed.high_q[26]
b327d21 small 8          -156         53,672     73,001  u_ocsc0.g_lane[0].u_matrix.significand_q[40] to u_ocsc0.g_lane[0].u_matrix.high_high_q[138]
0780161 large 8          -224         89,415     108,384 u_ocsc1.g_lane[1].u_matrix.high_carry_q[54] to u_ocsc1.g_lane[1].u_matrix.sum_q[2][53]
0780161 small 0          -225         53,597     73,051  u_ocsc1.g_lane[0].u_matrix.high_carry_q[0] to u_ocsc1.g_lane[0].u_matrix.sum_q[0][53]
ff5dec3 large 1          -149         88,884     108,467 u_ocsc1.g_lane[3].u_matrix.bypass_q[41] to u_ocsc1.g_lane[3].u_matrix.low_low_q[0][2][25]
ff5dec3 small 33         -268         53,631     73,100  u_ocsc1.g_lane[0].u_matrix.high_sum_q[54] to u_ocsc1.g_lane[0].u_matrix.sum_q[2][53]
9796bf3 large -5         -177         88,884     108,395 u_ocsc1.g_lane[1].u_matrix.low_sum_q[83] to u_ocsc1.g_lane[1].u_matrix.sum_q[2][53]
9796bf3 small 6          -119         53,665     73,064  u_ocsc1.g_lane[0].u_matrix.low_sum_q[55] to u_ocsc1.g_lane[0].u_matrix.sum_q[1][52]
======= ===== ========== ============ ========== ======= ===========================================================================================

b327d21 is the first run with the merged matrices (a4ba17d) and LUT lane
(36addbd). The unit meets the clock in both builds, and its latest paths
stay inside the shared arithmetic. No configuration port is on any list.
Its netlist figure in the large build ran from the format register's depth
into the shift and subtract of every quantizer, so 0780161 gives each
quantizer its own copy of the depth and of the code flag. The large
netlist figure then ran from the address unit's row register, which fed the
products of all three planes, and the small one through the lane term
select into the low address sums. ff5dec3 keeps a row copy per plane and
registers the lane terms a stage earlier. Its large netlist figure (-149 ps)
is the OETF's light register into a LUT lane's partial products. The small
one (-268 ps) runs from the pixel format in the settings register through
the clamp's selects into the hub register. Those selects are worked out
from the settings in the hub stage, and registering them as job constants
is the next step there.

9796bf3 takes in the LUT lane with its wide adds split at 24 bits (28c2856).
Output colour's own RTL is that of ff5dec3, and the large build now misses
by 5 ps inside OCSC1's fixed matrix, on the high half of its sum (27 bits
with the low half's carry, from ``low_sum_q`` into ``sum_q``). The small
build meets the clock with 6 ps to spare on the same add. The large
netlist figure (-177 ps) runs from the packer's item register through the
emitter's take into the enables of OCSC0's matrix registers, because every
stage of the unit moves on that one enable.

Against ae49664 the unit has 26,191 more flops (32 %) and 20,023 um2 more
area (29 %) in the large build. Most of it is the shared arithmetic: at
ff5dec3 the four float matrices of OCSC0 hold 29,355 flops, the fixed ones
of OCSC1 9,336 and the twelve OETF lanes 9,876. The item delays beside the
colour stages grow with their depth and now hold 11,917 flops (5,920 of them
beside the OETF). The settings register adds 1,207 and the coefficient
copies of OCSC1 1,536.

Earlier rounds restructured each failing path without a change of latency,
and synthesized the unit again where time allowed. TNR missed by 5 ps on the bilateral
filter's total of five row sums (a five-input 30-bit add). The total is now
kept in carry-save form, and the final add moved into the next stage, which
only copied it, and TNR now meets the clock.

The output colour unit missed by 70 ps on the 54-bit offset add of
``afl_mat34_fixed`` in OCSC1. Once that matrix summed in carry-save form, it
missed by 104 ps on the 94-bit pair add of ``afl_mat34_float`` in OCSC0.
That add was then split over two stages, the low 47 bits with the carry-save
sum and the high 47 bits in the next stage, and the unit missed by 154 ps on
the high half (-487 ps netlist, 70,238 um2, at 54fb1e8). Synthesis builds
these adds as ripples of full adders, about 50 ps a bit at the slow corner,
so a 47-bit carry chain does not fit in a stage. With the add in thirds, the
two upper thirds computed for either carry and picked by the carry below, it
missed by 1 ps (at c0d3861): synthesis turned each pick between x and x + 1
back into a carry in, and the carry rippled through 63 bits again. The add
now comes in quarters of 24 bits. The lowest is added with the carry-save
sum and the two middle ones for either carry, all into registers. The next
stage picks the middle quarters by the carry below and adds the top 22 bits
with the last carry, so its only ripple is those 22 bits. The floating-point
matrix then leaves the list of late paths, and output colour misses by 8 ps
(-405 ps netlist, at 26c4adf) on the high half of the 54-bit sum of
``afl_mat34_fixed`` in OCSC1 (27 bits with the low carry, stage 4). A trial
of the same cure there, with both high sums added in stage 3 beside the
27-bit low add, missed by 18 ps on the high sum plus one, so it was not
kept. The netlist figure is the path from the configuration port to the
first half products of that matrix, which carries the whole port delay.

The input colour run at 669a259 and the output colour run at 26c4adf both
had the matrix change but predate the
colour changes merged at 384d776 (the OETF saturation, ``OutGInputU16``, the
direct transfer selections and the LMS to RGB noise threshold with its
101-bit accumulator). Runs of those changes without the matrix change gave
+35 ps for output colour (-278 ps netlist, 69,706 um2, 84,793 flops, latest
path from the OETF LUT set to an OETF lane's first half product) and -44 ps
for input colour (-7,005 ps netlist, 284,140 um2, 321,169 flops, from the
configuration port into the tone map's gap setup). On the merged RTL with
the matrix change (173e1b8), output colour misses by 6 ps on the output
address unit (``afl_out_addr``, lane base into the 32-bit address), with
-321 ps in the netlist, 67,854 um2 and 81,339 flops. Input colour was not
synthesized on that merged RTL.

The input colour unit first missed by 254 ps from the configuration port
through the eight-way slot select to the first multiply of the RGB-to-LMS
matrix. With the slot settings of each segment registered as its item
enters, it missed by 153 ps on the tone map's blend weight (a slot-selected
gap inverse, a 17-bit subtract and a 17 x 25 multiply in one stage), which
now takes two stages. With that and the split floating-point adds it misses
by 72 ps, by the timing of the whole, from a segment's value register
through its fan-out to the first half-product multiply of the same matrix
(``afl_mat34_float`` stage 1); the estimate's own paths are within 10 ps.
That path was not changed. At 669a259, with the matrix change above and the
current input colour RTL, the unit misses by 36 ps, again by the timing of
the whole, from the configuration port into the gap setup of the tone map
(``afl_in_color_tone_setup``). Its netlist figure (-7,086 ps) is the tone
curve capture's entry flag driving the address of the curve-store macros.

The surface cache missed by 23 ps (-564 ps netlist) at 54fb1e8. The estimate
failed on the fill request's 40-bit line address add (base and byte column
plus row offset), and the netlist on the allocate stage, which found the
first pending line, read its set's way state, picked a victim and decoded
the tag, valid, fill and reference writes of all 256 entries in one clock.
The address is now added in two 20-bit halves over stages 3 and 4 of
``afl_cache_fill_req``. The tag stage picks a victim for each of the ten
held lines at once, so that the first miss only selects one, and writes the
line state a clock after the allocation (see "Surface cache"). The cache
then met the clock with 8 ps to spare at 66b72c6, on the allocate stage's
way pick into ``way_q``, with a netlist figure of -336 ps. That figure is the
stream count from the configuration port at job start, which carries the
whole port delay, followed at -330 ps by the read enable of the latency
FIFO's 24 macros, which layout will buffer. With the latency FIFO split in
three (ae49664) the cache meets the clock with 13 ps to spare on the same
way pick, and the netlist figure is -303 ps on the same stream count. The
fill buffer's words follow at -283 ps and the address pins of the data
banks at -243 ps, and the FIFO's read enable has left the list. The rates did not change (``perf_4layer``
3.951 pixel-layers per clock, ``perf_shapes`` 3.746 to 3.753, ``perf_warp``
mesh 2.054, 3.588 and 3.705 without read stalls, the same as the RTL before
the change).

The geometry engine met the clock with 27 ps to spare at 54fb1e8 and 4 ps at
50abe21 (after the index fixes), where its latest path was the mesh step
into the horizontal interpolation. Its netlist figure (-1,729 ps) was then
the mesh fetch's response tag driving the write address of all 16
point-buffer macros. At ae49664, with the strip walk and the point buffers'
write enable and address registered per bank, it meets the clock with 30 ps
to spare on the same mesh step path. It grew from 35,692 um2 and 46,978
flops to 41,584 um2 and 57,153 flops, of which the strip walk alone is
2,650 um2 and 4,395 flops. The netlist figure is now -302 ps, from the read
pointer of the mesh fetch's plan FIFO into its count, and the point
buffers' read addresses follow at -215 ps.

The input colour unit is one of the two largest. Its curve working sets and job
curves are flop arrays of 131 Kbit, each read by all four lanes. The delay
lines of its ten segments carried the 512-bit value of the quad beside every
one of the 112 arithmetic stages (57 Kbit). The four longest (EOTF, PQ, tone
map and inverse PQ, 79 clocks) now wait in RAM delay buffers on 41
``fakeregfile_32x46`` and 10 ``fakeregfile_64x64``, and alpha is carried at
16 bits behind the domain change. The unit went from 281,600 um2 with
315,812 flops (at 669a259) to 274,890 um2 with 287,465 flops (at e5d0128),
and to 274,901 um2 with 287,506 flops with the buffers in halves (af8280d).
Of that, the macros went from 24,767 to 30,686 um2 and the standard cells
from 256,833 to 244,215 um2. The second attempt on the matrices and the tone
map brought it to 283,145 um2 with 301,686 flops (at 69b81f0, and the same
at ae49664), 8,244 um2 and 14,180 flops more than at af8280d, with the macro
area unchanged at 30,686 um2. The resampler is now slightly larger
(303,142 um2).

The small build taken whole (*) missed by 147 ps at 7212134 on the unpack
unit's footprint plan, from its input skid buffer. With the plan front in
(eb0a77f) it missed by 207 ps from the APB address port into the
refused-doorbell count, a path that the front end's own run does not show,
because the whole build's deeper clock tree counts against its inputs. That
run was stopped for lack of machine memory while writing its reports. With
the write selects decoded in the setup phase (b9f8b2c, about 42 minutes of
wall time at a load of about 70), it misses by 46 ps on the RGB-to-LMS
matrix path that also leads in the input colour unit. The netlist figure (-2,725 ps) is a tone-map delay buffer's read pointer driving
the address pins of its ten macros. Earlier runs gave -107 ps (54fb1e8) on
the cache fill buffer's queue shift.

At ae49664, with the two-RAM delay buffers (af8280d), the input colour
changes and the strip path, the small build misses by 59 ps, by the timing
of the whole, in the resampler. As in the resampler's own run, the path
starts at the coefficient register of one component's dot (component 0 of
lane 1, row 2 of the footprint block) and ends in the products of another
component of the same lane. The input colour path that leads in that unit's
own run is not the latest here. The build grew from 531,094 um2 and 574,494
flops (b9f8b2c) to 622,724 um2 and 710,246 flops. The netlist figure
(-836 ps) is the record expander's slot register into the default
coefficients of the strip path's plan, followed at -719 ps by writes into a
copy of the coefficient table. The delay buffers' read pointers have left
the list.

RAM macros
~~~~~~~~~~

The macros differ a lot in area per bit: ``fakeram7_64x256`` takes about 95
um2 per Kbit by its LEF, the other large ones 42 to 44. Under the footprint
rule of the RAM wrappers each cache bank (128 x 256, one port) is four
``fakeram7_128x64`` (1,445 um2) rather than two ``fakeram7_64x256`` (3,112
um2). By synthesis that makes the cache 70,371 um2 with 64 data macros,
against 97,109 um2 with 32.

The strip buffer needs one quad from each of up to ten of its twelve rows
every clock, while the horizontal filter writes. Every row therefore needs a
read port of its own, and the macro count is set by the bits read per clock
(twelve rows of a quad each) over the macro width. Depth does not help: every
1R1W macro is at least 32 deep, and folding two rows into one RAM (in depth,
or with double-width words read every other cycle) keeps the bits per read
port per clock. The options for 20-bit strip components (a row word of 4
pixels x 4 components x 20 bits = 320 bits, 17 quads deep), with LEF areas
and a 2 um halo:

=================================================== ====== ========== ==========
organization                                        macros area (um2) with halos
=================================================== ====== ========== ==========
12 rows x 17 x 320 on ``fakeregfile_32x46``         84     8,580      17,611
12 rows x 17 x 320 on ``fakeregfile_64x64``         60     14,045     23,731
12 rows x 17 x 320 on ``fakeregfile_128x64``        60     16,854     27,884
12 rows x 9 x 640, one port, read and write in turn 168    11,441     25,740
flops (65,280 bits, flip-flops alone)               0      19,036     19,036
=================================================== ====== ========== ==========

One 1R1W RAM per row on ``fakeregfile_32x46`` takes the least macro area.
The 64-wide register files save 24 macros for 64 % more area. The row word
should stay within 322 bits (7 x 46): 16-bit components would need 72
macros (7,354 um2), 21 to 23 bits 96, and 24 bits 108 (11,031 um2). The
built ring needs two quads written per row each clock, which one macro per
row cannot take without a write mask, so it has two banks per row, and at
2,560 bits a bank the wrapper keeps them in flops (the flop row of the
table). The ring is now in the block, so the resampler and small-build rows
of the synthesis tables contain its flop banks.

The cache latency FIFO holds 384 entries of 493 bits in 24
``fakeregfile_128x64`` (6,605 um2 by Liberty, against 4,403 um2 for the 16
macros of the first 256 entries, which were 6 % of the cache). An entry
carries the line slots (10 x 9 bits, for releasing references), the bank
read addresses (16 x 8), the steering (77) and the record with its slot,
plane and no-fetch flag (198). Working the bank addresses out after the FIFO
would store the fifteen word references and ten swap flags (130 bits) in
their place, so the entry would grow by two bits and keep its eight macro
columns, and the bank map would only move behind the FIFO. The bank
addresses therefore stay in front of it.

Layout
------

We lay out the synthesized netlists with the OpenROAD flow on ASAP7 and time
them at two corners at 1,666 ps, WC (RVT cells at SS, 0.63 V, 100 C) and BC
(RVT cells at FF, 0.77 V, 25 C). The settings are in ``pnr/config.mk`` and the
constraints in ``pnr/afl_vpp.sdc``. ``make pnr-large-<unit>`` and
``make pnr-small-<unit>`` lay out one netlist of synthesis into
``build/pnr/<build>/<unit>``, and ``make pnr`` runs the whole set and writes
``build/pnr/report.rst``. The RAM macros come in through their LEF and
Liberty files. They have a single Liberty view, so both corners time them
alike.

One macro abstract is corrected on the way in. The VDD and VSS stripes of
``fakeregfile_128x64`` run on M4 from 0.048 um to 8.312 um, which leaves
0.024 um between a stripe and the signal pins at the left edge. A stripe is
0.096 um wide, so the technology asks 0.072 um of any wire beside it, and a
wire into a pin next to a stripe cannot be legal. ``pnr/config.mk`` writes a
copy of the LEF into the run folder with the stripes from 0.096 um to
8.264 um, as the stripes of ``fakeregfile_64x64`` are drawn, and the flow
reads that copy. The pins, the obstructions and the size are unchanged.

The layout SDC reads the synthesis SDC and adds three things. The reset gets
the same early and late delays as the data inputs, because after placement
it is a buffered tree like any other input. Inputs are driven by a
``BUFx2`` and outputs carry 2 fF. The clock is then the only port without a
delay, and there are no exceptions.

The unit wrappers pass whole configuration structures, and a unit reads few
of their bits. The read DMA, for example, reads none of the 45,056 bits of
its descriptor port. A pin for each would set the die size, so a hook
removes every port whose net reaches no cell before the floorplan and writes
the count to ``open_ports.rpt``. An output removed this way would be
undriven, and the report fails on it (none was).

The floorplan is square, with a core utilization of 45 %, a 2 um margin and
a placement density of 0.6; the cache takes 30 %, and the input colour unit
and the resampler 40 % with a density of 0.5, for the room their hold
padding needs. Those two units also pad with the platform's hold buffers
``HB1xp67`` to ``HB4xp67``, which the platform otherwise leaves out with its
other cells below drive strength 1, and their repairs keep 120 ps of setup
and 15 ps of hold in hand (``pnr/config.mk`` gives each setting's reason). Pins take every track of M4 and M5, because the
chroma windows have 3,150 pins against 2,972 places on every second track.
The front end drives the descriptor to the other units and keeps 45,595
pins, which need M6 and M7 as well. The flow's macro placer places the
macros with the platform's 10 um halo.

``pnr/report.py`` reads each run. After the flow's final extraction, a hook
times each corner alone (the flow's own report gives the worst of both
together) and counts the signal nets that have two or more pins and no wire.
The report fails on a missing report or final GDS, a section it cannot read,
a negative setup or hold slack at either corner, a DRC violation of the
router, an unrouted net or an undriven output. Its cell counts leave out fill, tap and
decap cells, and its area is that of the cells and macros against the core.

Which units
~~~~~~~~~~~

A large-build unit of up to 40,000 cells is laid out whole. A larger unit is
laid out at reduced sizes, and the only reduced sizes that the RTL has are
those of the small build (four slots, two pixels per clock, 128-bit AXI).
Such a unit is synthesized behind its own wrapper with the small build's
file list (``make synth-small-<unit>``) and laid out with ``make
pnr-small-<unit>``. Most units stay far past 40,000 cells even there, and
unpack does not shrink at all, because its chroma row engines do not depend
on the pixels per clock. Two units are laid out at the large build's sizes
although they are larger. The small build has no TNR, so behind its wrapper
with the small build's file list the unit's enable is a constant 0 and
synthesis removes most of it. The blender keeps its 64 register files at
either size and is 130,296 cells at the large build's sizes, which the flow
takes in minutes. The small build whole (3,961,036 cells) is not laid out,
because at the 13 to 19 KB per synthesized cell that layout takes at its
peak it would need about 60 GB against this machine's 23 GB; its units
stand for it.

``make synth`` makes every netlist that ``make pnr`` lays out, and ``make
pnr`` runs them one at a time on every core, the largest first. Cell counts
by the ``make synth`` call at cacb645, and for the small cache and the small
resampler by their own runs on the current RTL (see "Synthesis"):

=============== =========== =========== ============================
unit            large build small build laid out by ``make pnr`` at
=============== =========== =========== ============================
tile scheduler  13,190                  large build
chroma windows  15,215                  large build
read DMA        14,489                  large build
write DMA       29,483                  large build
blender         130,296     77,006      large build
TNR             639,403                 large build
geometry        237,184     113,955     small build
surface cache   329,602     296,097     small build
front end       300,757     296,976     small build
output colour   628,727     378,746     small build
unpack and CUPS 573,361     575,845     small build
input colour    2,033,713   1,240,432   small build
resampler       1,982,551   1,186,132   small build
small build                 3,961,036   no
=============== =========== =========== ============================

The small blender's count is from ``make synth-small-blender`` on the same
RTL, which ``make synth`` leaves out.

Results
~~~~~~~

The current figures come from two rounds, eight cores a run and one run at
a time. The ten units whose RTL and settings have not changed since cacb645
were laid out from the netlists of the ``make synth`` call at that commit:
``make pnr`` laid out the large TNR and small unpack units and stopped during
the front end when the disk was full, because each finished run kept 15 to
21 GB of stage databases (a run now removes them once the flow has
finished), and one call of ``make -k pnr-<build>-<unit> ...`` then laid out
the front end and the units after it in ``PNR_RUNS``. The input colour
unit, the resampler and the cache were laid out again by their own ``make
pnr-small-<unit>`` on netlists of ``make synth-small-<unit>`` at the current
RTL, with the settings of ``pnr/config.mk`` as they are now; their rows are
the last attempt of each. Figures in ps, minutes of wall clock, peak memory
of the layout; "not kept" marks figures that were not recorded when those
run folders were removed.

===============  =========  ======  ========  ======  ========  =======  ========  =======  ===  ======  ========  ========
run              cells      macros  area um2  util %  WC setup  WC hold  BC setup  BC hold  DRC  routed  minutes   peak GB
===============  =========  ======  ========  ======  ========  =======  ========  =======  ===  ======  ========  ========
small/in_color   1,446,112  130     217,914   44      65.9      34.4     812.8     -12.4    0    yes     47.9      14.7
small/resampler  1,414,111  36      202,539   44      60.2      28.7     740.6     14.4     0    yes     26.3      16.3
large/tnr        831,132    176     155,852   51      18.9      37.4     761.0     6.0      0    yes     37.5      12.0
small/unpack     744,336    0       not kept  54      52.2      51.6     712.0     20.4     0    yes     21.7      9.2
small/cache      455,889    43      89,753    36      53.8      11.3     705.6     6.9      0    yes     17.6      8.6
small/frontend   374,858    3       not kept  n. k.   133.5     40.1     621.5     17.3     0    yes     11.2      5.7
small/out_color  432,472    0       not kept  49      126.8     44.7     726.0     13.0     0    yes     8.6       5.6
small/geom       135,860    0       not kept  n. k.   142.2     52.4     871.8     16.5     0    yes     2.5       2.0
large/blender    158,238    64      not kept  48      133.3     33.5     862.7     12.0     0    yes     3.4       2.7
large/wr_dma     41,100     21      not kept  n. k.   93.8      45.6     847.8     7.9      0    yes     1.3       0.8
large/planes     21,577     0       not kept  n. k.   160.5     47.8     891.5     15.7     0    yes     not kept  not kept
large/rd_dma     19,039     0       not kept  n. k.   279.5     48.7     992.3     14.9     0    yes     not kept  not kept
large/sched      18,573     0       not kept  n. k.   210.8     45.7     879.6     16.6     0    yes     not kept  not kept
===============  =========  ======  ========  ======  ========  =======  ========  =======  ===  ======  ========  ========

Twelve of the thirteen runs meet setup and hold at both corners with no
DRC violation and no unrouted net. The input colour unit misses BC hold by
12.4 ps, from a read pointer of a segment's wait FIFO into the address pins
of its ``fakeregfile_64x64``, whose Liberty has one corner only; ``make
pnr`` therefore fails. The ten older rows were not laid out again after the
changes to ``pnr/config.mk`` for the other three units, which apply to
those units only, and ``make pnr`` has not been run whole since.

The three units laid out again took these attempts, each on the
settings named:

=========== ======================================================== ==========================================================
unit        settings and RTL                                         result
=========== ======================================================== ==========================================================
input       45 % utilization, density 0.6                            stopped by hand after 61 minutes: the clock tree's hold
colour                                                               repair put in 202,838 buffers and ended at -55.0 ps, global
                                                                     routing at -114.4 ps on 9,262 ends (15.1 GB)
\           40 %, density 0.5, hold buffers ``HB1xp67`` to           WC setup -30.8 ps (the output ready port through its hold
            ``HB4xp67``                                              padding into the output register), BC hold -1.6 ps into a
                                                                     FIFO macro; 1,422,685 cells, 36.0 minutes, 15.7 GB
\           the same, keeping 120 ps of setup and 15 ps of hold in   BC hold -12.4 ps (above); setup met by 65.9 ps
            hand during repair
resampler   45 %, density 0.6                                        stopped by hand during the clock tree's hold repair, which
                                                                     started at -738.9 ps on 15,520 ends; setup repair had ended
                                                                     at -117.1 ps on the output port's merge
\           40 %, density 0.5, hold buffers, output registered       WC setup -160.0 ps (a configuration port through the default
                                                                     coefficient rows), WC hold -4.6 ps from a coefficient
                                                                     register file; 1,388,369 cells, 43.0 minutes, 14.3 GB
\           configuration registered at the port, margins as for     met (table above)
            input colour
cache       30 %                                                     WC setup -48.2 ps, configuration port through about
                                                                     1,300 ps of logic and 14 hold buffers into the way counts
\           keeping 80 ps of setup in hand                           WC setup -0.2 ps on the same path; 434,913 cells, 12.8 min
\           way counter registers the slot fields first              met (table above)
=========== ======================================================== ==========================================================

The input colour unit and the resampler have 269,000 and 235,000 flops at
the small build's sizes, and their clock trees arrive 530 to 800 ps after
the clock port at WC. Every flop that takes a port directly needs about that much
hold padding, because the layout constraints time the ports from the ideal
clock edge. The ``HB`` cells give that delay in under half the cells that
``BUFx2`` needs, and the resampler's hold repair of its second attempt,
the first one with them, reached the end of the flow. Of the ends that
still miss, the input colour unit's is a register into a macro, not a port.

The earlier rounds follow, each on older RTL. The first was measured by
``make pnr-large-<unit>`` and ``make pnr-small-<unit>`` with the
settings of 37ce3c1 (894c4d6 for the front end, which adds its pin layers,
c8eb4f4 for the blender, which adds the corrected register file abstract,
and 5bb69d8 for the cache, which lowers its core utilization to 30 %), on
netlists that ``make synth-large-<unit>`` and
``make synth-small-<unit>`` made of the RTL at ae49664. Slacks are the worst
of each corner in ps, and minutes are wall clock, with three cores each at a
machine load of 12 to 35 (4 to 6 for the blender and the cache).

==============  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
run             cells    macros  area um2  util %  WC setup  WC hold  BC setup  BC hold  DRC  routed  minutes  peak GB
==============  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
large/sched     18,573   0       2,368     55      210.8     45.7     879.6     16.6     0    yes     6.9      0.5
large/planes    21,577   0       2,657     56      160.5     47.8     891.5     15.7     0    yes     10.7     0.5
large/rd_dma    19,039   0       2,404     54      279.5     48.7     992.3     14.9     0    yes     8.1      0.4
large/wr_dma    41,561   21      7,724     53      115.5     67.1     840.1     5.5      0    yes     4.1      0.8
small/geom      134,435  0       20,377    50      101.4     45.1     821.6     18.2     0    yes     8.7      1.9
small/blender   94,638   64      30,170    48      130.1     44.9     829.3     11.5     0    yes     3.0      1.8
small/frontend  388,503  3       52,628    52      117.1     51.4     709.2     18.7     0    yes     25.5     5.5
small/cache     413,221  43      84,804    34      8.8       61.8     753.7     11.6     0    yes     16.8     7.8
==============  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======

Every routed unit meets setup and hold at both corners with no DRC violation
and no unrouted net. Hold at BC is the tightest figure, down to 5.5 ps in
the write DMA. At WC the setup slack is 100 to 280 ps (8.8 ps in the
cache), well above the
synthesis estimate (10 ps for the read DMA), and the cell counts are 18 to
42 % above those of synthesis, from the clock tree, the hold buffers and the
repairs.

The small blender routes only with the corrected register file abstract.
With the platform's LEF the detailed router went from 17,614 violations to
5,617 in nine passes and was stopped by hand. Of those, 4,836 were spacing
on M4 to shapes of no net, and when we set them against the macro
placement, 4,816 lay within 0.1 um of the pin edge of one of the 64
``fakeregfile_128x64`` macros. Of these, 3,668 ended at 0.048 um from that
edge, where the VDD and VSS stripes begin, and 268 at the obstruction
0.1 um in. The router gives a macro's power stripes no net in its reports. A run that added an M4 routing blockage around each
macro outside the pin edge changed nothing (7,840 violations after five
passes, against 7,901 before), and was stopped. With the corrected abstract
the router went from 7,810 violations to none in eight passes and 20
seconds. That run had ``DETAILED_ROUTE_END_ITERATION=20`` on the command
line as a limit, which it did not reach.

The small cache (16 ``fakeram7_64x256`` and 27 ``fakeregfile_128x64``)
routes at a core utilization of 30 %. At 45 % its global router still had an
overflow of 88,247 tracks on 79,826 edges after 54 passes, and the run was
stopped after 41 minutes. The macro placer's arrangement there already left
104 passages between macros short of tracks. On the 502 um die of 30 % the
macro placer found an arrangement with one such passage, global routing
ended with 743 tracks of overflow on edges that all had free tracks, and
the detailed router finished with no violation. The run took the
utilization from the command line, with the settings of 74f8e09, and
5bb69d8 then sets it for the cache alone. The cache has the smallest setup
margin of the routed units (8.8 ps at WC) and the largest peak memory
(7.8 GB).

The second round of layout ran at ad0176f on netlists of ``make
synth-small-<unit> SYNTH_STAGES=1``, three cores a run, with the settings of
ad0176f unless the row says otherwise:

===================  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
run                  cells    macros  area um2  util %  WC setup  WC hold  BC setup  BC hold  DRC  routed  minutes  peak GB
===================  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
small/out_color (1)  353,814  0       48,019    50      -53.6     50.8     692.8     16.9     0    yes     9.5      4.6
small/out_color (2)  357,468  0       48,116    50      44.6      46.1     749.6     11.0     0    yes     10.8     4.6
small/tnr (2)        749,751  114     116,584   49      -95.1     -161.8   651.2     -127.5   0    yes     73.6     8.3
===================  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======

The output colour unit's first attempt missed setup at WC by 53.6 ps on 103
ends fed from its configuration inputs. Global routing put its clock tree
about 60 ps later than the placement estimate (364 against 304 ps to a
matrix register at WC), and the hold buffers on those inputs were sized
for the later clock, which left their setup short. The second attempt keeps
80 ps of setup in hand during the repairs (``SETUP_SLACK_MARGIN`` for this
unit in ``pnr/config.mk``) and meets both corners. Its netlist grew by
3,654 cells.

The small TNR unit fails hold at both corners in both attempts, and setup
at WC in the second. Its clock tree has 11 to 12 levels with an insertion
delay of about 490 ps at WC and 300 ps at BC, while the inputs have an
early delay of 20 ps, so every short path from a configuration input must
be delayed by nearly the whole insertion delay. All 1,623 failing hold ends
at WC start at an input port, and so do 2,792 of the 2,807 at BC. The same
cones (the row address products and sums of the TNR frame and alpha
surface, and the bilateral weights) also carry register paths with 1 to
22 ps of setup slack, so a hold buffer in front of such a register breaks
setup. The first attempt was stopped during global routing, after its hold
repair had ended at -167.8 ps with setup at -11.2 ps, because no later
stage repairs timing. The second placed the cells at a density of 0.52
instead of 0.60 to give the hold buffers room, which made the clock tree
one level deeper and hold worse (-261.8 ps after global routing); it
routed cleanly and is the row above. That setting was not kept. In the
chip, the flops that drive these inputs sit on the same clock tree, so the
hold that the unit needs is set by the skew between the two ends, not by
the insertion delay. Constraints that give the inputs the launching
clock's latency, or registers where the configuration enters the unit,
would remove most of these paths. The RTL has since taken the second way
(TNR, "Registers at the edge"), which leaves the constraints of the other
routed units as they were.

With the edge registers the TNR unit was laid out at the large build's
sizes, on the netlist of ``make synth-large-tnr`` at 8c3593c (the landed
TNR RTL), with ``make pnr-large-tnr PNR_CORES=8`` alone on the machine. The
first attempt, with the settings of the other runs, routed with no DRC
violation and met setup at both corners and hold at WC, but missed hold at
BC by 2.2 ps on one path, from a core result register into a write FIFO
macro (``fakeregfile_32x46``), whose Liberty view has one corner only. The
second attempt keeps 15 ps of hold in hand during repair
(``HOLD_SLACK_MARGIN`` for this unit in ``pnr/config.mk``) and meets both
corners.

==================  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
run                 cells    macros  area um2  util %  WC setup  WC hold  BC setup  BC hold  DRC  routed  minutes  peak GB
==================  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
large/tnr, first    828,492  176     155,748   51      40.7      39.2     772.3     -2.2     0    yes     22.7     12.0
large/tnr, second   831,132  176     155,852   51      18.9      37.4     761.0     6.0      0    yes     23.9     12.0
==================  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======

The registered edge did what it was for. Hold repair after the clock tree
inserted about 50,000 buffers on the short paths from the inputs, each in
front of a register with the whole period for setup, and left no hold
violation with the worst setup at +36 ps, where the small unit's runs had
ended at -95 ps of setup and -162 ps of hold. Both runs used eight cores.
The other routed units were laid out with the same constraints and were not
run again.

The second run's routed netlist has no equivalence proof yet. With a limit of
1,440 s, ``make equiv-large-tnr EQUIV_NETLIST=<its 6_final.v>
EQUIV_NAME=routed`` found no relation between the registers and ended
without an answer after 1,169 s, without stages as hints and with no reset
named.

The write DMA, the geometry engine and the front end were laid out again
on their current RTL (76b3609), each from a ``make synth-<build>-<unit>
SYNTH_STAGES=1`` netlist, with ``make pnr-<build>-<unit> PNR_CORES=8``
alone on the machine and the settings of the earlier rows. Each routed
netlist was then proved equal to its RTL with ``make equiv-<build>-<unit>
EQUIV_NETLIST=<its 6_final.v> EQUIV_NAME=routed EQUIV_THREADS=4``. All
three met both corners at the first attempt.

===============  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
run              cells    macros  area um2  util %  WC setup  WC hold  BC setup  BC hold  DRC  routed  minutes  peak GB
===============  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======
large/wr_dma     41,100   21      7,678     52      93.8      45.6     847.8     7.9      0    yes     0.9      0.8
small/geom       135,860  0       20,566    50      142.2     52.4     871.8     16.5     0    yes     1.7      2.0
small/frontend   374,858  3       52,220    52      133.5     40.1     621.5     17.3     0    yes     4.9      5.7
===============  =======  ======  ========  ======  ========  =======  ========  =======  ===  ======  =======  =======

=================  =======  =====================  =======  ======  ==========  ===========
routed run         cells    flops, RTL to netlist  outputs  result  wall clock  peak memory
=================  =======  =====================  =======  ======  ==========  ===========
write DMA, large   41,100   8,475 to 8,429         364      proved  19 s        1.6 GB
geometry, small    135,860  38,041 to 30,751       526      proved  213 s       4.8 GB
front end, small   374,858  110,476 to 96,763      45,350   proved  68 s        4.7 GB
=================  =======  =====================  =======  ======  ==========  ===========

At the small build's sizes these netlists met the clock by the synthesis
estimate with 57 ps (geometry) and 85 ps (front end), and the write DMA's
with 26 ps.

Verification
------------

Each unit has a bound checker with concurrent assertions on its handshakes,
FIFOs and invariants (``*_chk.sv``, bound by ``*_bind.sv``, listed in
``rtl/afl_vpp_checkers.f``). The hardest units have their own testbenches in
``dv/unit/``. The top-level testbench (``dv/tb``, ``dv/env``) drives APB,
serves AXI from a memory model with latency, stalls, reordering, error
injection and guard regions, and compares the whole memory image after every
job with the transaction-level reference model (``dv/model``), written from
the specification. ``dv/mutants`` holds the drawn one-line faults that show
the tests notice changes.

Formal proofs
~~~~~~~~~~~~~

``make formal`` proves the rules that simulation reaches least easily, with
SymbiYosys on small wrappers in ``dv/formal``. A wrapper leaves the unit's
inputs free, states what the unit may expect of its neighbours as
assumptions, and proves immediate assertions. Each property is also a
concurrent assertion in the unit's bound checker. A rule about one line or
one ID is proved for a free line or ID held for the whole run, which covers
all of them. The k-induction runs prove lemmas on the unit's own state
together with the property (for the tracker, which burst sits in which
stage), so they need no depth.

For the miss tracker the bus returns every burst with exactly its length in
any interleaving, and the cache never asks again for a line whose fill is in
flight. The front end's reader, checks, surface ids and table loader are cut
at their outputs, so any doorbell, APB write, abort or bus error can arrive.

============== =========================================== ===================== =========== ========= =============
unit           property                                    size                  engine      depth     time
============== =========================================== ===================== =========== ========= =============
miss tracker   no AR reuses an ID still outstanding        2 entries, large      k-induction unbounded 26 s
miss tracker   every fill beat reaches the one line        2 entries, large      bmc3        8 clocks  196 s
               waiting, each word once, ``line_done`` on
               the last word and one clock after the bus
               returns the line's last beat
read DMA       no AR reuses an ID still outstanding        2 tracker entries,    bmc3        12 clocks 213 s
                                                           5 clients, large
job front end  the active bank holds still in a job        whole bank, large     k-induction unbounded 542 / 544 s
                                                           and small
write gather   no burst crosses 4 KB or passes 256 bytes   large and small       PDR         unbounded 257 / 549 s
``afl_fifo``   the burst queue returns every entry         51 bits x 8           k-induction unbounded 16 s
               unchanged and in order
AW issue       AW issues only bursts within 4 KB that it   large and small       PDR         unbounded 25 / 25 s
               was given
============== =========================================== ===================== =========== ========= =============

The times are wall clock from one ``make formal`` (549 s in all) on a
shared, heavily loaded machine, with the tasks running in parallel. The last three rows together give the write DMA's rule
at its AW port. The tracker's fill rules are checked to a depth of 8 clocks
only, which takes a line of up to three words from its request to
``line_done`` but never reuses an entry. The read DMA's rule is checked to a
depth of 12 clocks only. The tracker's own IDs are proved without a bound in
the first row, and the client IDs rest on each client never reusing a tag of
its own before that tag's last beat. What is not proved is listed in
``doc/known_issues.rst``.

Cover points
~~~~~~~~~~~~

The test plan's cover points are covergroups in ``dv/coverage/``, sampled on
the test side only, so they need no RTL internals. ``make coverage`` reports
every bin as hit or missed over both builds together, and a missed bin fails
the target unless ``dv/coverage/exclusions.txt`` lists it with its reason.

============================== ============================================== ====================================
cover point                    bins                                           sampled
============================== ============================================== ====================================
formats x filters x warp modes ARGB8, A2R10G10B10, FP16 RGBA and YUV, crossed every enabled slot of a job that
                               with scale mode at 1, 2, 5 and 10 taps, the    reported DONE
                               5x5 convolution and bypass, and affine,
                               perspective and mesh warps with the LDC filter
                               or bypass (48 bins)
YUV formats                    depth, planar or semi-planar and subsampling,  the same slots, and the job's output
                               for sources and outputs (48)
cache line shapes              the four shapes, in scale and warp mode (8)    the same slots
FP16 handling modes            KEEP, SET_ZERO and CLIP on FP16 sources and on the same jobs, and reads of WARN
                               the output (6), each WARN field seen set (6)
rounding modes                 the four modes on ARGB8, A2R10G10B10 and YUV   jobs with a fixed-point output
                               outputs (12)
error codes                    every end state (4) and every error code (25)  reads of LAST_STATUS and
                                                                              REPORT_STATUS with VALID set
abort and reset points         abort and reset with nothing in flight, with   the write of CTRL.ABORT and the
                               reads, writes or both, and with fills,         first clock of each reset
                               descriptor or table reads, mesh or TNR reads
                               outstanding (18)
write client contention        the client of each AW after each other client  AW handshakes less than 8 clocks
                               (9), each client granted after AW was held off apart, the client found from the
                               (3)                                            surfaces in the job's descriptor
============================== ============================================== ====================================

The reader of an outstanding read comes from its ``arid`` as "AXI IDs" in
the interface specification assigns them.

Netlists
~~~~~~~~

Two checks look at the netlists rather than the RTL. ``make gate`` runs the
small build's synthesized netlist in the top-level testbench, and
``make equiv-BUILD-UNIT`` proves a unit's netlist equal to its RTL with the
equivalence checker. Both run outside CI, and the tool notes give their
settings.

In ``make gate`` the netlist of ``afl_vpp_top`` takes the place of the RTL,
with the kit's cell models and the RAM macro models of
``rtl/common/macros``. The bound checkers and the stall profile read RTL
signals, so they are left out (``AFL_GATE_LEVEL``). The simulation has four
states and no timing: every flop and macro word starts at X, and the
netlist has to get itself out of X through its synchronous reset alone.
Two rows run, both also in ``make test`` on the RTL:

* ``reset_known`` holds ``rst_n`` low for 17 clocks from the start and checks
  that ``arvalid``, ``rready``, ``awvalid``, ``wvalid``, ``bready``,
  ``pready``, ``pslverr`` and ``irq`` are 0 or 1 at the release and in each
  of the 8 clocks after it, then reads ``ID``.
* ``blit_row`` copies one ARGB8 row of 32 pixels 1:1, and the scoreboard
  compares the whole memory image with the model as in every other test.

An equivalence run reads the RTL of the unit's synthesis run, flattens it
into word-level cells, and proves that every output and macro pin of the
netlist equals that of the RTL after any power-up of the netlist, with
registers matched freely because synthesis merges registers and drops
constant ones. The macros are black boxes compared at their pins. The
synthesis run needs ``SYNTH_STAGES=1``, which keeps its inner stages as
hints for the proof. Anything but a proof fails the target, including a
run that ends without an answer. A netlist of the read DMA with one AND
cell turned into an OR failed with the difference at ``araddr[15]``.

The checker gives no answer on the top bits of wide products (the output
colour unit's 36-bit matrix products), so every partial product of a
multiply is an ``afl_mul`` instance, and synthesis keeps each one as a
module of its own with the ports of the RTL. Each place is built with the
timing around it, so one parameter set can come out as several modules.
The run first proves every kept multiplier module alone against ``afl_mul``
with the parameters of its places. It then proves the unit with the
multipliers as black boxes, whose input and output pins are compared like
those of the macros. Synthesis and the reference name the modules
differently, and the run pairs them through the instance names. A place of
the RTL without its kept module in the netlist fails the run, and so does
a multiplier whose proof ends without an answer, at the limit of 300 s
(``EQUIV_BOX_BUDGET_S``). The unit is only run once every multiplier is
proved.

The router drops unit ports that reach no cell (most of the configuration
bank in every unit), so for a routed netlist the run puts the dropped inputs
back, unconnected, on its copy of the netlist. The proof then also shows
that the RTL does not read them. A dropped output would fail the run.

The gate-level results come from ``make gate`` at cc13ce3, whose RTL is
that of ae49664, one row a call on the shared machine. The netlist is that
of ``make synth-small-top`` on the same RTL (3,748,446 cells, 710,246
flops, 303 macros). ``blit_1layer``, the 80x40 copy, is not in the default
rows of ``make gate`` (``GATE_TESTS``) and was run once to see that a whole
frame also comes out right.

================ ====== ========== ========= =========== ==============================
row              result wall clock processor peak memory what it showed
================ ====== ========== ========= =========== ==============================
``reset_known``  passed 45 s       21 s      4.7 GB      outputs known from the first
                                                         reset clock on
``blit_row``     passed 74 s       36 s      5.3 GB      1,360 clocks, as on the RTL
``blit_1layer``  passed 408 s      242 s     7.1 GB      4,216 clocks, as on the RTL
================ ====== ========== ========= =========== ==============================

The equivalence results come from ``make synth-large-UNIT SYNTH_STAGES=1``
and ``make equiv-large-UNIT`` at cc13ce3, with two threads each on the
shared machine. The netlists written with stages are byte for byte those of
the same runs without them. The routed rows prove the router's final
netlists of the read DMA and the tile scheduler (``EQUIV_NETLIST`` and
``EQUIV_NAME=routed``), with the inputs it dropped put back.

====================== ======= ===================== ======= ========= ================ ===============
unit                   cells   flops, RTL to netlist outputs result    wall clock       peak memory
====================== ======= ===================== ======= ========= ================ ===============
tile scheduler         13,190  2,529 to 2,503        201     proved    60 s             0.7 GB
read DMA               14,489  3,387 to 3,366        1,665   proved    35 s             0.7 GB
chroma windows         15,215  3,321 to 3,013        329     proved    60 s             1.3 GB
write DMA (*)          29,404  8,465 to 8,422        364     proved    54 s             1.5 GB
blender (*)            128,193 24,141 to 23,113      365     proved    212 s            4.3 GB
geometry (*)           235,876 69,180 to 57,153      529     proved    759 s            9.9 GB
front end (*)          300,771 111,101 to 97,716     45,350  proved    641 s            3.0 GB
surface cache (*)      328,757 39,998 to 39,888      2,883   proved    465 s            10.3 GB
output colour (*)      487,210 103,989 to 82,276     570     no answer 762 s, limit     4.4 GB
unpack and CUPS (*)    550,202                               no answer stopped, 1,187 s
read DMA, routed       19,039  3,387 to 3,366        1,665   proved    47 s             0.7 GB
tile scheduler, routed 18,573  2,529 to 2,503        201     proved    148 s            0.7 GB
====================== ======= ===================== ======= ========= ================ ===============

In the rows marked (*) the RTL holds an x constant, so the check lets an x
of the RTL take any value in the netlist, which is what synthesis may do
with it. The write DMA was also proved without that freedom. The unpack
run was stopped by hand to free memory for the small build's synthesis,
before its own limit of 1,800 s. The surface cache ran before the memory
limit of 6 GB was set.

The geometry and output colour rows were run again later on the same
netlists, with ``make equiv-large-UNIT`` at d64e0f1 (RTL of ae49664), one
run at a time. The geometry ran out of the default limit of 6 GB in 201 s,
so it was given 12 GB (``EQUIV_MEMORY_GB=12``) and passed. The output
colour unit first ended after 1,599 s with no relation found between the
registers of the two designs, and the checker asked for the reset to be
named, so that the netlist cannot start in a state that the RTL never
reaches. With ``EQUIV_RESET=rst_n=0`` held for 2 clocks and a wall limit of
780 s, it again found no relation and ended without an answer at the limit.


The routed netlists of six more runs were proved at ad0176f, whose RTL of
these units is that of ae49664, with ``make synth-BUILD-UNIT
SYNTH_STAGES=1`` and ``make equiv-BUILD-UNIT EQUIV_NETLIST=<the run's
6_final.v> EQUIV_NAME=routed``, two threads and the default limit of 6 GB.
Each netlist written with stages is byte for byte the one that the layout
read. Cells count the instances of the routed netlist, macros included, and
the flops go from the RTL's registers to the routed netlist's.

========================= ======= ======= ===================== ======= ========= ========== ===========
routed run                cells   macros  flops, RTL to netlist outputs result    wall clock peak memory
========================= ======= ======= ===================== ======= ========= ========== ===========
chroma windows, large     21,577  0       3,321 to 3,013        329     proved    20 s       1.5 GB
write DMA, large          41,582  21      8,465 to 8,419        364     proved    14 s       1.4 GB
blender, small            94,702  64      15,127 to 14,729      203     proved    71 s       2.7 GB
geometry, small           134,435 0       37,905 to 30,683      526     proved    422 s      4.7 GB
front end, small          388,506 3       110,476 to 96,763     45,350  proved    114 s      4.4 GB
surface cache, small      413,264 43      34,028 to 33,920      2,882   proved    261 s      4.3 GB
output colour, small (1)  353,814 0       69,782 to 59,188      472     no answer 3,587 s    4.9 GB
========================= ======= ======= ===================== ======= ========= ========== ===========

The routed netlists hold no fill or tap cells, so nothing had to be left
out of them. Besides the dropped ports, the router removed a few flops
whose outputs reached nothing once those ports were gone (three
``burst_upper_q`` flops of the write DMA, seven bits of the geometry's pair
split and strip walk, three of the output colour's OETF capture sum), and
the proofs cover that. The output colour row is its first layout attempt
(1), which missed setup. Its proof ended at the budget of 1,800 s and again
at 3,600 s (``EQUIV_BUDGET_S=3600``), each time with about 1,200 compare
points undecided, all of them the top bits of 36-bit colour matrix products
one clock in, with 4.9 of its 6 GB used. A reset would not settle product
bits, so none was tried. The synthesized netlist of the same unit gave no
answer at 1,800 s either, with 1,773 points open on the same registers, so
the checker, not the router, is what stops at these products.

The unpack and CUPS unit is the first with kept multipliers. Its chroma row
engines hold 510 ``afl_mul`` places, 270 of 16 x 10 bits and 240 of
20 x 10 bits, and ``make synth-small-unpack SYNTH_STAGES=1`` at a53248a
built each place as a module of its own. Keeping the multipliers cost no
time and little area against the same RTL built flat
(``SYNTH_KEEP_IN_PLACE=`` on the command line). The two runs followed each
other on the shared machine, at different loads:

============ ========== ============ ========== ======= ========== ===========
multipliers  slack (ps) netlist (ps) area (um2) cells   wall clock peak memory
============ ========== ============ ========== ======= ========== ===========
kept         10         -225         78,082     571,963 3 min 47 s 3.3 GB
flat         10         -246         77,533     559,184 2 min 24 s 2.1 GB
============ ========== ============ ========== ======= ========== ===========

In both, the latest path runs from the vertical weight register into a
first-stage product, as in the large build.

``make equiv-small-unpack EQUIV_BUDGET_S=2400 EQUIV_MEMORY_GB=8`` first
proved all 510 modules alone, each in 1 to 4 s and 0.1 GB, in about six
minutes with two jobs at a time. It then proved the unit with the 510
modules as black boxes:

=============== ======= ===================== ======= ========= ====== ========== ===========
unit            cells   flops, RTL to netlist outputs box pins  result wall clock peak memory
=============== ======= ===================== ======= ========= ====== ========== ===========
unpack and CUPS 571,963 75,157 to 68,411      3,403   14,220    proved 845 s      4.7 GB
=============== ======= ===================== ======= ========= ====== ========== ===========

The whole target took 20 min 25 s. The RTL holds an x constant here too, so
an x of the RTL may take any value in the netlist. The stages were not used
as hints, because they hold the multipliers flat and the checker finds no
partner for the boxes in them. A copy of the netlist with two product bits
of one vertical multiplier swapped where the unit reads them
(``EQUIV_NETLIST`` and ``EQUIV_NAME=swapped``) failed in 378 s with every
module proved. The checker named the difference at the tap input of a
horizontal multiplier of the same row, nine clocks in. The same flow on the
tile scheduler, which holds no multiplier, gave the netlist of the table
above (13,190 cells, 0 ps to spare) and proved it in 9 s.

Releases
--------

The README gives the figures of the current RTL. This section keeps the
record of each release: what it did not meet when it was tagged, the steps
behind it and the commit each last ran on, and how CI was timed.

Release 1.0
~~~~~~~~~~~

Release 1.0 (tag ``1.0``) has every feature of the requirements in both
builds where the requirements ask for it, and each feature runs at the top
level against the reference model. ``dv/tests/README.rst`` maps every
feature and target of the requirements to its test rows, and the known
issues list the few that are seen at the top level only through a rate or
measured only in a unit testbench. No test shows corrupt data or a hang. What the release did not meet was listed in
the known issues with its best figure:

* rates of the strip-buffer path at 1:1 with 5 and 10 taps, transposed, on
  NV12 with 10 taps and in downscales, and the TNR rate with NV12 frames
  (2.847 pixels per clock against 3.5);
* ``strip_fp16_untapped``: the strip path raises the UNPACK warning for Inf
  and NaN values that only cleared or filled lanes would read (the images
  are right);
* synthesis at 1,666 ps: input colour -148 ps, the resampler -4 ps and the
  small build whole -59 ps;
* layout: the small TNR unit misses hold and setup, and unpack, input
  colour, the resampler and the small build whole are not laid out;
* equivalence: no answer for output colour and unpack, and no proof run
  for the resampler, input colour, TNR and the small build whole.

The steps behind the release, with the commit each last ran on:

=============================== ================================== ==============================================
step                            commit                             result
=============================== ================================== ==============================================
``.ci/run``                     f8f3d16 (later commits change      passed, 1,737 s with ``JOBS=5`` on 8 cores; 192
                                documents only)                    runs of ``make test``, 183 passed, 9 known
                                                                   failures; 61 mutants: 55 killed, 4 equivalent,
                                                                   2 waived
``make regress``                ae49664 (RTL of ad0176f but for    352 runs, 341 passed, 10 known failures, one
                                the geometry checker's fork        rerun after ffmpeg was installed; the five
                                assertions)                        newer rows passed alone at ad0176f
``make synth``                  ae49664                            11 of 13 large-build units meet, small build
                                                                   whole -59 ps
``make pnr-<build>-<unit>``     ae49664 and ad0176f                10 runs, 9 meet both corners
``make gate``                   cc13ce3 (RTL of ae49664)           ``reset_known`` and ``blit_row`` passed
``make equiv-<build>-<unit>``   ae49664 and ad0176f                8 synthesized and 8 routed unit netlists
                                                                   proved
=============================== ================================== ==============================================

CI time of release 1.0
~~~~~~~~~~~~~~~~~~~~~~

CI must finish within 30 minutes on 8 cores and within 100 minutes with
``JOBS=2``. In release 1.0 both budgets were met. They were measured from fresh clones with ``env HOME= .ci/run``
at the same time on one 8-core machine. The run with 8 jobs (5f80f05, whose RTL,
tests and scripts are those of this landing; later commits change documents
and the layout and equivalence settings only) was kept on six of the cores, and the run with
``JOBS=2`` (a89c1b8, the same RTL with three top-level rows fewer) on the
other two, so neither shared a core with the other:

================= ===================== ===================== ==============================================
target            8 jobs on 6 cores     ``JOBS=2`` on 2 cores what ran (8-job run)
================= ===================== ===================== ==============================================
``make lint``     40 s (63 s CPU)       43 s (69 s CPU)       both builds and the mutant table's lines
``make test``     1,055 s (6,136 s CPU) 2,759 s (5,481 s CPU) 192 runs: 183 passed, 9 known failures
``make elab``     4 s (4 s CPU)         3 s (4 s CPU)         both builds
``make coverage`` 390 s (1,723 s CPU)   896 s (1,785 s CPU)   both builds, every cover point bin hit
``make formal``   34 s (128 s CPU)      64 s (125 s CPU)      the ten tasks, every one passed
``make mutants``  262 s (1,137 s CPU)   620 s (1,225 s CPU)   61 rows: 55 killed, 4 proved equivalent, 2
                                                              waived
whole run         1,785 s (9,191 s CPU) 4,385 s (8,689 s CPU)
================= ===================== ===================== ==============================================

Most of the time goes to ``make test``, and there to the rate rows, which
keep the requirements' 512x256 frames. These choices keep the rest short:

* ``make test`` runs 192 of the 364 runs of the test lists: every unit
  testbench, every rate and accuracy row, and at least one row of each
  feature, error case and reset case (``dv/tests/README.rst``). Rows that
  another CI row already covers carry ``regress`` (``doc/known_issues.rst``
  lists what runs only there).
* The simulator runs each row on one thread. Its own threads cost about a
  third more processor time for the same wall clock while the runner kept
  every core busy (``perf_4layer``: 114 s against 85 s at a load average of
  20).
* Runs start longest first, by ``dv/test_times.txt``, so that the last
  minutes of a target are not spent on one long row.
* Verilator builds each model once and runs every row of it on that binary:
  one model per unit testbench in ``make test`` and one per build in
  ``make coverage``. The simulator compiles each row again, which takes
  about 2 s of processor time for the whole top, because its batch mode
  reports rows only at the end (``dv/README.rst``).
* The coverage models are compiled at ``-O1``, which runs the rows about
  eight times as fast as ``-O0`` for twice the compile time, and a model's
  rows start as soon as it is built.
* ``make lint`` runs its two Verilator and two slang checks in parallel.
  Before, the four ran one after another, and in the last CI run before
  these changes 57 s of processor time took 381 s: on this machine the
  kernel shares the processor out by session, and the lints, all in the
  session of ``make``, got a small part of one core. Test rows, formal
  tasks and mutant proofs each run in a session of their own.
* The mutant proofs start first and share the jobs. M39's proof is a single
  partition and runs on one core for about seven minutes, which bounds
  ``make mutants`` on 8 cores.

``make regress`` ran all 352 runs of the test lists on the product RTL of
this landing (ae49664) in 4,448 s of wall clock with 8 jobs (21,134 s of
processor time), beside synthesis and layout runs: 341 passed, 10 were
known failures (the seven strip rate rows, ``strip_fp16_untapped`` in both
builds and ``tnr_perf_nv12``), and ``yuv_perf_4layer`` failed because
ffmpeg, which its model calls, was not yet installed on the machine when it
ran. Run again once ffmpeg was in place, it passed (3.814 and 3.934). Seven
rows were added after that run: four ``make regress`` rows for coverage
(``unpack_widen_saturate`` in both builds, ``scale_conv`` and ``scale_fp16``
in the small build), each passed when run alone, and three ``make test`` rows
for the netlist checks (``reset_known`` and ``blit_row``), which passed in the
CI run above. The geometry checker's fork assertions were also added after
it; the geometry unit testbenches, nine top-level strip, abort and reset rows
and that CI run's ``make test`` passed with them. Five ``make regress``
rows of the tests ``config_reserved``, ``queue_status`` and
``warp_mesh_wide`` came later and passed when run alone at ad0176f.
