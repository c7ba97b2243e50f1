Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason. Tests listed in ``dv/known_failures.txt`` are
reported by ``make test`` and ``make regress`` but do not fail them.

Failing tests
-------------

``tnr_perf_nv12`` fails: it gives 2.842 pixels per clock against 3.5,
although at its 6.337 bytes read per pixel the read bus would allow 3.787.
Its TNR frame, alpha and apron match the model.

The rate rows of the strip-buffer path fail. Every separable polyphase
pass now takes the strip path. The figures below and in the table are
from ``make regress`` at 76b3609, the current RTL. No attempt at these rates has
been made since the second.

* ``perf_strip_4layer`` (seeds 1 and 2, 5 and 10 taps): four layers with
  filters on stay below 3.5 pixel-layers per clock at 1:1 (3.051 with 5
  taps, 1.695 with 10). At 1.5x up both meet (3.771 and 3.506).
* ``perf_strip_transpose`` (seeds 1 and 2): transposed passes stay below
  3.5 (1.988 and 2.873 with 5 taps, 1.422 and 2.563 with 10).
* ``perf_strip_yuv`` (seed 1): four NV12 layers with 10-tap luma filters
  stay below 3.5.
* ``perf_strip_down`` (seeds 1 and 2): every 10-tap downscale and the
  5-tap ones at 4:1 and at 2:1 in x stay below 85 % of the read-bus bound
  (the 5-tap 2:1 reaches 85.5 %).

Targets
-------

================================================ ============ ================================================ ==========================================
target                                           required     measured                                         make target
================================================ ============ ================================================ ==========================================
four ARGB8 layers at 1:1, 512x256                >= 3.5       3.738 pixel-layers per clock                     ``make test`` (perf_4layer)
four ARGB8 layers upscaled 1.5x with 5 taps      >= 3.5       3.801 pixel-layers per clock                     ``make test`` (perf_scale)
four NV12 layers at 1:1 / 2x upscale, 2 taps     >= 3.5       3.807 / 3.925 pixel-layers per clock             ``make test`` (yuv_perf_4layer)
four tone-mapped layers with their own curves    >= 3.5       3.528 pixel-layers per clock                     ``make regress`` (color_curves_4layer)
one ARGB8 layer per line shape                   >= 3.5       3.540 or more with every shape                   ``make regress`` (perf_shapes)
accuracy, 10-bit codes within 1 / 2 codes        99.9 / 99.99 100.0000 % / 100.0000 % of 307,200 codes         ``make test`` (color_accuracy)
geometry, positions within 1/64 pixel            99.9 %       100.000 % perspective, affine and mesh           ``make test`` (tb_afl_geom_warp)
scale rate, 1:1 down to 2:1, any tap count       4 px/clk     5 taps at 2:1: 1.278; 10 taps: 2.574 at 1:1,     ``make test`` (perf_scale), ``make regress`` (perf_tap10)
                                                              0.887 at 2:1
scale rate at 4:1                                >= 2 px/clk  5 taps: 0.300; 10 taps: 0.268                    ``make test`` (perf_scale), ``make regress`` (perf_tap10)
four ARGB8 layers, 5 taps, 1:1 / 1.5x up         >= 3.5       3.051 / 3.771 pixel-layers per clock with the    ``make regress`` (perf_strip_4layer)
                                                              windows at column 2 (see below)
the same with 10 taps                            >= 3.5       1.695 / 3.506                                    ``make regress`` (perf_strip_4layer)
the same transposed, 5 / 10 taps at 1:1          >= 3.5       1.988 / 1.422                                    ``make regress`` (perf_strip_transpose)
the same transposed, 5 / 10 taps at 1.5x up      >= 3.5       2.873 / 2.563                                    ``make regress`` (perf_strip_transpose)
four NV12 layers, 10 taps, 1:1 / 1.5x up         >= 3.5       2.626 / 3.430                                    ``make regress`` (perf_strip_yuv)
one layer, 5 taps, 2:1 / 4:1 / 2:1 in x          >= 85 % of   1.283 / 0.300 / 2.332 pixels per clock against   ``make regress`` (perf_strip_down)
                                                 the bound    1.500 / 0.375 / 3.000 (85.5 / 80.0 / 77.7 %)
one layer, 10 taps, 2:1 / 4:1 / 2:1 in x         >= 85 % of   0.874 / 0.271 / 2.061, that is 58.3 / 72.3 /     ``make regress`` (perf_strip_down)
                                                 the bound    68.7 % of the same bounds
tag-stage stall share of those downscales        reported     5 taps: 0.0 / 0.0 / 0.0 %; 10 taps: 2.2 /        ``make regress`` (perf_strip_down, at e7b2b8b)
                                                              0.0 / 10.4 %
TNR at 1:1, keeping up with the drain            4 px/clk     3.591 in its unit testbench, 2.053 at the top     ``make regress`` (tb_afl_tnr, tnr_perf)
TNR, NV12 source and TNR frame, 512x256 at 1:1   >= 3.5       3.753 in its unit testbench, 2.842 at the top     ``make regress`` (tb_afl_tnr, tnr_perf_nv12)
lines of the shipped RTL, each build             >= 90 %      large 97.5 %, small 97.9 %, see below            ``make coverage``
branches of the shipped RTL, each build          >= 90 %      large 95.1 %, small 95.5 %, see below            ``make coverage``
cover point bins hit or listed                   every bin    249 of 249 hit (see below)                       ``make coverage``
coverage run time on 8 cores                     about 8 min  283 s (in the CI run of c780fdc)                 ``make coverage``
600 MHz, unit by unit (synthesis estimate)       >= 0 ps      every run of ``make synth`` at cacb645; small    ``make synth``, ``make synth-small-<unit>``
                                                              cache 8 ps and resampler 28 ps on their new RTL
layout at 1,666 ps, WC and BC, routed, no DRC    every run    12 of 13 meet; input colour misses BC hold by    ``make pnr-small-<unit>``, ``make pnr-large-<unit>``
                                                              12.4 ps (best of three attempts, see below)
routed netlists proved equal to the RTL          every run    not run on the current layouts                   ``make equiv-<build>-<unit>`` with ``EQUIV_NETLIST``
================================================ ============ ================================================ ==========================================

* Synthesis: one ``make synth`` call at cacb645 met the clock in every run
  it makes (design notes, "Synthesis"), on 8 cores in 42 minutes with a
  peak of 9.3 GB. The cache and the resampler have changed since; their
  small-build runs meet on the new RTL (8 and 28 ps), and their large-build
  runs and the small build whole have not been synthesized again. The
  margins are thin in places: 0 ps for the tile scheduler and the small
  output colour unit, 1 ps for small unpack and the small build whole, 3 to
  4 ps for the large cache, geometry and TNR. The
  estimate moves by tens of picoseconds with RTL changes elsewhere in a
  unit, because synthesis picks ripple adders where it judges them fast
  enough, so a later change can tip one of these below 0.
