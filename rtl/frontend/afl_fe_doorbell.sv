// Doorbell queue of pending jobs
module afl_fe_doorbell
  import afl_pkg::*;
  import afl_fe_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    input  logic [       ADDR_W-1:0] push_addr,
    input  logic                     pop,
    input  logic                     flush,
    output logic                     head_valid,
    output logic [       ADDR_W-1:0] head_addr,
    output logic [        SEQ_W-1:0] head_seq,
    output logic [QUEUE_COUNT_W-1:0] count,
    output logic                     full,
    output logic [        SEQ_W-1:0] next_seq
);

  localparam int unsigned PtrWidth = $clog2(DOORBELL_DEPTH);

  logic [ADDR_W-1:0] addr_q[DOORBELL_DEPTH];
  logic [SEQ_W-1:0] seq_q[DOORBELL_DEPTH];
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [QUEUE_COUNT_W-1:0] count_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic do_push;
  logic do_pop;

  // Full pushes are refused by the register file
  assign do_push = push && count_q != QUEUE_COUNT_W'(DOORBELL_DEPTH);
  assign do_pop  = pop && count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      count_q    <= '0;
      next_seq_q <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q   <= wr_ptr_q + 1'b1;
        next_seq_q <= next_seq_q + 1'b1;
      end
      if (flush) begin
        rd_ptr_q <= wr_ptr_q;
        count_q  <= QUEUE_COUNT_W'(do_push);
      end else begin
        if (do_pop) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        count_q <= count_q + QUEUE_COUNT_W'(do_push) - QUEUE_COUNT_W'(do_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      addr_q[wr_ptr_q] <= push_addr;
      seq_q[wr_ptr_q]  <= next_seq_q;
    end
  end

  assign head_valid = count_q != '0;
  assign head_addr = addr_q[rd_ptr_q];
  assign head_seq = seq_q[rd_ptr_q];
  assign count = count_q;
  assign full = count_q == QUEUE_COUNT_W'(DOORBELL_DEPTH);
  assign next_seq = next_seq_q;

endmodule
