// W channel sender of the write DMA
//
// Bursts are sent in the order their AWs were issued, one beat per cycle from
// the owning client's data queue. On the 128-bit bus a word gives two beats,
// and a burst may begin on a word's upper half and end on its lower half.
// Discarded bursts pop their words without driving W.
module afl_wr_wsend
  import afl_pkg::*;
  import afl_wr_dma_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           order_valid,
    output logic                           order_ready,
    input  afl_wr_order_t                  order,
    input  logic          [WR_CLIENTS-1:0] word_valid,
    output logic          [WR_CLIENTS-1:0] word_ready,
    input  logic          [    WORD_W-1:0] word_data  [WR_CLIENTS],
    input  logic          [WORD_BYTES-1:0] word_strb  [WR_CLIENTS],
    output logic                           wvalid,
    input  logic                           wready,
    output logic          [    AXI_DW-1:0] wdata,
    output logic          [  AXI_DW/8-1:0] wstrb,
    output logic                           wlast,
    output logic                           idle
);

  typedef struct packed {
    logic [AXI_DW-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } beat_t;

  logic [7:0] beat_q;
  logic upper_q;
  logic upper;
  logic last_beat;
  logic have_word;
  logic step;
  logic pop_word;
  logic w_in_ready;
  logic [WORD_W-1:0] data;
  logic [WORD_BYTES-1:0] strb;
  beat_t beat;
  beat_t beat_out;

  // Current word
  always_comb begin
    data = '0;
    strb = '0;
    have_word = 1'b0;
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      if (order.client == WR_CLIENT_W'(c)) begin
        data = word_data[c];
        strb = word_strb[c];
        have_word = word_valid[c];
      end
    end
  end

  assign upper = WORD_BEATS > 1 && (beat_q == '0 ? order.upper : upper_q);
  assign last_beat = beat_q == order.len;
  assign step = order_valid && have_word && (order.discard || w_in_ready);
  assign pop_word = step && (WORD_BEATS == 1 || upper || last_beat);
  assign order_ready = step && last_beat;

  always_comb begin
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      word_ready[c] = pop_word && order.client == WR_CLIENT_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q  <= '0;
      upper_q <= 1'b0;
    end else if (step) begin
      beat_q  <= last_beat ? '0 : beat_q + 1'b1;
      upper_q <= !upper;
    end
  end

  // Beat
  always_comb begin
    beat.last = last_beat;
    beat.data = data[AXI_DW-1:0];
    beat.strb = strb[BEAT_BYTES-1:0];
    for (int unsigned h = 1; h < WORD_BEATS; h++) begin
      if (upper) begin
        beat.data = data[h*AXI_DW+:AXI_DW];
        beat.strb = strb[h*BEAT_BYTES+:BEAT_BYTES];
      end
    end
  end

  afl_skid #(
      .WIDTH($bits(beat_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step && !order.discard),
      .in_ready (w_in_ready),
      .in_data  (beat),
      .out_valid(wvalid),
      .out_ready(wready),
      .out_data (beat_out)
  );

  assign wdata = beat_out.data;
  assign wstrb = beat_out.strb;
  assign wlast = beat_out.last;
  assign idle  = !order_valid && !wvalid;

endmodule
