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

A queued job goes through fetch, check, surface ids, then waits. When the
running job has completed, the loader fetches the new job's tables and writes
them on the table bus, and then the pending bank is copied into the active
bank in one cycle and ``job_start`` pulses. Because tables load only after
completion, no unit ever sees a table change under a running job. The checks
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

``afl_geom_setup`` prepares each pass in five stages: the walk bounds, the
source position of the first quad (the only multiply per pass, split over
two stages) and the increments per lane, quad and row.
``afl_geom_walk`` then walks quads of PPC pixels aligned to PPC in
composition coordinates, with U14.16 adds only, and ``afl_geom_fp`` turns a
quad into a footprint request in four stages: lane mask (pass box and masked
clear rectangles), lane positions, phases, first taps, fill flags, the
window at the smallest tap and the record for the resampler.

The request's clamp box is the source box cut down to the span of the quad's
taps. The cache replaces columns and rows outside it by the nearest inside,
which gives clamping at the source edge, and it fetches only lines that the
taps touch. Without the cut, a 1:1 quad's 8x5 window reached four rows below
and one line to the right of what it needed, and four layers read 1.55 times
their pixels. Every item of a pass, including background items and quads
without lanes, flows to the blender; items that need no pixels carry
``nofetch``.

The record (``afl_src_pkg::afl_src_rec_t``, 192 bits) holds the destination
quad in compact form and the plan for the resampler: per-lane phases and first
tap positions in the footprint, and strip buffer control. The unpack stage
also reads the plan, to raise FP16 warnings only for pixels under live taps.
Warp mode (``afl_geom_warp``) has its entry points but is not built.

Surface cache
-------------

The cache holds 256-byte lines in one of four shapes in 16 single-port banks
of 32-byte words. ``afl_cache_addr`` clamps the window, splits it into word
columns and rows and produces up to ten line lookups with their sets.
``afl_cache_tags`` compares each set against the one line that falls in it,
then allocates at most one miss per clock, preferring a free way and else an
unreferenced, settled one; a line with references or a fill in flight is
never replaced. Reference counts rise at lookup and fall when the data stage
issues the read. A request for a line whose fill is still in flight finds its
tag and simply waits for it, so misses merge here and the read DMA's miss
tracker only ever sees distinct lines. ``afl_cache_ways`` assigns ways to
shapes at job start, one per shape in use and the rest in proportion to
streams.

The request then waits in the 256-entry latency FIFO
(``afl_cache_latency_fifo``, RAM-backed) while its fills are in flight.
``afl_cache_data`` issues requests in order once all their lines are valid,
reads the up to fifteen words from distinct banks in one cycle and assembles
the 8x5 footprint of up to 8 bytes per pixel. ``afl_cache_fill_buf`` takes
one fill beat per cycle, writes a word when its bank is not being read, takes
priority when nearly full, and marks a line valid when its last word is in.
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

``afl_rd_dma`` arbitrates round robin between the tracker and the clients
(descriptor and tables, mesh, three TNR clients), registers AR, and routes R
by ID. Every client reserves room for its data before its request goes out,
so ``rready`` stays high.

Unpack, chroma upsampler and resampler
--------------------------------------

``afl_unpack_fmt`` extracts components from the footprint bytes for the four
ARGB8 orders, A2R10G10B10 and FP16 RGBA, widens them by MSB replication or
zero padding and applies the FP16 special-value mode. ``afl_cups`` is the
chroma upsampler stage, in bypass for single-plane formats.

``afl_resampler`` has the horizontal filter (``afl_rsmp_hfilt``), the strip
buffer (``afl_rsmp_strip``, 12 rows through ``afl_ram_1r1w``), the vertical
filter (``afl_rsmp_vfilt``) and the coefficient store (``afl_rsmp_coef``).
The 1-tap path is built; the multi-tap filters and the strip buffer's
vertical use are not. A tile row spans up to TILE_W/PPC + 1 quads when the
target's left edge is not a multiple of PPC, so the strip rows are 17 quads
deep.

Input color
-----------

``afl_in_color`` has every stage at its final latency: the YUV-to-RGB matrix
(``afl_in_color_matrix``), the EOTF and PQ LUT lanes (``afl_in_color_lut``),
the tone map (``afl_in_color_tone``) and the inverse path, all in bypass now,
ending in ``afl_in_color_to_fp16``. The code-to-FP16 conversion needs no
multiplier: c / 65535 is the 16-bit code repeated after the binary point, so
normalizing two copies gives the correctly rounded result (the sticky bit is
never zero, so there are no ties).

