Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason. Tests listed in ``dv/known_failures.txt`` are
reported by ``make test`` but do not fail it.

Failing tests
-------------

* ``perf_warp`` (large): a mesh warp without read stalls runs at 2.05, 3.24
  and 3.26 pixels per clock at spacings 1, 4 and 16, below 90 % of the 2.31,
  3.97 and 3.97 that "Performance" in the interface specification states
  (those were measured with the geometry engine's own testbench). Passes at
  spacing 4 and 16 do not wait on the mesh; the gap lies after the geometry
  engine and has not been traced.
* ``perf_warp_yuv`` (large): an NV12 warp with 2-tap vertical chroma gives
  1.78 pixels per clock with 25 % read stalls, below 90 % of the stated 2.0.
* ``perf_shapes`` (large): one ARGB8 layer at 1:1 (512x256, 200 cycles of
  read latency, 25 % R stalls, up to 256 reads accepted by the memory) gives
  3.497 pixels per clock with 32Bx8 lines, below 3.5, and 3.595 to 3.599 with
  the other three shapes. The figure counts the whole job, descriptor fetch
  and pipeline fill included; where the 32Bx8 shape loses its 3 % has not
  been traced.

Targets
-------

================================================ ============ ================================================ ==========================================
target                                           required     measured                                         make target
================================================ ============ ================================================ ==========================================
four ARGB8 layers at 1:1, 512x256                >= 3.5       3.721 pixel-layers per clock                     ``make test`` (perf_4layer)
four ARGB8 layers upscaled 1.5x with 5 taps      >= 3.5       3.709 pixel-layers per clock                     ``make test`` (perf_scale)
four NV12 layers at 1:1 / 2x upscale, 2 taps     >= 3.5       3.769 / 3.907 pixel-layers per clock             ``make test`` (yuv_perf_4layer)
four tone-mapped layers with their own curves    >= 3.5       3.522 pixel-layers per clock                     ``make test`` (color_curves_4layer)
accuracy, 10-bit codes within 1 / 2 codes        99.9 / 99.99 100.0000 % / 100.0000 % of 307,200 codes         ``make test`` (color_accuracy)
geometry, positions within 1/64 pixel            99.9 %       100.000 % perspective, affine and mesh           ``make test`` (tb_afl_geom_warp)
scale rate, 1:1 down to 2:1, any tap count       4 px/clk     5 taps: 2 px/clk at 2:1 (two footprints a quad)  ``make test`` (tb_afl_geom)
scale rate at 4:1                                >= 2 px/clk  5 taps: 1 px/clk (four footprints a quad)        ``make test`` (tb_afl_geom)
TNR at 1:1, keeping up with the drain            4 px/clk     3.61 in its unit testbench, 1.86 at the top      ``make test`` (tb_afl_tnr, tnr_perf)
600 MHz, unit by unit (synthesis estimate)       >= 0 ps      12 of 13 large units meet; see below             ``make synth``
================================================ ============ ================================================ ==========================================

* Synthesis: the geometry engine missed 1,666 ps by 86 ps in the full
  ``make synth`` run (perspective lane-step add); after two timing changes
  ``make synth-large-geom`` gives -1 ps, on the setup stage's first-position
  add. The small build taken whole gave -120 ps on the cache's way pick, on
  RTL without the colour stages; the way pick has since been rewritten and
  not synthesized again. The input and output colour rows of the synthesis
  table are from the RTL before the colour stages, because their runs did not
  finish in the time given. TNR meets the estimate (+28 ps) and had -474 ps in
  the netlist figure on its output-code stages, since registered and not
  synthesized again. Unpack meets the estimate (+15 ps) with -365 ps in the
  netlist figure.
* The 5-tap downscale rates and the missing 10-tap filters have one cause:
  the strip-buffer path is not built, so the geometry engine cuts a
  downscale quad into as many 8x5 footprints as its tap blocks need. Measured
  at the top level (``perf_scale``), one 5-tap layer downscales at 1.15
  pixels per clock at 2:1 and 0.30 at 4:1, because the source reads set the
  rate.
* TNR reads about 11 bytes a pixel at the top level, so a 1:1 TNR job is bound
  by the read bus; in its unit testbench the intake waits on the walk two
  tiles back.
* With 32Bx8 lines ``perf_4layer`` gives 2.52 pixel-layers per clock (run by
  hand with ``+line_shape=0``). Each 32Bx8 line row is a one-beat burst, and
  the testbench memory accepts at most 64 reads in flight.
* At 1:1 with 5 taps, four ARGB8 layers reach 1.89 pixel-layers per clock
  with 256Bx1 lines and 3.06 with 64Bx4 lines (runs by hand): the tile's
  two-pixel apron touches a third 256-byte line in every row, and four
  layers' lines overflow the cache's 256.

Not built yet
-------------

* 10-tap polyphase filters and the resampler's strip-buffer path. A slot with
  ``FilterLengthX`` or ``FilterLengthY`` 3 fails its configuration check with
  FEATURE. The reference model has the 10-tap filters, so the tests check the
  refusal only.
* Output side: YUV outputs with chroma downsampling and multi-plane writes,
  and stochastic rounding (mode 3 truncates).
* Direct transfer selections of the PQ stages (``FitpLutTfsel`` or
  ``BitpLutTfsel`` 2) give FEATURE. ``BitpCsc1NoiseThreshold`` and
  ``OutGInputU16`` are read and not used.
* TNR output formats other than the four ARGB8 orders and A2R10G10B10, and the
  reference's AlphaSmooth, fast recover, legacy and 8-bit power-save options
  (FEATURE).
* Warps of planar YUV sources have no test.
* Coverage, formal proofs, place and route and equivalence checks.

Weaknesses found by reasoning or review
---------------------------------------

* The model-based TNR tests (``tnr_model_chain``, ``tnr_model_transpose``)
  run with the output colour stages bypassed; a TNR source on the OETF or
  OCSC1 stage is not covered by them.
* After an abort or error, passes already issued (up to two tiles ahead) still
  read their sources before the job completes, which delays the next job by a
  few thousand cycles.
* The elaboration check passes with warnings: an X written by a function could
  reach two-state logic (SV-217, in package functions that assign every field,
  in the geometry, unpack and resampler units), and array reads that can pass
  the array's end (SV-276, in the mesh fetch and point buffer and the TNR
  walk). Neither is a refusal, and none of them has been reviewed one by one.
* The resampler filters every lane from its own block: 480 multipliers of
  20 x 10 bits and five copies of the override coefficient store in the large
  build. Unpack holds about 62,000 flops, mostly three chroma row engines.
* TNR's window RAMs take about 600 Kbit against the plan's 150 K.
* The colour specification leaves four questions open, and the model follows
  one reading of each: whether the FP32 overflow rule applies to the exact or
  the rounded sum, the NaN payload after FP32, direct mode with an input of
  1.0 or more, and whether lanes filled with the override colour count for
  the colour-stage warnings.
* The Verilator builds of the whole top level (``model_selftest`` and
  ``blit_1layer`` under Verilator) passed the runner's 900 s limit on a
  loaded machine in the last full run. Their limit is now 2,400 s; a run of
  them at that limit has not been seen to finish yet.
* The mutant table's rows predate most of the new code: four rows were drawn
  on it, and the warp, filter, colour, YUV and TNR units have no share of
  their own yet beyond those.
