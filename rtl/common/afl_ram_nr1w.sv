// Flop array with one write port and several read ports, read latency one
// clock. Only small arrays may use it (up to FLOP_LIMIT_BITS), where a read
// port costs a multiplexer rather than another copy of the array.
module afl_ram_nr1w
  import afl_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned READS = 4
) (
    input  logic                                        clk,
    input  logic                                        wr_en,
    input  logic [$clog2(DEPTH)-1:0]                    wr_addr,
    input  logic [        WIDTH-1:0]                    wr_data,
    input  logic                                        rd_en,
    input  logic [        READS-1:0][$clog2(DEPTH)-1:0] rd_addr,
    output logic [        READS-1:0][        WIDTH-1:0] rd_data
);

  if (WIDTH * DEPTH > FLOP_LIMIT_BITS) begin : g_size_check
    $error("afl_ram_nr1w holds flop arrays of at most FLOP_LIMIT_BITS");
  end

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      for (int port = 0; port < READS; port++) begin
        rd_data[port] <= mem[rd_addr[port]];
      end
    end
  end

endmodule
