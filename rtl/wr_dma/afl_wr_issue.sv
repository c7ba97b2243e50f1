// AW issue and B handling of the write DMA
//
// Closed bursts of the three clients are picked by weighted round robin. A
// picked burst takes a free AWID, goes out through the two-entry AW stage and
// is queued in W order, and the data sender sees its entry only once the AW
// has been offered on awvalid. In drop mode a burst without an AW is queued as
// a discard, so its words are still popped in order, and an AW still waiting
// behind a held one is dropped the same way. B responses free their AWID and
// count down the client's fence group.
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
  logic order_in_ready;
  aw_t aw_in;
  afl_wr_order_t order_in;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  // AW stage
  logic aw_in_ready_q;
  logic awvalid_q;
  aw_t aw_out_q;
  logic aw_skid_valid_q;
  aw_t aw_skid_q;
  logic aw_out_free;
  logic aw_wait_q;
  logic aw_new;

  // Dropped AW
  logic aw_drop;
  logic drop_order_q;
  logic drop_b_q;
  logic [AWID_W-1:0] drop_id_q;
  logic dropping;

  // W release
  logic queue_valid;
  logic queue_ready;
  afl_wr_order_t queue_head;
  logic [$clog2(OrderDepth+1)-1:0] w_credit_q;
  logic drop_hit;
  logic release_head;
  logic release_write;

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
  assign channel_free = !picked.data || (order_in_ready
      && (stop || (busy_q != '1 && aw_in_ready_q && !dropping)));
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

  // Skid buffer whose waiting entry, never yet offered, is dropped on stop
  assign aw_out_free = !awvalid_q || awready;
  assign aw_drop = stop && aw_skid_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_in_ready_q   <= 1'b0;
      awvalid_q       <= 1'b0;
      aw_skid_valid_q <= 1'b0;
    end else if (aw_out_free) begin
      awvalid_q       <= (aw_skid_valid_q && !stop) || write;
      aw_skid_valid_q <= 1'b0;
      aw_in_ready_q   <= 1'b1;
    end else if (write) begin
      aw_skid_valid_q <= 1'b1;
      aw_in_ready_q   <= 1'b0;
    end else if (aw_drop) begin
      aw_skid_valid_q <= 1'b0;
      aw_in_ready_q   <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_out_free) begin
      aw_out_q <= aw_skid_valid_q ? aw_skid_q : aw_in;
    end
    if (write && !aw_out_free) begin
      aw_skid_q <= aw_in;
    end
  end

  // First cycle of each AW on the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= awvalid_q && !awready;
    end
  end

  assign aw_new = awvalid_q && !aw_wait_q;
  assign awvalid = awvalid_q;
  assign awid = aw_out_q.id;
  assign awaddr = aw_out_q.addr;
  assign awlen = aw_out_q.len;

  // Dropped AW
  // Its order entry is the youngest write still queued, so it is the head that
  // finds no credit, and it goes to the data sender as a discard. Its ID and
  // fence count are released through the B stage in a cycle without a B. New
  // writes wait until both are done.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_order_q <= 1'b0;
      drop_b_q     <= 1'b0;
    end else if (aw_drop) begin
      drop_order_q <= 1'b1;
      drop_b_q     <= 1'b1;
    end else begin
      if (drop_hit && queue_valid && order_ready) begin
        drop_order_q <= 1'b0;
      end
      if (!(bvalid && bready_q)) begin
        drop_b_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_drop) begin
      drop_id_q <= aw_skid_q.id;
    end
  end

  assign dropping = drop_order_q || drop_b_q;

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
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_head),
      .count    (order_count)
  );

  // W release
  // A write's entry is released once its AW has been offered, counted from
  // the first cycle the AW shows on the port until the entry leaves.
  assign drop_hit = drop_order_q && w_credit_q == '0 && !queue_head.discard;
  assign release_head = queue_head.discard || w_credit_q != '0 || aw_new || drop_order_q;
  assign release_write = order_valid && order_ready && !order.discard;
  assign order_valid = queue_valid && release_head;
  assign queue_ready = order_ready && release_head;

  always_comb begin
    order = queue_head;
    order.discard = queue_head.discard || drop_hit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_credit_q <= '0;
    end else if (aw_new && !release_write) begin
      w_credit_q <= w_credit_q + 1'b1;
    end else if (release_write && !aw_new) begin
      w_credit_q <= w_credit_q - 1'b1;
    end
  end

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
      b_valid_q <= (bvalid && bready_q) || drop_b_q;
      err_q     <= b_valid_q && b_err_q;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid && bready_q) begin
      b_id_q  <= bid;
      b_err_q <= bresp != RespOkay;
    end else if (drop_b_q) begin
      b_id_q  <= drop_id_q;
      b_err_q <= 1'b0;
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
