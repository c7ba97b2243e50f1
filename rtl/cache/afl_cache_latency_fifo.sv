// Bank map and latency FIFO.
// Window word d (column + 3 x row) of a request sits in bank bank0 + d, so
// each bank's read address is found from the word that lands in it and the
// way of that word's line. Requests then wait in the FIFO while their fills
// are in flight.
module afl_cache_latency_fifo
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    output logic                                         in_ready,
    input  resolved_t                                    in_resolved,
    output logic                                         out_valid,
    input  logic                                         out_ready,
    output latency_entry_t                               out_entry,
    output logic           [$clog2(LATENCY_DEPTH+1)-1:0] count
);

  logic map_valid_q;
  logic fifo_ready;
  latency_entry_t entry;
  latency_entry_t entry_q;

  // Bank map
  always_comb begin
    entry.line  = in_resolved.line;
    entry.steer = in_resolved.steer;
    entry.meta  = in_resolved.meta;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      logic [BANK_W-1:0] d;
      word_ref_t word;
      d = BANK_W'(b) - in_resolved.steer.bank0;
      word = '0;
      for (int i = 0; i < FP_WORDS; i++) begin
        if (d == BANK_W'(i)) word = in_resolved.word[i];
      end
      entry.bank[b].valid = d != BANK_W'(FP_WORDS) && word.valid;
      entry.bank[b].addr  = '0;
      for (int l = 0; l < FP_LINES; l++) begin
        if (word.line == LINE_SLOT_W'(l)) begin
          entry.bank[b].addr = {
            in_resolved.line[l].way, word.index ^ LINE_WORD_W'(in_resolved.swap[l])
          };
        end
      end
    end
  end

  assign in_ready = !map_valid_q || fifo_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_valid_q <= 1'b0;
    end else if (in_ready) begin
      map_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) begin
      entry_q <= entry;
    end
  end

  afl_fifo #(
      .WIDTH($bits(latency_entry_t)),
      .DEPTH(LATENCY_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (map_valid_q),
      .in_ready (fifo_ready),
      .in_data  (entry_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_entry),
      .count    (count)
  );

endmodule