Blender
-------

``afl_blender_lane`` computes the factors (U1.16) and, per component, one
``afl_fp16_dot2``: the exact sum of the two products, rounded once to FP16.
``afl_blender_acc`` holds two accumulators of PPC lane RAMs each (80 bits:
FP16 RGBA and the fill alpha), with pixel (x, y) in lane (x + y) mod PPC so a
row quad or a column quad reads in one cycle, and per-pixel covered bits in
flops, cleared in one cycle at a tile's first pass. An uncovered pixel reads
as the background.

Hazards: a quad whose pixels are still being written by the 14-stage blend
pipeline waits (in-flight compare on buffer, row and quad); this happens only
between short passes. A tile claims a buffer only when that buffer's
previous drain has finished. ``afl_blender_drain`` reads the finished buffer
at PPC pixels per clock, row quads in raster order, or column quads in
column-major order when the output is transposed, and applies the alpha-fill
mode. Blending and draining run at full rate at the same time.

Output color and formatter
--------------------------

``afl_out_color`` has OCSC0, the OETF and OCSC1 as stages in bypass with
their final latencies, the output hub that picks the output and TNR sources,
and the alpha-fill choice. ``afl_out_quantize`` converts FP16 to n-bit codes
exactly with the rounding modes, ``afl_out_addr`` applies output transpose
and flips to addresses, ``afl_out_pack`` packs bytes and strobes, and
``afl_out_emit`` merges lanes into 32-byte word segments for the write DMA
and pulses ``tile_drained`` once per tile.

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
``afl_tnr``         tile opening, slot table, fence count, idle status
``afl_tnr_fetch``   row ranges and first addresses of a tile, apron gate
``afl_tnr_rd_rows`` one read client: bursts of up to eight words that never
                    cross 4 KB, 16 tags, per-tag word counters
``afl_tnr_intake``  FP16 to 16-bit codes, window writes, apron segments
``afl_tnr_window``  the window RAMs
``afl_tnr_walk``    output walk, side buffers, clamping to the image, unpack
``afl_tnr_core``    per lane: ``afl_tnr_alpha``, three ``afl_tnr_bilateral``
                    and three ``afl_tnr_blend``; TNR pixel format, row addresses
``afl_tnr_writer``  result FIFO, two ``afl_tnr_pack`` word packers, TNR client
                    shared with the apron writes
=================== ============================================================

Windows
~~~~~~~

The current-frame window of a tile is 36 rows of 17 quads: four apron rows
above the tile's 32 rows, and one quad left of its 16. The tile's own rows
sit in five RAM banks by window row mod 5, so the five rows of a 5x5 window
are read in one cycle, and the apron rows sit in four banks of their own
because their writes come from the read DMA while the intake writes the
others. The previous frame is kept as raw 32-bit pixels in three banks by
row mod 3, and the previous alpha in one bank, one word per 16 pixels.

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

Arithmetic
~~~~~~~~~~

The alpha unit takes 10 stages (differences, channel weights, the sum of
nine, the multiplier, the LUT segment, interpolation, clamp and cap, IIR,
beta slope, beta select). The bilateral filter takes 11: range index, tap
weights, 25 products, two adder levels, normalization, seed lookup, the
Newton error term, the Newton product, the quotient halves and the final
round. The normalization is the specification's table and Newton step, so
the result is bit-exact without a divider; the quotient multiply
(30 x 25 bits) is split into two halves summed in the last stage. The blend
takes four stages, and the n-bit code uses floor(x / 65535) =
(x + (x >> 16) + 1) >> 16 for x below 2^26. With the format stage the core
is 16 stages deep.

Writes and the apron
~~~~~~~~~~~~~~~~~~~~

A TNR quad lands at any byte offset and may straddle two words, so each
packer keeps one open word, sends it when the next quad passes its end and
flushes it at the end of the row. A straddle at the end of a row finishes
two words at once, which a two-in, one-out segment queue absorbs. At four
bytes per pixel a row of a tile is about nine segments, which leaves room on
the TNR client for the 64 apron segments of a tile; the two take turns.

