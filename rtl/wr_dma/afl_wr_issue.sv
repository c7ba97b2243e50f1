// AW issue and B handling of the write DMA
//
// Closed bursts of the three clients are picked by weighted round robin. A
// picked burst takes a free AWID, goes out through the registered AW stage and
// is queued in W order for the data sender. In drop mode a burst without an
// AW is queued as a discard instead, so its buffered words are still popped in
// order. B responses free their AWID and count down the client's fence group.
module afl_wr_issue
  import afl_pkg::*;
  import afl_wr_dma_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              stop,
    input  logic          [              2:0] weight          [WR_CLIENTS],
    input  logic          [   WR_CLIENTS-1:0] burst_valid,
    output logic          [   WR_CLIENTS-1:0] burst_ready,
    input  afl_wr_burst_t                     burst           [WR_CLIENTS],
    input  logic          [FENCE_GROUP_W-1:0] group_tail      [WR_CLIENTS],
    input  logic          [   WR_CLIENTS-1:0] group_full,
    output logic          [   WR_CLIENTS-1:0] group_issue,
    output logic          [   WR_CLIENTS-1:0] group_close,
    output logic          [   WR_CLIENTS-1:0] group_done,
    output logic          [FENCE_GROUP_W-1:0] group_done_index,
    output logic                              awvalid,
    input  logic                              awready,
    output logic          [       AWID_W-1:0] awid,
    output logic          [       ADDR_W-1:0] awaddr,
    output logic          [              7:0] awlen,
    output logic                              order_valid,
    input  logic                              order_ready,
    output afl_wr_order_t                     order,
    input  logic                              bvalid,
    output logic                              bready,
    input  logic          [       AWID_W-1:0] bid,
    input  logic          [              1:0] bresp,
    output logic                              err,
    output logic                              idle
);

  localparam int unsigned Ids = WR_OUTSTANDING;
  localparam int unsigned OrderDepth = 4;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic [AWID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
  } aw_t;

  typedef struct packed {
    logic [WR_CLIENT_W-1:0]   client;
    logic [FENCE_GROUP_W-1:0] group;
  } owner_t;

  // Picking
  logic [WR_CLIENTS-1:0] eligible;
  logic [WR_CLIENTS-1:0] grant;
  logic [WR_CLIENT_W-1:0] granted;
  logic [FENCE_GROUP_W-1:0] granted_tail;
  afl_wr_burst_t picked;
  logic picked_valid;
  logic channel_free;
  logic write;
  logic discard;
  logic aw_in_ready;
  logic order_in_ready;
  aw_t aw_in;
  aw_t aw_out;
  afl_wr_order_t order_in;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  // IDs
  logic [Ids-1:0] busy_q;
  logic [Ids-1:0] free_onehot;
  logic [AWID_W-1:0] free_id;
  owner_t owner_q[Ids];

  // B
  logic bready_q;
  logic b_valid_q;
  logic [AWID_W-1:0] b_id_q;
  logic b_err_q;
  logic err_q;

  // Eligibility. A client stays a requester while the AW side is busy, so the
  // arbiter keeps its share count through write-channel stalls; the grant then
  // waits for the channel instead of moving on.
  always_comb begin
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      eligible[c] = burst_valid[c] && (!burst[c].fence || !group_full[c]);
    end
  end

  afl_arb_wrr #(
      .N(WR_CLIENTS),
      .WEIGHT_WIDTH(3)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(channel_free),
      .weight (weight),
      .grant  (grant)
  );

  always_comb begin
    picked = '0;
    granted = '0;
    granted_tail = '0;
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      if (grant[c]) begin
        picked |= burst[c];
        granted |= WR_CLIENT_W'(c);
        granted_tail |= group_tail[c];
      end
    end
  end

  // The granted burst goes when it needs no AW or the AW side can take it
  assign channel_free = !picked.data || (order_in_ready && (stop || (busy_q != '1 && aw_in_ready)));
  assign picked_valid = eligible != '0 && channel_free;
  assign write = picked_valid && picked.data && !stop;
  assign discard = picked_valid && picked.data && stop;
  assign burst_ready = channel_free ? grant : '0;
  assign group_issue = write ? grant : '0;
  assign group_close = picked_valid && picked.fence ? grant : '0;

  // AW
  assign free_onehot = ~busy_q & (busy_q + 1'b1);

  afl_onehot_enc #(
      .N(Ids)
  ) u_free_enc (
      .onehot(free_onehot),
      .index (free_id)
  );

  assign aw_in = '{id: free_id, addr: picked.addr, len: picked.len};

  afl_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(awvalid),
      .out_ready(awready),
      .out_data (aw_out)
  );

  assign awid = aw_out.id;
  assign awaddr = aw_out.addr;
  assign awlen = aw_out.len;

  // W order
  assign order_in = '{client: granted, discard: stop, len: picked.len, upper: picked.upper};

  afl_fifo #(
      .WIDTH($bits(afl_wr_order_t)),
      .DEPTH(OrderDepth)
  ) u_order_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write || discard),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_ready),
      .out_data (order),
      .count    (order_count)
  );

  // ID pool
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Ids; i++) begin
        if (write && free_onehot[i]) begin
          busy_q[i] <= 1'b1;
        end else if (b_valid_q && b_id_q == AWID_W'(i)) begin
          busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      owner_q[free_id] <= '{client: granted, group: granted_tail};
    end
  end

  // B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
      err_q     <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= bvalid && bready_q;
      err_q     <= b_valid_q && b_err_q;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid && bready_q) begin
      b_id_q  <= bid;
      b_err_q <= bresp != RespOkay;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      group_done[c] = b_valid_q && owner_q[b_id_q].client == WR_CLIENT_W'(c);
    end
  end

  assign group_done_index = owner_q[b_id_q].group;
  assign bready = bready_q;
  assign err = err_q;
  assign idle = busy_q == '0 && !awvalid && order_count == '0 && !b_valid_q;

endmodule
