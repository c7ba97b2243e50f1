// Write combining for one write DMA client
//
// The merge stage keeps one open word. Segments to that word merge into it,
// later bytes winning, and the word leaves when a segment for another word
// arrives, on a fence or after an idle timeout, marked as the burst's last
// word unless the next segment continues the burst. The burst stage appends
// words to the data queue and closes a burst on that mark or on a beat with no
// strobes, which is never sent. A burst is queued for its AW only once all of
// its words are in the data queue.
module afl_wr_gather
  import afl_pkg::*;
  import afl_wr_dma_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           stop,
    input  logic                           seg_valid,
    output logic                           seg_ready,
    input  afl_wr_seg_t                    seg,
    output logic                           burst_valid,
    input  logic                           burst_ready,
    output afl_wr_burst_t                  burst,
    output logic                           word_valid,
    input  logic                           word_ready,
    output logic          [    WORD_W-1:0] word_data,
    output logic          [WORD_BYTES-1:0] word_strb,
    output logic                           idle
);

  localparam int unsigned BurstWords = MAX_BURST_BYTES / WORD_BYTES;
  localparam int unsigned IdleLimit = 16;
  localparam int unsigned DataDepth = 16;
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned CountWidth = $clog2(BurstWords + 1);
  localparam logic [WORD_BYTES-1:0] LowMask = WORD_BEATS > 1 ? WORD_BYTES'((1 << BEAT_BYTES) - 1) : '1;
  localparam logic [WORD_BYTES-1:0] HighMask = WORD_BEATS > 1 ? ~LowMask : '1;

  // Input
  logic in_valid;
  logic in_take;
  afl_wr_seg_t in_seg;
  logic [WORD_BYTES-1:0] in_strb;

  // Merge stage
  logic open_q;
  logic [ADDR_W-1:0] open_addr_q;
  logic [ADDR_W-1:0] open_next_q;
  logic [WORD_W-1:0] open_data_q;
  logic [WORD_BYTES-1:0] open_strb_q;
  logic [CountWidth-1:0] open_count_q;
  logic [$clog2(IdleLimit)-1:0] timer_q;
  logic same_word;
  logic next_word;
  logic timeout;
  logic [WORD_W-1:0] merged_data;
  logic [WORD_BYTES-1:0] merged_strb;
  logic emit;
  afl_wr_word_t emit_word;
  logic word_q_valid;
  afl_wr_word_t word_q;
  logic out_free;

  // Burst stage
  logic burst_open_q;
  logic [ADDR_W-1:0] burst_addr_q;
  logic [7:0] burst_len_q;
  logic burst_upper_q;
  logic low_set;
  logic high_set;
  logic [7:0] word_beats;
  logic split;
  logic close;
  logic take_word;
  logic push_data;
  logic push_burst;
  afl_wr_burst_t new_burst;

  // Queues
  logic data_in_ready;
  logic burst_in_ready;
  logic [$clog2(DataDepth+1)-1:0] data_count;
  logic [$clog2(BurstDepth+1)-1:0] burst_count;

  afl_skid #(
      .WIDTH($bits(afl_wr_seg_t))
  ) u_seg_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid),
      .in_ready (seg_ready),
      .in_data  (seg),
      .out_valid(in_valid),
      .out_ready(in_take),
      .out_data (in_seg)
  );

  // Drop mode
  // Strobes are cleared on the way in, so segments still carry their fences
  // but write nothing.
  assign in_strb = stop ? '0 : in_seg.strb;

  // Merge decisions
  assign same_word = open_q && in_seg.addr == open_addr_q;
  assign next_word = in_seg.addr == open_next_q && open_count_q != CountWidth'(BurstWords)
      && in_seg.addr[11:5] != '0;
  assign timeout = open_q && !in_valid && timer_q == '1;

  always_comb begin
    for (int unsigned i = 0; i < WORD_BYTES; i++) begin
      merged_data[8*i+:8] = in_strb[i] ? in_seg.data[8*i+:8] : open_data_q[8*i+:8];
    end
    merged_strb = open_strb_q | in_strb;
  end

  always_comb begin
    in_take = 1'b0;
    emit = 1'b0;
    emit_word = '{
        addr: open_addr_q,
        data: open_data_q,
        strb: open_strb_q,
        last: 1'b1,
        fence: 1'b0
    };
    if (in_valid) begin
      if (!open_q) begin
        if (in_seg.fence) begin
          emit = out_free;
          in_take = out_free;
          emit_word = '{
              addr: in_seg.addr,
              data: in_seg.data,
              strb: in_strb,
              last: 1'b1,
              fence: 1'b1
          };
        end else begin
          in_take = 1'b1;
        end
      end else if (same_word) begin
        if (in_seg.fence) begin
          emit = out_free;
          in_take = out_free;
          emit_word.data = merged_data;
          emit_word.strb = merged_strb;
          emit_word.fence = 1'b1;
        end else begin
          in_take = 1'b1;
        end
      end else begin
        // A fenced segment for another word waits a cycle, then leaves alone
        emit = out_free;
        in_take = out_free && !in_seg.fence;
        emit_word.last = !next_word;
      end
    end else if (timeout) begin
      emit = out_free;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      timer_q <= '0;
    end else begin
      if (in_take) begin
        open_q <= !in_seg.fence;
      end else if (emit) begin
        open_q <= 1'b0;
      end
      if (in_valid || !open_q) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      if (same_word) begin
        open_data_q <= merged_data;
        open_strb_q <= merged_strb;
      end else begin
        open_addr_q  <= in_seg.addr;
        open_next_q  <= in_seg.addr + ADDR_W'(WORD_BYTES);
        open_data_q  <= in_seg.data;
        open_strb_q  <= in_strb;
        open_count_q <= open_q && next_word ? open_count_q + 1'b1 : CountWidth'(1);
      end
    end
  end

  // Word register
  assign out_free = !word_q_valid || take_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_q_valid <= 1'b0;
    end else if (out_free) begin
      word_q_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && emit) begin
      word_q <= emit_word;
    end
  end

  // Burst building
  assign low_set = (word_q.strb & LowMask) != '0;
  assign high_set = (word_q.strb & HighMask) != '0;
  assign word_beats = WORD_BEATS > 1 ? 8'(low_set) + 8'(high_set) : 8'd1;
  assign split = burst_open_q && !low_set;
  assign close = word_q.last || !high_set;

  always_comb begin
    push_data = 1'b0;
    push_burst = 1'b0;
    take_word = 1'b0;
    new_burst = '{
        addr: burst_addr_q,
        len: burst_len_q,
        upper: burst_upper_q,
        data: 1'b1,
        fence: 1'b0
    };
    if (word_q_valid) begin
      if (split) begin
        push_burst = burst_in_ready;
      end else if (low_set || high_set) begin
        if (burst_open_q) begin
          new_burst.len = burst_len_q + word_beats;
        end else begin
          new_burst.addr  = low_set ? word_q.addr : word_q.addr + ADDR_W'(BEAT_BYTES);
          new_burst.len   = word_beats - 1'b1;
          new_burst.upper = !low_set;
        end
        new_burst.fence = word_q.fence;
        push_data = data_in_ready && (!close || burst_in_ready);
        push_burst = push_data && close;
        take_word = push_data;
      end else begin
        new_burst.data = 1'b0;
        new_burst.fence = 1'b1;
        push_burst = word_q.fence && burst_in_ready;
        take_word = !word_q.fence || burst_in_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
    end else if (word_q_valid) begin
      if (split) begin
        burst_open_q <= !burst_in_ready;
      end else if (push_data) begin
        burst_open_q <= !close;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_data) begin
      burst_addr_q  <= new_burst.addr;
      burst_len_q   <= new_burst.len;
      burst_upper_q <= new_burst.upper;
    end
  end

  // Queues
  afl_fifo #(
      .WIDTH(WORD_W + WORD_BYTES),
      .DEPTH(DataDepth)
  ) u_data_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_data),
      .in_ready (data_in_ready),
      .in_data  ({word_q.strb, word_q.data}),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data ({word_strb, word_data}),
      .count    (data_count)
  );

  afl_fifo #(
      .WIDTH($bits(afl_wr_burst_t)),
      .DEPTH(BurstDepth)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_burst),
      .in_ready (burst_in_ready),
      .in_data  (new_burst),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst),
      .count    (burst_count)
  );

  assign idle = !in_valid && !open_q && !word_q_valid && !burst_open_q && data_count == '0
      && burst_count == '0;

endmodule