The intake writes the bottom four input rows of every tile that has a tile
below to the apron band, one word per quad, and marks the tile's last apron
segment as a fence. Fences complete in order on the TNR client, also when
an abort or error drops the writes, so the fetch of tile T waits for
T - C + 1 completed fences, C being the tiles per row. Because band q mod 2
is reused two tile rows later, the intake also holds a tile's apron writes
until the walk of the previous tile has begun, which means every earlier
apron read has returned. This only matters for images one tile wide.

Abort, errors and idle
~~~~~~~~~~~~~~~~~~~~~~

TNR does not look at ``stop``. Started tiles still reach it, it processes
them, and the write DMA drops what it cannot issue. A tile opened ahead of
the last one delivered fetches and is then left in its slot. TNR reports
idle when every received tile has been walked, the pipeline and writer are
empty and no read is outstanding, and ``job_start`` clears its counters.

Rate
~~~~

The unit testbench measures 3.61 pixels per clock on a 512x256 frame with
taps at full rate and 200 cycles of read latency. The previous-frame reads
of a tile (35 bursts of 256 bytes, 16 tags) take about three latencies,
which is why they start three tiles ahead; with two fetch slots the rate was
3.35. What remains is the coupling of intake and walk through the two
current-frame slots: the intake of a tile waits for the walk two tiles
back, so every cycle the walk spends beyond 512 per tile (setup, the 17th
quad of the right-edge tiles, the two extra rows at the bottom) stalls the
tap. At the top
level (``tnr_perf``) a 512x256 ARGB8 copy with TNR reaches 1.81 pixels per
clock: a pixel then reads 11 bytes (source, previous frame, previous alpha,
apron), and the read bus gives 24 bytes per clock with read data withheld a
quarter of the time.

Write DMA
---------

Each client has an ``afl_wr_gather``: it merges segments to the same word,
builds bursts of up to 256 bytes that never cross 4 KB, and closes a burst on
a gap, on a fence or after 16 idle cycles. ``afl_wr_issue`` arbitrates the
clients weighted round robin, allocates one of 16 AWIDs and issues AW only for
a burst whose data is buffered; ``afl_wr_wsend`` sends the W beats in AW
order. ``afl_wr_fence`` reports a fence once every write up to it has its B
response or was dropped. While ``stop`` is high, strobes are cleared at the
input and unissued bursts are discarded.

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
cache latency FIFO              256 x 493, 1R1W                  126 K
resampler strip buffer          12 rows x 17 x 256, 1R1W         52 K
tile accumulators               2 x 4 lanes x 512 x 80, 1R1W     320 K
read DMA half-word store        128 x 129, 1R1W (small build)    16 K
TNR current window              5 banks x 256 x 192, 1R1W        240 K
TNR apron rows                  4 banks x 48 x 192, 1R1W         36 K
TNR previous frame              3 banks x 288 x 256, 1R1W        216 K
TNR previous alpha              408 x 256, 1R1W                  102 K
TNR result FIFO                 32 x 310, 1R1W                   10 K
=============================== ================================ ==========

