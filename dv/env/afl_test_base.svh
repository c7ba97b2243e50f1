// Test base class and the registry that +test=NAME selects from
virtual class afl_test_base;

  string name;
  afl_env env;
  longint unsigned watchdog_cycles = 1000000;
  int unsigned reset_cycles = 16;

  function new(string name);
    this.name = name;
  endfunction

  virtual task initial_reset();
    env.rst.apply(reset_cycles);
  endtask

  pure virtual task run();

  virtual function void check();
  endfunction

  task execute();
    env.start();
    initial_reset();
    run();
    check();
    env.report();
  endtask

endclass

class afl_test_registry;

  static afl_test_base tests[string];

  static function void add(afl_test_base test);
    if (tests.exists(test.name)) afl_log::error("tests", $sformatf("test %s registered twice", test.name));
    tests[test.name] = test;
  endfunction

  static function afl_test_base get(string name);
    if (tests.exists(name)) return tests[name];
    return null;
  endfunction

  static function void list();
    foreach (tests[name]) $display("  %s", name);
  endfunction

endclass

// Registers one instance of a test class; constructors must stay light
`define AFL_ADD_TEST(TEST_CLASS) \
  begin \
    TEST_CLASS test_instance = new(); \
    afl_test_registry::add(test_instance); \
  end