* The small blender alone misses by 14 ps (``make synth-small-blender`` at
  cacb645, on the FP16 dot's signed sum, ``aligned_q`` into
  ``magnitude_q``). ``make synth`` leaves that run out, because layout takes
  the blender at the large build's sizes, where it meets with 72 ps, and the
  small build whole, which holds the same blender, meets. The FP16 dot's
  products now leave their first stage as carry-save pairs (the first
  attempt, which took the first-stage path from -17 ps), and a second
  attempt, which added the halves of the signed sum for either carry, gave
  -9 ps and was not kept. The best figure is -9 ps.
* The input colour netlist figure is about -1,330 ps in every run:
  synthesis merges the fixed matrix's input register with the first
  register of its bypass delay, which then drives 122 loads before layout
  buffers it. Output colour's netlist figure is -188 ps (large), from the
  packer's item register through the emitter's take into the single enable
  of every stage; an output skid buffer would start that enable from
  registers.
* The front end's netlist figure is -136 ps, from ``pwrite`` into
  ``refused_q``. The table reader's cancel adds a path from ``pwrite`` into
  the reader's reservation count, because an abort stops a table burst in
  the cycle of its APB write. Computing both next counts and picking one
  with the issue decision would shorten it.
* About 4,200 flops of the float matrices' and 960 of the fixed matrices'
  bypass delays are never used by output colour (OCSC0 keeps bypassed
  colours in its own delay and OCSC1 is always enabled), but synthesis
  keeps them.

* ``bus_moments``, ``mesh_moments`` and ``tnr_moments`` abort and reset the
  block during descriptor, mesh and TNR reads and with only writes in
  flight, and ``yuv_warp_bypass`` runs YUV sources under perspective and
  mesh warps with the filter bypassed. Their own coverage data from one
  ``make coverage`` run hits the 13 bins that the earlier rows missed.
  ``bus_moments`` finds the writes-only moment as 50 cycles without a read
  while B responses are held back 3,000 cycles, so the moment falls where
  the block waits for write responses in the middle of the job, not after
  its last read.
* In the ``make coverage`` run of ``.ci/run`` (both builds at 90 % or more
  of lines and branches, 249 of 249 cover point bins hit), output colour and
  TNR in the large build, and the front end, scheduler and write DMA in the
  small build, were under 90 % of their branches. The tests ``cover_tnr``,
  ``cover_frontend``, ``cover_sched`` and ``cover_wr_dma`` were written for
  them, and four of their rows joined ``dv/coverage/rows.txt``. The figures
  below were measured at c24557b (the RTL of ae9fc03), first with
  ``make coverage`` on the 32 earlier rows, then with
  ``make coverage TESTS='^cover_'`` on the new rows, whose data we merged
  with the earlier rows' data through ``dv/coverage/report.py``. A whole
  ``make coverage`` with every row has not been run since.

  ========== ===== ================ ===============
  unit       build branches before  branches after
  ========== ===== ================ ===============
  out_color  large 87.9 %           94.1 %
  tnr        large 76.7 %           93.9 %
  frontend   small 88.9 %           96.4 %
  sched      small 87.1 %           97.6 %
  wr_dma     small 89.9 %           93.3 %
  ========== ===== ================ ===============

  The branch totals went from 91.9 % to 95.2 % in the large build and from
  93.5 % to 94.8 % in the small one, and the small build's write DMA went
  from 87.9 % to 90.8 % of its lines. The new rows add about 1,260 s of
  processor time to ``make coverage``. Geometry (89.8 %), resampler
  (89.8 %) and unpack (84.0 %) of the small build are still under 90 %,
  because those units are being reworked and were left out.
* The coverage run of ``.ci/run`` took 800 s of wall clock for both models
  and 32 rows (3,815 s of processor time), on an 8-core machine also running
  ``make regress``.
* What the new rows still miss: the small build's write DMA keeps five
  branches for the TNR apron fence, which has no writer without TNR, and
  the other arm of a bus-width constant, and the scheduler keeps two
  ``default`` arms. In output colour and TNR a few case arms that select
  by depth, output hub or RGB order stay at zero although jobs of every
  depth, hub and RGB order ran through those units and matched the model
  (``cover_tnr`` parts 1 and 2 included), so they are probably in
  functions that nothing calls. We did not open the RTL to confirm this.
