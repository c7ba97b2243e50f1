// Proof wrapper: the AW stage passes on only bursts within 4 KB and 256 bytes,
// and W order entries follow their AWs
module afl_wr_issue_prf
  import afl_pkg::*;
  import afl_wr_dma_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              stop,
    input logic          [              2:0] weight     [WR_CLIENTS],
    input logic          [   WR_CLIENTS-1:0] burst_valid,
    input afl_wr_burst_t                     burst      [WR_CLIENTS],
    input logic          [FENCE_GROUP_W-1:0] group_tail [WR_CLIENTS],
    input logic          [   WR_CLIENTS-1:0] group_full,
    input logic                              awready,
    input logic                              order_ready,
    input logic                              bvalid,
    input logic          [       AWID_W-1:0] bid,
    input logic          [              1:0] bresp
);

  logic awvalid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic order_valid;
  afl_wr_order_t order;
  logic started_q = 1'b0;
  logic stop_q = 1'b0;
  logic aw_wait_q = 1'b0;
  logic aw_first;
  logic write_out;
  logic [3:0] shown_q = '0;

  function automatic logic within_page(input logic [ADDR_W-1:0] addr, input logic [7:0] len);
    logic [12:0] bytes;
    bytes = 13'((len + 9'd1) * BEAT_BYTES);
    return bytes <= 13'(MAX_BURST_BYTES) && 13'(addr[11:0]) + bytes <= 13'd4096 && addr[$clog2(
        BEAT_BYTES
    )-1:0] == '0;
  endfunction

  afl_wr_issue u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (stop),
      .weight          (weight),
      .burst_valid     (burst_valid),
      .burst_ready     (),
      .burst           (burst),
      .group_tail      (group_tail),
      .group_full      (group_full),
      .group_issue     (),
      .group_close     (),
      .group_done      (),
      .group_done_index(),
      .awvalid         (awvalid),
      .awready         (awready),
      .awid            (),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .order_valid     (order_valid),
      .order_ready     (order_ready),
      .order           (order),
      .bvalid          (bvalid),
      .bready          (),
      .bid             (bid),
      .bresp           (bresp),
      .err             (),
      .idle            ()
  );

  // Environment
  // The clients' bursts are those proved for the gather stage.
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      if (burst_valid[c] && burst[c].data) begin
        assume (within_page(burst[c].addr, burst[c].len));
      end
    end
  end

  // AWs shown on the port whose order entries have not left
  assign aw_first  = awvalid && !aw_wait_q;
  assign write_out = order_valid && order_ready && !order.discard;

  always_ff @(posedge clk) begin
    stop_q <= stop;
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      shown_q   <= '0;
    end else begin
      aw_wait_q <= awvalid && !awready;
      shown_q   <= shown_q + 4'(aw_first) - 4'(write_out);
    end
  end

  // A write's order entry only once its AW has shown, at most one per AW, and
  // no AW shows for the first time once stop has been seen
  a_w_after_aw :
  assert property (@(posedge clk) !(started_q && rst_n && order_valid && !order.discard
      && shown_q == '0 && !aw_first));

  a_shown_bound :
  assert property (@(posedge clk) !(started_q && rst_n && shown_q > 4'd4));

  a_no_aw_after_stop :
  assert property (@(posedge clk) !(started_q && rst_n && stop_q && aw_first));

  // AW within the page
  always_ff @(posedge clk) begin
    if (started_q && rst_n && awvalid) begin
      assert (within_page(awaddr, awlen));
    end
  end

endmodule
