// Unit test of afl_wr_dma
module tb_afl_wr_dma;
  import afl_pkg::*;

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned TimeoutCycles = 2_000_000;

  typedef struct {
    logic [AWID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
  } aw_t;

  typedef struct {
    logic [AXI_DW-1:0]   data;
    logic [AXI_DW/8-1:0] strb;
  } beat_t;

  typedef struct {
    logic [AWID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    beat_t             beats[$];
    longint unsigned   due;
  } write_t;

  typedef struct {
    logic [ADDR_W-1:0] words[$];
    bit                dropped;
  } fence_t;

  logic clk;
  logic rst_n;
  logic awvalid;
  logic awready;
  logic [AWID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DW-1:0] wdata;
  logic [AXI_DW/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AWID_W-1:0] bid;
  logic [1:0] bresp;

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_wr_client_if wr_if[WR_CLIENTS] (.clk(clk));

  // Knobs
  int aw_ready_rate;
  int w_ready_rate;
  int b_delay_max;
  int b_error_rate;
  int seg_rate;
  int gap_rate;
  int fence_rate;
  int zero_rate;
  int jump_rate;
  bit one_beat;

  // Memory and model
  longint unsigned cycle;
  logic [7:0] mem[logic [ADDR_W-1:0]];
  logic [7:0] expected[logic [ADDR_W-1:0]];
  logic [7:0] maybe[logic [ADDR_W-1:0]];
  bit forbidden[logic [ADDR_W-1:0]];
  aw_t aws[$];
  write_t wbursts[$];
  write_t pending[$];
  beat_t w_current[$];
  int b_current;
  int errors;
  int writes;
  int b_errors;
  int seen_wr_err;
  int fences_sent[WR_CLIENTS];
  int fences_done[WR_CLIENTS];
  fence_t fence_queue[WR_CLIENTS][$];
  bit stop_seen;

  // W after AW
  longint unsigned aws_offered;
  longint unsigned w_bursts_done;
  int w_beat;
  bit aw_waiting;
  int w_idle_run;
  int w_idle_max;
  int stop_age;
  int w_beats;
  int aws_after_stop;
  int aw_stop_age_max;
  real one_beat_rate;
  real stream_rate;

  afl_wr_dma u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .status  (status),
      .awvalid (awvalid),
      .awready (awready),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awcache (awcache),
      .awprot  (awprot),
      .wvalid  (wvalid),
      .wready  (wready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .bvalid  (bvalid),
      .bready  (bready),
      .bid     (bid),
      .bresp   (bresp),
      .out_wr  (wr_if[0]),
      .tnr_wr  (wr_if[1]),
      .alpha_wr(wr_if[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // AXI write responder
  // Bytes land in memory when the B response is sent, so a completed fence
  // must find them there.
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      b_current = -1;
      aws_offered = 0;
      w_bursts_done = 0;
      w_beat = 0;
      aw_waiting = 1'b0;
      w_idle_run = 0;
      stop_age = -1;
      w_idle_max = 0;
      aws_after_stop = 0;
      aw_stop_age_max = 0;
      w_beats = 0;
    end else begin
      automatic bit aw_first = awvalid && !aw_waiting;
      automatic longint unsigned offered = aws_offered + 64'(aw_first);

      // W after AW, taken from the ports alone
      stop_age = cfg.stop ? stop_age + 1 : -1;
      if (aw_first && stop_age >= 0) begin
        aws_after_stop++;
        if (stop_age > aw_stop_age_max) begin
          aw_stop_age_max = stop_age;
        end
        if (stop_age > 16) begin
          fail($sformatf("AW first offered %0d cycles after stop", stop_age));
        end
      end
      if (wvalid && offered <= w_bursts_done) begin
        fail($sformatf("W beat of burst %0d before its AW", w_bursts_done));
      end
      if (!wvalid && w_beat != 0) begin
        fail($sformatf("wvalid low after beat %0d of burst %0d", w_beat, w_bursts_done));
      end
      if (!wvalid && offered > w_bursts_done) begin
        w_idle_run++;
        if (w_idle_run > w_idle_max) begin
          w_idle_max = w_idle_run;
        end
        if (w_idle_run > 2) begin
          fail($sformatf(
               "wvalid low %0d cycles while the AW of burst %0d waits", w_idle_run, w_bursts_done));
        end
      end else begin
        w_idle_run = 0;
      end
      aws_offered = offered;
      aw_waiting  = awvalid && !awready;
      if (wvalid && wready) begin
        w_beats++;
        w_beat = wlast ? 0 : w_beat + 1;
        if (wlast) begin
          w_bursts_done++;
        end
      end

      if (awvalid && awready) begin
        automatic aw_t a;
        a.id   = awid;
        a.addr = awaddr;
        a.len  = awlen;
        aws.push_back(a);
        if (awsize != 3'($clog2(
                BeatBytes
            )) || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000) begin
          fail("AW attributes wrong");
        end
      end
      if (wvalid && wready) begin
        automatic beat_t b;
        b.data = wdata;
        b.strb = wstrb;
        w_current.push_back(b);
        if (wlast) begin
          automatic write_t w;
          w.beats = w_current;
          wbursts.push_back(w);
          w_current.delete();
        end
      end
      while (aws.size() > 0 && wbursts.size() > 0) begin
        automatic aw_t a = aws.pop_front();
        automatic write_t w = wbursts.pop_front();
        if (w.beats.size() != int'(a.len) + 1) begin
          fail($sformatf("AW len %0d with %0d W beats", a.len, w.beats.size()));
        end
        w.id   = a.id;
        w.addr = a.addr;
        w.due  = cycle + 64'($urandom_range(1, b_delay_max));
        pending.push_back(w);
        writes++;
      end
      awready <= $urandom_range(0, 99) < aw_ready_rate;
      wready  <= $urandom_range(0, 99) < w_ready_rate;

      // B
      if (bvalid && bready) begin
        automatic write_t w = pending[b_current];
        foreach (w.beats[i]) begin
          for (int unsigned j = 0; j < BeatBytes; j++) begin
            if (w.beats[i].strb[j]) begin
              mem[w.addr+ADDR_W'(i*BeatBytes+j)] = w.beats[i].data[8*j+:8];
            end
          end
        end
        pending.delete(b_current);
        b_current = -1;
      end
      if (b_current < 0) begin
        automatic int ready_count = 0;
        foreach (pending[i]) begin
          if (pending[i].due <= cycle) begin
            ready_count++;
            if ($urandom_range(1, ready_count) == 1) begin
              b_current = i;
            end
          end
        end
        bvalid <= 1'b0;
        if (b_current >= 0) begin
          bvalid <= 1'b1;
          bid <= pending[b_current].id;
          bresp <= $urandom_range(0, 99) < b_error_rate ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // Clients
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    logic [ADDR_W-1:0] word_addr;
    bit repeat_ok;
    fence_t open_fence;

    always @(posedge clk) begin
      if (!rst_n) begin
        wr_if[c].seg_valid <= 1'b0;
        word_addr = ADDR_W'(c + 1) << 32;
        repeat_ok = 1'b0;
        open_fence.words.delete();
        open_fence.dropped = 1'b0;
      end else begin
        automatic bit need = !wr_if[c].seg_valid;
        if (wr_if[c].fence_done) begin
          if (fence_queue[c].size() == 0) begin
            fail($sformatf("client %0d: fence_done without a fence", c));
          end else begin
            automatic fence_t f = fence_queue[c].pop_front();
            fences_done[c]++;
            if (!f.dropped) begin
              foreach (f.words[i]) begin
                for (int unsigned j = 0; j < WORD_BYTES; j++) begin
                  automatic logic [ADDR_W-1:0] a = f.words[i] + ADDR_W'(j);
                  if (expected.exists(a) && (!mem.exists(a) || mem[a] !== expected[a])) begin
                    fail($sformatf("client %0d: fence done before byte %h was written", c, a));
                  end
                end
              end
            end
          end
        end
        if (wr_if[c].seg_valid && wr_if[c].seg_ready) begin
          automatic afl_wr_seg_t s = wr_if[c].seg;
          for (int unsigned j = 0; j < WORD_BYTES; j++) begin
            automatic logic [ADDR_W-1:0] a = s.addr + ADDR_W'(j);
            if (s.strb[j]) begin
              if (cfg.stop) begin
                if (!maybe.exists(a)) begin
                  forbidden[a] = 1'b1;
                end
              end else if (stop_seen) begin
                maybe[a] = s.data[8*j+:8];
              end else begin
                expected[a] = s.data[8*j+:8];
              end
            end
          end
          open_fence.words.push_back(s.addr);
          open_fence.dropped |= stop_seen;
          if (s.fence) begin
            fence_queue[c].push_back(open_fence);
            fences_sent[c]++;
            open_fence.words.delete();
            open_fence.dropped = 1'b0;
          end
          repeat_ok = !s.fence;
          need = 1'b1;
        end
        if (need) begin
          wr_if[c].seg_valid <= 1'b0;
          if ($urandom_range(0, 99) < gap_rate || $urandom_range(0, 99) >= seg_rate) begin
            repeat_ok = 1'b0;
          end else begin
            automatic afl_wr_seg_t s;
            automatic int kind = $urandom_range(0, 99);
            if (one_beat || !(repeat_ok && kind < 15)) begin
              if (one_beat || kind < 15 + jump_rate) begin
                word_addr += ADDR_W'(32 * $urandom_range(2, 200));
                // Land a few words short of a 4 KB boundary
                if ($urandom_range(0, 2) == 0) begin
                  word_addr = (word_addr | ADDR_W'(12'hfff)) + ADDR_W'(4096 + 1)
                      - ADDR_W'(32 * $urandom_range(1, 9));
                end
              end else begin
                word_addr += ADDR_W'(32);
              end
            end
            s.addr = word_addr;
            s.data = {8{$urandom()}};
            case ($urandom_range(
                0, 5
            ))
              0, 1: s.strb = '1;
              2: s.strb = 32'({$urandom()});
              3: s.strb = 32'h0000_ffff;
              4: s.strb = 32'hffff_0000;
              default: s.strb = 32'((64'h1 << $urandom_range(1, 32)) - 1) << $urandom_range(0, 16);
            endcase
            if ($urandom_range(0, 99) < zero_rate) begin
              s.strb = '0;
            end

            // Strobes within one beat, so the word is a burst of its own
            if (one_beat) begin
              automatic int unsigned half = $urandom_range(0, WORD_BYTES / BeatBytes - 1);
              s.strb = 32'({$urandom()} | 1) & 32'((64'h1 << BeatBytes) - 1);
              s.strb = s.strb << (half * BeatBytes);
            end
            s.fence = $urandom_range(0, 99) < fence_rate;
            wr_if[c].seg_valid <= 1'b1;
            wr_if[c].seg <= s;
          end
        end
      end
    end
  end

  // Status
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (bvalid && bready && bresp != 2'b00) begin
        b_errors++;
      end
      if (status.wr_err) begin
        seen_wr_err++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && status.wr_idle
        && (aws.size() > 0 || wbursts.size() > 0 || pending.size() > 0 || w_current.size() > 0)) begin
      fail("wr_idle with writes outstanding");
    end
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_wr_dma: watchdog expired");
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic knobs_random();
    aw_ready_rate = $urandom_range(20, 100);
    w_ready_rate = $urandom_range(20, 100);
    b_delay_max = $urandom_range(1, 100);
    b_error_rate = $urandom_range(0, 1) * 5;
    seg_rate = $urandom_range(30, 100);
    gap_rate = $urandom_range(0, 20);
    fence_rate = $urandom_range(0, 8);
    zero_rate = $urandom_range(0, 10);
    jump_rate = $urandom_range(0, 40);
    one_beat = 1'b0;
  endtask

  // The weights are job settings, so they change only while the DMA is idle
  task automatic weights_random();
    cfg.cfg.out.weight.out = 3'($urandom());
    cfg.cfg.out.weight.tnr = 3'($urandom());
    cfg.cfg.out.weight.alpha = 3'($urandom());
  endtask

  task automatic drain();
    seg_rate = 0;
    aw_ready_rate = 100;
    w_ready_rate = 100;
    while (!status.wr_idle || wr_if[0].seg_valid || wr_if[1].seg_valid || wr_if[2].seg_valid
           || pending.size() > 0) begin
      @(posedge clk);
    end
    run(20);
  endtask

  // Traffic for the one-beat and full-rate cases
  task automatic knobs_stream(input bit single, input int aw_rate, input int w_rate);
    knobs_random();
    one_beat = single;
    aw_ready_rate = aw_rate;
    w_ready_rate = w_rate;
    seg_rate = 100;
    gap_rate = 0;
    zero_rate = 0;
    jump_rate = 0;
  endtask

  // W beats a cycle with both channels always ready
  task automatic measure(input bit single, output real rate);
    longint unsigned first;
    knobs_stream(single, 100, 100);
    fence_rate   = 0;
    b_delay_max  = 4;
    b_error_rate = 0;
    run(200);
    first = w_beats;
    run(2000);
    rate = real'(w_beats - first) / 2000.0;
  endtask

  task automatic compare();
    foreach (expected[a]) begin
      if (!mem.exists(a)) begin
        fail($sformatf("byte %h never written", a));
      end else if (mem[a] !== expected[a]) begin
        fail($sformatf("byte %h is %h, expected %h", a, mem[a], expected[a]));
      end
    end
    foreach (mem[a]) begin
      if (!expected.exists(a)) begin
        if (!maybe.exists(a)) begin
          fail($sformatf("byte %h written without a strobe", a));
        end else if (mem[a] !== maybe[a]) begin
          fail($sformatf("byte %h is %h, expected %h", a, mem[a], maybe[a]));
        end
      end
      if (forbidden.exists(a) && !maybe.exists(a)) begin
        fail($sformatf("byte %h written in drop mode", a));
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    writes = 0;
    b_errors = 0;
    seen_wr_err = 0;
    stop_seen = 1'b0;
    foreach (fences_sent[c]) begin
      fences_sent[c] = 0;
      fences_done[c] = 0;
    end
    cfg.cfg = '0;
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b1;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    knobs_random();
    weights_random();
    seg_rate = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run(4);

    // Random segment streams
    for (int phase = 0; phase < 16; phase++) begin
      if (phase % 4 == 0) begin
        drain();
        weights_random();
      end
      knobs_random();
      run(1500);
    end
    drain();
    compare();

    // One-beat bursts behind a slow AW channel
    knobs_stream(1'b1, 30, 60);
    run(4000);
    drain();
    compare();

    measure(1'b1, one_beat_rate);
    measure(1'b0, stream_rate);
    drain();
    compare();

    // Drop mode
    stop_seen = 1'b1;
    weights_random();
    knobs_random();
    fence_rate = 10;
    run(300);
    @(negedge clk);
    cfg.stop = 1'b1;
    run(1000);
    drain();
    @(negedge clk);
    cfg.stop = 1'b0;
    compare();

    // Stop while the AW channel holds one-beat bursts
    for (int round = 0; round < 12; round++) begin
      knobs_stream(1'b1, 30, 60);
      run($urandom_range(50, 400));
      @(negedge clk);
      cfg.stop = 1'b1;
      aw_ready_rate = 5;
      run(100);
      drain();
      @(negedge clk);
      cfg.stop = 1'b0;
    end
    compare();

    foreach (fences_sent[c]) begin
      if (fences_sent[c] != fences_done[c]) begin
        fail($sformatf("client %0d: %0d fences, %0d completed", c, fences_sent[c], fences_done[c]));
      end
    end
    if (seen_wr_err != b_errors) begin
      fail($sformatf("wr_err pulsed %0d times, expected %0d", seen_wr_err, b_errors));
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_wr_dma: %0d errors", errors);
    end
    $display("wr_dma: %0d bursts, %0d bytes, fences %p, %0d error responses", writes,
             expected.size(), fences_done, b_errors);
    $display("wr_dma: W beats a cycle %0.3f one-beat, %0.3f streaming", one_beat_rate, stream_rate);
    $display("wr_dma: longest W wait behind an AW %0d cycles", w_idle_max);
    $display("wr_dma: %0d AWs first offered under stop, the last %0d cycles after it rose",
             aws_after_stop, aw_stop_age_max);
    $display("PASS");
    $finish;
  end

endmodule
