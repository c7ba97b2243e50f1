// Share rule of the weighted round-robin arbiter
//
// A run is the sequence of grants taken by one requester until another one is
// granted; pauses in between do not end it, and a grant taken while nobody
// else requests starts it afresh. No run may pass weight + 1 grants while
// another requester is waiting.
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

endmodule
