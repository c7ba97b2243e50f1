// AXI4 memory model serving the block's read and write managers
class afl_axi_rd_burst;
  int unsigned id;
  afl_addr_t address;
  bit [7:0] len;
  bit [2:0] size;
  int unsigned beat;
  longint unsigned ready_cycle;
  longint unsigned seq;
endclass

class afl_axi_wr_burst;
  int unsigned id;
  afl_addr_t address;
  bit [7:0] len;
  bit [2:0] size;
  int unsigned beat;
  bit [1:0] resp;
  bit guard_reported;
endclass

class afl_axi_w_beat;
  afl_data_t data;
  afl_strb_t strb;
  bit last;
endclass

class afl_axi_b_entry;
  int unsigned id;
  bit [1:0] resp;
  longint unsigned ready_cycle;
  longint unsigned seq;
endclass

class afl_axi_mem;

  virtual afl_sys_vif sys;
  virtual afl_axi_rd_vif rvif;
  virtual afl_axi_wr_vif wvif;
  afl_axi_tracker tracker;

  // Read timing
  int unsigned rd_latency = 200;
  int unsigned rd_latency_jitter = 0;
  int unsigned rvalid_hold_pct = 25;
  int unsigned arready_stall_pct = 10;
  int unsigned rd_max_outstanding = 64;
  bit rd_reorder = 1'b1;
  bit rd_interleave = 1'b0;

  // Write timing
  int unsigned awready_stall_pct = 10;
  int unsigned awready_long_stall_pct = 0;
  int unsigned awready_long_stall_max = 40;
  int unsigned wready_stall_pct = 10;
  int unsigned b_delay_min = 0;
  int unsigned b_delay_max = 20;
  bit b_reorder = 1'b1;

  // Guards and error ranges
  bit guard_enable = 1'b1;
  afl_region guards[$];
  afl_region rd_errors[$];
  afl_region wr_errors[$];
  int unsigned guard_expected = 0;
  int unsigned guard_caught = 0;
  int unsigned guard_failures = 0;
  string guard_log[$];

  // Storage
  bit [7:0] mem[afl_addr_t];
  int unsigned write_counts[afl_addr_t];

  // Statistics
  longint unsigned bytes_read = 0;
  longint unsigned bytes_written = 0;
  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;
  longint unsigned rd_error_beats = 0;
  longint unsigned wr_error_bursts = 0;
  longint unsigned rvalid_withheld = 0;
  longint unsigned rready_low_cycles = 0;
  longint unsigned first_rd_cycle = 0;
  longint unsigned last_rd_cycle = 0;
  longint unsigned first_wr_cycle = 0;
  longint unsigned last_wr_cycle = 0;
  bit rd_seen = 1'b0;
  bit wr_seen = 1'b0;
  int unsigned dropped_reads = 0;
  int unsigned dropped_writes = 0;
  int unsigned dropped_responses = 0;
  int unsigned resets_seen = 0;

  // Read state
  local afl_axi_rd_burst rd_pending[$];
  local afl_axi_rd_burst rd_current;
  local longint unsigned rd_seq = 0;
  local bit arready_now = 1'b0;
  local bit rvalid_now = 1'b0;
  local bit rd_in_reset = 1'b1;

  // Write state
  local afl_axi_wr_burst aw_pending[$];
  local afl_axi_w_beat w_pending[$];
  local afl_axi_b_entry b_pending[$];
  local afl_axi_b_entry b_current;
  local longint unsigned b_seq = 0;
  local bit awready_now = 1'b0;
  local int unsigned awready_held = 0;
  local bit wready_now = 1'b0;
  local bit bvalid_now = 1'b0;
  local bit wr_in_reset = 1'b1;

  function new(virtual afl_sys_vif sys, virtual afl_axi_rd_vif rvif, virtual afl_axi_wr_vif wvif);
    this.sys = sys;
    this.rvif = rvif;
    this.wvif = wvif;
    tracker = new();
  endfunction

  // ------------------------------------------------------------------
  // Backdoor access

  static function bit [7:0] uninit_byte(afl_addr_t address);
    return 8'(address ^ (address >> 8) ^ (address >> 16) ^ (address >> 24) ^ (address >> 32)) ^ 8'hA5;
  endfunction

  function bit [7:0] peek(afl_addr_t address);
    if (mem.exists(address)) return mem[address];
    return uninit_byte(address);
  endfunction

  function void poke(afl_addr_t address, bit [7:0] value);
    mem[address] = value;
  endfunction

  function void load(afl_addr_t base, bit [7:0] bytes[]);
    foreach (bytes[i]) mem[afl_addr_t'(base + i)] = bytes[i];
  endfunction

  function void fill(afl_addr_t base, longint unsigned size, bit [7:0] value);
    for (longint unsigned i = 0; i < size; i++) mem[afl_addr_t'(base + i)] = value;
  endfunction

  function void fill_random(afl_addr_t base, longint unsigned size);
    for (longint unsigned i = 0; i < size; i++) mem[afl_addr_t'(base + i)] = 8'($urandom());
  endfunction

  function void snapshot(output afl_byte_map_t image);
    image = mem;
  endfunction

  function void clear_memory();
    mem.delete();
    write_counts.delete();
  endfunction

  function int unsigned write_count(afl_addr_t address);
    if (write_counts.exists(address)) return write_counts[address];
    return 0;
  endfunction

  function void clear_write_counts();
    write_counts.delete();
  endfunction

  // ------------------------------------------------------------------
  // Guards and error ranges

  function void add_guard(string name, afl_addr_t base, longint unsigned size,
                          afl_access_e access = AFL_ACCESS_RW);
    afl_region region = new(name, base, size, access);
    guards.push_back(region);
  endfunction

  function void clear_guards();
    guards.delete();
  endfunction

  function void add_rd_error(string name, afl_addr_t base, longint unsigned size,
                             bit [1:0] resp = AFL_RESP_SLVERR);
    afl_region region = new(name, base, size, AFL_ACCESS_READ, resp);
    rd_errors.push_back(region);
  endfunction

  function void add_wr_error(string name, afl_addr_t base, longint unsigned size,
                             bit [1:0] resp = AFL_RESP_SLVERR);
    afl_region region = new(name, base, size, AFL_ACCESS_WRITE, resp);
    wr_errors.push_back(region);
  endfunction

  function void clear_errors();
    rd_errors.delete();
    wr_errors.delete();
  endfunction

  // The next `count` violations are logged instead of failing the test
  function void expect_guard_violations(int unsigned count);
    guard_expected += count;
  endfunction

  // First byte of [first, last] that no guard with the access covers
  function bit find_unguarded(afl_addr_t first, afl_addr_t last, afl_access_e access,
                              output afl_addr_t address);
    afl_addr_t cursor = first;
    bit covered;
    forever begin
      covered = 1'b0;
      foreach (guards[i]) begin
        if ((guards[i].access & access) != 0 && guards[i].contains(cursor)) begin
          covered = 1'b1;
          if (guards[i].last_address() >= last) return 1'b0;
          cursor = afl_addr_t'(guards[i].last_address() + 1);
          break;
        end
      end
      if (!covered) begin
        address = cursor;
        return 1'b1;
      end
    end
  endfunction

  function void guard_violation(string message);
    guard_log.push_back(message);
    if (guard_expected > 0) begin
      guard_expected--;
      guard_caught++;
      afl_log::info("mem", {"expected guard violation: ", message});
    end else begin
      guard_failures++;
      afl_log::error("mem", {"guard violation: ", message});
    end
  endfunction

  function bit [1:0] error_resp(afl_region regions[$], afl_addr_t first, afl_addr_t last);
    foreach (regions[i]) if (regions[i].overlaps(first, last)) return regions[i].resp;
    return AFL_RESP_OKAY;
  endfunction

  // ------------------------------------------------------------------
  // Beat geometry for INCR bursts

  static function afl_addr_t beat_address(afl_addr_t address, bit [2:0] size, int unsigned beat);
    afl_addr_t aligned = address & ~((afl_addr_t'(1) << size) - 1);
    return beat == 0 ? address : afl_addr_t'(aligned + (afl_addr_t'(beat) << size));
  endfunction

  static function afl_addr_t beat_end(afl_addr_t address, bit [2:0] size, int unsigned beat);
    afl_addr_t aligned = address & ~((afl_addr_t'(1) << size) - 1);
    return afl_addr_t'(aligned + (afl_addr_t'(beat + 1) << size) - 1);
  endfunction

  static function afl_addr_t burst_end(afl_addr_t address, bit [7:0] len, bit [2:0] size);
    return beat_end(address, size, len);
  endfunction

  // ------------------------------------------------------------------
  // Status

  function bit idle();
    return rd_pending.size() == 0 && rd_current == null && aw_pending.size() == 0 &&
           w_pending.size() == 0 && b_pending.size() == 0 && b_current == null;
  endfunction

  task wait_idle(int unsigned max_cycles = 100000);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      if (idle()) return;
      @(posedge sys.clk);
    end
    afl_log::error("mem", $sformatf("still busy after %0d cycles", max_cycles));
  endtask

  function void clear_stats();
    bytes_read = 0;
    bytes_written = 0;
    rd_beats = 0;
    wr_beats = 0;
    rd_error_beats = 0;
    wr_error_bursts = 0;
    rvalid_withheld = 0;
    rready_low_cycles = 0;
    rd_seen = 1'b0;
    wr_seen = 1'b0;
    first_rd_cycle = 0;
    last_rd_cycle = 0;
    first_wr_cycle = 0;
    last_wr_cycle = 0;
    dropped_reads = 0;
    dropped_writes = 0;
    dropped_responses = 0;
  endfunction

  function longint unsigned first_cycle();
    if (rd_seen && wr_seen) return first_rd_cycle < first_wr_cycle ? first_rd_cycle : first_wr_cycle;
    return rd_seen ? first_rd_cycle : first_wr_cycle;
  endfunction

  function longint unsigned last_cycle();
    return last_rd_cycle > last_wr_cycle ? last_rd_cycle : last_wr_cycle;
  endfunction

  function void report();
    afl_log::info("mem", $sformatf("read %0d bytes in %0d beats (%0d with error), cycles %0d to %0d",
                                   bytes_read, rd_beats, rd_error_beats, first_rd_cycle, last_rd_cycle));
    afl_log::info("mem", $sformatf("wrote %0d bytes in %0d beats (%0d bursts with error), cycles %0d to %0d",
                                   bytes_written, wr_beats, wr_error_bursts, first_wr_cycle, last_wr_cycle));
    afl_log::info("mem", $sformatf("reads: %0d bursts, up to %0d outstanding, latency %0d to %0d, %0d reordered",
                                   tracker.rd_bursts, tracker.max_rd_outstanding,
                                   tracker.rd_bursts != 0 ? tracker.min_rd_latency : 0,
                                   tracker.max_rd_latency, tracker.rd_reordered));
    afl_log::info("mem", $sformatf("writes: %0d bursts, up to %0d outstanding; guard %0d caught, %0d failed",
                                   tracker.wr_bursts, tracker.max_wr_outstanding, guard_caught,
                                   guard_failures));
  endfunction

  // ------------------------------------------------------------------
  // Run

  task run();
    fork
      read_loop();
      write_loop();
    join_none
  endtask

  local function void read_reset();
    int unsigned dropped = rd_pending.size();
    if (!rd_in_reset) begin
      resets_seen++;
      dropped_reads += dropped;
      if (dropped != 0) afl_log::info("mem", $sformatf("reset dropped %0d reads", dropped));
    end
    rd_pending.delete();
    rd_current = null;
    arready_now = 1'b0;
    rvalid_now = 1'b0;
    rd_in_reset = 1'b1;
    tracker.rd_open_seq.delete();
    tracker.rd_open_cycle.delete();
    tracker.rd_first_beat_seen.delete();
  endfunction

  local function void accept_read(longint unsigned now);
    afl_axi_rd_burst burst = new();
    afl_addr_t outside;
    burst.id = rvif.arid;
    burst.address = rvif.araddr;
    burst.len = rvif.arlen;
    burst.size = rvif.arsize;
    burst.beat = 0;
    burst.seq = rd_seq++;
    burst.ready_cycle = now + (rd_latency > 0 ? rd_latency - 1 : 0) + $urandom_range(rd_latency_jitter, 0);
    tracker.on_ar(burst.id, burst.address, burst.len, burst.size, rvif.arburst, now);
    if (guard_enable && find_unguarded(burst.address, burst_end(burst.address, burst.len, burst.size),
                                       AFL_ACCESS_READ, outside))
      guard_violation($sformatf("read id %0d addr 0x%010h len %0d touches 0x%010h, outside every readable region",
                                burst.id, burst.address, burst.len, outside));
    rd_pending.push_back(burst);
  endfunction

  // Oldest burst per id, so one id stays in order
  local function afl_axi_rd_burst pick_read(longint unsigned now);
    afl_axi_rd_burst candidates[$];
    bit seen[int unsigned];
    if (rd_current != null && !rd_interleave) return rd_current;
    foreach (rd_pending[i]) begin
      afl_axi_rd_burst burst = rd_pending[i];
      if (seen.exists(burst.id)) continue;
      seen[burst.id] = 1'b1;
      if (burst.ready_cycle <= now) candidates.push_back(burst);
      if (!rd_reorder) break;
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  local function void present_read(afl_axi_rd_burst burst);
    afl_data_t data;
    afl_addr_t first = beat_address(burst.address, burst.size, burst.beat);
    afl_addr_t last = beat_end(burst.address, burst.size, burst.beat);
    afl_addr_t lane_base = first & ~afl_addr_t'(AFL_DW_BYTES - 1);
    for (int unsigned lane = 0; lane < AFL_DW_BYTES; lane++)
      data[lane*8 +: 8] = peek(afl_addr_t'(lane_base + lane));
    rvif.rid <= burst.id;
    rvif.rdata <= data;
    rvif.rresp <= error_resp(rd_errors, first, last);
    rvif.rlast <= burst.beat == burst.len;
    rvif.rvalid <= 1'b1;
  endfunction

  local function void complete_read_beat(longint unsigned now);
    afl_axi_rd_burst burst = rd_current;
    afl_addr_t first = beat_address(burst.address, burst.size, burst.beat);
    afl_addr_t last = beat_end(burst.address, burst.size, burst.beat);
    bytes_read += last - first + 1;
    rd_beats++;
    if (error_resp(rd_errors, first, last) != AFL_RESP_OKAY) rd_error_beats++;
    if (!rd_seen) first_rd_cycle = now;
    rd_seen = 1'b1;
    last_rd_cycle = now;
    tracker.on_r(burst.id, burst.beat == burst.len, now);
    if (burst.beat == burst.len) begin
      foreach (rd_pending[i]) if (rd_pending[i] == burst) begin
        rd_pending.delete(i);
        break;
      end
      rd_current = null;
    end else begin
      burst.beat++;
    end
  endfunction

  local task read_loop();
    longint unsigned now;
    afl_axi_rd_burst next;
    forever begin
      @(posedge rvif.clk);
      now = sys.cycle;
      if (rvif.rst_n !== 1'b1) begin
        read_reset();
        rvif.arready <= 1'b0;
        rvif.rvalid <= 1'b0;
        continue;
      end
      rd_in_reset = 1'b0;

      // R handshake
      if (rvalid_now) begin
        if (rvif.rready === 1'b1) begin
          complete_read_beat(now);
          rvalid_now = 1'b0;
        end else begin
          rready_low_cycles++;
        end
      end

      // AR handshake
      if (arready_now && rvif.arvalid === 1'b1) accept_read(now);

      // next R beat
      if (!rvalid_now) begin
        next = pick_read(now);
        if (next != null && $urandom_range(99, 0) < rvalid_hold_pct) begin
          rvalid_withheld++;
          next = null;
        end
        if (next != null) begin
          rd_current = next;
          present_read(next);
          rvalid_now = 1'b1;
        end else begin
          rvif.rvalid <= 1'b0;
        end
      end

      arready_now = rd_pending.size() < rd_max_outstanding && $urandom_range(99, 0) >= arready_stall_pct;
      rvif.arready <= arready_now;
    end
  endtask

  // ------------------------------------------------------------------
  // Write side

  local function void write_reset();
    int unsigned partial = aw_pending.size() + (w_pending.size() > 0 && aw_pending.size() == 0);
    int unsigned responses = b_pending.size();
    if (!wr_in_reset) begin
      dropped_writes += partial;
      dropped_responses += responses;
      if (partial != 0 || responses != 0)
        afl_log::info("mem", $sformatf("reset dropped %0d unfinished writes and %0d B responses",
                                       partial, responses));
    end
    aw_pending.delete();
    w_pending.delete();
    b_pending.delete();
    b_current = null;
    awready_now = 1'b0;
    awready_held = 0;
    wready_now = 1'b0;
    bvalid_now = 1'b0;
    wr_in_reset = 1'b1;
    tracker.wr_open.delete();
  endfunction

  local function void accept_write_address();
    afl_axi_wr_burst burst = new();
    burst.id = wvif.awid;
    burst.address = wvif.awaddr;
    burst.len = wvif.awlen;
    burst.size = wvif.awsize;
    burst.beat = 0;
    burst.guard_reported = 1'b0;
    tracker.on_aw(burst.id, burst.address, burst.len, burst.size, wvif.awburst);
    burst.resp = error_resp(wr_errors, burst.address, burst_end(burst.address, burst.len, burst.size));
    aw_pending.push_back(burst);
  endfunction

  // Writes into an error range are not performed
  local function void apply_write_beat(afl_axi_wr_burst burst, afl_axi_w_beat beat, longint unsigned now);
    afl_addr_t first = beat_address(burst.address, burst.size, burst.beat);
    afl_addr_t last = beat_end(burst.address, burst.size, burst.beat);
    afl_addr_t lane_base = first & ~afl_addr_t'(AFL_DW_BYTES - 1);
    afl_addr_t address;
    afl_addr_t outside;
    wr_beats++;
    if (!wr_seen) first_wr_cycle = now;
    wr_seen = 1'b1;
    last_wr_cycle = now;
    for (int unsigned lane = 0; lane < AFL_DW_BYTES; lane++) begin
      if (!beat.strb[lane]) continue;
      address = afl_addr_t'(lane_base + lane);
      if (address < first || address > last) begin
        tracker.fail($sformatf("W id %0d beat %0d: wstrb lane %0d (0x%010h) lies outside the burst",
                               burst.id, burst.beat, lane, address));
        continue;
      end
      if (guard_enable && !burst.guard_reported && find_unguarded(address, address, AFL_ACCESS_WRITE, outside)) begin
        burst.guard_reported = 1'b1;
        guard_violation($sformatf("write id %0d addr 0x%010h len %0d writes 0x%010h, outside every writable region",
                                  burst.id, burst.address, burst.len, address));
      end
      if (burst.resp != AFL_RESP_OKAY) continue;
      mem[address] = beat.data[lane*8 +: 8];
      if (write_counts.exists(address)) write_counts[address]++;
      else write_counts[address] = 1;
      bytes_written++;
    end
  endfunction

  local function void finish_write(afl_axi_wr_burst burst, longint unsigned now);
    afl_axi_b_entry response = new();
    response.id = burst.id;
    response.resp = burst.resp;
    response.seq = b_seq++;
    response.ready_cycle = now + $urandom_range(b_delay_max, b_delay_min);
    if (burst.resp != AFL_RESP_OKAY) wr_error_bursts++;
    b_pending.push_back(response);
  endfunction

  // W beats may arrive before their AW, so they queue until it does
  local function void match_writes(longint unsigned now);
    while (aw_pending.size() > 0 && w_pending.size() > 0) begin
      afl_axi_wr_burst burst = aw_pending[0];
      afl_axi_w_beat beat = w_pending.pop_front();
      bit final_beat = burst.beat == burst.len;
      apply_write_beat(burst, beat, now);
      if (beat.last != final_beat)
        tracker.fail($sformatf("W id %0d addr 0x%010h: wlast %0d on beat %0d of %0d", burst.id,
                               burst.address, beat.last, burst.beat + 1, burst.len + 1));
      if (final_beat || beat.last) begin
        finish_write(burst, now);
        void'(aw_pending.pop_front());
      end else begin
        burst.beat++;
      end
    end
  endfunction

  local function afl_axi_b_entry pick_response(longint unsigned now);
    afl_axi_b_entry candidates[$];
    bit seen[int unsigned];
    foreach (b_pending[i]) begin
      afl_axi_b_entry response = b_pending[i];
      if (seen.exists(response.id)) continue;
      seen[response.id] = 1'b1;
      if (response.ready_cycle <= now) candidates.push_back(response);
      if (!b_reorder) break;
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  local task write_loop();
    longint unsigned now;
    afl_axi_b_entry next;
    forever begin
      @(posedge wvif.clk);
      now = sys.cycle;
      if (wvif.rst_n !== 1'b1) begin
        write_reset();
        wvif.awready <= 1'b0;
        wvif.wready <= 1'b0;
        wvif.bvalid <= 1'b0;
        continue;
      end
      wr_in_reset = 1'b0;

      // B handshake
      if (bvalid_now && wvif.bready === 1'b1) begin
        tracker.on_b(b_current.id);
        foreach (b_pending[i]) if (b_pending[i] == b_current) begin
          b_pending.delete(i);
          break;
        end
        b_current = null;
        bvalid_now = 1'b0;
      end

      // AW and W handshakes
      if (awready_now && wvif.awvalid === 1'b1) accept_write_address();
      if (wready_now && wvif.wvalid === 1'b1) begin
        afl_axi_w_beat beat = new();
        beat.data = wvif.wdata;
        beat.strb = wvif.wstrb;
        beat.last = wvif.wlast;
        w_pending.push_back(beat);
      end
      match_writes(now);

      // next B
      if (!bvalid_now) begin
        next = pick_response(now);
        if (next != null) begin
          b_current = next;
          wvif.bid <= next.id;
          wvif.bresp <= next.resp;
          wvif.bvalid <= 1'b1;
          bvalid_now = 1'b1;
        end else begin
          wvif.bvalid <= 1'b0;
        end
      end

      awready_now = $urandom_range(99, 0) >= awready_stall_pct;

      // Long awready stalls
      // The knob is tested before drawing, so runs without it keep their random sequence.
      if (awready_held == 0 && awready_long_stall_pct != 0 && $urandom_range(99, 0) < awready_long_stall_pct)
        awready_held = $urandom_range(awready_long_stall_max, 2);
      if (awready_held != 0) begin
        awready_now = 1'b0;
        awready_held--;
      end
      wready_now = $urandom_range(99, 0) >= wready_stall_pct;
      wvif.awready <= awready_now;
      wvif.wready <= wready_now;
    end
  endtask

endclass
