// Write DMA
//
// Each client's segments are combined into bursts of buffered words. Whole
// bursts then compete by weighted round robin for an AWID and the AW channel,
// their data follows on W in AW order, and B responses retire the AWIDs and
// complete the clients' fences. While cfg.stop is high, segments write nothing
// and bursts without an AW are dropped, but fences still complete.
module afl_wr_dma
  import afl_pkg::*;
  import afl_wr_dma_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           afl_cfg_if.unit                     cfg,
           afl_status_if.wr_dma                status,
    output logic                               awvalid,
    input  logic                               awready,
    output logic                [  AWID_W-1:0] awid,
    output logic                [  ADDR_W-1:0] awaddr,
    output logic                [         7:0] awlen,
    output logic                [         2:0] awsize,
    output logic                [         1:0] awburst,
    output logic                [         3:0] awcache,
    output logic                [         2:0] awprot,
    output logic                               wvalid,
    input  logic                               wready,
    output logic                [  AXI_DW-1:0] wdata,
    output logic                [AXI_DW/8-1:0] wstrb,
    output logic                               wlast,
    input  logic                               bvalid,
    output logic                               bready,
    input  logic                [  AWID_W-1:0] bid,
    input  logic                [         1:0] bresp,
           afl_wr_client_if.dma                out_wr,
           afl_wr_client_if.dma                tnr_wr,
           afl_wr_client_if.dma                alpha_wr
);

  localparam int unsigned OutClient = 32'(WR_CLIENT_OUT);
  localparam int unsigned TnrClient = 32'(WR_CLIENT_TNR);
  localparam int unsigned AlphaClient = 32'(WR_CLIENT_ALPHA);
  localparam logic [1:0] BurstIncr = 2'b01;

  logic [WR_CLIENTS-1:0] seg_valid;
  logic [WR_CLIENTS-1:0] seg_ready;
  afl_wr_seg_t seg[WR_CLIENTS];
  logic [2:0] weight[WR_CLIENTS];

  logic [WR_CLIENTS-1:0] burst_valid;
  logic [WR_CLIENTS-1:0] burst_ready;
  afl_wr_burst_t burst[WR_CLIENTS];
  logic [WR_CLIENTS-1:0] word_valid;
  logic [WR_CLIENTS-1:0] word_ready;
  logic [WORD_W-1:0] word_data[WR_CLIENTS];
  logic [WORD_BYTES-1:0] word_strb[WR_CLIENTS];
  logic [WR_CLIENTS-1:0] gather_idle;

  logic [FENCE_GROUP_W-1:0] group_tail[WR_CLIENTS];
  logic [WR_CLIENTS-1:0] group_full;
  logic [WR_CLIENTS-1:0] group_issue;
  logic [WR_CLIENTS-1:0] group_close;
  logic [WR_CLIENTS-1:0] group_done;
  logic [FENCE_GROUP_W-1:0] group_done_index;
  logic [WR_CLIENTS-1:0] fence_done;
  logic [WR_CLIENTS-1:0] fence_idle;

  logic order_valid;
  logic order_ready;
  afl_wr_order_t order;
  logic issue_idle;
  logic send_idle;
  logic err;

  // Client ports
  assign seg_valid = {alpha_wr.seg_valid, tnr_wr.seg_valid, out_wr.seg_valid};
  assign seg[OutClient] = out_wr.seg;
  assign seg[TnrClient] = tnr_wr.seg;
  assign seg[AlphaClient] = alpha_wr.seg;
  assign out_wr.seg_ready = seg_ready[OutClient];
  assign tnr_wr.seg_ready = seg_ready[TnrClient];
  assign alpha_wr.seg_ready = seg_ready[AlphaClient];
  assign out_wr.fence_done = fence_done[OutClient];
  assign tnr_wr.fence_done = fence_done[TnrClient];
  assign alpha_wr.fence_done = fence_done[AlphaClient];

  assign weight[OutClient] = cfg.cfg.out.weight.out;
  assign weight[TnrClient] = cfg.cfg.out.weight.tnr;
  assign weight[AlphaClient] = cfg.cfg.out.weight.alpha;

  // Combining and fences
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    afl_wr_gather u_gather (
        .clk        (clk),
        .rst_n      (rst_n),
        .stop       (cfg.stop),
        .seg_valid  (seg_valid[c]),
        .seg_ready  (seg_ready[c]),
        .seg        (seg[c]),
        .burst_valid(burst_valid[c]),
        .burst_ready(burst_ready[c]),
        .burst      (burst[c]),
        .word_valid (word_valid[c]),
        .word_ready (word_ready[c]),
        .word_data  (word_data[c]),
        .word_strb  (word_strb[c]),
        .idle       (gather_idle[c])
    );

    afl_wr_fence u_fence (
        .clk       (clk),
        .rst_n     (rst_n),
        .issue     (group_issue[c]),
        .close     (group_close[c]),
        .tail      (group_tail[c]),
        .full      (group_full[c]),
        .done_valid(group_done[c]),
        .done_group(group_done_index),
        .fence_done(fence_done[c]),
        .idle      (fence_idle[c])
    );
  end

  // AW and B
  afl_wr_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (cfg.stop),
      .weight          (weight),
      .burst_valid     (burst_valid),
      .burst_ready     (burst_ready),
      .burst           (burst),
      .group_tail      (group_tail),
      .group_full      (group_full),
      .group_issue     (group_issue),
      .group_close     (group_close),
      .group_done      (group_done),
      .group_done_index(group_done_index),
      .awvalid         (awvalid),
      .awready         (awready),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .order_valid     (order_valid),
      .order_ready     (order_ready),
      .order           (order),
      .bvalid          (bvalid),
      .bready          (bready),
      .bid             (bid),
      .bresp           (bresp),
      .err             (err),
      .idle            (issue_idle)
  );

  assign awsize  = 3'($clog2(AXI_DW / 8));
  assign awburst = BurstIncr;
  assign awcache = 4'b0011;
  assign awprot  = 3'b000;

  // W
  afl_wr_wsend u_wsend (
      .clk        (clk),
      .rst_n      (rst_n),
      .order_valid(order_valid),
      .order_ready(order_ready),
      .order      (order),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word_data  (word_data),
      .word_strb  (word_strb),
      .wvalid     (wvalid),
      .wready     (wready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .idle       (send_idle)
  );

  // Status
  assign status.wr_idle = &gather_idle && &fence_idle && issue_idle && send_idle;
  assign status.wr_err  = err;

endmodule
