// Unit test of afl_rd_dma and its miss tracker
module tb_afl_rd_dma;
  import afl_pkg::*;

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned WordBeats = WORD_BYTES / BeatBytes;
  localparam int unsigned WayWidth = $clog2(CACHE_WAYS);
  localparam int unsigned Slots = 16 * CACHE_WAYS;
  localparam int unsigned Tags = 1 << RD_TAG_W;
  localparam int unsigned TimeoutCycles = 2_000_000;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [ARID_W-1:0] id;
    int unsigned       beat;
    longint unsigned   due;
  } burst_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [31:0]       pitch;
    int unsigned       shape;
    int unsigned       words;
    int unsigned       rows;
    bit                busy;
    bit                accepted;
    int unsigned       received;
    bit [15:0]         seen;
  } line_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       len;
    int unsigned       beat;
  } client_read_t;

  logic clk;
  logic rst_n;
  logic arvalid;
  logic arready;
  logic [ARID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [ARID_W-1:0] rid;
  logic [AXI_DW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_fill_if fill (.clk(clk));
  afl_rd_client_if client_if[RD_CLIENTS] (.clk(clk));

  // Knobs
  int latency_min;
  int latency_max;
  int ar_ready_rate;
  int r_stall_rate;
  int interleave_rate;
  bit oldest_first;
  bit lower_first;
  bit hold_uppers;
  int error_rate;
  int fill_rate;
  int client_rate;
  int shape_sel;  // -1 for any shape
  bit straddle;
  bit full_lines;

  // Scoreboard
  longint unsigned cycle;
  burst_t bursts[$];
  int current;
  line_t lines[Slots];
  int lines_open;
  int lines_done;
  int fill_beats;
  int errors;
  int expected_rd_err;
  int seen_rd_err;
  int client_open[RD_CLIENTS];
  int client_done[RD_CLIENTS];
  int pixel_open;
  int split_words;
  int split_words_max;
  bit last_fill_valid;
  afl_fill_data_t last_fill;

  afl_rd_dma u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .status      (status),
      .arvalid     (arvalid),
      .arready     (arready),
      .arid        (arid),
      .araddr      (araddr),
      .arlen       (arlen),
      .arsize      (arsize),
      .arburst     (arburst),
      .arcache     (arcache),
      .arprot      (arprot),
      .rvalid      (rvalid),
      .rready      (rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .fill        (fill),
      .fe_rd       (client_if[0]),
      .mesh_rd     (client_if[1]),
      .tnr_prev_rd (client_if[2]),
      .tnr_alpha_rd(client_if[3]),
      .tnr_apron_rd(client_if[4])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Memory contents and error responses are functions of the address. Only
  // addresses with the top bit set can fail, and error phases set it.
  function automatic logic [7:0] mem_byte(input logic [ADDR_W-1:0] addr);
    return addr[7:0] ^ (addr[15:8] * 8'd7) ^ (addr[23:16] * 8'd13) ^ (addr[31:24] * 8'd29)
        ^ addr[39:32];
  endfunction

  function automatic logic [AXI_DW-1:0] mem_beat(input logic [ADDR_W-1:0] addr);
    logic [AXI_DW-1:0] data;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      data[8*i+:8] = mem_byte(addr + ADDR_W'(i));
    end
    return data;
  endfunction

  function automatic bit beat_error(input logic [ADDR_W-1:0] addr);
    logic [31:0] h;
    h = 32'(addr >> 4) * 32'h9E37_79B1;
    return addr[ADDR_W-1] && h[31:22] < 10'd8;
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // AXI read responder
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bursts.delete();
      current = -1;
    end else begin
      automatic int ready_count = 0;
      automatic int pick = -1;
      if (arvalid && arready) begin
        automatic burst_t b;
        b.addr = araddr;
        b.len  = arlen;
        b.id   = arid;
        b.beat = 0;
        b.due  = cycle + 64'($urandom_range(latency_min, latency_max));
        bursts.push_back(b);
        if (arsize != 3'($clog2(
                BeatBytes
            )) || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'b000) begin
          fail("AR attributes wrong");
        end
      end
      arready <= $urandom_range(0, 99) < ar_ready_rate;

      if (rvalid && rready) begin
        if (WordBeats > 1 && !rid[ARID_W-1]) begin
          split_words += bursts[current].beat % 2 == 0 ? 1 : -1;
          if (split_words > split_words_max) begin
            split_words_max = split_words;
          end
        end
        bursts[current].beat++;
        if (rlast) begin
          bursts.delete(current);
          current = -1;
        end
      end

      // Next beat
      if (current >= 0 && $urandom_range(0, 99) < interleave_rate) begin
        current = -1;
      end
      if (current < 0) begin
        // Lower halves of fill words first. Holding upper halves while any
        // lower half is due or on its way keeps as many words split as the
        // bus allows.
        automatic bit hold_upper = hold_uppers && arvalid;
        if (lower_first) begin
          foreach (bursts[i]) begin
            if (!bursts[i].id[ARID_W-1] && bursts[i].beat % 2 == 0) begin
              hold_upper |= hold_uppers;
              if (bursts[i].due <= cycle) begin
                ready_count++;
                if ($urandom_range(1, ready_count) == 1) begin
                  pick = i;
                end
              end
            end
          end
        end
        if (pick < 0) begin
          foreach (bursts[i]) begin
            if (bursts[i].due <= cycle && !(hold_upper && !bursts[i].id[ARID_W-1])) begin
              ready_count++;
              if (oldest_first ? pick < 0 : $urandom_range(1, ready_count) == 1) begin
                pick = i;
              end
            end
          end
        end
        current = pick;
      end
      if (current >= 0 && $urandom_range(0, 99) >= r_stall_rate) begin
        automatic logic [ADDR_W-1:0] addr;
        addr = bursts[current].addr + ADDR_W'(bursts[current].beat * BeatBytes);
        rvalid <= 1'b1;
        rid <= bursts[current].id;
        rdata <= mem_beat(addr);
        rresp <= beat_error(addr) ? 2'b10 : 2'b00;
        rlast <= bursts[current].beat == int'(bursts[current].len);
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // Fill requests
  function automatic void new_line(output int slot);
    automatic int unsigned shape;
    automatic int unsigned row_words;
    automatic int unsigned row_count;
    automatic logic [ADDR_W-1:0] addr;
    automatic int tries = 0;
    do begin
      slot = $urandom_range(0, Slots - 1);
      tries++;
    end while (lines[slot].busy && tries < 64);
    if (lines[slot].busy) begin
      slot = -1;
      return;
    end
    shape = shape_sel >= 0 ? shape_sel : $urandom_range(0, 3);
    row_words = 1 << shape;
    row_count = 8 >> shape;
    addr = {error_rate != 0, 2'b0, 8'($urandom_range(0, 255)), 24'($urandom()), 5'b0};
    if (straddle) begin
      addr[11:0] = 12'(4096 - 32 * $urandom_range(1, row_words));
    end
    lines[slot].addr  = addr;
    lines[slot].shape = shape;
    lines[slot].words = full_lines ? row_words : $urandom_range(1, row_words);
    lines[slot].rows  = full_lines ? row_count : $urandom_range(1, row_count);
    case ($urandom_range(
        0, 2
    ))
      0: lines[slot].pitch = 32'(row_words * 32);
      1: lines[slot].pitch = 32'(32 * $urandom_range(row_words, 200));
      default: lines[slot].pitch = 32'(4096 * $urandom_range(1, 4) + 32 * $urandom_range(0, 127));
    endcase
    lines[slot].busy = 1'b1;
    lines[slot].accepted = 1'b0;
    lines[slot].received = 0;
    lines[slot].seen = '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fill.req_valid <= 1'b0;
    end else begin
      automatic bit need = !fill.req_valid;
      if (fill.req_valid && fill.req_ready) begin
        automatic int slot = {fill.req.set, fill.req.way};
        lines[slot].accepted = 1'b1;
        lines_open++;
        need = 1'b1;
      end
      if (need) begin
        automatic int slot;
        fill.req_valid <= 1'b0;
        if ($urandom_range(0, 99) < fill_rate) begin
          new_line(slot);
          if (slot >= 0) begin
            fill.req_valid <= 1'b1;
            fill.req.addr  <= lines[slot].addr;
            fill.req.pitch <= lines[slot].pitch;
            fill.req.shape <= afl_line_shape_e'(lines[slot].shape);
            fill.req.words <= 4'(lines[slot].words);
            fill.req.rows  <= 4'(lines[slot].rows);
            fill.req.set   <= 4'(slot >> WayWidth);
            fill.req.way   <= WayWidth'(slot);
          end
        end
      end
    end
  end

  // Word halves in a row
  always @(posedge clk) begin
    if (!rst_n) begin
      last_fill_valid = 1'b0;
    end else begin
      automatic
      bit
      same_word = last_fill.set == fill.data.set && last_fill.way == fill.data.way
          && last_fill.word == fill.data.word;
      if (WordBeats == 1) begin
        if (fill.data_valid && fill.data.half) begin
          fail("half flag set on the wide bus");
        end
      end else if (last_fill_valid && !last_fill.half) begin
        if (!fill.data_valid || !fill.data.half || !same_word) begin
          fail($sformatf(
               "lower half of set %0d way %0d word %0d not followed by its upper half",
               last_fill.set,
               last_fill.way,
               last_fill.word
               ));
        end
      end else if (fill.data_valid && fill.data.half) begin
        fail($sformatf(
             "upper half of set %0d way %0d word %0d without its lower half",
             fill.data.set,
             fill.data.way,
             fill.data.word
             ));
      end
      last_fill_valid = fill.data_valid;
      last_fill = fill.data;
    end
  end

  // Fill beats
  always @(posedge clk) begin
    if (rst_n && fill.data_valid) begin
      automatic int slot = {fill.data.set, fill.data.way};
      automatic int unsigned row_words = 1 << lines[slot].shape;
      automatic int unsigned row = fill.data.word / row_words;
      automatic int unsigned column = fill.data.word % row_words;
      automatic
      int unsigned
      index = fill.data.word * WordBeats + (WordBeats > 1 ? fill.data.half : 0);
      automatic logic [ADDR_W-1:0] addr;
      addr = lines[slot].addr + ADDR_W'(row * lines[slot].pitch + column * WORD_BYTES
          + (WordBeats > 1 && fill.data.half ? BeatBytes : 0));
      fill_beats++;
      if (!lines[slot].accepted) begin
        fail($sformatf("fill beat for idle slot %0d", slot));
      end else if (row >= lines[slot].rows || column >= lines[slot].words) begin
        fail($sformatf("slot %0d: word %0d outside the clipped line", slot, fill.data.word));
      end else if (lines[slot].seen[index]) begin
        fail($sformatf("slot %0d: beat %0d twice", slot, index));
      end else begin
        lines[slot].seen[index] = 1'b1;
        lines[slot].received++;
        if (fill.data.data !== mem_beat(addr)) begin
          fail($sformatf("slot %0d: data of beat %0d wrong (addr %h)", slot, index, addr));
        end
        if (fill.data.err !== beat_error(addr)) begin
          fail($sformatf("slot %0d: err flag of beat %0d wrong", slot, index));
        end
        if (fill.data.line_done !== (lines[slot].received
            == lines[slot].rows * lines[slot].words * WordBeats)) begin
          fail($sformatf(
               "slot %0d: line_done %0b on beat %0d of %0d",
               slot,
               fill.data.line_done,
               lines[slot].received,
               lines[slot].rows * lines[slot].words * WordBeats
               ));
        end
        if (fill.data.line_done) begin
          lines[slot].busy = 1'b0;
          lines[slot].accepted = 1'b0;
          lines_open--;
          lines_done++;
        end
      end
    end
  end

  // Read clients
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client
    client_read_t reads[Tags];
    bit [Tags-1:0] busy;
    logic finishing;

    assign finishing = client_if[c].resp_valid && client_if[c].resp_last;

    always @(posedge clk) begin
      if (!rst_n) begin
        client_if[c].req_valid <= 1'b0;
        busy = '0;
      end else begin
        automatic bit need = !client_if[c].req_valid;
        // Responses
        if (client_if[c].resp_valid) begin
          automatic int tag = client_if[c].resp_tag;
          automatic logic [ADDR_W-1:0] addr;
          if (!busy[tag]) begin
            fail($sformatf("client %0d: response for free tag %0d", c, tag));
          end else begin
            addr = reads[tag].addr + ADDR_W'(reads[tag].beat * BeatBytes);
            if (client_if[c].resp_data !== mem_beat(addr)) begin
              fail($sformatf("client %0d tag %0d: data wrong", c, tag));
            end
            if (client_if[c].resp_err !== beat_error(addr)) begin
              fail($sformatf("client %0d tag %0d: err wrong", c, tag));
            end
            if (client_if[c].resp_last !== (reads[tag].beat == reads[tag].len)) begin
              fail($sformatf("client %0d tag %0d: last wrong", c, tag));
            end
            if (client_if[c].resp_last) begin
              busy[tag] = 1'b0;
              client_open[c]--;
              client_done[c]++;
              if (c != 0) begin
                pixel_open--;
              end
            end
            reads[tag].beat++;
          end
        end
        // Requests
        if (client_if[c].req_valid && client_if[c].req_ready) begin
          busy[client_if[c].req_tag] = 1'b1;
          client_open[c]++;
          if (c != 0) begin
            pixel_open++;
          end
          need = 1'b1;
        end
        if (need) begin
          automatic int tag = $urandom_range(0, Tags - 1);
          client_if[c].req_valid <= 1'b0;
          if (!busy[tag] && $urandom_range(0, 99) < client_rate) begin
            automatic
            logic [ADDR_W-1:0]
            addr = {
              error_rate != 0, 7'($urandom()), 27'($urandom()), 5'b0
            };
            automatic int unsigned room = (4096 - addr[11:0]) / BeatBytes;
            automatic
            int unsigned
            len = $urandom_range(
                0, (room < 256 / BeatBytes ? room : 256 / BeatBytes) - 1
            );
            reads[tag].addr = addr;
            reads[tag].len  = len;
            reads[tag].beat = 0;
            client_if[c].req_valid <= 1'b1;
            client_if[c].req_addr  <= addr;
            client_if[c].req_len   <= 8'(len);
            client_if[c].req_tag   <= RD_TAG_W'(tag);
          end
        end
      end
    end
  end

  // Status
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (rvalid && rready && rresp != 2'b00
          && !(rid[ARID_W-1] && rid[7:4] == 4'(RD_CLIENT_FRONTEND))) begin
        expected_rd_err++;
      end
      if (status.rd_err) begin
        seen_rd_err++;
      end
    end
  end

  // Between edges both sides have counted the requests of the last edge, but
  // a client's last beat on its port has left the DUT's count and not ours.
  always @(negedge clk) begin
    if (rst_n && status.rd_pixel_idle) begin
      automatic int leaving = 0;
      leaving += int'(g_client[1].finishing) + int'(g_client[2].finishing);
      leaving += int'(g_client[3].finishing) + int'(g_client[4].finishing);
      if (lines_open > 0 || pixel_open - leaving > 0) begin
        fail($sformatf(
             "rd_pixel_idle with %0d lines and %0d client reads open",
             lines_open,
             pixel_open - leaving
             ));
      end
    end
  end

  // Watchdog
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_rd_dma: watchdog expired");
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    fill_rate   = 0;
    client_rate = 0;
    while (lines_open > 0 || fill.req_valid || client_open.sum() > 0 || bursts.size() > 0) begin
      @(posedge clk);
    end
    run(20);
  endtask

  task automatic knobs_random();
    latency_min = $urandom_range(1, 20);
    latency_max = latency_min + $urandom_range(0, 80);
    ar_ready_rate = $urandom_range(30, 100);
    r_stall_rate = $urandom_range(0, 40);
    interleave_rate = $urandom_range(0, 60);
    oldest_first = 1'b0;
    lower_first = 1'b0;
    hold_uppers = 1'b0;
    error_rate = $urandom_range(0, 1);
    fill_rate = $urandom_range(20, 100);
    client_rate = $urandom_range(0, 30);
  endtask

  task automatic measure(input string name, input int unsigned shape,
                         input int unsigned min_percent);
    automatic int start_beats;
    automatic int window = 4000;
    automatic int percent;
    latency_min = 200;
    latency_max = 200;
    ar_ready_rate = 100;
    r_stall_rate = 0;
    interleave_rate = 0;
    oldest_first = 1'b1;
    lower_first = 1'b0;
    hold_uppers = 1'b0;
    error_rate = 0;
    fill_rate = 100;
    client_rate = 0;
    shape_sel = shape;
    straddle = 1'b0;
    full_lines = 1'b1;
    run(600);
    start_beats = fill_beats;
    run(window);
    percent = (fill_beats - start_beats) * 100 / window;
    $display("rd_dma: %s fill throughput %0d %% of the bus at 200-cycle latency", name, percent);
    if (percent < min_percent) begin
      fail($sformatf("%s throughput %0d %% below %0d %%", name, percent, min_percent));
    end
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    lines_open = 0;
    lines_done = 0;
    fill_beats = 0;
    expected_rd_err = 0;
    seen_rd_err = 0;
    pixel_open = 0;
    split_words = 0;
    split_words_max = 0;
    foreach (client_open[c]) begin
      client_open[c] = 0;
      client_done[c] = 0;
    end
    foreach (lines[i]) begin
      lines[i].busy = 1'b0;
      lines[i].accepted = 1'b0;
    end
    cfg.cfg = '0;
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    shape_sel = -1;
    straddle = 1'b0;
    full_lines = 1'b0;
    knobs_random();
    fill_rate = 0;
    client_rate = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run(4);

    // Random traffic
    for (int phase = 0; phase < 12; phase++) begin
      knobs_random();
      shape_sel  = -1;
      straddle   = $urandom_range(0, 1);
      full_lines = $urandom_range(0, 3) == 0;
      run(1500);
    end
    drain();

    // Lines across 4 KB for every shape
    for (int shape = 0; shape < 4; shape++) begin
      knobs_random();
      shape_sel  = shape;
      straddle   = 1'b1;
      full_lines = $urandom_range(0, 1);
      run(2000);
      drain();
    end

    // Fill beats interleaved beat by beat. Phase 0 is random, phases 1 and 3
    // hold upper halves back while lower halves are on their way, and phase
    // 2 sends a full tracker's lower halves ahead of a run of upper halves,
    // which fills the pairing queue furthest.
    for (int phase = 0; phase < 4; phase++) begin
      knobs_random();
      interleave_rate = 100;
      shape_sel = phase % 2 == 0 ? 0 : -1;
      straddle = $urandom_range(0, 1);
      full_lines = phase % 2 == 0;
      if (phase == 1) begin
        lower_first = 1'b1;
        hold_uppers = 1'b1;
      end else if (phase >= 2) begin
        lower_first = 1'b1;
        hold_uppers = phase == 3;
        latency_min = phase == 2 ? 200 : 100;
        latency_max = phase == 2 ? 200 : 400;
        ar_ready_rate = 100;
        r_stall_rate = 0;
        fill_rate = 100;
        client_rate = 0;
      end
      run(4000);
      drain();
    end
    if (WordBeats > 1 && split_words_max < TRACKER_ENTRIES * 6) begin
      fail($sformatf("at most %0d fill words were split at once", split_words_max));
    end

    // Bandwidth
    measure("256Bx1", 3, 90);
    measure("32Bx8", 0, 90);

    if (!status.rd_pixel_idle) begin
      fail("rd_pixel_idle low after drain");
    end
    if (seen_rd_err != expected_rd_err) begin
      fail($sformatf("rd_err pulsed %0d times, expected %0d", seen_rd_err, expected_rd_err));
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_rd_dma: %0d errors", errors);
    end
    $display("rd_dma: %0d lines, %0d fill beats, client reads %p, %0d error beats", lines_done,
             fill_beats, client_done, expected_rd_err);
    if (WordBeats > 1) begin
      $display("rd_dma: up to %0d fill words split on the bus at once", split_words_max);
    end
    $display("PASS");
    $finish;
  end

endmodule