* ``cover_tnr`` parts 1 and 2, the large build's rows of ``cover_frontend``
  and ``cover_wr_dma``, and a small-build row of ``color_table_error`` (a
  table error that names its slot) raise no figure below 90 % and run only
  in ``make regress``. Every new row takes 40 to 150 s of processor time in
  the simulator, so none is in CI. ``cover_frontend`` makes a report pop
  meet a new report in the same cycle by polling, not by construction (it
  did so in the small build's coverage run). The interface specification
  gives ``CYCLE_COUNT`` no rule beyond its reset value and saturation, so
  the test checks only that it never falls.
* That run took 800 s of wall clock for both models and 32 rows (3,815 s of
  processor time), on an 8-core machine also running ``make regress``. The
  models were compiled at ``-O0`` then and are compiled at ``-O1`` now,
  which runs the rows several times as fast. The whole target has not been
  timed since.
* Downscale rates of 1-, 2- and 5-tap filters are set by the footprint
  path, where a downscale quad takes as many 8x5 footprints as its tap
  blocks need, and the source reads then set the rate: ``perf_scale`` gives
  one 5-tap layer 1.178 pixels per clock at 2:1 and 0.300 at 4:1. On the
  strip path ``perf_tap10`` gives one layer with 10x10 taps 1.826 at 1:1,
  0.840 at 2:1 and 0.263 at 4:1 (0.928, 0.855 and 0.265 on the wide pairs
  before). At 4:1 and at 2:1 in x the read bus returns beats on about 72 %
  and 66 % of the clocks, of the 75 % the memory model allows, with the read
  tracker nearly full, and 256-byte lines against unaligned windows fetch
  about a quarter more lines than the source holds.
* The strip rate rows run 512x256 frames under 200-cycle reads with 25 % of
  the R beats withheld, 256Bx1 lines and table coefficients in which no tap is
  0. In ``perf_strip_4layer`` each layer's source is four pixels wider than
  its window, which starts at column 2 of a 4 KB aligned plane, so at 1:1 a
  tile's columns and the two-column apron of a 5-tap filter span two 256-byte
  lines in every row. The 5-tap rate at 1:1 depends on that placement.
  Full-frame layers whose window starts at column 0 reach a third line in
  every row, and four of them no longer fit the cache's 256 lines. Runs by
  hand of the four-layer throughput test changed to 5 taps, made on the
  footprint path before the strip path, gave 1.89 pixel-layers per clock there
  with 256Bx1 lines and 3.06 with 64Bx4 lines. No row measures that placement
  on the strip path. A job still running at twice its target time is aborted,
  and its figure (marked "aborted" above) is the rate at which it had written
  its output by then. The read-bus bound of a downscale is 32 bytes a clock
  times 0.75 over the source bytes per output pixel (16, 64 and 8 for ARGB8 at
  2:1, 4:1 and 2:1 in x). ``dv/tests/strip_stall.py`` prints the tag-stage
  stall shares as ``RESULT`` lines only when the run itself passes, so the
  shares above were read from the ``STALL`` lines of the failing runs' logs.
  On the footprint path the tag stage waits only for latency FIFO room, never
  for a free way.
* TNR at the top level is bound by the read bus: ``tnr_perf`` gives 2.013
  pixels per clock (2.037 at ae49664, with the same TNR RTL) and reads 11.246 bytes a pixel (source 4, previous frame
  4.4, previous alpha 2.1, apron 0.9), and at 24 bytes a clock (a quarter of
  the R beats withheld) the read bus allows 2.134, which the test prints
  beside its rate. The R channel is busy on 97 % of the clocks. Source fills
  then take 406 clocks on average, as they queue behind the TNR reads. In its
  unit testbench the intake waits on the walk two tiles back.
* TNR with an NV12 camera source and an NV12 TNR frame (512x256, 1:1,
  200-cycle reads, a quarter of R beats withheld) reaches 2.84 pixels per
  clock at the top, after two attempts (2.81 with four apron tags, 2.84
  with eight) in a copy of ``tnr_perf`` run by hand, and ``tnr_perf_nv12``
  gives 2.847 at ae49664. A pixel reads
  6.34 bytes (830,560 bytes in 6,736 bursts), so the bus alone would allow
  about 3.8. The bursts average 123 bytes, because the previous frame's
  luma, chroma and alpha rows of a tile are 64, 96 and 128 bytes, and with
  at most 64 reads outstanding in the testbench memory and latencies of 200
  to 1,042 cycles the reads in flight set the rate. Reading the previous
  frame and alpha of two tiles per burst, or keeping rows across tile rows,
  would lengthen the bursts.
* Mesh warps: the whole block gives 2.042, 3.582 and 3.704 pixels per clock
  at spacings 1, 4 and 16 without read stalls (``perf_warp``), against 2.31,
  3.97 and 3.97 from the geometry engine's own testbench, which reads only
  the mesh. At spacing 1 the mesh and source reads fill the read bus; at 4
  and 16 the testbench memory's 64 reads in flight set the rate with 64Bx4
  lines. "Performance" in the interface specification states both columns.

Layout
------

``make pnr`` fails: the small input colour unit misses BC hold by 12.4 ps.
The other twelve runs meet both corners with no DRC violation. The input
colour unit, the resampler and the cache were laid out again on the
current RTL and settings; the other ten runs are of the netlists of
``make synth`` at cacb645, whose RTL is unchanged, and were not laid out
again after the later changes to ``pnr/config.mk``, which apply only to
those three units. ``make pnr`` has not been run whole on the current
commit. The design notes ("Layout") list every run and attempt.

* Input colour (``make pnr-small-in_color``), three attempts: the last
  meets setup (WC 65.9 ps) and misses BC hold by 12.4 ps, from the read
  pointer of a segment's wait FIFO into the address pins of its
  ``fakeregfile_64x64``, after hold repair that keeps 15 ps in hand. The
  attempt before it missed WC setup by 30.8 ps and BC hold by 1.6 ps. The
  macro Liberty has one corner, so the macro's own hold at BC is the
  typical figure. A fourth attempt was not made within the time of this
  round.
* The input colour unit and the resampler need hold padding of about their
  clock trees' insertion delay (530 to 800 ps at WC) on every flop that
  takes a port, because the layout constraints time the ports from the
  ideal clock edge. Both use the platform's ``HB`` hold buffers for it
  (``pnr/config.mk``), which the platform's own settings leave out. Their
  layouts take 14.7 to 16.3 GB at their peak.
* The resampler and the cache meet only with their new RTL (output and
  configuration registered at the resampler's ports, slot fields
  registered before the cache's stream sum). The cache meets WC setup by
  53.8 ps and BC hold by 6.9 ps.
* The small output colour unit meets both corners only with 80 ps of setup
  kept in hand during repair (``SETUP_SLACK_MARGIN``), because global
  routing made its clock tree about 60 ps later than placement had
  estimated.
* A layout run keeps only its reports, logs, final netlist, constraints and
  GDS; the stage databases are removed because the larger runs kept 15 to
  35 GB each; those of the largest run must still fit on the disk while it
  runs. The figures marked "not kept" in the design notes were lost with
  the run folders of that round before they were read.
* The routed netlists of this round have not been proved equal to the RTL
  (``make equiv-<build>-<unit>`` with ``EQUIV_NETLIST``), and ``make gate``
  has not been run on the current small-build netlist.
* The small blender (``make pnr-small-blender``) routes only because the
  flow reads a corrected copy of the ``fakeregfile_128x64`` LEF, whose VDD
  and VSS stripes on M4 are shortened by 0.048 um at each end to clear the
  signal pins by the 0.072 um that wide metal needs. The platform's own
  abstract breaks that rule at its pins, so a memory delivered with it
  would need the same change from its supplier before tape-out. ``make
  pnr`` lays the blender out at the large build's sizes.
* The macros have one Liberty view, at 0.7 V and 25 C, which both corners
  use. Paths through a macro are therefore not timed at the SS or FF
  corner of the macro itself.
* The FF library lacks the A-to-Y timing arc of ``XOR2x1``, ``XOR2x2``,
  ``XNOR2x1`` and ``XNOR2x2`` that the SS library has, so at BC no path
  through the A pin of these cells is timed, and their hold is unchecked
  there.
* The only DRC check is the router's own. The merged GDS holds the macros as
  empty cells, and no DRC or LVS deck was run on it.
* The layout netlist has fewer ports than the synthesis netlist, because the
  floorplan hook removes the ports that reach no cell.
* The layout constraints give each input its delay from the ideal clock
  edge, while after the clock tree the capturing flops see the propagated
  clock. An input path therefore gains the tree's insertion delay (300 to
  800 ps) in setup and loses it in hold. In the chip the flop that drives
  the input sits on the same tree, so setup of input cones is judged too
  kindly and hold too strictly. We found this by reasoning and have not
  measured it; the constraints stay as the requirements set them.
* Every unit is laid out alone, with its ports timed against a fifth of the
  period. The small build whole (about 4 million cells) is not laid out,
  because it would need about 60 GB. No layout joins the units, so the
  wires between them and the clock tree across the block are not timed.

Not built yet
-------------

* The strip path's open review cases (rows 17 to 24 of the design review)
  have run only as far as the rows above show: the band-height rule and the
  start-of-pass cost with 10 taps are in the rate rows, the end of the row
  walk at 4:1 in ``strip_random`` and ``perf_strip_down``, rows that no tap
  reads stay on the footprint path except beside a 10-tap axis, FP16
  warnings per tap pass in ``strip_fp16_untapped`` and ``strip_fp16_reach``,
  and the cache
  budget of four 10-tap layers is not measured apart from the rate rows.
* The resampler's pass-order merge has no mutant row. The fourth draw (M57
  to M66) put rows on the source-row walk, items, request merge and record
  expander, and the strip lines of the geometry setup and of the engine's
  top level.
