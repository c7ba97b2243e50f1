-f dv/env/afl_env.f
+incdir+dv/tests
dv/tests/afl_tests_pkg.sv
dv/tb/afl_tb_top.sv
