// Valid/ready stream carrying one payload type
interface afl_stream_if #(
    parameter type T = logic
) (
    input logic clk
);
  logic valid;
  logic ready;
  T     data;

  modport source(input clk, ready, output valid, data);
  modport sink(input clk, valid, data, output ready);
  modport monitor(input clk, valid, ready, data);
endinterface