* While both paths exist, each keeps its own coefficient stores (the strip
  path's ``afl_rsmp_phase_coef`` beside the footprint path's
  ``afl_rsmp_setup`` and ``afl_rsmp_coef``); only the default-row lookup is
  shared, in ``afl_rsmp_pkg``. The three strip-path unit testbenches also
  repeat their stimulus and checking code rather than sharing it, and
  ``tb_afl_resampler`` repeats parts of ``tb_afl_rsmp_strip_path`` and
  ``tb_afl_rsmp_horiz``. ``afl_geom_setup`` and ``afl_geom_strip_walk`` each
  keep their own tap-count, step and clamp functions, which belong in
  ``afl_geom_pkg``; the duplicates tool lists both pairs. The tap
  count of a filter length is now ``filter_taps`` in ``afl_pkg``, which the
  record expander calls, but ``afl_geom_fp``, ``afl_geom_setup``,
  ``afl_geom_strip_walk`` and ``afl_unpack_fmt`` still keep copies of their
  own. The
  unpack chroma row writes its vertical and horizontal ``afl_mul`` places
  as two loops of the same shape, and the test runner, the formal order
  and the mutant runner each read their time tables with the same few
  lines. In the pipelined colour arithmetic the duplicates tool lists
  the tone map unit test's curve loader, which repeats that of
  ``tb_afl_lut_lane``, the fixed matrix's four partial product places
  written out one by one, and repeated segment-add shapes inside
  ``afl_lut_lane``. They were left as they are.

Not tested
----------

These features of the requirements have no top-level row that checks them,
or are seen only through a rate:

* The geometry target (positions within 1/64 pixel for 99.9 % of a
  4096x2160 destination) is measured only by the unit testbench
  ``tb_afl_geom_warp``. The top-level warp rows compare the block with the
  reference model bit for bit on small frames.
* The read path's 32 bursts in flight are not counted at the top level. The
  memory model logs the most reads it saw in flight, and ``perf_shapes``
  shows the rate that needs them, but no row fails on the count.
* The 8x5 footprint a clock, the stalls under strong minification and the
  double-buffered tile accumulators are seen only in the rates of
  ``perf_scale``, ``perf_tap10``, ``perf_scale_narrow`` and
  ``perf_4layer``. Below 1:1 those rows have no pass rule.
* ``perf_strip_4layer`` has run only with 256Bx1 lines (design review row
  23), and ``tb_afl_rsmp_strip`` does not count clocks per pass (row 17).
* A surface shared by two slots with one cache way per shape, and the rates
  of warps of planar YUV sources.

``config_reserved``, ``queue_status`` and ``warp_mesh_wide`` close three
earlier gaps: the reserved codes and colour chain rules that no test
provoked, QUEUE_STATUS.ACTIVE and ABORTING while set, and mesh spacings of
32 to 128 pixels. They passed at ad0176f and run only in ``make regress``.

Netlists
--------

* The unpack and CUPS unit at the small build's sizes is proved with its
  510 ``afl_mul`` places as black boxes, each proved alone first (the unit
  in 845 s at 4.7 GB, the whole target in 20 minutes, at a53248a). Before
  the products were moved into ``afl_mul`` its flat proof gave no answer in
  1,187 s. The large build's unpack unit has not been run with kept
  multipliers.
* A proof with kept modules as black boxes runs without hints, because the
  synthesis stages hold those modules flat.
* Routed netlists, gate-level runs and layouts of netlists with kept
  ``afl_mul`` modules have not been tried. For a flat netlist,
  ``EQUIV_BOXES=`` gives the flat proof.
* The geometry unit (235,876 cells) is proved only with a memory limit of
  12 GB (``EQUIV_MEMORY_GB=12``), where it peaked at 9.9 GB in 759 s. With
  the default of 6 GB it gives no answer, so ``make equiv-large-geom`` needs
  that setting and a machine with the room.
* The output colour unit (487,210 cells) has no equivalence proof. Without
  a reset its run ended after 1,599 s without an answer, having found no
  relation between the registers. With the reset named
  (``EQUIV_RESET=rst_n=0``, 2 clocks) it still found none and ended at its
  wall limit of 780 s. A longer run with the reset has not been tried.
* The routed netlist of the large TNR unit (second layout attempt) gave no
  answer: ``make equiv-large-tnr EQUIV_NETLIST=<its 6_final.v>
  EQUIV_NAME=routed`` with a limit of 1,440 s, eight threads and 18 GB
  ended after 1,169 s at 6.3 GB having found no relation between the
  registers (105,837 in the RTL, 89,935 in the netlist). Its synthesis run
  wrote no stages, so the proof ran without hints, and no reset was named.
  A run on a synthesis with stages (``SYNTH_STAGES=1``) and the reset named
  has not been tried.
* The resampler, input colour and TNR units have no equivalence proof, and
  neither does the small build whole (3,748,446 cells), whose synthesis run
  wrote no stages. Their small-build netlists now have stages
  (``make synth-small-<unit> SYNTH_STAGES=1`` at ad0176f), but no proof was
  run on them.
* The input colour unit and the small build keep ``afl_ram_nr1w`` as a
  module of its own in synthesis, built once for every copy, and with it
  ``afl_mul`` is built once per parameter set rather than in place. No
  proof of either has been run.
* Eight routed netlists are proved: the read DMA, tile scheduler, chroma
  windows and write DMA of the large build, and the blender, geometry,
  front end and surface cache of the small build. The small output colour
  unit's routed netlist (first attempt) gave no answer at 1,800 s and at
  3,600 s, with about 1,200 compare points open, all in the top bits of its
  36-bit colour matrix products. Its synthesized netlist also gave no answer
  at 1,800 s on the same registers. The second, passing attempt's netlist
  was not tried. The routed TNR netlist was not tried either.
* Four of the proved units (write DMA, blender, front end and surface
  cache) hold an x constant in the RTL, so their proofs let an x of the RTL
  take any value in the netlist. Only the write DMA was also proved without
  that freedom.
* The gate-level runs are functional only, with no delays and no timing
  checks, and cover two short rows of the small build (and ``blit_1layer``
  once). The large build's units are not simulated as netlists. A run holds
  5 to 7 GB, so ``make gate`` stays outside CI.

Formal proofs
-------------

* The miss tracker is proved with two entries on the 256-bit bus only. The
  128-bit bus's pair queue, which sets the small build's answer bound, is
  checked by the bound checker in simulation but not proved.
