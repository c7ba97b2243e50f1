// Shared surfaces, ends between passes, 4 KB straddles, report order and idle aborts

// Helpers for tests that time an event against the block's reads
virtual class afl_review_test extends afl_vpp_test;

  function new(string name);
    super.new(name);
  endfunction

  // Waits for an accepted read burst that starts inside [base, base + size)
  task wait_read(afl_addr_t base, longint unsigned size, int unsigned max_cycles, output bit seen);
    virtual afl_axi_rd_vif bus = env.mem.rvif;
    seen = 1'b0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      @(posedge bus.clk);
      if (bus.arvalid === 1'b1 && bus.arready === 1'b1 && bus.araddr >= base &&
          bus.araddr < base + size) begin
        seen = 1'b1;
        return;
      end
    end
  endtask

  // Like prepare(), for a job whose planes the test has already placed
  function void prepare_placed(afl_job job);
    job.load(sb.image);
    job.add_guards(env.mem);
    job.print();
  endfunction

  // A job that is never started: its descriptor may be read, nothing else
  function void prepare_discarded(afl_job job);
    job.place(heap);
    job.load(sb.image);
    job.add_descriptor_guard(env.mem);
    job.print();
  endfunction

  function longint unsigned plane_bytes(afl_slot_cfg slot, int unsigned plane = 0);
    return longint'(slot.plane_pitch[plane]) * slot.plane_rows(plane);
  endfunction

  // Bytes of the job's output not yet written
  function int unsigned unwritten_bytes(afl_job job);
    afl_byte_map_t written;
    afl_addr_t address;
    int unsigned missing = 0;
    sb.predict(job, written);
    if (written.first(address)) begin
      do begin if (env.mem.write_count(address) == 0) missing++;
          end while (written.next(address));
    end
    return missing;
  endfunction

  task wait_queue_idle();
    bit [31:0] queue_status;
    bit matched;
    env.apb.poll(REG_QUEUE_STATUS, 32'h0000_003F, 32'h0, 20000, queue_status, matched);
    afl_log::check(matched, name, $sformatf("QUEUE_STATUS 0x%08h, never idle", queue_status));
    env.apb.read_check(REG_QUEUE_STATUS, {next_seq, 16'h0});
  endtask

endclass

// Two slots on one plane whose padded surfaces differ. The cache shares lines
// between identical planes, so a line that slot 0 fetched only up to its own
// padded edge must not serve slot 1's pixels beyond that edge.
class afl_shared_surface_sizes_test extends afl_review_test;
  function new();
    super.new("shared_surface_sizes");
  endfunction

  function void share_plane(afl_job job, int unsigned pitch, int unsigned rows);
    afl_addr_t base = heap.alloc(longint'(pitch) * rows);
    for (int unsigned s = 0; s < 2; s++) begin
      job.slots[s].plane_addr[0]  = base;
      job.slots[s].plane_pitch[0] = pitch;
    end
  endfunction

  // Slot 0 is 80 pixels wide, slot 1 128, both on 256-byte single-row lines
  task run_widths();
    afl_job job = new_job("shared plane, widths 80 and 128");
    job.make_copy(64, 40);
    job.make_layer(0, FMT_A8R8G8B8, 80, 40, 16, 0, 0, 0, 64, 40);
    job.make_layer(1, FMT_A8R8G8B8, 128, 40, 80, 0, 8, 0, 48, 40);
    job.slots[1].k1 = 16'hE000;
    foreach (job.slots[s]) job.slots[s].line_shape = 3'd3;
    job.place(heap);
    share_plane(job, 512, 40);
    prepare_placed(job);
    ring(job);
    finish_job(job);
  endtask

  // Same width, slot 0 20 rows high and slot 1 32, on 32Bx8 lines
  task run_heights();
    afl_job job = new_job("shared plane, heights 20 and 32");
    job.make_copy(64, 40);
    job.make_layer(0, FMT_A8B8G8R8, 64, 20, 0, 4, 0, 0, 64, 16);
    job.make_layer(1, FMT_A8B8G8R8, 64, 32, 0, 20, 0, 2, 64, 12);
    job.slots[1].k1 = 16'hE000;
    foreach (job.slots[s]) job.slots[s].line_shape = 3'd0;
    job.place(heap);
    share_plane(job, 256, 32);
    prepare_placed(job);
    ring(job);
    finish_job(job);
  endtask

  virtual task run();
    run_widths();
    run_heights();
  endtask
endclass

// Four full-target slots, so every tile takes four passes; the job is ended
// at several offsets around the starts of its later passes.
virtual class afl_mid_tile_test extends afl_review_test;

  function new(string name);
    super.new(name);
    watchdog_cycles = 3000000;
  endfunction

  function afl_job four_pass_job(string job_name);
    afl_job job = new_job(job_name);
    job.make_copy(256, 32);
    for (int unsigned s = 1; s < 4; s++) begin
      job.make_layer(s, 10'(FMT_A8B8G8R8 + s), 256, 32, 0, 0, 0, 0, 256, 32);
      job.source_over(s);
      job.slots[s].k1 = 16'(16'hFFFF - 16'h2000 * s);
    end
    return job;
  endfunction

  // Read bursts per slot and tile, from start_watch() to stop_watch()
  int unsigned tiles_read[4][int unsigned];
  int unsigned watch_generation = 0;

  task start_watch(afl_job job);
    int unsigned generation;
    watch_generation++;
    generation = watch_generation;
    foreach (tiles_read[s]) tiles_read[s].delete();
    fork
      watch_reads(job, generation);
    join_none
  endtask

  function void stop_watch();
    watch_generation++;
  endfunction

  task watch_reads(afl_job job, int unsigned generation);
    virtual afl_axi_rd_vif bus = env.mem.rvif;
    while (generation == watch_generation) begin
      @(posedge bus.clk);
      if (bus.arvalid !== 1'b1 || bus.arready !== 1'b1) continue;
      for (int unsigned s = 0; s < 4; s++) begin
        afl_slot_cfg slot = job.slots[s];
        longint unsigned offset = longint'(bus.araddr) - longint'(slot.plane_addr[0]);
        int unsigned row;
        int unsigned tile;
        if (bus.araddr < slot.plane_addr[0] || offset >= plane_bytes(slot)) continue;
        row  = int'(offset / slot.plane_pitch[0]);
        tile = (row / 32) * 4 + int'((offset % slot.plane_pitch[0]) / 256);
        if (tiles_read[s].exists(tile)) tiles_read[s][tile]++;
        else tiles_read[s][tile] = 1;
      end
    end
  endtask

  function string tiles_string();
    string text = "";
    foreach (tiles_read[s]) begin
      text = {text, $sformatf(" slot %0d:", s)};
      foreach (tiles_read[s][tile])
      text = {text, $sformatf(" %0d (%0d)", tile, tiles_read[s][tile])};
    end
    return text;
  endfunction

  // A normal job on the same layout completes correctly afterwards
  task run_normal();
    afl_job job = four_pass_job("four passes after");
    run_job(job);
  endtask

endclass

class afl_abort_mid_tile_test extends afl_mid_tile_test;
  function new();
    super.new("abort_mid_tile");
  endfunction

  task run_case(int unsigned trigger_slot, int unsigned delay);
    afl_job job = four_pass_job($sformatf("abort %0d cycles into slot %0d", delay, trigger_slot));
    afl_slot_cfg slot;
    longint unsigned aborted_at;
    bit seen;
    prepare(job);
    slot = job.slots[trigger_slot];
    ring(job);
    start_watch(job);
    wait_read(slot.plane_addr[0], plane_bytes(slot), 200000, seen);
    afl_log::check(seen, name, $sformatf("%s: slot %0d never read", job.name, trigger_slot));
    env.wait_cycles(delay);
    afl_log::info(name, {"tiles read before the abort:", tiles_string()});
    foreach (tiles_read[s]) tiles_read[s].delete();
    env.apb.write_check(REG_CTRL, 32'h1);
    aborted_at = env.cycle();
    check_report(job, END_ABORTED, ERR_NONE, 1'b0, 3'd0, 1'b0);
    stop_watch();
    afl_log::info(name, $sformatf(
                  "reported %0d cycles after the abort, tiles read since:%s",
                  env.cycle() - aborted_at,
                  tiles_string()
                  ));
    env.mem.wait_idle(10000);
    sb.expect_partial(job, 1'b0);
    check_irq(IRQ_ABORTED);
    sb.check(job.name);
  endtask

  virtual task run();
    int unsigned delays[3] = '{0, 260, 530};
    int unsigned scale = num_slots == 4 ? 2 : 1;

    // a pass takes twice as long at two pixels per clock
    for (int unsigned s = 1; s < 4; s++) foreach (delays[i]) run_case(s, scale * delays[i]);
    run_normal();
  endtask
endclass

// DECERR on slot 2's plane only, in several places and under two latencies
class afl_bus_error_mid_tile_test extends afl_mid_tile_test;
  function new();
    super.new("bus_error_mid_tile");
  endfunction

  task run_case(string where, int unsigned latency);
    afl_job job = four_pass_job($sformatf("DECERR on slot 2 %s, latency %0d", where, latency));
    afl_slot_cfg slot;
    int unsigned saved_latency = env.mem.rd_latency;
    prepare(job);
    slot = job.slots[2];
    case (where)
      "whole plane":
      env.mem.add_rd_error(where, slot.plane_addr[0], plane_bytes(slot), AFL_RESP_DECERR);
      "first row":
      env.mem.add_rd_error(where, slot.plane_addr[0], slot.plane_pitch[0], AFL_RESP_DECERR);
      "second tile":
      for (int unsigned y = 0; y < 32; y++)
        env.mem.add_rd_error($sformatf("row %0d", y),
                             afl_addr_t'(slot.plane_addr[0] + y * slot.plane_pitch[0] + 256), 256,
                             AFL_RESP_DECERR);
      "last pixel":
      env.mem.add_rd_error(where, afl_addr_t'(slot.plane_addr[0] + 31 * slot.plane_pitch[0] + 1020),
                           4, AFL_RESP_DECERR);
      default: afl_log::error(name, {"no case ", where});
    endcase
    env.mem.rd_latency = latency;
    env.mem.clear_stats();
    ring(job);
    check_report(job, END_BUS, ERR_READ_BUS, 1'b0, 3'd0, 1'b0);
    env.mem.wait_idle(10000);
    afl_log::check(env.mem.rd_error_beats > 0, name, $sformatf(
                   "%s: no read met the error range", job.name));
    sb.expect_partial(job, 1'b0);
    check_irq(IRQ_ERROR);
    sb.check(job.name);
    env.mem.clear_errors();
    env.mem.rd_latency = saved_latency;
  endtask

  virtual task run();
    run_case("whole plane", 200);
    run_case("whole plane", 20);
    run_case("first row", 200);
    run_case("second tile", 200);
    run_case("last pixel", 200);
    run_normal();
  endtask
endclass

// Planes 32 to 128 bytes below a 4 KB boundary with pitches that are not
// multiples of 256, so rows and lines straddle boundaries at many offsets
class afl_plane_4k_straddle_test extends afl_review_test;
  function new();
    super.new("plane_4k_straddle");
    watchdog_cycles = 3000000;
  endfunction

  task run_shape(bit [2:0] shape);
    afl_job job = new_job($sformatf("4 KB straddle, line shape %0d", shape));
    afl_addr_t region = afl_addr_t'(40'h00_8000_0000 + longint'(shape) * 40'h10_0000);
    afl_addr_t bases[4] = '{
        afl_addr_t'(region + 40'h0_0F80),
        afl_addr_t'(region + 40'h2_0FE0),
        afl_addr_t'(region + 40'h4_0FA0),
        afl_addr_t'(region + 40'h6_0FC0)
    };
    int unsigned pitches[4] = '{416, 320, 352, 288};
    job.make_copy(96, 48);
    job.make_layer(0, FMT_A8R8G8B8, 96, 48, 0, 0, 0, 0, 96, 48);
    job.make_layer(1, FMT_A8B8G8R8, 72, 40, 3, 2, 10, 5, 66, 38);
    job.make_layer(2, FMT_RGBA16F, 40, 30, 0, 1, 50, 12, 40, 29);
    job.make_layer(3, FMT_A2R10G10B10, 64, 44, 5, 0, 20, 4, 59, 44);
    for (int unsigned s = 1; s < 4; s++) begin
      job.source_over(s);
      job.slots[s].k1 = 16'hC000;
    end
    job.place(heap);
    for (int unsigned s = 0; s < 4; s++) begin
      job.slots[s].line_shape = shape;
      job.slots[s].plane_addr[0] = bases[s];
      job.slots[s].plane_pitch[0] = pitches[s];
    end
    prepare_placed(job);
    ring(job);
    finish_job(job);
  endtask

  virtual task run();
    for (int unsigned shape = 0; shape < 4; shape++) run_shape(3'(shape));
  endtask
endclass

// A running job, a queued job that fails its check and a good one behind it.
// Software reads LAST_STATUS after each interrupt. Reports must follow
// doorbell order, and the failing job is reported only after the running one
// has written its whole output.
class afl_queued_config_error_order_test extends afl_review_test;
  function new();
    super.new("queued_config_error_order");
    watchdog_cycles = 3000000;
  endfunction

  virtual task run();
    afl_job jobs[3];
    bit [1:0] end_states[3] = '{END_DONE, END_CONFIG, END_DONE};
    bit [7:0] codes[3] = '{ERR_NONE, ERR_ODD_CORNER, ERR_NONE};
    bit seen_report[3] = '{1'b0, 1'b0, 1'b0};
    bit [4:0] events = 0;
    int last_index = -1;
    afl_status status;
    afl_status again;
    bit [31:0] raw;
    bit [31:0] tag;
    bit [31:0] cycles;
    bit slverr;
    bit seen;
    int index;

    jobs[0] = new_job("A running");
    jobs[0].make_copy(192, 96);
    jobs[0].make_layer(1, FMT_A8B8G8R8, 192, 96, 0, 0, 0, 0, 192, 96);
    jobs[0].source_over(1);
    prepare(jobs[0]);

    // odd destination corner on a 4:2:0 slot
    jobs[1] = new_job("B odd corner");
    jobs[1].make_copy(24, 8);
    jobs[1].make_layer(1, FMT_NV12, 24, 8, 0, 0, 0, 0, 22, 8);
    jobs[1].slots[1].dst_left  = 16'd1;
    jobs[1].slots[1].dst_right = 16'd23;
    prepare_discarded(jobs[1]);

    jobs[2] = new_job("C after");
    jobs[2].make_copy(64, 32, FMT_B8G8R8A8);
    prepare(jobs[2]);

    foreach (jobs[i]) ring(jobs[i]);

    while (!seen_report[2]) begin
      env.wait_irq(report_timeout, seen);
      if (!seen) begin
        afl_log::error(name, "no interrupt before job C was reported");
        break;
      end
      env.apb.read(REG_IRQ_RAW, raw, slverr);
      events |= raw[4:0];
      read_status(status);
      env.apb.read(REG_LAST_TAG, tag, slverr);
      env.apb.read(REG_LAST_CYCLES, cycles, slverr);
      read_status(again);
      env.apb.write_check(REG_IRQ_RAW, raw);
      index = int'(status.seq - jobs[0].seq);
      if (!status.valid || index < 0 || index > 2) begin
        afl_log::error(name, $sformatf("LAST_STATUS %s names no job of this test", status.sprint()
                       ));
        continue;
      end
      if (index == last_index) continue;
      afl_log::info(name, $sformatf(
                    "after irq 0x%02h: %s reported, %s", raw[4:0], jobs[index].name, status.sprint()
                    ));

      // doorbell order
      if (index < last_index)
        afl_log::error(name, $sformatf(
                       "%s reported after %s", jobs[index].name, jobs[last_index].name));
      last_index = index;
      seen_report[index] = 1'b1;
      for (int earlier = 0; earlier < index; earlier++)
      if (end_states[earlier] == END_DONE)
        afl_log::check(
            unwritten_bytes(jobs[earlier]) == 0, name, $sformatf(
            "%s reported before %s had written its output", jobs[index].name, jobs[earlier].name));
      afl_log::check(index == 0 || events[0], name, $sformatf(
                     "%s reported with no DONE event for A", jobs[index].name));

      // content
      afl_log::check(
          status.end_state == end_states[index] && status.code == codes[index] &&
              status.slot_valid == (index == 1) && (index != 1 || status.slot == 3'd1),
          name, $sformatf("%s: LAST_STATUS %s", jobs[index].name, status.sprint()));
      if (again.seq == status.seq) begin
        afl_log::check(
            tag == jobs[index].tag, name, $sformatf(
            "%s: LAST_TAG 0x%08h, expected 0x%08h", jobs[index].name, tag, jobs[index].tag));
        afl_log::check((cycles == 0) == (index == 1), name, $sformatf(
                       "%s: LAST_CYCLES %0d", jobs[index].name, cycles));
      end
    end
    // B ends a few cycles after A, so software may never see A's report. The
    // DONE event and A's finished output, checked at B's report, stand for it.
    if (!seen_report[0])
      afl_log::info(name, "A's report was replaced by B's before software read it");
    afl_log::check(seen_report[1], name, "B's config error was never seen in LAST_STATUS");
    afl_log::check(events[1:0] == 2'b11 && events[3:2] == 0, name, $sformatf(
                   "IRQ_RAW events 0x%02h, expected DONE and ERROR", events));

    env.mem.wait_idle(10000);
    sb.expect_job(jobs[0]);
    sb.expect_job(jobs[2]);
    check_irq(0);
    sb.check("A, B and C");
  endtask
endclass

// Aborts with nothing running: idle, and with jobs queued that have not started
class afl_abort_idle_test extends afl_review_test;
  function new();
    super.new("abort_idle");
  endfunction

  task abort_nothing(string when);
    bit [31:0] status_before;
    bit [31:0] tag_before;
    bit slverr;
    env.apb.read(REG_LAST_STATUS, status_before, slverr);
    env.apb.read(REG_LAST_TAG, tag_before, slverr);
    env.apb.write_check(REG_CTRL, 32'h1);
    env.wait_cycles(50);
    env.apb.read_check(REG_IRQ_RAW, 32'h0);
    afl_log::check(env.sys.irq === 1'b0, name, {"irq after an abort ", when});
    env.apb.read_check(REG_LAST_STATUS, status_before);
    env.apb.read_check(REG_LAST_TAG, tag_before);
    env.apb.read_check(REG_QUEUE_STATUS, {next_seq, 16'h0});
  endtask

  // Jobs rung and aborted before any started: discarded, none reported
  task abort_queued(int unsigned count, bit during_fetch);
    afl_job jobs[$];
    bit [31:0] status_before;
    bit [31:0] tag_before;
    bit slverr;
    bit seen;
    string what = $sformatf(
        "%0d queued jobs%s", count, during_fetch ? " during the descriptor read" : ""
    );
    env.apb.read(REG_LAST_STATUS, status_before, slverr);
    env.apb.read(REG_LAST_TAG, tag_before, slverr);
    for (int unsigned i = 0; i < count; i++) begin
      afl_job job = new_job($sformatf("discarded %0d of %s", i, what));
      job.make_copy(64, 32);
      prepare_discarded(job);
      jobs.push_back(job);
    end
    foreach (jobs[i]) ring(jobs[i]);
    if (during_fetch) begin
      wait_read(jobs[0].desc_addr, DESC_SIZE, 20000, seen);
      afl_log::check(seen, name, "the first descriptor was never read");
      env.wait_cycles(10);
    end
    env.apb.write_check(REG_CTRL, 32'h1);
    wait_queue_idle();
    env.mem.wait_idle(10000);
    env.apb.read_check(REG_LAST_STATUS, status_before);
    env.apb.read_check(REG_LAST_TAG, tag_before);
    check_irq(IRQ_ABORTED);
    sb.check(what);
  endtask

  virtual task run();
    abort_nothing("right after reset");
    run_small_job("first");
    abort_nothing("after a job");
    run_small_job("after an idle abort");
    abort_queued(1, 1'b0);
    run_small_job("after one discarded job");
    abort_queued(3, 1'b0);
    run_small_job("after three discarded jobs");
    abort_queued(1, 1'b1);
    run_small_job("after a discarded fetch");
    abort_queued(4, 1'b1);
    run_small_job("after four discarded jobs");
  endtask
endclass
