// Transaction-level AXI rule checks and counts, fed by the memory model
class afl_axi_tracker;

  // Outstanding state
  longint unsigned rd_open_seq[int unsigned];
  longint unsigned rd_open_cycle[int unsigned];
  bit rd_first_beat_seen[int unsigned];
  bit wr_open[int unsigned];
  longint unsigned rd_seq = 0;

  // Counts
  int unsigned rd_bursts = 0;
  int unsigned wr_bursts = 0;
  int unsigned rd_reordered = 0;
  int unsigned max_rd_outstanding = 0;
  int unsigned max_wr_outstanding = 0;
  longint unsigned min_rd_latency = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned max_rd_latency = 0;
  int unsigned rule_errors = 0;

  function void fail(string message);
    rule_errors++;
    afl_log::error("axi", message);
  endfunction

  function void check_burst(string channel, int unsigned id, afl_addr_t address, bit [7:0] len,
                            bit [2:0] size, bit [1:0] burst);
    longint unsigned aligned_offset;
    longint unsigned total;
    string what = $sformatf("%s id %0d addr 0x%010h len %0d", channel, id, address, len);
    if (size != AFL_AXI_SIZE)
      fail($sformatf("%s: size %0d, the bus needs %0d", what, size, AFL_AXI_SIZE));
    if (burst != AFL_BURST_INCR)
      fail($sformatf("%s: burst type %0d is not INCR", what, burst));
    total = (longint'(len) + 1) * AFL_DW_BYTES;
    if (total > AFL_MAX_BURST_BYTES)
      fail($sformatf("%s: %0d bytes, more than %0d", what, total, AFL_MAX_BURST_BYTES));
    aligned_offset = address[11:0] & ~(AFL_DW_BYTES - 1);
    if (aligned_offset + total > 4096)
      fail($sformatf("%s: burst crosses a 4 KB boundary", what));
  endfunction

  function void on_ar(int unsigned id, afl_addr_t address, bit [7:0] len, bit [2:0] size,
                      bit [1:0] burst, longint unsigned cycle);
    check_burst("AR", id, address, len, size, burst);
    if (rd_open_seq.exists(id))
      fail($sformatf("AR id %0d reused while a read with that id is outstanding", id));
    rd_open_seq[id] = rd_seq++;
    rd_open_cycle[id] = cycle;
    rd_first_beat_seen[id] = 1'b0;
    rd_bursts++;
    if (rd_open_seq.num() > max_rd_outstanding) max_rd_outstanding = rd_open_seq.num();
  endfunction

  function void on_r(int unsigned id, bit last, longint unsigned cycle);
    longint unsigned latency;
    longint unsigned oldest;
    if (!rd_open_seq.exists(id)) begin
      fail($sformatf("R beat for id %0d with no read outstanding", id));
      return;
    end
    if (!rd_first_beat_seen[id]) begin
      latency = cycle - rd_open_cycle[id];
      if (latency < min_rd_latency) min_rd_latency = latency;
      if (latency > max_rd_latency) max_rd_latency = latency;
      rd_first_beat_seen[id] = 1'b1;
    end
    if (last) begin
      oldest = rd_open_seq[id];
      foreach (rd_open_seq[other]) if (rd_open_seq[other] < oldest) oldest = rd_open_seq[other];
      if (oldest != rd_open_seq[id]) rd_reordered++;
      rd_open_seq.delete(id);
      rd_open_cycle.delete(id);
      rd_first_beat_seen.delete(id);
    end
  endfunction

  function void on_aw(int unsigned id, afl_addr_t address, bit [7:0] len, bit [2:0] size,
                      bit [1:0] burst);
    check_burst("AW", id, address, len, size, burst);
    if (wr_open.exists(id))
      fail($sformatf("AW id %0d reused while a write with that id awaits its B response", id));
    wr_open[id] = 1'b1;
    wr_bursts++;
    if (wr_open.num() > max_wr_outstanding) max_wr_outstanding = wr_open.num();
  endfunction

  function void on_b(int unsigned id);
    if (!wr_open.exists(id)) fail($sformatf("B response for id %0d with no write outstanding", id));
    wr_open.delete(id);
  endfunction

  function void reset();
    rd_open_seq.delete();
    rd_open_cycle.delete();
    rd_first_beat_seen.delete();
    wr_open.delete();
  endfunction

  function int unsigned reads_outstanding();
    return rd_open_seq.num();
  endfunction

  function int unsigned writes_outstanding();
    return wr_open.num();
  endfunction

endclass