* The tracker's fill rules (a fill beat reaches the one line waiting, each
  word once, ``line_done`` on the last word and one clock after the bus's
  last beat) are checked only to 8 clocks in ``make formal`` (``rd_tracker``
  task ``fill_large``). The same rules with induction lemmas
  (``fill_proof_large``) pass the base case, but the induction step was still
  running after 12 minutes, so it is left out.
* Two more tracker properties are left out of ``make formal`` undecided:
  the answer bound counted from the fill request when the bus takes an AR
  within 2 clocks and returns a burst within 8 (``bound_large``, stopped
  after 20 minutes of PDR), and that every fill beat carries the data of its
  own address (``data_large``, stopped after 5 minutes of PDR).
* The read DMA's ID rule is checked to 12 clocks only (``rd_dma``). Its
  client IDs rest on the assumption that a client never reuses its own tag
  before the last beat of that tag.
* ``make formal`` took about nine minutes of wall time (549 s) on the shared
  machine under heavy load, against an aim of about three. The front end's
  proofs carry the whole 45,000-bit descriptor bank through preparation and
  induction, and the write gather's PDR proofs take four to nine minutes.

Weaknesses found by reasoning or review
---------------------------------------

* The strip path's rates were taken in two attempts: the path itself, and
  then a geometry engine that hands a pass's context to the destination
  walk, the request order and the source-row walk each in its own clock, so
  that the row walk of the next pass starts while the current pass still
  sends its items. Before the second attempt the 1- and 5-tap passes ran
  slower on the strip path than on the footprint path (``perf_4layer`` 1.921
  against 3.951), and they stayed on the footprint path until it landed.
  With every separable pass on the strip path ``perf_4layer`` gives 3.739
  (3.951 on the footprint path) and ``perf_scale`` 3.804 (3.894). The
  10-tap passes at 1:1 and every transposed pass stay below 3.5. The causes
  we know are listed below: the read bus and line overfetch of downscales,
  and the start of a 10-tap pass, which waits for the ring.
* ``tnr_output_color`` covers ``TnrSrcSel`` OCSC0, OETF and OCSC1 with the
  output colour stages on, with ARGB8 and A2R10G10B10 sources only.
* "Table loading" says that no table word is written after the cycle of
  the error response or of the abort. The loader's cancel comes from the
  registered response, so it may still write words for a few cycles after
  the response reached the port. Tables are internal and a cancelled job
  never uses them, so nothing at the ports shows it, and no test checks it.
* The table-read bound of 16 cycles is checked at the top with ``arready``
  always high. Up to four table ARs can wait behind one that ``arready``
  holds (the reader's request register, the read DMA's client skid buffer
  and its AR skid buffer), which the specification allows; that count is
  from reading the RTL and is not measured.
* Cases 5 and 6 of ``strip_fp16_untapped`` place specials under the taps of
  lanes filled at the far edge of a downscale. On that geometry the fill
  rule before and after its correction to pixel edges fills the same lanes,
  so the case does not tell them apart; ``fill_edges`` and the geometry
  unit tests do.

* After an abort or error, passes already issued (up to two tiles ahead) still
  read their sources before the job completes, which delays the next job by a
  few thousand cycles.
* The resampler's footprint path filters every lane from its own block:
  480 multipliers of 20 x 10 bits and five copies of the first five
  coefficients of the override store in the large build. Unpack holds about 68,000 flops, mostly three chroma row engines.
  Input colour is 283,145 um2 with 301,686 flops (at ae49664), about a
  quarter of the large build, mostly LUT flop arrays read by four lanes. Its six shorter stage
  delays (5 to 8 clocks) are still flop chains carrying the whole quad.
* The ring hangs if the horizontal stage writes
  bands of more than 13 - N rows for N vertical taps or a quad hands back
  rows late (see "Strip buffer" in the design document). The ring does not
  know the tap count of the pass being written, so it cannot refuse such a
  band; its checker only fails the run in the clock in which the hang
  begins (``a_no_deadlock``).
* A strip pass at 4:1 is held by the read bus, not by the strip path. In
  ``perf_strip_down`` with 5 taps the bus returns a beat in 71.6 % of clocks
  of the 75 % the memory model allows, and the read tracker holds 30.6 of
  its 32 entries on average. The rate stays near 80 % of the bound because
  the pass reads 2,569 lines of 256 bytes for a 2,048-line source: a pass's
  window of 260 columns seldom starts on a line boundary, so each of its rows
  takes five lines. With 10 taps at 2:1 the bus is as busy (72.4 % of
  clocks) and the job reads 3,487 lines for the same source, so it reaches
  59.3 % of the bound: a pass's window of 137 columns takes three or four
  lines per row, and its 73 rows overlap the next tile row's by nine.
* A 10-tap pass cannot start its vertical stage until the pass before has
  handed back its last rows, because the ring of twelve rows holds only one
  pass's ten tap rows. Its first line then waits for five bands of two rows
  after the previous pass's last quad. We found this by reasoning and did not
  measure it apart from the other losses of ``perf_strip_yuv``.
* ``perf_4layer`` and ``yuv_perf_4layer`` build their layers with
  ``PxlgFilterBypassEn`` set, the job builder's slot default, so their
  figures are one-tap rates. ``perf_strip_4layer`` and ``perf_strip_yuv``
  measure the same frames with 5 and 10 taps.
* When two slots share a surface in the strip tests, they also share its
  format and padded size; surfaces shared at different padded sizes are
  only in ``shared_surface_sizes``. In ``strip_random``,
  FP16 sources hold finite values only, and Inf and NaN come in
  ``strip_fp16``. ``strip_yuv`` runs 8-bit formats (large build) and 12-bit
  formats (small build) in CI, and 10- and 16-bit formats only in the
  ``regress`` rows.
* After an abort, a bus error or a reset the strip tests check only that no
  output byte was written twice and that nothing outside the target changed,
  because the specification leaves the target undefined.
* ``strip_phase_sets``, ``strip_plane_edges``, ``strip_boxes``,
  ``strip_mixed_paths``, ``strip_abort_mixed``, ``strip_far_window``,
  ``strip_yuv_edges`` and ``perf_scale_narrow``
  were written and run while every scale pass still took the footprint
  path, so they have not yet met the strip path. ``strip_fp16_untapped``
  and ``strip_fp16_reach`` place their Inf and NaN values with the model's
  own tap positions, and they fail when the model sees any of them, so a
  wrong placement shows as a failure, not as a pass. ``perf_scale_narrow``
  has no target, because no
  rate is stated for 1 and 2 taps below 1:1.
* ``dv/tests/strip_stall.py`` finds the tag-stage stall share in the run's
  ``log.txt``, which the test runner writes into the run's folder, and it
  takes the first tag-stage ``STALL`` line after each ``STRIP_DOWN`` line.
