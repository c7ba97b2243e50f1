// Assertions for afl_wr_dma
module afl_wr_dma_chk
  import afl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              stop,
    input logic                              awvalid,
    input logic                              awready,
    input logic [    AWID_W-1:0]             awid,
    input logic [    ADDR_W-1:0]             awaddr,
    input logic [           7:0]             awlen,
    input logic                              wvalid,
    input logic                              wready,
    input logic [    AXI_DW-1:0]             wdata,
    input logic [  AXI_DW/8-1:0]             wstrb,
    input logic                              wlast,
    input logic                              bvalid,
    input logic                              bready,
    input logic [    AWID_W-1:0]             bid,
    input logic [WR_CLIENTS-1:0]             push_burst,
    input logic [WR_CLIENTS-1:0]             push_data,
    input logic [WR_CLIENTS-1:0][ADDR_W-1:0] push_addr,
    input logic [WR_CLIENTS-1:0][       7:0] push_len
);

  localparam int unsigned Ids = 1 << AWID_W;
  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned Bursts = 64;
  localparam int unsigned BurstIndexWidth = $clog2(Bursts);

  logic aw_take;
  logic w_take;
  logic b_take;
  logic [12:0] aw_bytes;
  logic [Ids-1:0] outstanding_q;
  logic [$clog2(Ids+1)-1:0] outstanding_count;
  logic [7:0] aw_len_q[Bursts];
  logic [7:0] w_len_q[Bursts];
  logic [BurstIndexWidth:0] aw_count_q;
  logic [BurstIndexWidth:0] w_count_q;
  logic [7:0] w_beat_q;
  logic len_mismatch_q;
  logic aw_wait_q;
  logic aw_first;
  logic [BurstIndexWidth:0] aw_shown_q;
  logic [BurstIndexWidth:0] w_owed;
  logic [1:0] w_idle_q;

  assign aw_take  = awvalid && awready;
  assign w_take   = wvalid && wready;
  assign b_take   = bvalid && bready;
  assign aw_bytes = 13'((awlen + 9'd1) * BeatBytes);
  assign aw_first = awvalid && !aw_wait_q;
  assign w_owed   = aw_shown_q + (BurstIndexWidth + 1)'(aw_first) - w_count_q;

  always_comb begin
    outstanding_count = '0;
    for (int unsigned i = 0; i < Ids; i++) begin
      outstanding_count += ($clog2(Ids + 1))'(outstanding_q[i]);
    end
  end

  // Bookkeeping
  // A W burst may end before awready takes its AW, so lengths are matched by
  // burst number whichever side comes second.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      aw_count_q <= '0;
      w_count_q <= '0;
      w_beat_q <= '0;
      len_mismatch_q <= 1'b0;
      aw_wait_q <= 1'b0;
      aw_shown_q <= '0;
      w_idle_q <= '0;
    end else begin
      len_mismatch_q <= 1'b0;
      aw_wait_q <= awvalid && !awready;
      aw_shown_q <= aw_shown_q + (BurstIndexWidth + 1)'(aw_first);
      if (wvalid || w_owed == '0) begin
        w_idle_q <= '0;
      end else if (w_idle_q != '1) begin
        w_idle_q <= w_idle_q + 1'b1;
      end
      if (aw_take) begin
        outstanding_q[awid] <= 1'b1;
        aw_len_q[aw_count_q[BurstIndexWidth-1:0]] <= awlen;
        aw_count_q <= aw_count_q + 1'b1;
        if (w_count_q - aw_count_q > '0 && w_count_q - aw_count_q <= (BurstIndexWidth + 1)'(Bursts)
            && w_len_q[aw_count_q[BurstIndexWidth-1:0]] != awlen) begin
          len_mismatch_q <= 1'b1;
        end
      end
      if (b_take) begin
        outstanding_q[bid] <= 1'b0;
      end
      if (w_take) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) begin
          w_len_q[w_count_q[BurstIndexWidth-1:0]] <= w_beat_q;
          w_count_q <= w_count_q + 1'b1;
          if (aw_count_q - w_count_q > '0 && aw_count_q - w_count_q <= (BurstIndexWidth + 1)'(Bursts)
              && aw_len_q[w_count_q[BurstIndexWidth-1:0]] != w_beat_q) begin
            len_mismatch_q <= 1'b1;
          end
          if (aw_take && aw_count_q == w_count_q && awlen != w_beat_q) begin
            len_mismatch_q <= 1'b1;
          end
        end
      end
    end
  end

  // Reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid);

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> bready);

  // AW channel
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ));

  a_aw_max_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_bytes <= 13'(MAX_BURST_BYTES));

  a_aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:0]) + aw_bytes <= 13'd4096);

  a_aw_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr % BeatBytes == 0);

  a_aw_none_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !aw_first);

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !outstanding_q[awid]);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_count <= WR_OUTSTANDING);

  // W channel
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));

  // W after AW: a beat belongs to the oldest burst without its last beat, whose
  // AW must have shown on awvalid by now
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> w_owed != '0);

  a_w_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_idle_q == 2'd2 && !wvalid && w_owed != '0));

  a_w_burst_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) w_beat_q != '0 |-> wvalid);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb != '0);

  a_wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !len_mismatch_q);

  a_w_max_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take |-> (w_beat_q + 9'd1) * BeatBytes <= MAX_BURST_BYTES);

  // Bursts as the gather stages close them
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_push
    logic [12:0] push_bytes;
    assign push_bytes = 13'((push_len[c] + 9'd1) * BeatBytes);

    a_push_max_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_burst[c] && push_data[c] |-> push_bytes <= 13'(MAX_BURST_BYTES));

    a_push_no_4k_cross :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_burst[c] && push_data[c] |-> 13'(push_addr[c][11:0]) + push_bytes <= 13'd4096);
  end

  // B channel
  a_b_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> outstanding_q[bid]);

  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  c_all_ids_busy :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding_q == '1);

endmodule
