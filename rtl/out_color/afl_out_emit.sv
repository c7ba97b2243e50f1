// Segment emitter. Each word piece of a quad goes into a held word, and the
// held word is sent once a piece for another word arrives, so a row of
// quads that straddle words still leaves at one segment per clock. Two
// pieces can be taken in one cycle when the first merges into the held word.
// At a tile's end the held word is flushed, and the tile counts as drained
// when its last segment is accepted, or at once if it wrote nothing.
module afl_out_emit
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    // Formatted quads
    input  logic          item_valid,
    input  afl_out_item_t item,
    output logic          item_take,
    // Write client
    output logic          seg_valid,
    input  logic          seg_ready,
    output afl_wr_seg_t   seg,
    output logic          tile_drained
);

  typedef struct packed {
    afl_wr_seg_t seg;
    logic        tile_last;
  } out_entry_t;

  typedef logic [$clog2(PIECES)-1:0] piece_index_t;

  // Output buffer
  logic push;
  logic push_ready;
  out_entry_t push_entry;
  logic out_valid;
  out_entry_t out_entry;

  afl_skid #(
      .WIDTH($bits(out_entry_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(out_valid),
      .out_ready(seg_ready),
      .out_data (out_entry)
  );

  assign seg_valid = out_valid;
  assign seg = out_entry.seg;

  // Held word
  logic held_valid_q;
  logic [WORD_ADDR_W-1:0] held_addr_q;
  logic [WORD_W-1:0] held_data_q;
  logic [WORD_BYTES-1:0] held_strb_q;
  logic flush_q;
  logic started_q;
  logic [PIECES-1:0] left_q;

  // Next two pieces
  logic [PIECES-1:0] left;
  logic first_found;
  logic second_found;
  piece_index_t first;
  piece_index_t second;

  assign left = started_q ? left_q : item.valid;

  always_comb begin
    first_found = 1'b0;
    second_found = 1'b0;
    first = '0;
    second = '0;
    for (int k = 0; k < PIECES; k++) begin
      if (left[k]) begin
        if (!first_found) begin
          first_found = 1'b1;
          first = piece_index_t'(k);
        end else if (!second_found) begin
          second_found = 1'b1;
          second = piece_index_t'(k);
        end
      end
    end
  end

  // Piece data: a run shares its word, a lane repeats its pixel
  function automatic logic [WORD_W-1:0] piece_data(input logic [WORD_W-1:0] data, input logic run,
                                                   input logic wide, input piece_index_t k);
    logic [WORD_W-1:0] word;
    if (run) begin
      word = data;
    end else if (wide) begin
      word = {(WORD_BYTES / 8) {data[64*k+:64]}};
    end else begin
      word = {(WORD_BYTES / 4) {data[32*k+:32]}};
    end
    return word;
  endfunction

  logic [WORD_W-1:0] first_data;
  logic [WORD_W-1:0] second_data;
  logic match;
  logic [WORD_W-1:0] merged_data;
  logic [WORD_BYTES-1:0] merged_strb;

  assign first_data = piece_data(item.data, item.run, item.wide, first);
  assign second_data = piece_data(item.data, item.run, item.wide, second);
  assign match = held_valid_q && held_addr_q == item.addr[first];
  assign merged_strb = held_strb_q | item.strb[first];

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      merged_data[8*b+:8] = item.strb[first][b] ? first_data[8*b+:8] : held_data_q[8*b+:8];
    end
  end

  // Step
  logic working;
  logic send_held;
  logic send_merged;
  logic stall;
  logic done;
  logic drained_now;
  logic [PIECES-1:0] left_next;

  assign working = item_valid && !flush_q;
  assign send_merged = working && first_found && match && second_found;
  assign send_held = (working && first_found && !match && held_valid_q) || (flush_q && held_valid_q);
  assign stall = (send_merged || send_held) && !push_ready;
  assign drained_now = flush_q && !held_valid_q && !out_valid;

  always_comb begin
    left_next = left;
    if (first_found) begin
      left_next[first] = 1'b0;
    end
    if (send_merged) begin
      left_next[second] = 1'b0;
    end
  end

  assign done = working && !stall && left_next == '0;
  assign item_take = done;
  assign push = (send_merged || send_held) && push_ready;

  always_comb begin
    push_entry.seg.fence = 1'b0;
    push_entry.seg.addr  = {held_addr_q, WORD_OFFSET_W'(0)};
    push_entry.seg.data  = held_data_q;
    push_entry.seg.strb  = held_strb_q;
    push_entry.tile_last = flush_q;
    if (send_merged) begin
      push_entry.seg.data = merged_data;
      push_entry.seg.strb = merged_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      flush_q <= 1'b0;
      started_q <= 1'b0;
      left_q <= '0;
    end else begin
      if (flush_q) begin
        if (held_valid_q ? push_ready : !out_valid) begin
          held_valid_q <= 1'b0;
          flush_q <= 1'b0;
        end
      end else if (working && !stall) begin
        if (first_found) begin
          held_valid_q <= 1'b1;
        end
        started_q <= !done;
        left_q <= left_next;
        flush_q <= done && item.tile_end;
      end
    end
  end

  // Held word contents
  always_ff @(posedge clk) begin
    if (working && !stall && first_found) begin
      if (send_merged) begin
        held_addr_q <= item.addr[second];
        held_data_q <= second_data;
        held_strb_q <= item.strb[second];
      end else if (match) begin
        held_data_q <= merged_data;
        held_strb_q <= merged_strb;
      end else begin
        held_addr_q <= item.addr[first];
        held_data_q <= first_data;
        held_strb_q <= item.strb[first];
      end
    end
  end

  // Drained
  logic drained_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= (out_valid && seg_ready && out_entry.tile_last) || drained_now;
    end
  end

  assign tile_drained = drained_q;

endmodule
