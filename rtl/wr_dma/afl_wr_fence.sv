// Fence completion for one write DMA client
//
// Writes are counted in fence groups. Issued writes join the open group at the
// tail, and the burst that carries a fence closes it. The oldest closed group
// completes once its count has dropped to zero through B responses, which is
// when every write up to its fence has finished, so B responses may return in
// any order.
module afl_wr_fence
  import afl_pkg::*;
  import afl_wr_dma_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     issue,
    input  logic                     close,
    output logic [FENCE_GROUP_W-1:0] tail,
    output logic                     full,
    input  logic                     done_valid,
    input  logic [FENCE_GROUP_W-1:0] done_group,
    output logic                     fence_done,
    output logic                     idle
);

  localparam int unsigned CountWidth = $clog2(WR_OUTSTANDING + 1);
  localparam int unsigned PointerWidth = FENCE_GROUP_W + 1;

  logic [CountWidth-1:0] count_q[FENCE_GROUPS];
  logic [PointerWidth-1:0] head_q;
  logic [PointerWidth-1:0] tail_q;
  logic [FENCE_GROUP_W-1:0] head_index;
  logic [FENCE_GROUP_W-1:0] tail_index;
  logic complete;
  logic fence_done_q;

  assign head_index = head_q[FENCE_GROUP_W-1:0];
  assign tail_index = tail_q[FENCE_GROUP_W-1:0];
  assign complete = head_q != tail_q && count_q[head_index] == '0;
  assign full = tail_q - head_q == PointerWidth'(FENCE_GROUPS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      fence_done_q <= 1'b0;
      for (int unsigned g = 0; g < FENCE_GROUPS; g++) begin
        count_q[g] <= '0;
      end
    end else begin
      for (int unsigned g = 0; g < FENCE_GROUPS; g++) begin
        if (issue && tail_index == FENCE_GROUP_W'(g)
            && !(done_valid && done_group == FENCE_GROUP_W'(g))) begin
          count_q[g] <= count_q[g] + 1'b1;
        end else if (done_valid && done_group == FENCE_GROUP_W'(g)
                     && !(issue && tail_index == FENCE_GROUP_W'(g))) begin
          count_q[g] <= count_q[g] - 1'b1;
        end
      end
      if (close) begin
        tail_q <= tail_q + 1'b1;
      end
      if (complete) begin
        head_q <= head_q + 1'b1;
      end
      fence_done_q <= complete;
    end
  end

  assign tail = tail_index;
  assign fence_done = fence_done_q;
  assign idle = head_q == tail_q && count_q[tail_index] == '0;

endmodule
