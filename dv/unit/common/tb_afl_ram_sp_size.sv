// Random traffic on one afl_ram_sp size against an associative-array model
module tb_afl_ram_sp_size #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int Words = (WIDTH + 31) / 32;

  logic req;
  logic we;
  logic [$clog2(DEPTH)-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[int];

  afl_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [Words*32-1:0] wide;
    for (int i = 0; i < Words; i++) begin
      wide[i*32+:32] = $urandom();
    end
    return wide[WIDTH-1:0];
  endfunction

  initial begin
    automatic bit expect_valid = 1'b0;
    automatic bit pending = 1'b0;
    automatic bit pending_valid = 1'b0;
    automatic logic [WIDTH-1:0] pending_data = '0;
    automatic logic [WIDTH-1:0] expect_data = '0;
    automatic int checks = 0;
    automatic int address = 0;

    errors = 0;
    done = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(posedge rst_n);

    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);

      // Result of the previous cycle
      if (req && we) begin
        expect_valid = 1'b0;
      end else if (req) begin
        expect_valid = pending_valid;
        expect_data  = pending_data;
      end
      if (expect_valid) begin
        checks++;
        if (rdata !== expect_data) begin
          errors++;
          $error("ram_sp %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
        end
      end

      // Next operation
      req = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1) != 0;
      address = $urandom_range(0, 7) == 0 ? int'(DEPTH - 1) : int'($urandom_range(0, DEPTH - 1));
      addr = ($clog2(DEPTH))'(address);
      wdata = random_word();
      pending = req && !we;
      pending_valid = pending && model.exists(address);
      if (pending_valid) begin
        pending_data = model[address];
      end
      if (req && we) begin
        model[address] = wdata;
      end
    end

    @(negedge clk);
    req = 1'b0;
    if (checks < int'(OPS / 8)) begin
      errors++;
      $error("ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, checks);
    end
    $display("ram_sp %0dx%0d: %0d reads checked", DEPTH, WIDTH, checks);
    done = 1'b1;
  end

endmodule
