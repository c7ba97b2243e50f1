// Way assignment to line shapes.
// At job start each slot's line shape and plane count are registered, the
// next clock sums the streams per shape, then every line shape in use gets
// one way, and the remaining ways are handed out one per clock to the shape with the most streams per way
// (enabled slot planes), as in a highest-averages election. Each shape then
// owns a contiguous range of ways, and lookups wait until the ranges are set.
module afl_cache_ways
  import afl_pkg::*;
  import afl_cache_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
           afl_cfg_if.unit                              cfg,
    output logic           [SHAPES-1:0][CACHE_WAYS-1:0] shape_ways,
    output logic                                        ready
);

  localparam int unsigned StreamW = $clog2(NUM_SLOTS * PLANES + 1);
  localparam int unsigned CountW = $clog2(CACHE_WAYS + 1);
  localparam int unsigned ProductW = 2 * CountW + StreamW;

  typedef enum logic [2:0] {
    IDLE,
    SUM,
    COUNT,
    SHARE,
    DONE
  } state_e;

  state_e state_q;
  logic [NUM_SLOTS-1:0][1:0] slot_shape_q;
  logic [NUM_SLOTS-1:0][1:0] slot_planes_q;
  logic [SHAPES-1:0][StreamW-1:0] streams;
  logic [SHAPES-1:0][StreamW-1:0] streams_q;
  logic [SHAPES-1:0][CountW-1:0] ways_q;
  logic [CountW-1:0] spare_q;
  logic [SHAPES-1:0] wins;
  logic [1:0] best;
  logic any_stream;

  // Slot planes and shapes, taken at job start
  always_ff @(posedge clk) begin
    if (cfg.job_start) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_shape_q[s]  <= cfg.cfg.slot[s].fmt.line_shape[1:0];
        slot_planes_q[s] <= cfg.cfg.slot[s].ctrl.enable
            ? plane_count(cfg.cfg.slot[s].fmt.pixel_format) : 2'd0;
      end
    end
  end

  // Streams per shape
  always_comb begin
    streams = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      streams[slot_shape_q[s]] += StreamW'(slot_planes_q[s]);
    end
  end

  // Shape with the highest streams per way after one more way, the lower
  // shape on a tie. Every pair of shapes is compared at once, because a
  // running best through the shapes chains four multiplies in one cycle.
  always_comb begin
    for (int k = 0; k < SHAPES; k++) begin
      wins[k] = streams_q[k] != '0;
      for (int j = 0; j < SHAPES; j++) begin
        logic [ProductW-1:0] mine;
        logic [ProductW-1:0] theirs;
        mine   = ProductW'(streams_q[k]) * (ProductW'(ways_q[j]) + 1'b1);
        theirs = ProductW'(streams_q[j]) * (ProductW'(ways_q[k]) + 1'b1);
        if (j != k && streams_q[j] != '0 && (j < k ? mine <= theirs : mine < theirs)) begin
          wins[k] = 1'b0;
        end
      end
    end
    best = '0;
    for (int k = SHAPES - 1; k >= 0; k--) begin
      if (wins[k]) begin
        best = 2'(k);
      end
    end
    any_stream = streams_q != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      streams_q <= '0;
      ways_q <= '0;
      spare_q <= '0;
    end else if (cfg.job_start) begin
      state_q <= SUM;
    end else begin
      case (state_q)
        SUM: begin
          streams_q <= streams;
          state_q   <= COUNT;
        end
        COUNT: begin
          logic [CountW-1:0] used;
          used = '0;
          for (int k = 0; k < SHAPES; k++) begin
            ways_q[k] <= CountW'(streams_q[k] != '0);
            used += CountW'(streams_q[k] != '0);
          end
          spare_q <= CountW'(CACHE_WAYS) - used;
          state_q <= SHARE;
        end
        SHARE: begin
          if (spare_q == '0 || !any_stream) begin
            state_q <= DONE;
          end else begin
            ways_q[best] <= ways_q[best] + 1'b1;
            spare_q <= spare_q - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Contiguous way ranges
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shape_ways <= '0;
    end else if (state_q == SHARE) begin
      logic [CountW:0] start;
      start = '0;
      for (int k = 0; k < SHAPES; k++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          shape_ways[k][w] <= (CountW + 1)'(w) >= start && (CountW + 1)'(w) < start + ways_q[k];
        end
        start += (CountW + 1)'(ways_q[k]);
      end
    end
  end

  assign ready = state_q == DONE && !cfg.job_start;

endmodule
