// Unit test of afl_out_dither against the hash and memory coordinates of the specification
module tb_afl_out_dither;
  import afl_pkg::*;
  import afl_out_pkg::*;

  localparam int unsigned Latency = DITHER_LATENCY;
  localparam int unsigned Jobs = 3000;

  typedef struct {
    bit          transpose;
    bit          flip_x;
    bit          flip_y;
    int unsigned last_x;
    int unsigned last_y;
    logic [15:0] seed;
    int unsigned x;
    int unsigned y;
    bit          column;
    bit          check;
  } quad_t;

  logic clk;
  logic en;
  logic transpose;
  logic flip_x;
  logic flip_y;
  logic [DITHER_COORD_W-1:0] last_x;
  logic [DITHER_COORD_W-1:0] last_y;
  logic [15:0] seed;
  logic [DITHER_COORD_W-1:0] x;
  logic [DITHER_COORD_W-1:0] y;
  logic column;
  logic [PPC-1:0][3:0][15:0] noise;

  quad_t pipe[$];
  quad_t driven;
  bit advanced;
  int errors;
  int checked;

  afl_out_dither u_dut (
      .clk      (clk),
      .en       (en),
      .transpose(transpose),
      .flip_x   (flip_x),
      .flip_y   (flip_y),
      .last_x   (last_x),
      .last_y   (last_y),
      .seed     (seed),
      .x        (x),
      .y        (y),
      .column   (column),
      .noise    (noise)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model: the specification's hash on memory coordinates
  function automatic logic [15:0] hash(input logic [15:0] s, input int unsigned hx,
                                       input int unsigned hy, input int unsigned c);
    logic [31:0] h;
    h = {14'(hx), 14'(hy), 2'(c), 2'b00} ^ {s, s};
    for (int round = 0; round < 3; round++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      h = h + 32'h9E3779B9;
    end
    return h[31:16];
  endfunction

  function automatic logic [15:0] expected(input quad_t q, input int lane, input int c);
    int cx;
    int cy;
    int mx;
    int my;
    cx = int'(q.x) + (q.column ? 0 : lane);
    cy = int'(q.y) + (q.column ? lane : 0);
    mx = q.transpose ? cy : cx;
    my = q.transpose ? cx : cy;
    if (q.flip_x) mx = int'(q.last_x) - mx;
    if (q.flip_y) my = int'(q.last_y) - my;
    return hash(q.seed, unsigned'(mx) % 16384, unsigned'(my) % 16384, c);
  endfunction

  always @(posedge clk) begin
    advanced = en;
    if (en) begin
      pipe.push_back(driven);
      if (pipe.size() > Latency) begin
        void'(pipe.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (advanced && pipe.size() == Latency && pipe[0].check) begin
      for (int lane = 0; lane < PPC; lane++) begin
        for (int c = 0; c < 4; c++) begin
          checked++;
          if (noise[lane][c] !== expected(pipe[0], lane, c)) begin
            errors++;
            if (errors < 10) begin
              $error(
                  "x %0d y %0d column %b transpose %b flip %b%b last %0d %0d seed %h lane %0d c %0d: noise %h, expected %h",
                  pipe[0].x, pipe[0].y, pipe[0].column, pipe[0].transpose, pipe[0].flip_x,
                  pipe[0].flip_y, pipe[0].last_x, pipe[0].last_y, pipe[0].seed, lane, c,
                  noise[lane][c], expected(pipe[0], lane, c));
            end
          end
        end
      end
    end
  end

  task automatic drive(input quad_t q);
    @(negedge clk);
    en = 1'b1;
    driven = q;
    transpose = q.transpose;
    flip_x = q.flip_x;
    flip_y = q.flip_y;
    last_x = DITHER_COORD_W'(q.last_x);
    last_y = DITHER_COORD_W'(q.last_y);
    seed = q.seed;
    x = DITHER_COORD_W'(q.x);
    y = DITHER_COORD_W'(q.y);
    column = q.column;
    @(posedge clk);
    while ($urandom_range(
        0, 7
    ) == 0) begin
      @(negedge clk);
      en = 1'b0;
      @(posedge clk);
    end
  endtask

  initial begin
    quad_t q;
    errors = 0;
    checked = 0;
    en = 1'b0;
    driven = '{default: 0};

    // The specification's examples
    if (hash(16'h0000, 0, 0, 0) !== 16'h2DC7 || hash(16'h1234, 5, 7, 1) !== 16'hA1C8) begin
      $fatal(1, "tb_afl_out_dither: model misses the specification's examples");
    end

    // Jobs of 64 quads. The settings are job constants, so each job ends
    // with Latency unchecked quads that flush it out under its own settings.
    for (int job = 0; job < Jobs; job++) begin
      q.transpose = 1'($urandom());
      q.flip_x = 1'($urandom());
      q.flip_y = 1'($urandom());
      q.seed = job < 16 ? 16'(job) : 16'($urandom());
      if (job % 4 == 0) begin
        // Images up to the 14-bit limit and their corners
        q.last_x = 16383;
        q.last_y = $urandom_range(0, 16383);
      end else begin
        q.last_x = $urandom_range(3, 4095);
        q.last_y = $urandom_range(3, 4095);
      end
      for (int n = 0; n < 64 + Latency; n++) begin
        q.column = 1'($urandom());
        q.check = n < 64;
        if (job % 4 == 0) begin
          q.x = $urandom_range(0, 1) ? 0 : 16380;
          q.y = $urandom_range(0, 1) ? 0 : 16380;
        end else begin
          q.x = $urandom_range(0, 4095);
          q.y = $urandom_range(0, 4095);
        end
        drive(q);
      end
    end
    @(negedge clk);
    en = 1'b0;

    if (errors != 0) begin
      $fatal(1, "tb_afl_out_dither: %0d errors", errors);
    end
    $display("dither: %0d noise values checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
