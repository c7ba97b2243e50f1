// Write channel order under awready stalls, and table reads stopped by an error or an abort

class afl_write_order_stall_test extends afl_vpp_test;
  function new();
    super.new("write_order_stall");
  endfunction

  // Every row of a 4-pixel target is a one-beat burst, so AWs come as fast as W beats
  function afl_job narrow_job(string job_name);
    afl_job job = new_job(job_name);
    job.make_copy(64, 32);
    job.set_target(8, 0, 12, 32);
    return job;
  endfunction

  virtual task run();
    int unsigned saved_awready = env.mem.awready_stall_pct;
    int unsigned saved_wready = env.mem.wready_stall_pct;

    env.mem.wready_stall_pct = 0;
    env.mem.awready_stall_pct = 70;
    run_job(narrow_job("awready high on 30 % of cycles"));

    env.mem.awready_long_stall_pct = 4;
    env.mem.awready_long_stall_max = 40;
    run_job(narrow_job("awready also held low for up to 40 cycles"));

    env.mem.awready_long_stall_pct = 0;
    env.mem.awready_stall_pct = saved_awready;
    env.mem.wready_stall_pct = saved_wready;
  endtask
endclass

// ----------------------------------------------------------------------
// Job A loads slot 0's EOTF and the OETF while job B waits behind it. Once
// an error response or an abort has cut A's load, no AR into A's tables may
// be first shown more than 16 cycles later, nor any once A has ended.

