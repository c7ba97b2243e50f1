`verilator_config
// Lint waivers for the whole design. Each line says why it is waived.

// The configuration bus and the stream payloads carry whole descriptor and
// record structs; every unit reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The package names every layout constant; some are used only by testbenches.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/afl_pkg.sv"

// The FP16 block latencies are also read by the blocks' unit tests.
lint_off -rule UNUSEDPARAM -file "*rtl/common/fp16/afl_fp16_pkg.sv"

// The record and coefficient packages name sizes and table rows that only
// some of the filter paths read.
lint_off -rule UNUSEDPARAM -file "*rtl/geom/afl_src_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/resampler/afl_rsmp_coef_pkg.sv"
