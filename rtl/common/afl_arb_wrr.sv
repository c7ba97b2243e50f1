// Weighted round-robin arbiter
//
// The grant goes to the first requester at or after the pointer, as in the
// plain round robin. The pointer stays on a requester for weight + 1 grants
// (counted on advance) and then moves past it. When the grant goes to anyone
// other than the pointer's requester, the pointer jumps there and counting
// starts afresh. A requester that pauses keeps its count, so its run of
// grants never passes weight + 1 while others wait.
module afl_arb_wrr #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_WIDTH = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [           N-1:0] req,
    input  logic                    advance,
    input  logic [WEIGHT_WIDTH-1:0] weight [N],
    output logic [           N-1:0] grant
);

  localparam int IndexWidth = N > 1 ? $clog2(N) : 1;
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(N - 1);

  logic [IndexWidth-1:0] pointer_q;
  logic [WEIGHT_WIDTH-1:0] used_q;
  logic [N-1:0] eligible;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [IndexWidth-1:0] granted;
  logic [WEIGHT_WIDTH-1:0] used;
  logic [WEIGHT_WIDTH-1:0] granted_weight;
  logic last_grant;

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
    granted_weight = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        granted |= IndexWidth'(i);
        granted_weight |= weight[i];
      end
    end
  end

  // Grants already taken by the requester, this one excluded
  assign used = granted == pointer_q ? used_q : '0;
  assign last_grant = used >= granted_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
      used_q <= '0;
    end else if (advance && grant != '0) begin
      if (last_grant) begin
        pointer_q <= granted == LastIndex ? '0 : granted + 1'b1;
        used_q <= '0;
      end else begin
        pointer_q <= granted;
        used_q <= used + 1'b1;
      end
    end
  end

endmodule