* The strip ring keeps 71,712 bits in flops (pixels and their FP16 flags),
  the record expander adds 600 bits of flag windows, and a 16 x 24-bit FIFO
  sits beside the horizontal stage. Each quad's read goes
  through ten 12-to-1 selectors of 320 bits in the large build. The
  horizontal stage keeps 12,800 bits of windows and picks every lane's ten
  taps from 32 columns, 80 selectors of 80 bits. Behind the lookup its
  plans carry ten coefficients for each of eight lanes (857 bits). The
  coefficient lookup keeps nine copies of every slot's scaler table (27
  RAMs) in the large build, beside the footprint path's five.
* Tile origins that are not a multiple of PPC reach the strip path in the
  unit testbenches of the geometry engine, the source-row walk and the
  resampler. No top-level row yet places a strip pass on a target whose
  left or top edge is off the PPC grid.
* A polyphase pass with a 10-tap axis runs on the strip path even when its
  other axis has one or two taps at a larger step, because the footprint
  path has no 10-tap filter. Such a pass walks every source row of its
  window, including rows no tap reads (design review row 21).
* The source-row walk and the item stream work out each strip pass's window
  of rows separately, from the same rule. Only the geometry checker compares
  them (``a_walk_rows``, the bands' rows against the items' ``rows`` at each
  strip pass's last record), so in silicon a mismatch would shift every
  later pass's rows.
* With transpose, a 10-tap vertical filter reads every lane on its own, so a
  1:1 quad with 10x10 taps is 16 footprint records (0.25 pixels per clock in
  ``tb_afl_geom``).
* Nothing checks exactly that the rows written for a strip pass equal the
  rows its quads count, because segment records carry no pass boundary.
  ``a_pass_rows`` only requires each pass to end where a band ended, so a
  walk that writes whole bands too many or too few for a pass is caught at
  a later pass boundary that falls inside a band, or not at all.
* The record expander holds a segment record until all its plans have gone,
  one band row a clock, and both of its outputs have taken it. A record's
  footprint (3,200 bits in the large build) is held once in the expander
  and once in the horizontal stage's input buffer.
* Planar YUV 4:4:4 outputs at 10, 12 and 16 bits written with
  ``OutTranspose`` run at about 0.92 of the drain rate when the target's rows
  do not start on a 16-pixel boundary (3,051 cycles for 2,820 quads in the
  output colour unit testbench): each tile row ends in partial words in all
  three planes, and the write client takes one word a clock.
* A subsampled YUV output never writes the last memory column of an
  odd-width image (nor, for 4:2:0, the last row of an odd-height image),
  because the even-corner rule keeps chroma pairs inside one tile.
* The YUV filter tests (``yuv_poly``, ``yuv_conv_bypass``, ``yuv_warp``)
  spread their settings over the formats, so each format meets two of the
  eight polyphase settings and two of the three warp modes. The rates of
  planar YUV warps are not measured. ``out_yuv_ffmpeg`` compares the top n
  bits of each sample, as ffmpeg widens 8- to 12-bit samples by a shift. TNR
  rounding mode 3 is run only in one row of ``out_write_weights``.
* The curve stores of input colour have a copy address and read request
  register per store pair, but the table-write address and flag from the
  curve capture still reach all sixteen stores. The estimate assumes layout
  buffers these nets. The mesh point buffer's write enable and address now
  come from a register per bank (-1,967 ps in the geometry netlist figure
  before the change). At ae49664 the geometry netlist figure is -302 ps, on
  the mesh fetch's plan FIFO, and the point buffers' read addresses follow
  at -215 ps. The lookup of those registers starts from the
  mesh client's response tag as it arrives, a path the response register
  used to cut, and the write data register still drives all four banks.
* The three latency FIFOs of the cache take their read enables from the
  downstream ready through logic, as the single FIFO did.
* The APB write selects are decoded in the setup phase and used in the
  access phase, which relies on APB holding ``paddr`` between the two, as
  the protocol requires. The front end's checker asserts it, so a bus that
  breaks the rule fails simulation but is not otherwise handled.
* TNR's window RAMs take about 930 Kbit against the plan's 150 K. The
  previous frame's chroma adds 12 RAMs (324 Kbit), split by plane and word
  parity so that a quad's chroma in two neighbouring words is read in one
  clock. They hold FP16 frames' second half-rows as well.
* On a subsampled x axis, every chroma row of a YUV previous frame is read
  with one word more than the tile's own chroma, except in the last tile of
  a row, because the upsampler reaches one chroma column into the next tile.
  For NV12 that is 0.25 bytes a pixel of re-read words.
* The previous frame's chroma has eight read tags, so the 19 chroma rows
  of an NV12 tile take about three latencies.
* An FP16 TNR frame fills one word of the TNR client every clock, so the
  unit's rate with FP16 frames depends on the write channel taking one
  segment a clock (not measured).
* ``tb_afl_tnr`` checks every TNR frame format in small frames (70x36 with
  random siting, one YUV code in five by default and all with
  ``+all_formats``); the top-level rows cover them only as the verifier's
  model does.
* The TNR format chains copy an ARGB8 camera with the colour stages off, so a
  YUV TNR frame carries G, B and R as Y, U and V; no chain converts through
  OCSC1. Every chain keeps one siting from frame to frame, and the stochastic
  codes come from the same noise hash the model uses for the main output,
  checked on its own only against the two examples of the specification.
* The error rows put the previous-frame error on a chroma plane and the TNR
  frame write error on a chroma plane; luma-plane errors of YUV frames are
  not run.
* The input colour unit testbench loads tone curves and starts one job per
  round of its tone-map phase, but never loads an EOTF curve, so the EOTF
  half of the curve store and its prefetch are exercised only by the
  top-level colour tests (mutant M40 is caught by ``color_table_abort``).
  Its YUV-to-RGB matrix's 20-bit saturation with negative chroma is not
  driven either. The wider LMS to RGB
  accumulator matters only for rounding ties and results of 2^33 or more, so
  only ``tb_afl_mat34`` notices its removal.
* ``out_write_weights`` no longer judges the runs of grants it sees on AW
  after a stall, because the bus does not show which clients have a burst
  ready. With the TNR edge registers, seed 2 of the large build showed the
  output client taking 8 bursts in a row at weight 1 after the stall that
  ended in cycle 47,174. A trace of the arbiter's requests showed that
  neither TNR nor alpha had a burst during that stall or during any of those
  grants (TNR had written every tile it had received, and the tap offered no
  quad while the output was stalled). The share rule and the order of turns
  are asserted on the arbiter's requests by ``afl_arb_wrr_chk``
  (``a_share_limit``, ``a_grant_order``) in every run, and mutants M68 and
  M69 show that the checker catches a turn one grant too long and a turn
  passed backwards. The test now prints the runs and still requires one
  stall followed by runs of all three clients. Its stalls create little
  contention: during the traced stall only the output client was eligible
  for 2,000 cycles, and in the small build only one client is active, so
  contention at the top is exercised mainly by the TNR rows.
* The colour arithmetic's new pipeline is compared bit for bit with the
  reference model in ``tb_afl_mat34``, ``tb_afl_lut_lane`` and the new
  ``tb_afl_in_color_tone`` (random operands and their corner values, every
  parameter set in the design), and each block was also compared with a
  frozen copy of the earlier RTL outside the repository. Three limits of the
  blocks lie outside what any job can give them, and the model and the RTL
  differ there. The LMS to RGB matrix with ``WIDE_INPUT`` gives an infinity
  of the wrong sign when inputs near 2^20 meet the largest coefficients,
  because its 101-bit sum wraps, while the direct inverse PQ scaling keeps
  its inputs below 524,032. The LUT lane's light address does not follow
  U = floor(m F) for finite inputs of 65520 and more (x = 5.2e8 with F = 8
  reads the curve's end although U is below 2^32), while both matrices in
  front of a light address give an infinity from 65520 on. The float
  matrices do not follow the model for FP32 subnormal inputs, which no stage
  produces. The unit rows now draw inputs inside those ranges.
* The input colour unit registers its slot settings, ``job_start`` and
  ``job_active`` where they enter, so it sees each job one clock late. That
  is safe only while no quad is in the unit at a job start, which the
  unit's checker asserts (``a_empty_at_start``). The gap inverses of the
  tone map are now ready 28 clocks after the start.
* The resampler registers the whole configuration port where it enters,
  so it too sees each job one clock late, and relies on no request being in
  the unit at a job start. Its checker does not assert this yet.
* Output colour registers its output settings and TNR enable where they
  enter, and its job constants (threshold, lane steps, run start) a clock
  after that, so it too relies on no quad being in the unit in the first
  clocks of a job. Its checker does not assert this yet.
* Informal fault trials on copies of the new colour blocks (outside the
  project, not mutant rows) left some one-line faults uncaught by the unit
  rows: loop bounds, and changes that gave no output difference in range
  over 400,000 random vectors per parameter set. Two survivors on line 30 of
  ``afl_quotient`` were not shown to be equivalent. None of the new lines
  has a row in ``dv/mutants/table.txt`` yet, and the new colour unit
  testbenches are not in the coverage rows.
* ``color_random`` (large, seed 1) used to kill mutants M34 and M40 and no
  longer reaches either fault: its six jobs match the model with both. The
  cause was not looked into; the two rows now name ``color_curve_change``.
* Mutant M43 (TNR walk) is waived: it differs only when a job start or a
  one-clock reset meets a quad in the walk's address stage, which the front
  end and the reset rule never give. M39 is proved equivalent by eqy in about
  seven processor-minutes on a loaded machine, the longest row of
  ``make mutants``.
* Mutant M50 (strip path, horizontal stage) survives and is waived. It
  changes the column given to a tap past the 32-column window, and such a
  tap always has a zero coefficient, so no test sees it. That rests on the
  plans keeping every tap of a result inside the window, which
  ``a_plan_taps_inside`` in the horizontal stage's checker now asserts.
  Plans with ``one`` are left out, because they carry the filter's
  coefficients past the window while the stage passes tap 0 through. M50
  still survives with the assertion, because its fault is inside the stage
  and the assertion watches the plans that enter it.
* CI time: ``.ci/run`` from a fresh clone of c780fdc with an empty HOME on
  8 cores, with nothing else running, passed with a test command of 855 s
  (``make test`` 436 s, ``make coverage`` 283 s, ``make mutants`` 77 s,
  ``make formal`` 34 s). A run with two jobs has not been measured;
  ``dv/ci_budget.py`` gives 3,071 s for it from the recorded row times.
  In that run the small build's geometry engine was at 88.0 % of its
  branches, and every other unit of both builds at 90 % or more.
* ``make regress`` at 76b3609 (the landed RTL) ran 374 rows: 366 passed
  and the eight known-failing rate rows failed as known, and the mutant
  proofs of M39, M47 and M55 were proved equivalent, in 1,811 s of wall
  clock with 8 jobs on an otherwise idle machine. The commits after it
  change documents, the test plan and the coverage rows.
* To fit CI's time these rows run only in ``make regress``, each feature
  keeping a CI row (``dv/tests/README.rst``): the known-failing rate rows,
  ``perf_warp``, ``perf_warp_yuv``, ``perf_tap10``, ``perf_scale_narrow``,
  ``perf_shapes``, ``color_curves_4layer`` and ``tnr_perf`` (whose targets'
  figures now come from ``make regress``), and ``strip_random``,
  ``strip_phase_sets``, ``strip_plane_edges``, ``strip_boxes``,
  ``strip_fp16``, ``strip_yuv_edges``, ``strip_mixed_paths`` and
  ``tnr_output_color``.
* ``reset_traffic`` (large build) hits the cover point bin
  ``cg_moment.moment_x_traffic.reset_x_reads_and_writes``, a reset while
  reads and writes are both outstanding, in every ``make coverage`` run since
  one run missed it. Its listing in ``dv/coverage/exclusions.txt`` is
  removed. Why that one run missed it was not found.
* In that run these units stayed under 90 % of their branches: geometry
  (88.7 %) in the large build, and geometry (83.8 %), resampler (89.4 %) and
  unpack (85.2 %) in the small build, all reworked for the strip path. We
  measured each build again on the RTL of ae49664, after the strip routing
  change, with ``make coverage TESTS=':small:'`` and
  ``make coverage TESTS=':large:'`` at two jobs, first on the rows of the
  time and then on the rows of 80fd24a. Each half reports the other build's
  data as missing, so only its own build's table counts. The first small run
  had no ffmpeg on the machine and lost ``yuv_formats``, which we ran again
  with ffmpeg and merged through ``dv/coverage/report.py``.

  ========== ===== ================ ===============
  unit       build branches before  branches after
  ========== ===== ================ ===============
  geom       small 86.5 %           88.0 %
  resampler  small 90.9 %           98.5 %
  unpack     small 85.9 %           93.7 %
  geom       large 91.4 %           91.4 %
  resampler  large 89.8 %           97.0 %
  unpack     large 90.1 %           93.0 %
  ========== ===== ================ ===============

  The small build went from 93.4 % to 94.9 % of its branches (97.3 % of
  lines) and the large build from 94.1 % to 94.7 % (97.1 % of lines). The
  small build's rows gained ``filter_sweep``, ``scale_bypass``,
  ``scale_conv``, ``scale_fp16``, ``yuv_warp_planar``, the new test
  ``unpack_widen_saturate`` and ``tb_afl_geom``, and the large build's
  gained ``yuv_formats`` and ``unpack_widen_saturate``. Together they add
  about 150 s of processor time. ``yuv_formats`` is the only large-build row
  we found that stalls the resampler's block pipeline, which alone is 19
  branches.
* Small-build geometry stays under 90 %, and no test can raise it, because
  none of its 60 missed branches can be hit. 41 of them are case items and
  if arms whose statement is a ``return`` inside a function, such as the
  arms of ``tap_count`` in ``afl_geom_setup``. Verilator 5.052 never counts
  those arms, although the functions run every clock. A ten-line module with
  one case written with returns and the same case written with assignments
  shows every arm of the first at zero and every arm of the second hit. The
  same goes for 3 of the resampler's 4 missed branches (``afl_rsmp_setup``,
  lines 87 to 89) and all 9 of unpack's, and in the large build for 12
  missed branches of output colour and 15 of TNR, among them the case arms
  that an earlier item put down to functions that nothing calls. In all, 69
  branches of the small build and 86 of the large build are such arms. The
  other 19 cannot be reached in the small build:

  * ``afl_geom_persp`` lines 102 and 103 and ``afl_geom_strip_walk`` line
    503 select by lane or by PPC, and the small build has two lanes.
  * The split pairs of ``afl_geom_strip_walk`` (lines 565, 566, 651, 653,
    695, 698, 721, 723, 801 and 802, twelve branches) need the first taps
    of a pair's lanes to span more than 25 columns less the horizontal
    taps. Four lanes at steps of at most 4.0 span 12 columns at most,
    against at least 15, so only the large build's eight-lane pairs split.
  * Lines 691, 692, 828 and 852 of the same module handle a strip pass with
    no walked rows. The setup walks at least one row of any source box, and
    the scheduler's checker asserts that no pass box is empty.

  So small-build geometry can reach 442 of 502 branches (88.0 %), which
  the rows now do. Reaching 90 % needs either the functions written with a
  single ``return`` at their end, which is an RTL change, or exclusions for
  these arms. Neither was made here.
* In both builds the ``take`` arm of line 104 of ``afl_rsmp_horiz``, for
  band rows after the first, cannot be hit, because ``afl_rsmp_expand`` sets
  ``take`` only on the first band row of a record. The large build's
  resampler also misses the FP16 edge enhancement limits (lines 397, 398 and
  420 of ``afl_rsmp_block``), which ``scale_fp16`` reaches in the small
  build.
* On the loaded machine the simulator restarted the longest rate rows from
  the beginning after an internal fault (``tools/README.rst``), which more
  than doubled their processor time. ``perf_strip_4layer`` with 10 taps then
  ran into its 3,600 s limit. It is a known failure already, so the run
  counts it as such, but a time-out there is not a measured rate.
* These checks run only in ``make regress``, because their rows are long
  and no shorter row of the same test exists: the TNR chain on every TNR
  format (``tnr_model_chain``), curves changed between jobs
  (``color_curve_change``), random write weights with TNR
  (``out_write_weights`` in the large build), NV12 and P010 in padded planes
  (``yuv_partial_420``), the cache with one way left to a slot
  (``cache_one_way``), FP16 through the 1, 2 and 5-tap filters and transpose
  with 5 taps (``scale_fp16``, ``scale_transpose``), NaN curve entries
  (``color_nan_payload``), ``OutGInputU16`` with TNR (``color_u16_tnr``), the
  OETF mirror (``color_oetf_mirror``), the report order of a queued failing
  job (``queued_config_error_order``), 10 taps on one axis only
  (``tap10_scale``), the corners of the direct transfer stages
  (``color_direct_corners``), the colour stage ladder
  (``color_stage_ladder``), each TNR option alone (``tnr_power_save``,
  ``tnr_legacy``, ``tnr_alpha_smooth``, ``tnr_fast_recover``, which CI runs
  only in combination in ``tnr_option_chain``), and the NV12 job with
  hand-worked values and the YUV configuration codes of ``yuv_smoke`` and
  ``yuv_config``. The testbench's whole-top runs under Verilator also moved
  to ``make regress``.
* These rows also run only in ``make regress`` now, to fit CI's time. Each
  feature keeps a CI row elsewhere: the abort, read error and reset of
  strip-path jobs (``strip_abort_error``, ``strip_reset``; CI keeps
  ``abort``, ``bus_error_read`` and ``reset_traffic``), transpose with every
  input flip at 10 taps (``tap10_orient``; ``scale_taps`` and
  ``strip_random`` draw transpose and flips), FP16 through 10 taps
  (``tap10_fp16``; ``strip_fp16`` runs its value families), the large
  build's ``filter_sweep`` (so the mesh warp under each filter runs in CI
  only through ``warp_mesh``), the small build's ``strip_random``, the large
  build's ``strip_yuv`` and ``config_checks``, the second seed of
  ``tnr_format_chain``, the abort and reset moments of TNR reads and of the
  large build's writes (``tnr_moments``, ``bus_moments``; CI keeps
  ``tnr_abort_errors``, ``tnr_reset`` and the small build's ``bus_moments``,
  and ``make coverage`` runs both rows), YUV warps with the filter bypassed
  (``yuv_warp_bypass``, also in ``make coverage``) and the short NV12 warp
  rate row of ``perf_yuv_4layer`` (``perf_warp_yuv`` keeps NV12 warps with
  both chroma filters in CI). A CI row of ``tnr_output_color`` on seed 2 that
  repeated a ``regress`` row was dropped.
