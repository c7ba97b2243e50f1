// One lane of the perspective divide: the reciprocal of W, then U and V
// scaled by the reciprocal's exponent, saturated and multiplied by its
// mantissa. Affine lanes take the same path with the exponent forced to 31,
// which is a plain shift by 9, and skip the multiply.
module afl_geom_persp_lane
  import afl_pkg::*;
  import afl_geom_pkg::*;
(
    input logic clk,
    input logic enable,

    input logic                      affine,
    input logic signed [PERSP_W-1:0] u,
    input logic signed [PERSP_W-1:0] v,
    input logic signed [PERSP_W-1:0] w,

    output logic signed [PROJ_W-1:0] pu,
    output logic signed [PROJ_W-1:0] pv,
    output logic                     invalid
);

  localparam int unsigned RecipW = 24;
  localparam int unsigned ExpW = $clog2(PERSP_W - 1);
  localparam int unsigned ShiftW = PERSP_W + 22;
  localparam int unsigned LoW = 16;
  localparam int unsigned HiW = PROJ_W - LoW;
  localparam int unsigned RecipHalfW = RecipW / 2;
  localparam int unsigned ProductW = PROJ_W + RecipW;
  localparam logic [ExpW-1:0] AffineExp = ExpW'(31);

  typedef logic signed [PERSP_W-1:0] term_t;
  typedef logic signed [PROJ_W-1:0] proj_t;

  typedef struct packed {
    term_t u;
    term_t v;
    logic  affine;
    logic  invalid;
  } side_t;

  // Reciprocal of W
  side_t side_in;
  side_t side_0;
  logic [ExpW-1:0] exp_0;
  logic [RecipW-1:0] recip_0;

  assign side_in = '{u: u, v: v, affine: affine, invalid: !affine && (w <= 0)};

  afl_recip #(
      .WIDTH(PERSP_W - 1),
      .T    (side_t)
  ) u_recip (
      .clk     (clk),
      .enable  (enable),
      .value   (w[PERSP_W-2:0]),
      .side_in (side_in),
      .exponent(exp_0),
      .recip   (recip_0),
      .side_out(side_0)
  );

  // Stage 1: floor(U 2^(22 - e)) before saturation
  function automatic logic signed [ShiftW-1:0] scale(input term_t value, input logic [ExpW-1:0] e);
    return (ShiftW'(value) <<< 22) >>> e;
  endfunction

  logic [ExpW-1:0] exp_used_0;
  logic signed [ShiftW-1:0] su_1;
  logic signed [ShiftW-1:0] sv_1;
  logic [RecipW-1:0] recip_1;
  logic affine_1;
  logic invalid_1;

  assign exp_used_0 = side_0.affine ? AffineExp : exp_0;

  always_ff @(posedge clk) begin
    if (enable) begin
      su_1 <= scale(side_0.u, exp_used_0);
      sv_1 <= scale(side_0.v, exp_used_0);
      recip_1 <= recip_0;
      affine_1 <= side_0.affine;
      invalid_1 <= side_0.invalid;
    end
  end

  // Stage 2: saturation to 33 bits
  function automatic proj_t saturate(input logic signed [ShiftW-1:0] value);
    if (value > (ShiftW'(1) <<< (PROJ_W - 1)) - 1) begin
      return {1'b0, {(PROJ_W - 1) {1'b1}}};
    end else if (value < -(ShiftW'(1) <<< (PROJ_W - 1))) begin
      return {1'b1, {(PROJ_W - 1) {1'b0}}};
    end
    return PROJ_W'(value);
  endfunction

  proj_t su_2;
  proj_t sv_2;
  logic [RecipW-1:0] recip_2;
  logic affine_2;
  logic invalid_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      su_2 <= saturate(su_1);
      sv_2 <= saturate(sv_1);
      recip_2 <= recip_1;
      affine_2 <= affine_1;
      invalid_2 <= invalid_1;
    end
  end

  // Stages 3 to 5: S R1 / 2^24 from four partial products per axis
  typedef struct packed {
    logic signed [HiW+RecipHalfW:0] hh;
    logic signed [HiW+RecipHalfW:0] hl;
    logic [LoW+RecipHalfW-1:0]      lh;
    logic [LoW+RecipHalfW-1:0]      ll;
  } parts_t;

  typedef struct packed {
    logic signed [HiW+RecipW:0] high;
    logic [LoW+RecipW-1:0]      low;
  } sums_t;

  function automatic parts_t partial(input proj_t s, input logic [RecipW-1:0] r);
    parts_t p;
    p.hh = $signed(s[PROJ_W-1:LoW]) * $signed({1'b0, r[RecipW-1:RecipHalfW]});
    p.hl = $signed(s[PROJ_W-1:LoW]) * $signed({1'b0, r[RecipHalfW-1:0]});
    p.lh = s[LoW-1:0] * r[RecipW-1:RecipHalfW];
    p.ll = s[LoW-1:0] * r[RecipHalfW-1:0];
    return p;
  endfunction

  function automatic sums_t combine(input parts_t p);
    sums_t s;
    s.high = ((HiW + RecipW + 1)'(p.hh) <<< RecipHalfW) + (HiW + RecipW + 1)'(p.hl);
    s.low  = ((LoW + RecipW)'(p.lh) << RecipHalfW) + (LoW + RecipW)'(p.ll);
    return s;
  endfunction

  function automatic proj_t finish(input sums_t s);
    logic signed [ProductW-1:0] product;
    product = (ProductW'(s.high) <<< LoW) + $signed(ProductW'(s.low));
    return PROJ_W'(product >>> RecipW);
  endfunction

  parts_t parts_u_3;
  parts_t parts_v_3;
  proj_t  su_3;
  proj_t  sv_3;
  logic   affine_3;
  logic   invalid_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      parts_u_3 <= partial(su_2, recip_2);
      parts_v_3 <= partial(sv_2, recip_2);
      su_3 <= su_2;
      sv_3 <= sv_2;
      affine_3 <= affine_2;
      invalid_3 <= invalid_2;
    end
  end

  sums_t sums_u_4;
  sums_t sums_v_4;
  proj_t su_4;
  proj_t sv_4;
  logic  affine_4;
  logic  invalid_4;

  always_ff @(posedge clk) begin
    if (enable) begin
      sums_u_4 <= combine(parts_u_3);
      sums_v_4 <= combine(parts_v_3);
      su_4 <= su_3;
      sv_4 <= sv_3;
      affine_4 <= affine_3;
      invalid_4 <= invalid_3;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      pu <= affine_4 ? su_4 : finish(sums_u_4);
      pv <= affine_4 ? sv_4 : finish(sums_v_4);
      invalid <= invalid_4;
    end
  end

endmodule
