// Round-robin arbiter
module afl_arb_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  localparam int IndexWidth = N > 1 ? $clog2(N) : 1;
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(N - 1);

  logic [IndexWidth-1:0] pointer_q;
  logic [N-1:0] eligible;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [IndexWidth-1:0] granted;

  // Requesters at or above the pointer
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      eligible[i] = req[i] && IndexWidth'(i) >= pointer_q;
    end
  end

  // Lowest eligible requester, else lowest requester
  always_comb begin
    masked_grant = eligible & (~eligible + 1'b1);
    plain_grant  = req & (~req + 1'b1);
    grant        = eligible != '0 ? masked_grant : plain_grant;
  end

  always_comb begin
    granted = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        granted |= IndexWidth'(i);
      end
    end
  end

  // Pointer moves past the granted requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance && grant != '0) begin
      pointer_q <= granted == LastIndex ? '0 : granted + 1'b1;
    end
  end

endmodule
