// Exercises the environment against the stand-in copy engine
class afl_env_selftest_test extends afl_test_base;

  // Stand-in registers
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_SCRATCH = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_SRC_LO = 12'h00C;
  localparam bit [11:0] REG_SRC_HI = 12'h010;
  localparam bit [11:0] REG_DST_LO = 12'h014;
  localparam bit [11:0] REG_DST_HI = 12'h018;
  localparam bit [11:0] REG_LENGTH = 12'h01C;
  localparam bit [11:0] REG_STATUS = 12'h020;
  localparam bit [31:0] ID_VALUE = 32'hAF1A_5E1F;
  localparam bit [31:0] STATUS_BUSY = 32'h1;
  localparam bit [31:0] STATUS_DONE = 32'h2;
  localparam bit [31:0] STATUS_RD_ERR = 32'h4;
  localparam bit [31:0] STATUS_WR_ERR = 32'h8;

  // Memory layout
  localparam afl_addr_t SRC_BASE = 40'h10_0000_0000;
  localparam longint unsigned SRC_SIZE = 64 * 1024;
  localparam afl_addr_t DST_BASE = 40'h20_0000_0000;
  localparam longint unsigned DST_SIZE = 128 * 1024;

  afl_byte_map_t expected;

  function new();
    super.new("env_selftest");
    watchdog_cycles = 400000;
  endfunction

  // Predicts a copy from the memory as it is now
  function void expect_copy(afl_addr_t source, afl_addr_t destination, int unsigned length);
    for (int unsigned i = 0; i < length; i++)
      expected[afl_addr_t'(destination + i)] = env.mem.peek(afl_addr_t'(source + i));
  endfunction

  task start_copy(afl_addr_t source, afl_addr_t destination, int unsigned length, bit write_first);
    env.apb.write_check(REG_SRC_LO, source[31:0]);
    env.apb.write_check(REG_SRC_HI, {24'd0, source[39:32]});
    env.apb.write_check(REG_DST_LO, destination[31:0]);
    env.apb.write_check(REG_DST_HI, {24'd0, destination[39:32]});
    env.apb.write_check(REG_LENGTH, length);
    env.apb.write_check(REG_CTRL, {29'd0, 1'b1, write_first, 1'b1});
  endtask

  task finish_copy(string what, bit [31:0] expected_status);
    bit seen;
    bit [31:0] status;
    bit slverr;
    env.wait_irq(100000, seen);
    if (!seen) afl_log::error("selftest", $sformatf("%s: no interrupt", what));
    env.apb.read(REG_STATUS, status, slverr);
    if (status != expected_status)
      afl_log::error("selftest", $sformatf("%s: status 0x%0h, expected 0x%0h", what, status, expected_status));
    env.apb.write_check(REG_STATUS, 32'hE);
    env.mem.wait_idle(10000);
  endtask

  task copy(string what, afl_addr_t source, afl_addr_t destination, int unsigned length,
            bit write_first = 1'b0, bit [31:0] expected_status = STATUS_DONE);
    expect_copy(source, destination, length);
    start_copy(source, destination, length, write_first);
    finish_copy(what, expected_status);
  endtask

  function longint unsigned read_bytes_for(int unsigned length);
    longint unsigned full = (length / 256) * 256;
    longint unsigned rest = length % 256;
    return full + ((rest + AFL_DW_BYTES - 1) / AFL_DW_BYTES) * AFL_DW_BYTES;
  endfunction

  task check_registers();
    bit [31:0] data;
    bit slverr;
    env.apb.read_check(REG_ID, ID_VALUE);
    env.apb.write_check(REG_SCRATCH, 32'h1122_3344);
    env.apb.write_check(REG_SCRATCH, 32'hAABB_CCDD, 1'b0, 4'b0101);
    env.apb.read_check(REG_SCRATCH, 32'h11BB_33DD);
    env.apb.read_check(12'h7F0, 32'h0, 32'h0, 1'b1);
    env.apb.write_check(REG_ID, 32'h0, 1'b1);
    env.apb.idle_max = 3;
    for (int i = 0; i < 8; i++) begin
      bit [31:0] value = $urandom();
      env.apb.write_check(REG_SCRATCH, value);
      env.apb.read(REG_SCRATCH, data, slverr);
      afl_log::check(data == value && !slverr, "selftest", "scratch readback with idle cycles");
    end
    env.apb.idle_max = 0;
  endtask

  task check_basic_copy();
    afl_region region[$];
    afl_region written;
    int unsigned length = 5000;
    longint unsigned presented;
    env.mem.clear_stats();
    env.mem.clear_write_counts();
    env.perf.start("env_selftest_copy");
    copy("basic copy", SRC_BASE, DST_BASE, length);
    env.perf.stop("env_selftest_copy");
    afl_mem_compare::check_image(env.mem, expected, "basic copy");
    written = new("basic copy", DST_BASE, length, AFL_ACCESS_WRITE);
    region.push_back(written);
    void'(afl_mem_compare::check_writes_in_regions(env.mem, region));
    afl_log::check(env.mem.bytes_written == length, "selftest",
                   $sformatf("bytes written %0d, expected %0d", env.mem.bytes_written, length));
    afl_log::check(env.mem.bytes_read == read_bytes_for(length), "selftest",
                   $sformatf("bytes read %0d, expected %0d", env.mem.bytes_read, read_bytes_for(length)));
    afl_log::check(env.mem.tracker.min_rd_latency >= env.mem.rd_latency, "selftest",
                   $sformatf("first beat after %0d cycles, latency is %0d", env.mem.tracker.min_rd_latency,
                             env.mem.rd_latency));
    afl_log::check(env.mem.tracker.max_rd_outstanding == 4, "selftest", "stand-in should keep 4 reads in flight");
    presented = env.mem.rd_beats + env.mem.rvalid_withheld;
    env.perf.report_rate("env_selftest_copy_bytes_per_cycle", "env_selftest_copy", real'(length));
    env.perf.report_cycles("env_selftest_copy");
    env.perf.report("env_selftest_rvalid_withheld_pct", 100.0 * real'(env.mem.rvalid_withheld) / real'(presented));
    env.perf.report("env_selftest_rd_latency_min", real'(env.mem.tracker.min_rd_latency));
  endtask

  task check_write_first_copy();
    afl_region region[$];
    afl_region written;
    env.mem.arready_stall_pct = 50;
    env.mem.awready_stall_pct = 50;
    env.mem.wready_stall_pct = 50;
    env.mem.b_delay_min = 10;
    env.mem.b_delay_max = 300;
    env.mem.rd_latency = 40;
    env.mem.rd_latency_jitter = 60;
    env.mem.clear_write_counts();
    copy("write-first copy", afl_addr_t'(SRC_BASE + 'h1000), afl_addr_t'(DST_BASE + 'h4000), 4096 + 100, 1'b1);
    afl_mem_compare::check_image(env.mem, expected, "write-first copy");
    written = new("write-first copy", afl_addr_t'(DST_BASE + 'h4000), 4096 + 100, AFL_ACCESS_WRITE);
    region.push_back(written);
    void'(afl_mem_compare::check_writes_in_regions(env.mem, region));
    afl_log::check(env.mem.tracker.rd_reordered > 0, "selftest", "no read returned out of order");
    env.mem.arready_stall_pct = 10;
    env.mem.awready_stall_pct = 10;
    env.mem.wready_stall_pct = 10;
    env.mem.b_delay_min = 0;
    env.mem.b_delay_max = 20;
    env.mem.rd_latency = 200;
    env.mem.rd_latency_jitter = 0;
  endtask

  task check_error_responses();
    afl_addr_t destination = afl_addr_t'(DST_BASE + 'h8000);
    env.mem.clear_stats();
    env.mem.add_rd_error("bad source", afl_addr_t'(SRC_BASE + 'h200), 'h100, AFL_RESP_SLVERR);
    env.mem.add_wr_error("bad destination", afl_addr_t'(destination + 'h500), 'h100, AFL_RESP_DECERR);
    env.mem.clear_write_counts();
    expect_copy(SRC_BASE, destination, 'h1000);
    for (int unsigned i = 'h500; i < 'h600; i++) expected[afl_addr_t'(destination + i)] = env.mem.peek(afl_addr_t'(destination + i));
    start_copy(SRC_BASE, destination, 'h1000, 1'b0);
    finish_copy("copy with errors", STATUS_DONE | STATUS_RD_ERR | STATUS_WR_ERR);
    afl_mem_compare::check_image(env.mem, expected, "copy with errors");
    afl_log::check(env.mem.rd_error_beats == 256 / AFL_DW_BYTES, "selftest",
                   $sformatf("%0d read beats with error, expected %0d", env.mem.rd_error_beats, 256 / AFL_DW_BYTES));
    afl_log::check(env.mem.wr_error_bursts == 1, "selftest",
                   $sformatf("%0d write bursts with error, expected 1", env.mem.wr_error_bursts));
    afl_log::check(env.mem.write_count(afl_addr_t'(destination + 'h500)) == 0, "selftest",
                   "a write to the error range was performed");
    env.mem.clear_errors();
  endtask

  task check_guards();
    env.mem.expect_guard_violations(1);
    copy("read past the source", afl_addr_t'(SRC_BASE + SRC_SIZE - 256), afl_addr_t'(DST_BASE + 'hA000), 512);
    afl_log::check(env.mem.guard_caught == 1 && env.mem.guard_expected == 0, "selftest",
                   "read guard violation not caught");
    env.mem.expect_guard_violations(1);
    copy("write past the destination", SRC_BASE, afl_addr_t'(DST_BASE + DST_SIZE - 256), 512);
    afl_log::check(env.mem.guard_caught == 2 && env.mem.guard_expected == 0, "selftest",
                   "write guard violation not caught");
    afl_mem_compare::check_image(env.mem, expected, "guards");
  endtask

  task check_reset_in_traffic();
    afl_addr_t destination = afl_addr_t'(DST_BASE + 'h10000);
    int unsigned length = 'h8000;
    env.mem.clear_stats();
    start_copy(SRC_BASE, destination, length, 1'b0);
    env.wait_cycles(450);
    afl_log::check(env.mem.tracker.reads_outstanding() > 0, "selftest", "no reads in flight before the reset");
    env.rst.apply(16);

    // first cycle out of reset
    env.apb.read_check(REG_ID, ID_VALUE);
    afl_log::check(env.mem.dropped_reads > 0, "selftest", "the reset dropped no reads");
    env.apb.read_check(REG_STATUS, 32'h0);

    // whatever the cut copy wrote is accepted as it is
    for (int unsigned i = 0; i < length; i++)
      expected[afl_addr_t'(destination + i)] = env.mem.peek(afl_addr_t'(destination + i));
    afl_mem_compare::check_image(env.mem, expected, "after reset");

    env.mem.clear_write_counts();
    copy("copy after reset", afl_addr_t'(SRC_BASE + 'h2000), afl_addr_t'(DST_BASE + 'h18000), 'h2000);
    afl_mem_compare::check_image(env.mem, expected, "copy after reset");
  endtask

  task check_compare_helper();
    afl_byte_map_t wrong;
    afl_region everywhere[$];
    afl_region one[$];
    afl_region first_word;
    int unsigned differences;
    wrong = expected;
    for (int unsigned i = 0; i < 25; i++)
      wrong[afl_addr_t'(DST_BASE + 4 * i)] = ~env.mem.peek(afl_addr_t'(DST_BASE + 4 * i));
    wrong[afl_addr_t'(40'h30_0000_0000)] = ~afl_axi_mem::uninit_byte(40'h30_0000_0000);
    differences = afl_mem_compare::compare(env.mem, wrong, everywhere, 20, "compare self-check");
    afl_log::check(differences == 26, "selftest", $sformatf("compare found %0d differences, expected 26", differences));
    first_word = new("first word", DST_BASE, 4);
    one.push_back(first_word);
    differences = afl_mem_compare::compare(env.mem, wrong, one, 20, "compare self-check");
    afl_log::check(differences == 1, "selftest", $sformatf("compare in one region found %0d, expected 1", differences));
  endtask

  virtual task run();
    env.mem.add_guard("source", SRC_BASE, SRC_SIZE, AFL_ACCESS_READ);
    env.mem.add_guard("destination", DST_BASE, DST_SIZE, AFL_ACCESS_RW);
    env.mem.fill_random(SRC_BASE, SRC_SIZE);
    env.mem.snapshot(expected);

    check_registers();
    check_basic_copy();
    check_write_first_copy();
    check_error_responses();
    check_guards();
    check_reset_in_traffic();
    check_compare_helper();

    afl_log::check(env.mem.guard_failures == 0, "selftest", "unexpected guard violations");
    afl_log::check(env.mem.tracker.rule_errors == 0, "selftest", "AXI rule errors");
  endtask

endclass
