// Queue limits, configuration errors, abort and bus errors

class afl_doorbell_full_test extends afl_vpp_test;
  function new();
    super.new("doorbell_full");
    watchdog_cycles = 3000000;
  endfunction

  virtual task run();
    afl_job accepted[$];
    afl_job long_job = new_job("long");
    afl_job refused;
    bit [31:0] queue_status;
    bit slverr;
    bit full_seen = 1'b0;

    long_job.make_copy(256, 96);
    long_job.make_layer(1, FMT_A8B8G8R8, 256, 96, 0, 0, 0, 0, 256, 96);
    long_job.source_over(1);
    prepare(long_job);

    // a descriptor address off the 32-byte grid is refused and queues nothing
    env.apb.write_check(REG_DOORBELL_HI, {24'd0, long_job.desc_addr[39:32]});
    env.apb.write_check(REG_DOORBELL, long_job.desc_addr[31:0] | 32'h10, 1'b1);
    env.apb.read_check(REG_QUEUE_STATUS, 32'h0);
    ring(long_job);
    accepted.push_back(long_job);

    for (int unsigned i = 1; i <= 7 && !full_seen; i++) begin
      afl_job job = new_job($sformatf("short %0d", i));
      job.make_copy(16, 4);
      env.apb.read(REG_QUEUE_STATUS, queue_status, slverr);
      if (queue_status[REG_QUEUE_STATUS_FULL_LSB]) begin
        full_seen = 1'b1;
        afl_log::check(queue_status[REG_QUEUE_STATUS_QUEUED_LSB+:3] == 4, name, $sformatf(
                       "QUEUE_STATUS 0x%08h: full with QUEUED other than 4", queue_status));
        afl_log::info(name, $sformatf("queue full before doorbell %0d", i + 1));

        // refused: its descriptor must never be read
        job.place(heap);
        job.load(sb.image);
        refused = job;
        ring(job, 1'b1);
        env.apb.read_check(REG_REFUSED, 32'd1);
        env.apb.read_check(REG_QUEUE_STATUS, {next_seq, 16'd0}, 32'hFFFF_0000);
      end else begin
        prepare(job);
        ring(job);
        accepted.push_back(job);
      end
    end
    if (!full_seen) afl_log::error(name, "QUEUE_STATUS.FULL never set");

    foreach (accepted[i]) begin
      check_report(accepted[i], END_DONE);
      sb.expect_job(accepted[i]);
    end
    env.mem.wait_idle(10000);
    check_irq(IRQ_DONE | IRQ_REFUSED);
    sb.check("doorbell_full");
    env.apb.read_check(REG_REFUSED, 32'd1);
  endtask
endclass

class afl_config_errors_test extends afl_vpp_test;
  function new();
    super.new("config_errors");
    watchdog_cycles = 3000000;
  endfunction

  // Three good slots; each case breaks one thing
  function afl_job base_job(string job_name);
    afl_job job = new_job(job_name);
    job.make_copy(24, 8);
    job.make_layer(1, FMT_A8B8G8R8, 24, 8, 0, 0, 0, 0, 24, 8);
    job.make_layer(2, FMT_A8R8G8B8, 24, 8, 0, 0, 4, 2, 16, 6);
    return job;
  endfunction

  task run_case(string case_name, bit [7:0] code, bit slot_valid, bit [2:0] slot);
    afl_job job = base_job(case_name);
    job.place(heap);
    case (case_name)
      "reserved format": job.slots[0].format = 10'd29;
      "target out of order": job.set_target(20, 0, 10, 8);
      "target outside image": job.target_right = 16'(job.out_width + 1);
      "dest out of order": begin
        job.slots[1].dst_top = 6;
        job.slots[1].dst_bottom = 2;
      end
      "source outside image": job.slots[0].src_right = (job.slots[0].img_width + 1) << 16;
      "odd corner on 4:2:0": begin
        job.make_layer(1, FMT_NV12, 24, 8, 0, 0, 0, 0, 22, 8);
        job.slots[1].src_left = 32'h1_0000;
        job.place(heap);
      end
      "line shape 5": job.slots[0].line_shape = 3'd5;
      "scale step 0": job.slots[1].step_x = 0;
      "destination fill on A2R10G10B10": begin
        job.out_format = FMT_A2R10G10B10;
        job.alpha_fill_mode = FILL_DESTINATION;
      end
      "misaligned plane": job.slots[1].plane_addr[0] = afl_addr_t'(job.slots[1].plane_addr[0] + 16);
      "job check before slot check": begin
        job.set_target(20, 0, 10, 8);
        job.slots[0].line_shape = 3'd5;
      end
      "lowest failing slot": begin
        job.slots[1].step_x = 0;
        job.slots[1].src_right = (job.slots[1].img_width + 1) << 16;
        job.slots[2].dst_top = 6;
        job.slots[2].dst_bottom = 2;
      end
      default: afl_log::error(name, {"no case ", case_name});
    endcase
    run_config_error(job, code, slot_valid, slot, 1'b1);
    run_small_job({"after ", case_name});
  endtask

  virtual task run();
    run_case("reserved format", ERR_FORMAT, 1'b1, 3'd0);
    run_case("target out of order", ERR_TARGET_RECT, 1'b0, 3'd0);
    run_case("target outside image", ERR_TARGET_RECT, 1'b0, 3'd0);
    run_case("dest out of order", ERR_DEST_RECT, 1'b1, 3'd1);
    run_case("source outside image", ERR_SOURCE_RECT, 1'b1, 3'd0);
    run_case("odd corner on 4:2:0", ERR_ODD_CORNER, 1'b1, 3'd1);
    run_case("line shape 5", ERR_LINE_SHAPE, 1'b1, 3'd0);
    run_case("scale step 0", ERR_SCALE_STEP, 1'b1, 3'd1);
    run_case("destination fill on A2R10G10B10", ERR_ALPHA_FILL, 1'b0, 3'd0);
    run_case("misaligned plane", ERR_ALIGNMENT, 1'b1, 3'd1);
    run_case("job check before slot check", ERR_TARGET_RECT, 1'b0, 3'd0);
    run_case("lowest failing slot", ERR_SOURCE_RECT, 1'b1, 3'd1);
  endtask
endclass

class afl_abort_test extends afl_vpp_test;
  function new();
    super.new("abort");
  endfunction

  virtual task run();
    afl_job running = new_job("running");
    afl_job queued[2];
    bit [31:0] queue_status;
    bit slverr;

    running.make_copy(192, 96);
    running.make_layer(1, FMT_A8B8G8R8, 192, 96, 0, 0, 0, 0, 192, 96);
    running.source_over(1);
    prepare(running);

    // queued jobs may have their descriptors fetched, nothing else
    foreach (queued[i]) begin
      queued[i] = new_job($sformatf("queued %0d", i));
      queued[i].make_copy(32, 8);
      queued[i].place(heap);
      queued[i].load(sb.image);
      queued[i].add_descriptor_guard(env.mem);
    end

    // with nothing running or queued an abort does nothing
    env.apb.write_check(REG_CTRL, 32'h1);
    env.wait_cycles(20);
    env.apb.read_check(REG_IRQ_RAW, 32'h0);
    env.apb.read_check(REG_QUEUE_STATUS, 32'h0, 32'h0000_FFFF);

    env.mem.clear_stats();
    ring(running);
    foreach (queued[i]) ring(queued[i]);
    wait_writes(64, 200000);
    afl_log::check(env.mem.bytes_written > 0, name,
                   "the running job wrote nothing before the abort");
    env.apb.write_check(REG_CTRL, 32'h1);

    check_report(running, END_ABORTED, ERR_NONE, 1'b0, 3'd0, 1'b0);
    env.wait_cycles(3000);
    env.apb.read(REG_QUEUE_STATUS, queue_status, slverr);
    afl_log::check(queue_status[5:0] == 0, name, $sformatf(
                   "QUEUE_STATUS 0x%08h after the abort", queue_status));
    env.apb.read_check(REG_LAST_STATUS, {running.seq, 16'h0}, 32'hFFFF_0000);
    env.mem.wait_idle(10000);
    sb.expect_partial(running, 1'b0);
    check_irq(IRQ_ABORTED);
    sb.check("abort");

    run_small_job("after abort");
    abort_then_doorbell();
  endtask

  // A doorbell written while an abort is under way queues normally
  task abort_then_doorbell();
    afl_job cut = new_job("aborted again");
    afl_job next = new_job("rung during the abort");
    cut.make_copy(192, 96);
    prepare(cut);
    next.make_copy(40, 12, FMT_R8G8B8A8);
    prepare(next);
    ring(cut);
    wait_writes(env.mem.bytes_written + 64, 200000);
    env.apb.write_check(REG_CTRL, 32'h1);
    ring(next);
    check_report(cut, END_ABORTED, ERR_NONE, 1'b0, 3'd0, 1'b0);
    check_report(next, END_DONE);
    env.mem.wait_idle(10000);
    sb.expect_partial(cut, 1'b0);
    sb.expect_job(next);
    check_irq(IRQ_ABORTED | IRQ_DONE);
    sb.check("doorbell during an abort");
  endtask
endclass

class afl_bus_error_read_test extends afl_vpp_test;
  function new();
    super.new("bus_error_read");
  endfunction

  virtual task run();
    afl_job job = new_job("read error");
    afl_slot_cfg slot;
    job.make_copy(128, 64);
    job.make_layer(1, FMT_A8R8G8B8, 128, 64, 0, 0, 0, 0, 128, 64);
    job.source_over(1);
    prepare(job);
    slot = job.slots[1];
    env.mem.add_rd_error("slot 1 rows 40 to 47",
                         afl_addr_t'(slot.plane_addr[0] + 40 * slot.plane_pitch[0]),
                         8 * slot.plane_pitch[0], AFL_RESP_DECERR);
    ring(job);
    check_report(job, END_BUS, ERR_READ_BUS, 1'b0, 3'd0, 1'b0);
    env.mem.wait_idle(10000);
    afl_log::check(env.mem.rd_error_beats > 0, name, "no read met the error range");
    sb.expect_partial(job, 1'b0);
    check_irq(IRQ_ERROR);
    sb.check("read error");
    env.mem.clear_errors();
    run_small_job("after the read error");
  endtask
endclass

class afl_bus_error_write_test extends afl_vpp_test;
  function new();
    super.new("bus_error_write");
  endfunction

  virtual task run();
    afl_job job = new_job("write error");
    job.make_copy(128, 64);
    prepare(job);
    env.mem.add_wr_error("output rows 20 to 23", afl_addr_t'(job.out_addr + 20 * job.out_pitch),
                         4 * job.out_pitch, AFL_RESP_SLVERR);
    ring(job);
    check_report(job, END_BUS, ERR_WRITE_BUS, 1'b0, 3'd0, 1'b0);
    env.mem.wait_idle(10000);
    afl_log::check(env.mem.wr_error_bursts > 0, name, "no write met the error range");
    sb.expect_partial(job, 1'b0);
    check_irq(IRQ_ERROR);
    sb.check("write error");
    env.mem.clear_errors();
    run_small_job("after the write error");
  endtask
endclass

// A queued job whose descriptor read fails must not disturb the running one
class afl_desc_error_queued_test extends afl_vpp_test;
  function new();
    super.new("desc_error_queued");
  endfunction

  virtual task run();
    afl_job running = new_job("running");
    afl_job failing = new_job("failing descriptor");
    afl_byte_map_t written;
    afl_addr_t address;
    int unsigned unfinished = 0;
    bit seen;
    running.make_copy(128, 64);
    running.make_layer(1, FMT_A8R8G8B8, 128, 64, 0, 0, 0, 0, 128, 64);
    running.source_over(1);
    prepare(running);
    failing.make_copy(32, 8);
    failing.place(heap);
    failing.load(sb.image);
    failing.add_descriptor_guard(env.mem);
    env.mem.add_rd_error("failing descriptor", failing.desc_addr, DESC_SIZE, AFL_RESP_SLVERR);

    // only ERROR raises irq, so its edge marks the failing job's report
    env.apb.write_check(REG_IRQ_MASK, 32'h1D);
    ring(running);
    ring(failing);
    env.wait_irq(report_timeout, seen);
    if (!seen) afl_log::error(name, "the failing job was never reported");
    sb.predict(running, written);
    if (written.first(address)) begin
      do begin if (env.mem.write_count(address) != 1) unfinished++;
          end while (written.next(address));
    end
    afl_log::check(
        unfinished == 0, name, $sformatf(
        "%0d bytes of the running job not yet written when the failing job was reported", unfinished
        ));
    env.apb.read_check(REG_IRQ_RAW, 32'h3, 32'h3);
    env.apb.write_check(REG_IRQ_MASK, 32'h0);
    check_report(failing, END_BUS, ERR_DESC_BUS, 1'b0, 3'd0, 1'b0);
    env.mem.wait_idle(10000);
    sb.expect_job(running);
    check_irq(IRQ_DONE | IRQ_ERROR);
    sb.check("descriptor error while another job runs");
    env.mem.clear_errors();
    run_small_job("after the descriptor error");
  endtask
endclass

// QUEUE_STATUS fields while a job runs with two behind it, while it is aborted and afterwards
class afl_queue_status_test extends afl_vpp_test;
  // REPORTS counts reports nobody pops here
  localparam bit [31:0] NO_REPORTS = 32'hFFFF_F0FF;

  function new();
    super.new("queue_status");
    watchdog_cycles = 3000000;
  endfunction

  function bit [31:0] expected_status(int unsigned queued, bit active, bit aborting);
    bit [31:0] value = 0;
    value[REG_QUEUE_STATUS_QUEUED_LSB+:3] = 3'(queued);
    value[REG_QUEUE_STATUS_ACTIVE_LSB] = active;
    value[REG_QUEUE_STATUS_FULL_LSB] = queued == 4;
    value[REG_QUEUE_STATUS_ABORTING_LSB] = aborting;
    value[REG_QUEUE_STATUS_NEXT_SEQ_LSB+:16] = next_seq;
    return value;
  endfunction

  task check_status(string when, int unsigned queued, bit active, bit aborting);
    bit [31:0] queue_status;
    bit [31:0] expected = expected_status(queued, active, aborting);
    bit slverr;
    env.apb.read(REG_QUEUE_STATUS, queue_status, slverr);
    afl_log::check(((queue_status ^ expected) & NO_REPORTS) == 0, name, $sformatf(
                   "%s: QUEUE_STATUS 0x%08h, expected 0x%08h under 0x%08h",
                   when,
                   queue_status,
                   expected,
                   NO_REPORTS
                   ));
  endtask

  virtual task run();
    afl_job running = new_job("running");
    afl_job queued[2];
    bit [31:0] queue_status;
    bit matched;

    running.make_copy(192, 96);
    running.make_layer(1, FMT_A8B8G8R8, 192, 96, 0, 0, 0, 0, 192, 96);
    running.source_over(1);
    prepare(running);
    foreach (queued[i]) begin
      queued[i] = new_job($sformatf("queued %0d", i));
      queued[i].make_copy(32, 8);
      queued[i].place(heap);
      queued[i].load(sb.image);
      queued[i].add_descriptor_guard(env.mem);
    end
    check_status("after reset", 0, 1'b0, 1'b0);

    // one running, two waiting
    ring(running);
    foreach (queued[i]) ring(queued[i]);
    env.apb.poll(REG_QUEUE_STATUS, 32'h8, 32'h8, 5000, queue_status, matched);
    afl_log::check(matched, name, $sformatf("ACTIVE never set, QUEUE_STATUS 0x%08h", queue_status));
    check_status("running", 2, 1'b1, 1'b0);

    // the aborted job drains with ACTIVE and ABORTING set
    wait_writes(64, 200000);
    env.apb.write_check(REG_CTRL, 32'h1);
    check_status("just after the abort", 0, 1'b1, 1'b1);
    env.apb.poll(REG_QUEUE_STATUS, 32'h8, 32'h0, 20000, queue_status, matched);
    afl_log::check(matched, name, $sformatf("ACTIVE still set, QUEUE_STATUS 0x%08h", queue_status));
    check_status("after the abort", 0, 1'b0, 1'b0);
    check_report(running, END_ABORTED, ERR_NONE, 1'b0, 3'd0, 1'b0);
    env.mem.wait_idle(10000);
    sb.expect_partial(running, 1'b0);
    check_irq(IRQ_ABORTED);
    sb.check("abort");

    run_small_job("after the abort");
    check_status("idle again", 0, 1'b0, 1'b0);
  endtask
endclass
