// Fill buffer.
// Fill beats are assembled into 32-byte words, placed (bank and bank
// address from the line's set, shape and word index) and queued in arrival
// order. Each clock one queued word is offered for writing: the oldest whose
// bank the next read leaves alone, else the oldest not yet written. Words
// may thus be written out of order, but they leave the queue in order once
// written, and a line turns valid when its last word leaves, because every
// earlier word of it was queued ahead of that one. Once the queue is nearly
// full the oldest word is written whatever the data stage reads.
module afl_cache_fill_buf
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic           [     SHAPES-1:0][CACHE_WAYS-1:0] shape_ways,
    input  logic                                             beat_valid,
    // Error beats are written like any other, and the half flag is only
    // read on the narrow bus.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afl_fill_data_t                                   beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [CACHE_BANKS-1:0]                 read_banks,
    output logic                                             head_valid,
    output fill_word_t                                       head,
    input  logic                                             head_write,
    output logic                                             urgent,
    output logic                                             overflow,
    output logic                                             done_valid,
    output logic           [      SET_W-1:0]                 done_set,
    output logic           [      WAY_W-1:0]                 done_way
);

  // The queue takes at most one word per clock. Once it holds UrgentCount
  // words its oldest is offered every clock and written whatever the data
  // stage reads, so one word leaves each clock and the count can reach
  // UrgentCount but never pass it, and a queue of Depth > UrgentCount never
  // refuses a word.
  localparam int unsigned Depth = 16;
  localparam int unsigned UrgentCount = 14;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);

  logic word_valid;
  fill_word_t word;
  logic [WORD_W-1:0] word_data;
  logic [CountW-1:0] count_q;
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

  // Queue, oldest word at index 0; a word moves down one place when the
  // oldest leaves
  function automatic logic [Depth-1:0][IndexW-1:0] next_places();
    for (int i = 0; i < Depth; i++) next_places[i] = IndexW'(i < Depth - 1 ? i + 1 : i);
  endfunction

  localparam logic [Depth-1:0][IndexW-1:0] Next = next_places();

  fill_word_t [Depth-1:0] words_q;
  logic [Depth-1:0] written_q;
  logic [Depth-1:0] held;
  logic [Depth-1:0] waiting;
  logic [Depth-1:0] clear;
  logic [IndexW-1:0] pick;
  logic pop;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      held[i] = CountW'(i) < count_q;
      waiting[i] = held[i] && !written_q[i];
      clear[i] = waiting[i] && !read_banks[words_q[i].bank];
    end
  end

  // Offered word
  always_comb begin
    pick = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (waiting[i]) pick = IndexW'(i);
    end
    if (!urgent) begin
      for (int i = Depth - 1; i >= 0; i--) begin
        if (clear[i]) pick = IndexW'(i);
      end
    end
  end

  assign urgent = count_q >= CountW'(UrgentCount) && !written_q[0];
  assign head_valid = waiting != '0;
  assign head = words_q[pick];
  assign pop = held[0] && (written_q[0] || (head_write && pick == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(word_valid) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        logic next_written;
        next_written = written_q[i] || (head_write && pick == IndexW'(i));
        if (pop) begin
          next_written = i < Depth - 1 && (written_q[Next[i]] || (head_write && pick == Next[i]));
        end
        if (word_valid && CountW'(i) + CountW'(pop) == count_q) next_written = 1'b0;
        written_q[i] <= next_written;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      fill_word_t next_word;
      next_word = words_q[i];
      if (pop) next_word = words_q[Next[i]];
      if (word_valid && CountW'(i) + CountW'(pop) == count_q) next_word = word;
      words_q[i] <= next_word;
    end
  end

  assign overflow   = word_valid && count_q == CountW'(Depth) && !pop;

  // Line completion
  assign done_valid = pop && words_q[0].line_done;
  assign done_set   = words_q[0].set;
  assign done_way   = words_q[0].way;

endmodule
