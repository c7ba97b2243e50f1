// One-hot to binary index
module afl_onehot_enc #(
    parameter int unsigned N = 8
) (
    input  logic [        N-1:0] onehot,
    output logic [$clog2(N)-1:0] index
);

  always_comb begin
    index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot[i]) begin
        index |= $clog2(N)'(i);
      end
    end
  end

endmodule
