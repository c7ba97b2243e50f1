// Random traffic on one afl_ram_1r1w size against an associative-array model
module tb_afl_ram_1r1w_size #(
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

  logic wr_en;
  logic [$clog2(DEPTH)-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [$clog2(DEPTH)-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] model[int];

  afl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [Words*32-1:0] wide;
    for (int i = 0; i < Words; i++) begin
      wide[i*32+:32] = $urandom();
    end
    return wide[WIDTH-1:0];
  endfunction

  function automatic int random_address();
    return $urandom_range(0, 7) == 0 ? int'(DEPTH - 1) : int'($urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    automatic bit expect_valid = 1'b0;
    automatic bit pending_valid = 1'b0;
    automatic logic [WIDTH-1:0] pending_data = '0;
    automatic logic [WIDTH-1:0] expect_data = '0;
    automatic int checks = 0;
    automatic int write_address = 0;
    automatic int read_address = 0;

    errors = 0;
    done = 1'b0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    @(posedge rst_n);

    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);

      // Result of the previous cycle
      if (rd_en) begin
        expect_valid = pending_valid;
        expect_data  = pending_data;
      end
      if (expect_valid) begin
        checks++;
        if (rd_data !== expect_data) begin
          errors++;
          $error("ram_1r1w %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, expect_data);
        end
      end

      // Next operation, never reading the row being written
      wr_en = $urandom_range(0, 1) != 0;
      rd_en = $urandom_range(0, 1) != 0;
      write_address = random_address();
      read_address = random_address();
      if (wr_en && rd_en && read_address == write_address) begin
        read_address = read_address == 0 ? 1 : read_address - 1;
      end
      wr_addr = ($clog2(DEPTH))'(write_address);
      rd_addr = ($clog2(DEPTH))'(read_address);
      wr_data = random_word();
      pending_valid = rd_en && model.exists(read_address);
      if (pending_valid) begin
        pending_data = model[read_address];
      end
      if (wr_en) begin
        model[write_address] = wr_data;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (checks < int'(OPS / 8)) begin
      errors++;
      $error("ram_1r1w %0dx%0d: only %0d reads checked", DEPTH, WIDTH, checks);
    end
    $display("ram_1r1w %0dx%0d: %0d reads checked", DEPTH, WIDTH, checks);
    done = 1'b1;
  end

endmodule
