-f dv/env/afl_env.f
-f dv/model/afl_model.f
+incdir+dv/tests
dv/tests/afl_tests_pkg.sv
dv/tb/afl_tb_stall_profile.sv
dv/tb/afl_tb_top.sv
