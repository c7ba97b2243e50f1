// Read bandwidth of one ARGB8 layer per cache line shape

// One full-frame ARGB8 layer at 1:1 under 200 cycles of read latency and 25 %
// R stalls, once per line shape. At four pixels per clock the layer needs 16
// bytes per clock; the memory takes up to 256 reads at once here, so the
// block's own reads in flight set the rate.
class afl_perf_shapes_test extends afl_vpp_test;
  localparam int unsigned WIDTH = 512;
  localparam int unsigned HEIGHT = 256;
  localparam real TARGET = 3.5;

  function new();
    super.new("perf_shapes");
    watchdog_cycles = 3000000;
  endfunction

  virtual task run();
    env.mem.rd_latency = 200;
    env.mem.rvalid_hold_pct = 25;
    env.mem.rd_max_outstanding = 256;
    env.apb.write_check(REG_IRQ_MASK, 32'h1E);
    for (int unsigned shape = 0; shape < 4; shape++) begin
      afl_job job = new_job($sformatf("perf_shapes shape %0d", shape));
      string interval = $sformatf("shape%0d", shape);
      bit seen;
      longint unsigned cycles;
      real rate;
      job.make_copy(WIDTH, HEIGHT);
      job.slots[0].line_shape = 3'(shape);
      prepare(job);
      ring(job);
      env.perf.start(interval);
      env.wait_irq(report_timeout, seen);
      env.perf.stop(interval);
      if (!seen) afl_log::error(name, "no completion interrupt");
      cycles = env.perf.cycles(interval);
      rate   = cycles == 0 ? 0.0 : real'(WIDTH * HEIGHT) / real'(cycles);
      env.perf.report($sformatf("shape%0d_pixels_per_clock", shape), rate);
      afl_log::check(rate >= TARGET, name, $sformatf(
                     "line shape %0d gives %0.3f pixels per clock, below %0.1f", shape, rate, TARGET
                     ));
      env.apb.write_check(REG_IRQ_MASK, 32'h0);
      finish_job(job);
      env.apb.write_check(REG_IRQ_MASK, 32'h1E);
    end
    env.apb.write_check(REG_IRQ_MASK, 32'h0);
  endtask
endclass