The TNR RAMs come to about 600 K against the plan's 150 K. The current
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
synthesis estimate of the layout. It counts the buffer trees that placement
builds on wide nets, the buffers at the ports and the clock tree, whose
depth an input path gains. Synthesis aims at exactly this figure and spends
any time left on area, so a unit that meets the clock shows a few
picoseconds to spare rather than hundreds. The netlist figure times the
netlist as written, with ideal clocks and no buffering yet. There the
high fan-out selects and enables (the cache's tag write enables, the
blender's factor selects, the strip and accumulator RAM addresses) are still
single small cells, and paths from ports carry the whole port delay, so it
is much lower. It shows where layout repair has the most work, not whether
the clock is met.

Results, measured by ``make synth`` (areas include the macros):

===== =============== ========== ============ ========== ============ ======= =====================================================================================
build unit            slack (ps) netlist (ps) area (um2) of it macros flops   RAM macros
===== =============== ========== ============ ========== ============ ======= =====================================================================================
large front end       32         -265         46,582     1,147        97,623  5 fakeregfile_64x64
large tile scheduler  0          23           1,934      0            2,503   none
large geometry        0          -72          2,980      0            4,593   none
large surface cache   45         -402         70,371     26,418       36,488  64 fakeram7_128x64, 16 fakeregfile_128x64
large read DMA        10         -38          2,005      0            3,366   none
large unpack and CUPS 34         192          8,944      0            16,559  none
large resampler       7          510          10,381     4,945        9,882   60 fakeregfile_32x46
large input color     99         396          10,006     0            21,473  none
large blender         61         -157         35,197     17,612       23,096  64 fakeregfile_128x64
large TNR             1044       1234         60         0            2       none
large output color    43         -98          6,991      0            12,275  none
large write DMA       6          -37          6,176      1,731        8,422   21 fakeregfile_32x46
small whole           17         -6758        141,864    55,179       116,176 86 fakeregfile_128x64, 24 fakeregfile_64x64, 21 fakeregfile_32x46, 16 fakeram7_64x256
===== =============== ========== ============ ========== ============ ======= =====================================================================================

The latest path of each run by the estimate:

===== =============== =====================================================================================
build unit            latest path (start to end)
===== =============== =====================================================================================
large front end       u_check.slot1_q[600] to u_check.mesh_regions_bad2_q
large tile scheduler  issue_pass_q[0] to u_walk.y_end_q[16]
large geometry        u_setup.offset_y_1[0] to u_setup.prod_y_lo_2[26]
large surface cache   u_data.u_out_skid.in_ready_q to u_data.data_c[2240]
large read DMA        u_tracker.u_line_queue.g_flop.rd_ptr_q[1] to u_tracker.row_addr_q[27]
large unpack and CUPS u_in_skid.out_data_q[196] to u_fmt.out[2872]
large resampler       u_out_skid.in_ready_q to u_vfilt.out[284]
large input color     u_out.in_ready_q to u_out.skid_data_q[271]
large blender         g_lane[0].u_lane.dst_q[4][49] to g_lane[0].u_lane.g_component[3].u_dot2.product_q[53]
large TNR             u_tap_skid.in_ready_q to tap_in_ready
large output color    cfg_cfg[544] to u_addr.column_base_q[39]
large write DMA       g_client[2].u_gather.word_q[25] to g_client[2].u_gather.u_seg_skid.skid_valid_q
small whole           u_out_color.u_addr.row_q[1] to u_out_color.u_addr.addr_q[39]
===== =============== =====================================================================================

Every run meets the clock, so no RTL change was needed for timing. TNR moves
no data yet, so its row covers its ports alone. The thinnest units are the
scheduler and the geometry engine (0 ps to spare) and the write DMA,
resampler and read DMA (under 11 ps). In the netlist figure the small
build's -6,758 ps is one adder cell that drives 48 address pins of the strip
macros unbuffered. The deepest logic between registers is the cache's
allocate stage, which picks the line to fill, its set and a victim way and
decodes the tag write, all in one cycle. It is -402 ps in the netlist
figure, about a third of that in unbuffered fan-out.

RAM macros
~~~~~~~~~~

The macros differ a lot in area per bit: ``fakeram7_64x256`` takes about 95
um2 per Kbit by its LEF, the other large ones 42 to 44. With the footprint
rule of the RAM wrappers, each cache bank (128 x 256, one port) is now four
``fakeram7_128x64`` (1,445 um2) where it was two ``fakeram7_64x256`` (3,112
um2). Synthesis of the cache went from 97,109 um2 with 32 data macros to
70,371 um2 with 64.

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
12 rows x 9 x 640, one port, read and write in turn 168    11,441
flops (65,280 bits, flip-flops alone)               0      19,036
=================================================== ====== ========== ==========

We keep one 1R1W RAM per row on ``fakeregfile_32x46``, the least area, which
the wrapper picks. The 64-wide register files save 24 macros for 64 % more
area. The row word should stay within 322 bits (7 x 46): 16-bit components
would need 72 macros (7,354 um2), 21 to 23 bits 96, and 24 bits 108 (11,031
um2). Today the strip holds 16-bit components, and synthesis keeps 60 of its
72 macros because nothing reads the bits of the sixth column yet.

The cache latency FIFO holds 256 entries of 493 bits in 16
``fakeregfile_128x64`` (4,403 um2 by Liberty, 6 % of the cache). An entry
carries the line slots (10 x 9 bits, for releasing references), the bank
read addresses (16 x 8), the steering (77) and the record with its slot,
plane and no-fetch flag (198). Working the bank addresses out after the FIFO
would store the fifteen word references and ten swap flags (130 bits) in
their place, so the entry would grow by two bits and keep its eight macro
columns, and the bank map would only move behind the FIFO. The bank
addresses therefore stay in front of it.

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
