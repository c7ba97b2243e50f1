// Registered skid buffer
module afl_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic in_ready_q;
  logic out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic accept;
  logic out_free;

  assign accept   = in_valid && in_ready_q;
  assign out_free = !out_valid_q || out_ready;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || accept;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else if (accept) begin
      skid_valid_q <= 1'b1;
      in_ready_q   <= 1'b0;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (accept && !out_free) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
