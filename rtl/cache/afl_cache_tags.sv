// Tags, line states and reference counts of the surface cache.
// The lookup stage compares a request's up to ten lines against the tags of
// their sets (the lines of one window always fall in distinct sets, so each
// set serves at most one line). The request then waits in the allocate stage
// while its missing lines are allocated, one per clock, to a free or
// unreferenced way of the set that no fill is writing; its hits are counted
// as references in its first cycle there, and each allocation starts a fill.
// A request leaves for the output register in the clock of its last
// allocation, so a miss costs no clock of its own. The line state of an
// allocation is written one clock later, from a register, and the lookup
// takes the pending write into account meanwhile.
module afl_cache_tags
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         job_start,
    input  logic        [    SHAPES-1:0][CACHE_WAYS-1:0] shape_ways,
    // Lookups
    input  logic                                         in_valid,
    output logic                                         in_ready,
    input  lookup_t                                      in_lookup,
    output logic                                         out_valid,
    input  logic                                         out_ready,
    output resolved_t                                    out_resolved,
    // Line fills
    output logic                                         alloc_valid,
    input  logic                                         alloc_ready,
    output fill_alloc_t                                  alloc,
    input  logic                                         done_valid,
    input  logic        [     SET_W-1:0]                 done_set,
    input  logic        [     WAY_W-1:0]                 done_way,
    // References released by the data stage
    input  logic                                         release_valid,
    input  line_slot_t  [  FP_LINES-1:0]                 release_lines,
    // Line states
    output logic        [CACHE_SETS-1:0][CACHE_WAYS-1:0] filling,
    output logic        [CACHE_SETS-1:0][CACHE_WAYS-1:0] referenced
);

  // Line state. The tags are a packed array because every tag is compared
  // each cycle; synthesis would take an unpacked array this large for a RAM.
  line_tag_t [CACHE_SETS-1:0][CACHE_WAYS-1:0] tag_q;
  logic      [CACHE_SETS-1:0][CACHE_WAYS-1:0] valid_q;
  logic      [CACHE_SETS-1:0][CACHE_WAYS-1:0] fill_q;
  logic      [     REF_W-1:0]                 ref_q         [CACHE_SETS] [CACHE_WAYS];
  logic      [     WAY_W-1:0]                 victim_ptr_q  [CACHE_SETS];

  // Allocation written to the line state in the next clock
  logic                                       write_q;
  logic                                       write_stale_q;
  logic      [     SET_W-1:0]                 write_set_q;
  logic      [     WAY_W-1:0]                 write_way_q;
  line_tag_t                                  write_tag_q;
  logic      [CACHE_SETS-1:0][CACHE_WAYS-1:0] writing;

  // Allocate stage
  logic                                       held_q;
  logic                                       fresh_q;
  lookup_t                                    held_lookup_q;
  logic      [  FP_LINES-1:0]                 resolved_q;
  logic      [  FP_LINES-1:0][     WAY_W-1:0] way_q;

  // ---------------------------------------------------------------------------
  // Lookup stage
  // ---------------------------------------------------------------------------
  logic      [CACHE_SETS-1:0][CACHE_WAYS-1:0] set_hit;
  logic      [  FP_LINES-1:0]                 line_hit;
  logic      [  FP_LINES-1:0][     WAY_W-1:0] line_way;
  logic                                       advance;

  always_comb begin
    for (int s = 0; s < CACHE_SETS; s++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        writing[s][w] = write_q && write_set_q == SET_W'(s) && write_way_q == WAY_W'(w);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < CACHE_SETS; s++) begin
      line_tag_t probe;
      logic probe_valid;
      probe = '0;
      probe_valid = 1'b0;
      for (int l = 0; l < FP_LINES; l++) begin
        if (in_lookup.line[l].valid && in_lookup.line[l].set == SET_W'(s)) begin
          probe = probe | in_lookup.line[l].tag;
          probe_valid = 1'b1;
        end
      end
      for (int w = 0; w < CACHE_WAYS; w++) begin
        set_hit[s][w] = probe_valid && valid_q[s][w] && !writing[s][w]
            && shape_ways[in_lookup.shape[1:0]][w] && tag_q[s][w] == probe;
      end
    end

    for (int l = 0; l < FP_LINES; l++) begin
      logic [CACHE_WAYS-1:0] hits;
      logic written_hit;
      hits = set_hit[in_lookup.line[l].set];
      written_hit = write_q && in_lookup.line[l].valid && in_lookup.line[l].set == write_set_q
          && shape_ways[in_lookup.shape[1:0]][write_way_q] && in_lookup.line[l].tag == write_tag_q;
      line_hit[l] = !in_lookup.line[l].valid || hits != '0 || written_hit;
      line_way[l] = written_hit ? write_way_q : '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (hits[w]) line_way[l] = line_way[l] | WAY_W'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocate stage
  // ---------------------------------------------------------------------------
  logic [FP_LINES-1:0] pending;
  logic [FP_LINES-1:0] miss_onehot;
  logic [LINE_SLOT_W-1:0] miss_line;
  logic [SET_W-1:0] miss_set;
  line_tag_t miss_tag;
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] unreferenced;
  logic [FP_LINES-1:0][CACHE_WAYS-1:0] line_candidates;
  logic [FP_LINES-1:0] line_room;
  logic [FP_LINES-1:0][WAY_W-1:0] line_victim;
  logic [CACHE_WAYS-1:0] candidates;
  logic [WAY_W-1:0] victim;
  logic last_miss;
  logic alloc_fire;

  function automatic logic [WAY_W-1:0] pick_way(input logic [CACHE_WAYS-1:0] mask,
                                                input logic [WAY_W-1:0] start);
    logic [WAY_W-1:0] pick;
    pick = start;
    for (int i = CACHE_WAYS - 1; i >= 0; i--) begin
      if (mask[start+WAY_W'(i)]) pick = start + WAY_W'(i);
    end
    return pick;
  endfunction

  // Victims of every held line at once, so that the first miss only selects
  // one. Picking after the miss select put the set multiplexers, the way pick
  // and the write decode in series.
  always_comb begin
    for (int s = 0; s < CACHE_SETS; s++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        unreferenced[s][w] = ref_q[s][w] == '0;
      end
    end
    for (int l = 0; l < FP_LINES; l++) begin
      logic [SET_W-1:0] set;
      logic [CACHE_WAYS-1:0] free_ways;
      set = held_lookup_q.line[l].set;
      line_candidates[l] = shape_ways[held_lookup_q.shape[1:0]] & ~fill_q[set] & unreferenced[set];
      free_ways = line_candidates[l] & ~valid_q[set];
      line_room[l] = line_candidates[l] != '0;
      line_victim[l] =
          pick_way(free_ways != '0 ? free_ways : line_candidates[l], victim_ptr_q[set]);
    end
  end

  // First pending line
  always_comb begin
    for (int l = 0; l < FP_LINES; l++) begin
      pending[l] = held_lookup_q.line[l].valid && !resolved_q[l];
    end
    miss_onehot = pending & (~pending + FP_LINES'(1));
    last_miss = pending != '0 && (pending & (pending - FP_LINES'(1))) == '0;
    miss_line = '0;
    miss_tag = '0;
    miss_set = '0;
    victim = '0;
    candidates = '0;
    for (int l = 0; l < FP_LINES; l++) begin
      if (miss_onehot[l]) begin
        miss_line = miss_line | LINE_SLOT_W'(l);
        miss_tag = miss_tag | held_lookup_q.line[l].tag;
        miss_set = miss_set | held_lookup_q.line[l].set;
        victim = victim | line_victim[l];
        candidates = candidates | line_candidates[l];
      end
    end
  end

  assign alloc_valid = held_q && candidates != '0;
  assign alloc_fire  = alloc_valid && alloc_ready;

  // Lookup to allocate. In the clock that allocates a line, the next request
  // finds that line through its tag; any other line of its in the same set
  // must wait a clock for the set's tags, since the victim may be the way it
  // hits.
  logic leave;
  logic set_clash;
  logic [FP_LINES-1:0] alloc_hit;
  logic [FP_LINES-1:0] enter_hit;
  logic [FP_LINES-1:0][WAY_W-1:0] enter_way;

  always_comb begin
    set_clash = 1'b0;
    for (int l = 0; l < FP_LINES; l++) begin
      logic same_set;
      same_set = in_lookup.line[l].valid && in_lookup.line[l].set == miss_set;
      alloc_hit[l] = same_set && in_lookup.line[l].tag == miss_tag
          && in_lookup.shape == held_lookup_q.shape;
      if (same_set && !alloc_hit[l]) set_clash = 1'b1;
      enter_hit[l] = line_hit[l] || (alloc_fire && alloc_hit[l]);
      enter_way[l] = alloc_fire && alloc_hit[l] ? victim : line_way[l];
    end
  end

  assign in_ready = !held_q || (leave && !(alloc_fire && set_clash));
  assign advance = in_valid && in_ready;

  assign alloc.slot = held_lookup_q.meta.slot;
  assign alloc.plane = held_lookup_q.meta.plane;
  assign alloc.col = miss_tag.col;
  assign alloc.row = miss_tag.row;
  assign alloc.set = miss_set;
  assign alloc.way = victim;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= advance;
      if (advance) held_q <= 1'b1;
      else if (leave) held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      held_lookup_q <= in_lookup;
      resolved_q <= enter_hit;
      way_q <= enter_way;
    end else if (alloc_fire) begin
      for (int l = 0; l < FP_LINES; l++) begin
        if (miss_onehot[l]) begin
          resolved_q[l] <= 1'b1;
          way_q[l] <= victim;
        end
      end
    end
  end

  // Resolved request
  logic out_room;
  resolved_t resolved;

  assign out_room = !out_valid || out_ready;
  assign leave = held_q && out_room
      && (pending == '0 || (last_miss && (pending & line_room) != '0 && alloc_ready));

  always_comb begin
    for (int l = 0; l < FP_LINES; l++) begin
      resolved.line[l].valid = held_lookup_q.line[l].valid;
      resolved.line[l].set = held_lookup_q.line[l].set;
      resolved.line[l].way = alloc_fire && miss_onehot[l] ? victim : way_q[l];
      resolved.swap[l] = shape_even(held_lookup_q.shape) && held_lookup_q.line[l].set[SET_W-1];
    end
    resolved.word  = held_lookup_q.word;
    resolved.steer = held_lookup_q.steer;
    resolved.meta  = held_lookup_q.meta;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_room) begin
      out_valid <= leave;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      out_resolved <= resolved;
    end
  end

  // ---------------------------------------------------------------------------
  // Line state update
  // ---------------------------------------------------------------------------
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] ref_inc;
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] ref_dec;

  always_comb begin
    ref_inc = '0;
    ref_dec = '0;
    for (int l = 0; l < FP_LINES; l++) begin
      if (held_q && fresh_q && held_lookup_q.line[l].valid && resolved_q[l]) begin
        ref_inc[held_lookup_q.line[l].set][way_q[l]] = 1'b1;
      end
      if (release_valid && release_lines[l].valid) begin
        ref_dec[release_lines[l].set][release_lines[l].way] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= alloc_fire;
    end
  end

  // An allocation in the clock of a job start still takes its reference, but
  // its line is not valid in the new job
  always_ff @(posedge clk) begin
    write_stale_q <= job_start;
    write_set_q   <= miss_set;
    write_way_q   <= victim;
    write_tag_q   <= miss_tag;
  end

  // A line's first reference counts from its allocation, together with any
  // hit in the clock of the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      fill_q  <= '0;
      for (int s = 0; s < CACHE_SETS; s++) begin
        victim_ptr_q[s] <= '0;
        for (int w = 0; w < CACHE_WAYS; w++) ref_q[s][w] <= '0;
      end
    end else begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          logic [REF_W-1:0] base;
          base = writing[s][w] ? REF_W'(1) : ref_q[s][w];
          ref_q[s][w] <= base + REF_W'(ref_inc[s][w]) - REF_W'(ref_dec[s][w]);
        end
      end
      if (done_valid) begin
        fill_q[done_set][done_way] <= 1'b0;
      end
      if (write_q && !write_stale_q) begin
        valid_q[write_set_q][write_way_q] <= 1'b1;
        fill_q[write_set_q][write_way_q]  <= 1'b1;
      end
      if (write_q) begin
        victim_ptr_q[write_set_q] <= write_way_q + 1'b1;
      end
      if (job_start) begin
        valid_q <= '0;
        fill_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_q) begin
      tag_q[write_set_q][write_way_q] <= write_tag_q;
    end
  end

  assign filling = fill_q;

  always_comb begin
    for (int s = 0; s < CACHE_SETS; s++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        referenced[s][w] = ref_q[s][w] != '0;
      end
    end
  end

endmodule
