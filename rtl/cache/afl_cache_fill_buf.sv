// Fill buffer.
// Fill beats are assembled into 32-byte words, placed (bank and bank
// address from the line's set, shape and word index) and queued in arrival
// order. The oldest word is written when the data stage leaves its bank
// free, and always once the queue is nearly full. A line turns valid when
// its last word has been written, because every earlier word of it was
// queued ahead of that one.
module afl_cache_fill_buf
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic           [SHAPES-1:0][CACHE_WAYS-1:0] shape_ways,
    input  logic                                        beat_valid,
    // Error beats are written like any other, and the half flag is only
    // read on the narrow bus.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_fill_data_t                              beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        head_valid,
    output fill_word_t                                  head,
    input  logic                                        head_write,
    output logic                                        urgent,
    output logic                                        overflow,
    output logic                                        done_valid,
    output logic           [ SET_W-1:0]                 done_set,
    output logic           [ WAY_W-1:0]                 done_way
);

  // The queue takes at most one word per clock. Once it holds UrgentCount
  // words the oldest is written every clock whatever the data stage reads,
  // so the count can reach UrgentCount but never pass it, and a queue of
  // Depth > UrgentCount never refuses a word.
  localparam int unsigned Depth = 8;
  localparam int unsigned UrgentCount = 6;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic word_valid;
  fill_word_t word;
  logic [WORD_W-1:0] word_data;
  logic [CountW-1:0] count;
  logic queue_ready;
  afl_line_shape_e shape;

  // Beat assembly
  if (AXI_DW == WORD_W) begin : g_full_word

    assign word_valid = beat_valid;
    assign word_data  = beat.data;

  end else begin : g_half_word

    // The read DMA delivers the two halves of a word on consecutive beats,
    // lower half first.
    logic [AXI_DW-1:0] lower_q;

    always_ff @(posedge clk) begin
      if (beat_valid && !beat.half) begin
        lower_q <= beat.data;
      end
    end

    assign word_valid = beat_valid && beat.half;
    assign word_data  = {beat.data, lower_q};

  end

  // Placement
  always_comb begin
    shape = LINE_32X8;
    for (int k = 0; k < SHAPES; k++) begin
      if (shape_ways[k][beat.way]) shape = afl_line_shape_e'(k);
    end
    word.data = word_data;
    word.bank = word_bank(shape, beat.set, beat.word);
    word.addr = {beat.way, word_slot(shape, beat.set, beat.word)};
    word.set = beat.set;
    word.way = beat.way;
    word.line_done = beat.line_done;
  end

  afl_fifo #(
      .WIDTH($bits(fill_word_t)),
      .DEPTH(Depth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_ready (queue_ready),
      .in_data  (word),
      .out_valid(head_valid),
      .out_ready(head_write),
      .out_data (head),
      .count    (count)
  );

  assign urgent = count >= CountW'(UrgentCount);
  assign overflow = word_valid && !queue_ready;

  // Line completion
  assign done_valid = head_valid && head_write && head.line_done;
  assign done_set = head.set;
  assign done_way = head.way;

endmodule
