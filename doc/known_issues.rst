Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason. Tests listed in ``dv/known_failures.txt`` are
reported by ``make test`` but do not fail it.

Failing tests
-------------

None at present.

Targets
-------

================================== ============ ===================================== =======================
target                             required     measured                              make target
================================== ============ ===================================== =======================
throughput, four ARGB8 1:1 layers  >= 3.5       3.725 pixel-layers per clock          ``make test`` (perf_4layer)
accuracy (10-bit codes)            99.9 % / 1   not measured: color stages not built  none yet
geometry (perspective and mesh)    1/64 pixel   not measured: warp not built          none yet
600 MHz on ASAP7                   1,666 ps     not measured: synthesis not run       none yet
================================== ============ ===================================== =======================

* With 32Bx8 lines the same throughput test gives 2.52 pixel-layers per clock
  (``make test`` with ``+line_shape=0``, run by hand). Each 32Bx8 line row is a
  one-beat burst, and the testbench memory accepts at most 64 reads in flight,
  which caps reads near 10 bytes per clock. The target is met with 256Bx1,
  128Bx2 and 64Bx4 lines; whether a real interconnect allows more bursts in
  flight decides this case.

Not built yet
-------------

* Warp: perspective matrix with reciprocal, sparse mesh and the 4x4 LDC
  filter; the mesh read client is tied off.
* Multi-tap polyphase filtering (2, 5 and 10 taps), the strip buffer's
  vertical path and the 5x5 convolution with edge enhancement. The
  coefficient table is loaded and stored but not read.
* YUV sources: plane extraction and chroma upsampling; YUV outputs, chroma
  downsampling and multi-plane writes.
* Color stages: YUV-to-RGB matrix, EOTF, RGB to ICtCp, tone map and the
  inverse path, OCSC0, OETF and OCSC1 (present in bypass at their final
  latency; table writes for them are ignored), output clamps
  (``OutGClampEn``) and stochastic rounding (mode 3 truncates).
* TNR processing (the unit has its final ports and moves no data).
* The wider clamp range of the reference's ``PxlgOutputClampMode`` and
  ``CupsOutputClampMode`` 0 ([-1.5, 2.5)): components between unpack and input
  color are 16-bit codes, so both modes clamp to [0, 1] today.
* FP16 sources take only 1-tap filters and no YUV stage (a configuration
  error otherwise); filtering FP16 would need a wider component path.
* Coverage, formal proofs, synthesis and place and route targets.

Weaknesses found by reasoning or review
---------------------------------------

* After an abort or error, passes already issued (up to two tiles ahead) still
  read their sources before the job completes, which delays the next job by a
  few thousand cycles.

* The elaboration check passes with warnings that an X written by a function
  could reach logic (SV-217, in package functions that assign every field) and
  that one scheduler array read can pass the array's end in the small build
  (SV-276, the index is always below four there). Neither is a refusal.
* The strip buffer rows are 17 quads deep because quads are aligned in
  composition coordinates while tiles start at the target's left edge; each
  row is just over the flop limit and is tiled from register-file macros.
