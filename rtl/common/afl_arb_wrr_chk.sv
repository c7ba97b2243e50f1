// Share and order rules of the weighted round-robin arbiter
//
// A run is the sequence of grants taken by one requester until another one is
// granted; pauses in between do not end it, and a grant taken while nobody
// else requests starts it afresh. No run may pass weight + 1 grants while
// another requester is waiting. We also follow the owner's turn: the owner
// keeps the grant while it requests, for up to weight + 1 grants, and
// otherwise the grant goes to the first requester after it, wrapping around.
module afl_arb_wrr_chk #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_WIDTH = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [           N-1:0] req,
    input logic                    advance,
    input logic [WEIGHT_WIDTH-1:0] weight [N],
    input logic [           N-1:0] grant
);

  localparam int unsigned RunWidth = WEIGHT_WIDTH + 2;
  localparam int unsigned IndexWidth = N > 1 ? $clog2(N) : 1;

  logic [N-1:0] owner_q;
  logic [RunWidth-1:0] run_q;
  logic [RunWidth-1:0] owner_limit;
  logic taken;
  logic owner_again;
  logic waiting;

  assign taken = advance && grant != '0;
  assign owner_again = grant == owner_q;
  assign waiting = (req & ~grant) != '0;

  always_comb begin
    owner_limit = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (owner_q[i]) owner_limit = RunWidth'(weight[i]) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= '0;
      run_q   <= '0;
    end else if (taken) begin
      owner_q <= grant;
      if (!owner_again || !waiting) begin
        run_q <= RunWidth'(1);
      end else if (run_q != '1) begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  a_share_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && owner_again && waiting |-> run_q < owner_limit);

  // Owner's turn
  logic [RunWidth-1:0] turn_q;
  logic turn_over_q;
  logic [RunWidth-1:0] turn;
  logic [RunWidth-1:0] grant_limit;
  logic keeps;

  assign keeps = owner_again && !turn_over_q;
  assign turn  = keeps ? turn_q + 1'b1 : RunWidth'(1);

  always_comb begin
    grant_limit = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) grant_limit = RunWidth'(weight[i]) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
      turn_over_q <= 1'b1;
    end else if (taken) begin
      turn_q <= turn;
      turn_over_q <= turn >= grant_limit;
    end
  end

  // First requester after the owner, from requester 0 out of reset
  logic [IndexWidth:0] start;
  logic [IndexWidth:0] index;
  logic [N-1:0] next_grant;
  logic [N-1:0] expected;

  always_comb begin
    start = '0;
    for (int unsigned i = 0; i + 1 < N; i++) begin
      if (owner_q[i]) start = (IndexWidth + 1)'(i + 1);
    end
    next_grant = '0;
    for (int k = N - 1; k >= 0; k--) begin
      index = start + (IndexWidth + 1)'(k);
      if (index >= (IndexWidth + 1)'(N)) index = index - (IndexWidth + 1)'(N);
      if (req[IndexWidth'(index)]) next_grant = N'(1) << index;
    end
    expected = !turn_over_q && (req & owner_q) != '0 ? owner_q : next_grant;
  end

  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) !taken || grant == expected);

endmodule
