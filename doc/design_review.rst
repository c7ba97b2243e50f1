Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, working concrete cases through it. A second set
of cases came later from reading the plan against the requirements. Each row
gives the failing case, its severity, what we changed, the test or run
that covers it and its state. A row whose test does not exist yet says so;
those tests are also in the known issues. The states come from the last
``make regress`` (at ae49664) and the unit and synthesis runs named, and a
failing test is listed in ``dv/known_failures.txt`` and the known issues.

Tests are named as in ``dv/tests/tests.txt`` (top level) and by folder under
``dv/unit/`` (unit testbenches).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 22 19 14

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - state
   * - 1
     - Four 1:1 layers with their own EOTF and tone curves: copying a 1,025-entry tone curve one entry per cycle takes longer than a 512-cycle pass, so throughput drops to about 2 pixel-layers per clock.
     - high
     - Curve store eight entries wide, working sets written eight entries per clock and banked by entry index (at most 129 cycles per copy).
     - ``color_curves_4layer``: four 1:1 layers with their own EOTF and tone curves, 3.522 pixel-layers per clock.
     - passes (``make test``)
   * - 2
     - Slot 0's tone curve changes between jobs; a working set still tagged "slot 0" skips the copy and the next job uses the old curve.
     - high
     - Working-set tags are cleared at every job start.
     - ``color_curve_change``: back-to-back jobs where only slot 0's curves change; both outputs compared.
     - passes (``make regress``)
   * - 3
     - One tracker entry per burst keeps only 1 or 2 KB in flight for 32Bx8 and 64Bx4 lines, far below the 16 bytes per clock an ARGB8 layer needs at 200 cycles of latency.
     - high
     - A tracker entry is a whole line with up to eight bursts, ID ``{0, entry, burst}``, 9-bit ``arid``, 8 KB in flight for every shape.
     - ``dv/unit/rd_dma`` (every shape); AXI ID checker in every top-level test; ``perf_shapes``: one ARGB8 layer at 1:1 per line shape under 200-cycle latency and 25 % R stalls, at least 3.5 pixels per clock with each shape (3.746 with 32Bx8).
     - passes (``make test``)
   * - 4
     - With the set taken from the first word's bank, 128Bx2 and 64Bx4 lines reach only the even sets and two lines of one footprint can share a set, so a shape with one way waits on itself.
     - high
     - Per-shape set functions over all 16 sets, ``{way, word index XOR 1}`` placement for the upper half, at least one way per shape in use.
     - ``dv/unit/cache`` exhaustive placement and footprint check; ``cache_one_way`` (large and small), NV12 slots against one ARGB8 slot so that its shape gets one way.
     - passes (unit in ``make test``, ``cache_one_way`` in ``make regress``)
   * - 5
     - An NV12 warp with 5-tap vertical chroma upsampling needs six or seven chroma rows per quad, but one footprint has five.
     - high
     - The geometry engine derives the chroma window from the upsampler's reach and issues as many chroma reads as needed.
     - ``perf_yuv_4layer`` with an affine warp and 5-tap chroma, ``perf_warp_yuv``, ``yuv_warp`` and ``yuv_warp_planar`` (every YUV format, semi-planar and planar, under affine, perspective and mesh warps, 5-tap vertical chroma on half of the 4:2:0 jobs), the window-coverage assertions of the planes stage checker and ``dv/unit/unpack``.
     - passes (``perf_yuv_4layer`` and most ``yuv_warp`` rows in ``make regress``)
   * - 6
     - Multi-plane warps need two or three reads per quad, so NV12 warps run at 2.0 or 1.3 pixels per clock.
     - medium
     - Accepted; the rates are stated in the specification and the throughput target is for 1:1 and upscale.
     - ``perf_warp_yuv``: 1.830 pixels per clock with 2-tap chroma and 1.750 with 5-tap chroma, checked against 90 % of the stated 2.0; ``perf_yuv_4layer`` with a warp gives 2.013 and 1.898.
     - passes (``make test``)
   * - 7
     - Fetching mesh points only two grid rows ahead leaves 32 to 128 cycles at small spacings and every pass starts without mesh data.
     - medium
     - Mesh reads run at least 256 cycles of walk ahead, and the next pass's first rows are fetched during the current pass.
     - ``perf_warp`` at spacings 1, 4 and 16: 2.042, 3.582 and 3.704 pixels per clock, checked against 90 % of the whole-block rates that "Performance" states; passes at 4 and 16 do not wait on the mesh, spacing 1 waits throughout (stated). ``dv/unit/geom`` (``tb_afl_geom_warp``) reports the mesh rate per spacing.
     - passes (``make test``)
   * - 8
     - TNR with output flip or transpose receives the drain in output order, so its kept columns come from the wrong side.
     - high
     - TNR requires output flip and transpose off (configuration error TNR_CONFIG); rotation of a TNR job uses the slot's flip and transpose.
     - ``tnr_config`` (each output flip, output transpose, sub-frame and a smaller target give TNR_CONFIG); ``tnr_transpose`` (slot transpose with each flip combination on a TNR job); ``dv/unit/frontend`` configuration checks.
     - passes (``tnr_config`` in ``make test``, ``tnr_transpose`` in ``make regress``)
   * - 9
     - An apron write still unissued at abort is dropped and the tile below waits forever for its B response.
     - high
     - A dropped write releases its waiters as if its B had come (fence completion); a job completes only when the pipeline and TNR are empty and every response has returned.
     - ``tnr_abort_errors`` (aborts early and in the middle of a tile row while apron writes are in flight, then errors on each TNR read and write client, each followed by a good TNR job); ``tnr_reset``; ``dv/unit/wr_dma`` drop mode with fences.
     - passes (``make test``)
   * - 10
     - A 32Bx8 or 256Bx1 line at the bottom of an NV12 or P010 plane reads kilobytes past the buffer.
     - high
     - Fills are clipped to the plane's padded width and height; taps outside the source are clamped.
     - Guard regions of the memory model in every top-level test; ``yuv_partial_420`` and ``yuv_smoke`` (NV12 and P010 planes whose last chroma line is partial); ``dv/unit/cache`` fill clipping.
     - passes (``make regress``)
   * - 11
     - A DECERR on job B's prefetched descriptor stops healthy job A, and B may run on garbage.
     - high
     - Descriptor and table reads carry their job; an error fails that job before it becomes active.
     - ``desc_error_queued`` top-level test; ``dv/unit/frontend``.
     - passes (``make test``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 22 19 14

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - state
   * - 12
     - Two slots with the same base, pitch, bytes per pixel and line shape but different padded widths share a surface id; the narrower one fetches an edge line in part, and the wider one then hits that line and reads words that were never fetched.
     - high
     - Surface ids also compare the padded width and height, so only planes with identical fetch limits share lines.
     - ``shared_surface_sizes`` (widths 80 and 128 with 256Bx1 lines, heights 20 and 32 with 32Bx8 lines); ``dv/unit/cache`` shared-base case.
     - passes (``make test``)
   * - 13
     - Abort or bus error after two of four passes of a tile: the last pass never comes, the half-composed tile never drains, and the job or the next one hangs.
     - high
     - The scheduler finishes every pass of the tile it has started, then stops at the tile boundary; completion waits for every started tile to drain.
     - ``abort_mid_tile`` and ``bus_error_mid_tile`` (four passes per tile, abort or DECERR at several points, then a normal job); ``dv/unit/sched`` random stops.
     - passes (short rows in ``make test``, every case in ``make regress``)
   * - 14
     - A plane at 0x80000F80 with 256Bx1 lines: the first line crosses 4 KB, and if it is split the two bursts share the ID ``{0, entry, row}``.
     - high
     - Line rows are split at 4 KB; the low three ID bits number the bursts of the line (at most eight).
     - ``plane_4k_straddle`` (planes 32 to 128 bytes below 4 KB, every line shape); ``dv/unit/rd_dma``; AXI ID and 4 KB checkers in every top-level test.
     - passes (``make test``)
   * - 15
     - Reset with a write burst half sent: the interconnect still expects the remaining beats and takes the next job's data for them; a read from before reset can come back afterwards.
     - high
     - The specification requires the integrator to reset the interconnect side of both AXI ports with the block; the testbench memory drops every outstanding transaction in reset; software aborts before a block-only reset.
     - ``reset_traffic`` top-level test.
     - passes (``make test``)
   * - 16
     - A prefetched job's configuration error is reported while the job before it still runs; the driver retires the wrong job.
     - high
     - Reports follow doorbell order, and LAST_STATUS carries the job's sequence number.
     - ``queued_config_error_order`` and ``desc_error_queued``; ``dv/unit/frontend`` in-order reports.
     - passes (``desc_error_queued`` in ``make test``, ``queued_config_error_order`` in ``make regress``)

Strip-buffer resampler
----------------------

The strip path's plan ("Strip buffer" in the design document) was reviewed
in the same way by a reviewer who had not worked on it, with the ring,
horizontal stage and vertical stage built but not yet fed by the geometry
engine. The rows were written before the source-row walk was built, and their
tests now run with every separable polyphase pass on the strip path.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 22 19 14

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - state
   * - 17
     - 10x10 taps at 1:1 with bands of three rows: while a destination row is read the ring holds its ten tap rows, so a band of three cannot start until the row is done. The two stages take turns and a 64x32 pass takes about 890 clocks (2.3 pixels per clock); 2:1 in x only falls to about 68 % of its read bound.
     - high
     - A rate rule beside the deadlock rule: bands of at most 12 - N rows for N vertical taps, so a band fits while a whole destination row is held (two rows for 10 taps, five for the others).
     - ``perf_strip_4layer`` (seed 2) with 10x10 taps at 1:1 and 1.5x. A clock count per pass in ``tb_afl_rsmp_strip`` is not written.
     - fails, listed in the known issues: 1.695 pixel-layers per clock at 1:1 with 10 taps, 3.506 at 1.5x
   * - 18
     - Pass boundary with 10 taps: during a pass's last destination row only two rows of the next pass can be written, and eight more must follow before its first quad (about 72 clocks with bands of two), so four 10-tap layers reach at most about 3.51 pixel-layers per clock.
     - medium
     - State the start-of-pass cost in "Performance"; a faster fill of a pass's first rows if the measured rate misses.
     - ``perf_strip_4layer`` (seed 2) with 10x10 taps at 1:1.
     - fails, listed in the known issues: 1.695 pixel-layers per clock
   * - 19
     - 10 taps at 4:1 with a walk window of 32 x 4 + 9 rows: the taps reach only 134 rows, so the last quad's ``pass_last`` waits for three rows that would need a thirteenth ring slot, and the ring hangs although the stated deadlock conditions hold.
     - high
     - The walk ends at the highest clamped tap row of the pass's last destination row; this joins the deadlock rule, and a checker asserts at ``pass_last`` that the pass's rows minus the quad's lowest tap fit in twelve.
     - ``tb_afl_rsmp_strip`` (random passes of 1 to 10 taps at steps up to 4:1), ``strip_random`` (10 taps at steps up to 4:1) and ``perf_strip_down`` (10 taps at 4:1).
     - passes (``tb_afl_rsmp_strip`` and ``strip_random`` in ``make test``); ``perf_strip_down`` ends without a hang and fails only its rate rule
   * - 20
     - Transpose with ``SlotFlipX`` set and ``SlotFlipY`` clear: the write-up let the row walk descend with ``SlotFlipX`` under transpose, but "Source sampling" ties each flip to its source axis, so the output would be mirrored. With both flips set the two readings agree, which hides the fault.
     - high
     - The row walk descends exactly when ``SlotFlipY`` is set; the write-up is corrected.
     - ``strip_random`` draws transpose with random flips, ``strip_phase_sets`` runs each flip and transpose combination on every tap count, and ``strip_model`` checks the model's transposed offset with ``SlotFlipX`` alone.
     - passes (``make test``)
   * - 21
     - 1 tap at 4:1 (and 1 tap at 2:1, 2 taps at 4:1): the strip path walks every source row while the taps touch one row in four. The footprint path measured 1.279 and 2.636 pixels per clock there; reading every row caps them at 0.375 and 1.5.
     - medium
     - The row walk skips rows that no tap reads (the ring counts walked rows only), or such passes stay on the footprint path.
     - ``perf_scale_narrow``: one layer from a 512x256 source with 1 and 2 taps at 2:1 and 4:1, each rate beside the read-bus bound of its tapped rows and the bound if every row is read. Before the strip path joined the block it gave 2.320 and 0.991 pixels per clock with 1 tap and 1.319 and 0.565 with 2 taps (bounds 3.0, 1.5, 1.5 and 0.75). With the strip path in the block, where by the path rule only the 2-tap pass at 2:1 takes it, it gave 2.299, 1.000, 1.070 and 0.561.
     - passes (``make test``); no rate is stated for 1 and 2 taps below 1:1, so the row has no rate rule
   * - 22
     - FP16 slot at 2:1 with one tap and a NaN only in an untapped source row, or only under lanes cut by clear rectangles: segments carry no per-pixel liveness, so the strip path would raise UNPACK where the specification does not.
     - medium
     - Keep +Inf, -Inf and NaN flags per horizontal result in the ring (3 bits per sample); the vertical stage raises UNPACK from the tapped rows of covered, unfilled lanes only.
     - ``strip_fp16_untapped``: Inf and NaN only between the taps, under cleared lanes, under filled lanes, under a diagonal of clear rectangles and outside a sub-frame, with every WARN field compared with the model. ``tb_afl_resampler`` compares every UNPACK pulse of the vertical stage with its model, with random filled lanes.
     - passes in both builds (``make test`` and ``make regress``)
   * - 23
     - Four layers at 1:1 with 5 or 10 taps and 256Bx1 lines: a 10-tap tile touches about 492 lines and needs 328 of them resident in a 256-line cache, so at least about 7.4 bytes per pixel are fetched and the rate is capped near 3.25. The strip path reads the same lines as the footprint path and cannot lift this.
     - medium
     - Budget bytes per pixel per line shape with the apron in "Strip buffer", and pick the shape (or replacement) that fits four 10-tap layers, or list the target as read-bound.
     - ``perf_strip_4layer`` with 256Bx1 lines. Its other line shapes (``+shape=N``) have not been run on the strip path.
     - fails with 256Bx1 lines (known issues); other shapes not run
   * - 24
     - The plan's RAM table sized the strip buffer as 12 x 64 x 64 bits, but a strip sample is four 20-bit components, so the ring is 12 x 64 x 80 = 61,440 bits.
     - low
     - The design document sizes it at 80 bits a sample.
     - Synthesis of the strip path alone (``make synth-large-strip``).
     - run (``make synth-large-strip``): meets the clock with 1 ps to spare

The review also left these decisions open, and the path must settle them
before it joins the block: the source-row walk and the destination stream
must be independent pipelines, or the items of a strip pass that wait on
rows stall the walk that makes them; segments and footprint requests must
reach the cache in pass order without costing a read latency at each change
between strip and footprint passes; the merge back into pass order needs a
record of which path each pass took, counted in the pass credits; nothing
yet checks that the rows written for a pass equal the rows its quads count,
and a mismatch would shift every later pass until reset; on abort both
streams must finish every pass the row walk has begun; the blender's
read-after-write compare must compare pixels when column quads meet row
quads; whether the horizontal stage clamps columns or the walk relies on the
cache's edge replication; how bands of one or two rows drive the chroma
window reads; and whether the 85 % rule's bound counts the apron.
