// Noise of the stochastic rounding for every component of a drained quad.
// We turn the quad's composition position into each lane's image coordinates
// in memory order, as the address unit does, and hash them with the seed and
// the component index: three rounds of xor-shifts and a 32-bit add, one
// round per stage. Only the low 14 bits of each coordinate enter the hash.
module afl_out_dither
  import afl_pkg::*;
  import afl_out_pkg::*;
#(
    parameter int unsigned LANES      = PPC,
    parameter int unsigned COMPONENTS = 4
) (
    input  logic                                            clk,
    input  logic                                            en,
    // Job settings
    input  logic                                            transpose,
    input  logic                                            flip_x,
    input  logic                                            flip_y,
    input  logic [DITHER_COORD_W-1:0]                       last_x,     // width minus 1, low bits
    input  logic [DITHER_COORD_W-1:0]                       last_y,
    input  logic [              15:0]                       seed,
    // Quad, DITHER_LATENCY clocks ahead of the noise
    input  logic [DITHER_COORD_W-1:0]                       x,
    input  logic [DITHER_COORD_W-1:0]                       y,
    input  logic                                            column,
    output logic [         LANES-1:0][COMPONENTS-1:0][15:0] noise
);

  localparam int unsigned HashW = 32;
  localparam int unsigned HashCoordW = DITHER_COORD_W;
  localparam int unsigned Rounds = 3;
  localparam logic [HashW-1:0] Golden = 32'h9E3779B9;

  typedef logic [HashCoordW-1:0] hash_coord_t;

  function automatic logic [HashW-1:0] hash_round(input logic [HashW-1:0] value);
    logic [HashW-1:0] h;
    h = value;
    h = h ^ (h << 13);
    h = h ^ (h >> 17);
    h = h ^ (h << 5);
    return h + Golden;
  endfunction

  // Stage 1: memory coordinates of every lane
  hash_coord_t [LANES-1:0] lane_x_q;
  hash_coord_t [LANES-1:0] lane_y_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < LANES; k++) begin
        hash_coord_t comp_x;
        hash_coord_t comp_y;
        hash_coord_t swapped_x;
        hash_coord_t swapped_y;
        comp_x = x + (column ? '0 : HashCoordW'(k));
        comp_y = y + (column ? HashCoordW'(k) : '0);
        swapped_x = transpose ? comp_y : comp_x;
        swapped_y = transpose ? comp_x : comp_y;
        lane_x_q[k] <= flip_x ? last_x - swapped_x : swapped_x;
        lane_y_q[k] <= flip_y ? last_y - swapped_y : swapped_y;
      end
    end
  end

  // Stages 2 to 4: seed, component and the rounds
  logic [Rounds-1:0][LANES-1:0][COMPONENTS-1:0][HashW-1:0] hash_q;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int k = 0; k < LANES; k++) begin
        for (int c = 0; c < COMPONENTS; c++) begin
          hash_q[0][k][c] <= hash_round({lane_x_q[k], lane_y_q[k], 2'(c), 2'b00} ^ {seed, seed});
          for (int r = 1; r < Rounds; r++) begin
            hash_q[r][k][c] <= hash_round(hash_q[r-1][k][c]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        noise[k][c] = hash_q[Rounds-1][k][c][HashW-1-:16];
      end
    end
  end

endmodule
