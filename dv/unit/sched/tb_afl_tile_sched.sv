// Unit test of afl_tile_sched against a behavioural pass list
module tb_afl_tile_sched;
  import afl_pkg::*;

  localparam int unsigned Jobs = 60;
  localparam int unsigned TimeoutCycles = 2_000_000;

  typedef struct {
    int tile_x;
    int tile_y;
    int box[4];
    int pass_box[4];
    int slot;
    bit background;
    bit first;
    bit last;
    bit job_last;
  } pass_t;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg_bus (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_stream_if #(.T(afl_pass_t)) pass_bus (.clk(clk));

  afl_tile_sched u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .status  (status),
      .pass_out(pass_bus)
  );

  int errors;
  int cycle;
  pass_t expected[$];
  pass_t received[$];
  int received_cycle[$];
  int in_flight;
  int ready_percent;
  int retire_percent;
  int total_passes;
  int stopped_jobs;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string what);
    errors++;
    $error("tb_afl_tile_sched: %s", what);
  endtask

  function automatic int max2(input int a, input int b);
    return a > b ? a : b;
  endfunction

  function automatic int min2(input int a, input int b);
    return a < b ? a : b;
  endfunction

  // -------------------------------------------------------------------------
  // Sink: random ready, credits come back after a random delay
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pass_bus.ready <= 1'b0;
      status.pass_retired <= 1'b0;
      in_flight = 0;
    end else begin
      if (pass_bus.valid && pass_bus.ready) begin
        pass_t p;
        afl_pass_t d;
        d = pass_bus.data;
        p.tile_x = d.tile_x;
        p.tile_y = d.tile_y;
        p.box = '{d.tile_box.x0, d.tile_box.y0, d.tile_box.x1, d.tile_box.y1};
        p.pass_box = '{d.pass_box.x0, d.pass_box.y0, d.pass_box.x1, d.pass_box.y1};
        p.slot = d.slot;
        p.background = d.background;
        p.first = d.first;
        p.last = d.last;
        p.job_last = d.job_last;
        received.push_back(p);
        received_cycle.push_back(cycle);
        in_flight++;
      end
      status.pass_retired <= 1'b0;
      if (in_flight > 0 && $urandom_range(0, 99) < retire_percent) begin
        status.pass_retired <= 1'b1;
        in_flight--;
      end
      pass_bus.ready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // -------------------------------------------------------------------------
  // Behavioural pass list
  // -------------------------------------------------------------------------
  function automatic bit inside_rect(input int box[4], input afl_rect16_t rect);
    return box[0] >= rect.left && box[2] <= rect.right && box[1] >= rect.top && box[3] <= rect.bottom;
  endfunction

  task automatic build_expected(input afl_desc_t desc);
    afl_rect16_t target;
    afl_rect16_t sub;
    pass_t p;
    expected.delete();
    target = desc.out.target;
    sub = desc.out.subframe;
    for (int ty = target.top; ty < target.bottom; ty += TILE_H) begin
      for (int tx = target.left; tx < target.right; tx += TILE_W) begin
        int box[4];
        int count;
        box = '{
            max2(tx, target.left),
            max2(ty, target.top),
            min2(tx + TILE_W, target.right),
            min2(ty + TILE_H, target.bottom)
        };
        if (desc.out.ctrl.subframe_en) begin
          box = '{
              max2(box[0], sub.left),
              max2(box[1], sub.top),
              min2(box[2], sub.right),
              min2(box[3], sub.bottom)
          };
        end
        if (box[0] >= box[2] || box[1] >= box[3]) continue;
        count = 0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          afl_rect16_t dest;
          int pass_box[4];
          bit covered;
          if (!desc.slot[s].ctrl.enable) continue;
          dest = desc.slot[s].dst_rect;
          pass_box = '{
              max2(box[0], dest.left),
              max2(box[1], dest.top),
              min2(box[2], dest.right),
              min2(box[3], dest.bottom)
          };
          if (pass_box[0] >= pass_box[2] || pass_box[1] >= pass_box[3]) continue;
          covered = 1'b0;
          for (int i = 0; i < 8; i++) begin
            if (desc.slot[s].clear_rect_mask[i] && inside_rect(pass_box, desc.clear_rect[i])) begin
              covered = 1'b1;
            end
          end
          if (covered) continue;
          p.tile_x = tx;
          p.tile_y = ty;
          p.box = box;
          p.pass_box = pass_box;
          p.slot = s;
          p.background = 1'b0;
          p.first = count == 0;
          p.last = 1'b0;
          p.job_last = 1'b0;
          expected.push_back(p);
          count++;
        end
        if (count == 0) begin
          p.tile_x = tx;
          p.tile_y = ty;
          p.box = box;
          p.pass_box = box;
          p.slot = 0;
          p.background = 1'b1;
          p.first = 1'b1;
          p.last = 1'b0;
          p.job_last = 1'b0;
          expected.push_back(p);
        end
        expected[$].last = 1'b1;
      end
    end
    expected[$].job_last = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Random jobs
  // -------------------------------------------------------------------------
  function automatic afl_rect16_t random_rect(input int limit, input int min_size,
                                              input int max_size);
    afl_rect16_t rect;
    int left;
    int top;
    left = $urandom_range(0, limit);
    top = $urandom_range(0, limit);
    rect.left = 16'(left);
    rect.top = 16'(top);
    rect.right = 16'(left + $urandom_range(min_size, max_size));
    rect.bottom = 16'(top + $urandom_range(min_size, max_size));
    return rect;
  endfunction

  function automatic afl_desc_t random_desc();
    afl_desc_t   desc;
    afl_rect16_t target;
    desc = '0;
    target = random_rect(200, 1, 330);
    desc.out.target = target;
    if ($urandom_range(0, 2) == 0) begin
      int left;
      int top;
      left = $urandom_range(target.left, target.right - 1);
      top = $urandom_range(target.top, target.bottom - 1);
      desc.out.ctrl.subframe_en = 1'b1;
      desc.out.subframe.left = 16'(left);
      desc.out.subframe.top = 16'(top);
      desc.out.subframe.right = 16'($urandom_range(left + 1, target.right));
      desc.out.subframe.bottom = 16'($urandom_range(top + 1, target.bottom));
    end
    for (int i = 0; i < 8; i++) begin
      desc.clear_rect[i] = random_rect(300, 1, 250);
    end
    for (int s = 0; s < DESC_SLOTS; s++) begin
      desc.slot[s].ctrl.enable = $urandom_range(0, 99) < 60;
      desc.slot[s].dst_rect = random_rect(300, 1, 300);
      desc.slot[s].clear_rect_mask = $urandom_range(0, 2) == 0 ? 8'($urandom()) : 8'h00;
    end

    // Clear rectangles that exactly cover a destination or the target
    for (int i = 0; i < 8; i++) begin
      case ($urandom_range(
          0, 3
      ))
        0: desc.clear_rect[i] = desc.slot[$urandom_range(0, DESC_SLOTS-1)].dst_rect;
        1: desc.clear_rect[i] = target;
        default: ;
      endcase
    end
    return desc;
  endfunction

  task automatic run_job(input afl_desc_t desc, input int stop_after, input bit timed);
    int guard;
    received.delete();
    received_cycle.delete();
    build_expected(desc);
    @(posedge clk);
    cfg_bus.cfg <= desc;
    cfg_bus.job_start <= 1'b1;
    cfg_bus.job_active <= 1'b1;
    @(posedge clk);
    cfg_bus.job_start <= 1'b0;
    @(posedge clk);

    // Run, stopping after a number of passes when asked
    guard = 0;
    while (!(status.sched_done && !cfg_bus.job_start) && guard < 200_000) begin
      @(posedge clk);
      guard++;
      if (stop_after >= 0 && received.size() >= stop_after) cfg_bus.stop <= 1'b1;
    end
    if (guard >= 200_000) fail("scheduler never finished");
    repeat (4) @(posedge clk);
    while (in_flight != 0 || pass_bus.valid) @(posedge clk);
    cfg_bus.stop <= 1'b0;
    cfg_bus.job_active <= 1'b0;
    repeat (3) @(posedge clk);

    // Compare
    total_passes += received.size();
    if (stop_after >= 0) stopped_jobs++;
    if (stop_after < 0) begin
      if (received.size() != expected.size()) begin
        fail($sformatf("%0d passes, expected %0d", received.size(), expected.size()));
      end
    end else if (received.size() > expected.size() ||
                 (received.size() != 0 && !received[$].last)) begin
      fail($sformatf("stopped walk ended badly after %0d passes", received.size()));
    end
    for (int i = 0; i < received.size() && i < expected.size(); i++) begin
      pass_t r;
      pass_t e;
      r = received[i];
      e = expected[i];
      if (stop_after >= 0 && i == received.size() - 1 && r.job_last) e.job_last = 1'b1;
      if (r != e) begin
        fail($sformatf(
             "pass %0d: tile %0d,%0d slot %0d bg %0b box %0d..%0d f%0b l%0b j%0b, expected tile %0d,%0d slot %0d bg %0b box %0d..%0d f%0b l%0b j%0b",
             i,
             r.tile_x,
             r.tile_y,
             r.slot,
             r.background,
             r.pass_box[0],
             r.pass_box[2],
             r.first,
             r.last,
             r.job_last,
             e.tile_x,
             e.tile_y,
             e.slot,
             e.background,
             e.pass_box[0],
             e.pass_box[2],
             e.first,
             e.last,
             e.job_last
             ));
        break;
      end
    end
    begin
      int tiles;
      tiles = 0;
      foreach (received[i]) if (received[i].first) tiles++;
      if (status.tiles_issued != 32'(tiles)) begin
        fail($sformatf("tiles_issued %0d, %0d tiles seen", status.tiles_issued, tiles));
      end
    end
    if (timed && received.size() > 1 &&
        received_cycle[$] - received_cycle[0] != received.size() - 1) begin
      fail($sformatf(
           "%0d passes took %0d cycles", received.size(), received_cycle[$] - received_cycle[0] + 1
           ));
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    total_passes = 0;
    stopped_jobs = 0;
    ready_percent = 100;
    retire_percent = 100;
    cfg_bus.cfg = '0;
    cfg_bus.job_start = 1'b0;
    cfg_bus.job_active = 1'b0;
    cfg_bus.stop = 1'b0;
    cfg_bus.surface_id = '0;
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Full rate
    for (int j = 0; j < 5; j++) run_job(random_desc(), -1, 1'b1);

    // Random backpressure and credit return
    for (int j = 0; j < Jobs; j++) begin
      ready_percent  = $urandom_range(20, 100);
      retire_percent = $urandom_range(10, 100);
      run_job(random_desc(), j % 4 == 3 ? $urandom_range(0, 12) : -1, 1'b0);
    end

    $display("tb_afl_tile_sched: %0d cycles, %0d passes, %0d stopped jobs", cycle, total_passes,
             stopped_jobs);
    if (errors == 0) $display("PASS");
    else $error("tb_afl_tile_sched: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_tile_sched: watchdog expired");
  end

endmodule