virtual class afl_table_stop_test extends afl_color_test;
  localparam int unsigned STOP_CYCLES = 16;

  afl_curve tables[$];
  bit cut_seen;
  longint unsigned cut_cycle;
  bit reported;
  longint unsigned report_cycle;
  int unsigned reads_before_cut;
  int unsigned reads_after_cut;
  longint unsigned last_read_cycle;
  bit watching;

  function new(string name);
    super.new(name);
  endfunction

  // EOTF in slot 0 and the OETF, and no other stage
  function afl_job eotf_oetf_job(string job_name);
    afl_job job = pq_job(job_name, 64, 32);
    afl_slot_color color = job.slots[0].color;
    color.fitp_csc0_en = 1'b0;
    color.fitp_lut_en = 1'b0;
    color.fitp_csc1_en = 1'b0;
    color.tone_map_en = 1'b0;
    color.bitp_csc0_en = 1'b0;
    color.bitp_lut_en = 1'b0;
    color.bitp_csc1_en = 1'b0;
    return job;
  endfunction

  // A job that must not get past its tables: descriptor and table guards only
  function void place_tables_only(afl_job job);
    job.place(heap);
    job.load(sb.image);
    job.add_descriptor_guard(env.mem);
    afl_color_tables::add_guards(job, env.mem);
    job.print();
    tables.delete();
    tables.push_back(job.slots[0].color.eotf);
    tables.push_back(job.color.oetf);
  endfunction

  function bit in_tables(afl_addr_t address);
    foreach (tables[i])
      if (address >= tables[i].addr && address < tables[i].addr + tables[i].bytes()) return 1'b1;
    return 1'b0;
  endfunction

  // Records the cut, the report and every AR into the tables
  task watch(bit abort_cut);
    bit ar_waiting = 1'b0;
    longint unsigned now;
    cut_seen = 1'b0;
    reported = 1'b0;
    reads_before_cut = 0;
    reads_after_cut = 0;
    watching = 1'b1;
    while (watching) begin
      @(posedge env.sys.clk);
      now = env.cycle();

      if (!cut_seen && !abort_cut && env.mem.rvif.rvalid === 1'b1 && env.mem.rvif.rready === 1'b1 &&
          env.mem.rvif.rresp !== AFL_RESP_OKAY) begin
        cut_seen = 1'b1;
        cut_cycle = now;
        afl_log::info(name, $sformatf("first error response in cycle %0d", now));
      end
      if (!cut_seen && abort_cut && env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 &&
          env.apb.vif.pready === 1'b1 && env.apb.vif.pwrite === 1'b1 &&
          env.apb.vif.paddr === 12'(REG_CTRL) && env.apb.vif.pwdata[0] === 1'b1) begin
        cut_seen = 1'b1;
        cut_cycle = now;
        afl_log::info(name, $sformatf("abort written in cycle %0d", now));
      end
      if (!reported && !abort_cut && env.sys.irq === 1'b1) begin
        reported = 1'b1;
        report_cycle = now;
      end

      if (env.mem.rvif.arvalid === 1'b1 && !ar_waiting && in_tables(env.mem.rvif.araddr)) begin
        last_read_cycle = now;
        if (!cut_seen) reads_before_cut++;
        else reads_after_cut++;
        if (cut_seen && now > cut_cycle + STOP_CYCLES)
          afl_log::error(name, $sformatf(
                         "table read at 0x%010h first shown in cycle %0d, %0d cycles after the %s",
                         env.mem.rvif.araddr, now, now - cut_cycle,
                         abort_cut ? "abort" : "first error response"));
        if (reported)
          afl_log::error(name, $sformatf(
                         "table read at 0x%010h first shown in cycle %0d, after the job ended in cycle %0d",
                         env.mem.rvif.araddr, now, report_cycle));
      end
      ar_waiting = env.mem.rvif.arvalid === 1'b1 && env.mem.rvif.arready !== 1'b1;
    end
  endtask

  function void summarize(string cut_name);
    afl_log::check(cut_seen, name, $sformatf("no %s was seen", cut_name));
    afl_log::check(reads_before_cut != 0, name, "no table read of the first job before the cut");
    afl_log::info(name, $sformatf(
                  "%0d table reads before the %s, %0d after it, the last in cycle %0d (%0d after the %s)",
                  reads_before_cut, cut_name, reads_after_cut, last_read_cycle,
                  cut_seen && last_read_cycle > cut_cycle ? last_read_cycle - cut_cycle : 0, cut_name));
  endfunction

  task wait_queue_idle(int unsigned max_cycles);
    bit [31:0] queue_status;
    bit slverr;
    for (int unsigned i = 0; i < max_cycles; i += 16) begin
      env.apb.read(REG_QUEUE_STATUS, queue_status, slverr);
      if (queue_status[5:0] == 0) return;
      env.wait_cycles(16);
    end
    afl_log::error(name, $sformatf("QUEUE_STATUS 0x%08h %0d cycles after the abort", queue_status,
                                   max_cycles));
  endtask

endclass

class afl_table_error_stop_test extends afl_table_stop_test;
  function new();
    super.new("table_error_stop");
  endfunction

  virtual task run();
    afl_job first = eotf_oetf_job("A: SLVERR on its EOTF");
    afl_job second = eotf_oetf_job("B: queued behind A");
    afl_curve eotf;
    place_tables_only(first);
    prepare(second);
    eotf = first.slots[0].color.eotf;
    env.mem.add_rd_error("A EOTF", eotf.addr, (eotf.bytes() + 31) / 32 * 32, AFL_RESP_SLVERR);
    env.mem.rd_latency = 20;
    env.mem.rd_latency_jitter = 180;

    fork
      watch(1'b0);
    join_none
    ring(first);
    ring(second);
    check_report(first, END_BUS, ERR_TABLE_BUS, 1'b1, 3'd0);
    check_report(second, END_DONE);
    env.mem.wait_idle(20000);
    sb.expect_job(second);
    check_irq(IRQ_DONE | IRQ_ERROR);
    check_warn(second);
    sb.check("A cut by a table read error, then B");
    watching = 1'b0;
    env.wait_cycles(1);
    summarize("first error response");
  endtask
endclass

class afl_table_abort_stop_test extends afl_table_stop_test;
  function new();
    super.new("table_abort_stop");
  endfunction

  virtual task run();
    afl_job first = eotf_oetf_job("A: aborted while its EOTF loads");
    afl_job second = eotf_oetf_job("B: queued behind A");
    afl_curve eotf;
    bit seen = 1'b0;
    place_tables_only(first);
    prepare(second);
    eotf = first.slots[0].color.eotf;
    env.mem.rd_latency = 20;
    env.mem.rd_latency_jitter = 180;

    fork
      watch(1'b1);
    join_none
    ring(first);
    ring(second);
    for (int unsigned i = 0; i < 100000 && !seen; i++) begin
      @(posedge env.sys.clk);
      seen = env.mem.rvif.arvalid === 1'b1 && env.mem.rvif.arready === 1'b1 &&
          env.mem.rvif.araddr >= eotf.addr && env.mem.rvif.araddr < eotf.addr + eotf.bytes();
    end
    afl_log::check(seen, name, "no read of A's EOTF was seen");
    env.apb.write_check(REG_CTRL, 32'h1);

    // A is discarded with B and neither is reported, so A counts as ended
    // once the queue is idle. B is rung again afterwards.
    wait_queue_idle(20000);
    reported = 1'b1;
    report_cycle = env.cycle();
    env.apb.read_check(REG_LAST_STATUS, 32'h0, 32'h1 << REG_LAST_STATUS_VALID_LSB);
    env.apb.read_check(REG_QUEUE_STATUS, 32'h0, 32'hF << REG_QUEUE_STATUS_REPORTS_LSB);
    env.mem.wait_idle(20000);
    check_irq(IRQ_ABORTED);
    sb.check("A aborted while its tables load, B discarded");
    ring(second);
    finish_color_job(second);
    watching = 1'b0;
    env.wait_cycles(1);
    summarize("abort");
  endtask
endclass
