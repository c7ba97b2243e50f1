// Test classes selected with +test=NAME
`timescale 1ps/1ps
package afl_tests_pkg;

  import afl_tb_params_pkg::*;
  import afl_tb_pkg::*;

`ifdef AFL_ENV_SELFTEST
  `include "afl_env_selftest_test.svh"
`endif

  function automatic void afl_register_tests();
`ifdef AFL_ENV_SELFTEST
    `AFL_ADD_TEST(afl_env_selftest_test)
`endif
  endfunction

endpackage