* Several tests run in CI only in a short row that takes part of their
  cases or a smaller frame (listed in "Rows in CI" of "Top-level tests").
  The rest of their cases run only in ``make regress``: seven of the nine
  aborts between passes and three of the five read errors
  (``abort_mid_tile``, ``bus_error_mid_tile``), the third and fourth frames
  of the transposed TNR chain and all of ``tnr_transpose``, the colour table
  abort and error on a 128x64 frame, 34 of the 42 ``out_partial`` jobs, 18 of
  the 24 YUV outputs read back by ffmpeg, every YUV job of ``yuv_poly``,
  ``yuv_conv_bypass`` and ``yuv_warp`` beyond the three or four of their
  short rows, six of the ten coefficient table jobs of ``tap10_override``,
  seven of the twelve source edge jobs of ``tap10_edges`` (the fractional
  corners among them), and the four-layer NV12 rates with warps and 2-tap
  chroma (``perf_yuv_4layer``, on 512x256 and in a short 512x32 row).
* The simulator compiles the whole top again for every row, about 1.7 s of
  processor time. Its batch runs can share one compile, but they report the
  rows only at the end with one time limit for all, so the runner does not
  use them (``dv/README.rst``).
* A pass of only a few records (a pass box a few pixels wide) costs the
  walk about 14 clocks from its context to its first record, because the
  next pass's setup starts only when the walk takes the pass before it.
  After a pass of 40 records or more the gap is one or two clocks
  (``tb_afl_geom_strip_walk``, ``walk_gap_clocks_after_long_passes``).
* The walk sends an empty pass (one record without take or write) only for a
  source box without rows, which the configuration checks refuse, so only
  its unit testbench reaches that record.
