+define+AFL_ENV_SELFTEST
+incdir+dv/env/selftest
dv/env/selftest/afl_selftest_dut.sv
-f dv/tb/afl_tb.f
