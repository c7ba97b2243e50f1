// Assertions for afl_rd_dma
module afl_rd_dma_chk
  import afl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          arvalid,
    input logic                          arready,
    input logic [            ARID_W-1:0] arid,
    input logic [            ADDR_W-1:0] araddr,
    input logic [                   7:0] arlen,
    input logic                          rvalid,
    input logic                          rready,
    input logic [            ARID_W-1:0] rid,
    input logic                          rlast,
    input logic                          fill_req_valid,
    input logic                          fill_req_ready,
    input logic                          fill_data_valid,
    input logic                          fill_line_done,
    input logic                          fill_half,
    input logic [                   3:0] fill_set,
    input logic [$clog2(CACHE_WAYS)-1:0] fill_way,
    input logic [                   2:0] fill_word,
    input logic                          pair_push,
    input logic                          pair_ready
);

  localparam int unsigned Ids = 1 << ARID_W;
  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned LineWidth = $clog2(TRACKER_ENTRIES + 1);

  logic ar_take;
  logic r_take;
  logic [12:0] ar_bytes;
  logic [Ids-1:0] outstanding_q;
  logic [8:0] beats_left_q[Ids];
  logic [LineWidth:0] lines_q;

  assign ar_take  = arvalid && arready;
  assign r_take   = rvalid && rready;
  assign ar_bytes = 13'((arlen + 9'd1) * BeatBytes);

  // Bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      lines_q <= '0;
    end else begin
      if (ar_take) begin
        outstanding_q[arid] <= 1'b1;
        beats_left_q[arid]  <= arlen + 9'd1;
      end
      if (r_take) begin
        beats_left_q[rid] <= beats_left_q[rid] - 1'b1;
        if (rlast) begin
          outstanding_q[rid] <= 1'b0;
        end
      end
      lines_q <= lines_q + (LineWidth + 1)'(fill_req_valid && fill_req_ready)
          - (LineWidth + 1)'(fill_data_valid && fill_line_done);
    end
  end

  // AR channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[4:0] == '0);

  a_ar_max_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ar_bytes <= 13'(MAX_BURST_BYTES));

  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 13'(araddr[11:0]) + ar_bytes <= 13'd4096);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !outstanding_q[arid]);

  // R channel
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready);

  a_rready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rready);

  a_r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> outstanding_q[rid]);

  a_r_last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take |-> rlast == (beats_left_q[rid] == 9'd1));

  // Fill lines
  a_fill_lines_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      lines_q <= (LineWidth + 1)'(TRACKER_ENTRIES));

  a_fill_done_has_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_data_valid && fill_line_done |-> lines_q != '0);

  // Word halves
  a_fill_upper_after_lower :
  assert property (@(posedge clk) disable iff (!rst_n) fill_data_valid && fill_half |-> $past(
      fill_data_valid && !fill_half
  ) && $past(
      fill_set
  ) == fill_set && $past(
      fill_way
  ) == fill_way && $past(
      fill_word
  ) == fill_word);

  a_fill_lower_then_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_data_valid && !fill_half && AXI_DW < WORD_W |=> fill_data_valid && fill_half);

  a_fill_no_half_on_wide_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_data_valid && AXI_DW == WORD_W |-> !fill_half);

  a_pair_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> pair_ready);

  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);

  c_tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_req_valid && !fill_req_ready);

endmodule
