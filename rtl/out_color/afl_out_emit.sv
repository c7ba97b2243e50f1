// Segment emitter. Each plane keeps a held word: every word piece of a quad
// goes into it, and the held word is sent once a piece for another word
// arrives, so a row of quads that straddle words still leaves at one segment
// per clock and plane. Both pieces of a run are taken in one cycle, because
// the first either merges into the held word or is complete. The planes
// work on the same quad independently and the quad is taken once every
// plane is done with it. Their segments meet in a round robin that holds its
// choice while the write DMA waits. At a tile's end every held word is
// flushed, and the tile counts as drained when the last segment of each
// plane is accepted, or at once for a plane that wrote nothing.
module afl_out_emit
  import afl_pkg::*;
  import afl_out_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Formatted quads
    input  logic                       item_valid,
    input  afl_out_item_t [PLANES-1:0] item,
    output logic                       item_take,
    // Write client
    output logic                       seg_valid,
    input  logic                       seg_ready,
    output afl_wr_seg_t                seg,
    output logic                       tile_drained
);

  localparam int unsigned CountW = 3;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);

  typedef struct packed {
    afl_wr_seg_t seg;
    logic        tile_last;
  } out_entry_t;

  typedef logic [$clog2(PIECES)-1:0] piece_index_t;
  typedef logic [$clog2(PLANES)-1:0] plane_index_t;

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

  // Quad hand-off
  logic [PLANES-1:0] taken_q;
  logic [PLANES-1:0] done;

  assign item_take = item_valid && &(taken_q | done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (item_take) begin
      taken_q <= '0;
    end else if (item_valid) begin
      taken_q <= taken_q | done;
    end
  end

  // Plane outputs
  logic [PLANES-1:0] out_valid;
  logic [PLANES-1:0] out_ready;
  out_entry_t [PLANES-1:0] out_entry;
  logic [PLANES-1:0] plane_drained;

  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    // Output queue, two in and one out
    logic [1:0] push_count;
    logic push_ready;
    out_entry_t [1:0] push_entry;
    out_entry_t queue_q[QueueDepth];
    logic [QueuePtrW-1:0] write_ptr_q;
    logic [QueuePtrW-1:0] read_ptr_q;
    logic [QueuePtrW:0] count_q;
    logic pop;

    assign push_ready = count_q <= (QueuePtrW + 1)'(QueueDepth - 2);
    assign pop = out_valid[p] && out_ready[p];
    assign out_valid[p] = count_q != '0;
    assign out_entry[p] = queue_q[read_ptr_q];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        count_q <= '0;
      end else begin
        write_ptr_q <= write_ptr_q + QueuePtrW'(push_count);
        read_ptr_q <= read_ptr_q + QueuePtrW'(pop);
        count_q <= count_q + (QueuePtrW + 1)'(push_count) - (QueuePtrW + 1)'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push_count != '0) begin
        queue_q[write_ptr_q] <= push_entry[0];
      end
      if (push_count == 2'd2) begin
        queue_q[write_ptr_q+1'b1] <= push_entry[1];
      end
    end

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

    assign left = started_q ? left_q : item[p].valid;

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

    logic [WORD_W-1:0] first_data;
    logic [WORD_W-1:0] second_data;
    logic match;
    logic [WORD_W-1:0] merged_data;
    logic [WORD_BYTES-1:0] merged_strb;

    assign first_data = piece_data(item[p].data, item[p].run, item[p].wide, first);
    assign second_data = piece_data(item[p].data, item[p].run, item[p].wide, second);
    assign match = held_valid_q && held_addr_q == item[p].addr[first];
    assign merged_strb = held_strb_q | item[p].strb[first];

    always_comb begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        merged_data[8*b+:8] = item[p].strb[first][b] ? first_data[8*b+:8] : held_data_q[8*b+:8];
      end
    end

    // Step. The first word of a run that starts a new word is complete at
    // once, because the run moves away from it, so it leaves together with
    // the held word and the run's second word becomes the held one.
    logic working;
    logic send_held;
    logic send_merged;
    logic send_first;
    logic stall;
    logic drained_now;
    logic [PIECES-1:0] left_next;
    out_entry_t held_entry;
    out_entry_t first_entry;

    assign working = item_valid && !taken_q[p] && !flush_q;
    assign send_merged = working && first_found && match && second_found;
    assign send_first = working && first_found && !match && second_found && item[p].run;
    assign send_held = (working && first_found && !match && held_valid_q) ||
        (flush_q && held_valid_q);
    assign stall = (send_merged || send_held || send_first) && !push_ready;
    assign drained_now = flush_q && !held_valid_q && !out_valid[p];

    always_comb begin
      left_next = left;
      if (first_found) begin
        left_next[first] = 1'b0;
      end
      if (send_merged || send_first) begin
        left_next[second] = 1'b0;
      end
    end

    assign done[p] = working && !stall && left_next == '0;

    always_comb begin
      held_entry.seg.fence = 1'b0;
      held_entry.seg.addr = {held_addr_q, WORD_OFFSET_W'(0)};
      held_entry.seg.data = send_merged ? merged_data : held_data_q;
      held_entry.seg.strb = send_merged ? merged_strb : held_strb_q;
      held_entry.tile_last = flush_q;
      first_entry.seg.fence = 1'b0;
      first_entry.seg.addr = {item[p].addr[first], WORD_OFFSET_W'(0)};
      first_entry.seg.data = first_data;
      first_entry.seg.strb = item[p].strb[first];
      first_entry.tile_last = 1'b0;
      push_count = '0;
      push_entry = {first_entry, held_entry};
      if (!stall) begin
        if (send_merged || send_held) begin
          push_count = send_first ? 2'd2 : 2'd1;
        end else if (send_first) begin
          push_count = 2'd1;
          push_entry[0] = first_entry;
        end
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
          if (held_valid_q ? push_ready : !out_valid[p]) begin
            held_valid_q <= 1'b0;
            flush_q <= 1'b0;
          end
        end else if (working && !stall) begin
          if (first_found) begin
            held_valid_q <= 1'b1;
          end
          started_q <= !done[p];
          left_q <= left_next;
          flush_q <= done[p] && item[p].tile_end;
        end
      end
    end

    // Held word contents
    always_ff @(posedge clk) begin
      if (working && !stall && first_found) begin
        if (send_merged || send_first) begin
          held_addr_q <= item[p].addr[second];
          held_data_q <= second_data;
          held_strb_q <= item[p].strb[second];
        end else if (match) begin
          held_data_q <= merged_data;
          held_strb_q <= merged_strb;
        end else begin
          held_addr_q <= item[p].addr[first];
          held_data_q <= first_data;
          held_strb_q <= item[p].strb[first];
        end
      end
    end

    assign plane_drained[p] = (out_valid[p] && out_ready[p] && out_entry[p].tile_last) ||
        drained_now;
  end

  // Round robin over the planes, held while a segment waits
  logic hold_q;
  plane_index_t hold_plane_q;
  plane_index_t last_q;
  plane_index_t pick;
  logic pick_found;

  always_comb begin
    plane_index_t candidate;
    candidate = '0;
    pick = hold_plane_q;
    pick_found = hold_q;
    if (!hold_q) begin
      for (int i = 1; i <= PLANES; i++) begin
        candidate = plane_index_t'((int'(last_q) + i) % PLANES);
        if (!pick_found && out_valid[candidate]) begin
          pick_found = 1'b1;
          pick = candidate;
        end
      end
    end
  end

  assign seg_valid = pick_found;

  always_comb begin
    seg = '0;
    out_ready = '0;
    for (int p = 0; p < PLANES; p++) begin
      if (pick == plane_index_t'(p)) begin
        seg = out_entry[p].seg;
        out_ready[p] = pick_found && seg_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_plane_q <= '0;
      last_q <= '0;
    end else begin
      hold_q <= seg_valid && !seg_ready;
      hold_plane_q <= pick;
      if (seg_valid && seg_ready) begin
        last_q <= pick;
      end
    end
  end

  // Drained once every plane has drained the tile
  logic [PLANES-1:0][CountW-1:0] drained_count_q;
  logic all_drained;

  always_comb begin
    all_drained = 1'b1;
    for (int p = 0; p < PLANES; p++) begin
      if (drained_count_q[p] == '0) begin
        all_drained = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_count_q <= '0;
    end else begin
      for (int p = 0; p < PLANES; p++) begin
        drained_count_q[p] <= drained_count_q[p] + CountW'(plane_drained[p]) - CountW'(all_drained);
      end
    end
  end

  assign tile_drained = all_drained;

endmodule
