// Unit test of afl_out_quantize: every FP16 value and every code at each depth and rounding mode
module tb_afl_out_quantize;
  import afl_pkg::*;
  import afl_out_pkg::*;

  localparam int unsigned Latency = QUANT_LATENCY;
  localparam int unsigned Values = 65536;

  typedef struct {
    logic [15:0]    value;
    bit             fixed;
    afl_out_depth_e depth;
    afl_round_e     round_mode;
    afl_fp16_mode_e fp16_mode;
    logic [15:0]    noise;
  } item_t;

  logic clk;
  logic en;
  logic [15:0] value;
  logic fixed;
  afl_out_depth_e depth;
  afl_round_e round_mode;
  afl_fp16_mode_e fp16_mode;
  logic [15:0] noise;
  afl_fp16_warn_t warn;
  logic [CODE_W-1:0] code;
  logic [15:0] fp16_out;

  item_t pipe[$];
  bit advanced;
  int errors;
  int checked;
  int mode_checked[4];
  int depth_checked[5];

  afl_out_quantize u_dut (
      .clk       (clk),
      .en        (en),
      .value     (value),
      .fixed     (fixed),
      .depth     (depth),
      .round_mode(round_mode),
      .fp16_mode (fp16_mode),
      .noise     (noise),
      .warn      (warn),
      .code      (code),
      .fp16_out  (fp16_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model
  function automatic int unsigned depth_bits(input afl_out_depth_e setting);
    case (setting)
      DEPTH_2:  return 2;
      DEPTH_10: return 10;
      DEPTH_12: return 12;
      DEPTH_16: return 16;
      default:  return 8;
    endcase
  endfunction

  function automatic int depth_index(input afl_out_depth_e setting);
    case (setting)
      DEPTH_2:  return 0;
      DEPTH_8:  return 1;
      DEPTH_10: return 2;
      DEPTH_12: return 3;
      default:  return 4;
    endcase
  endfunction

  // FP16 value as a real, exact; NaN and negative values give 0 and values
  // from 1.0 up give 1.0
  function automatic real clamped_real(input logic [15:0] v);
    int  exponent;
    real magnitude;
    exponent = int'(v[14:10]);
    if (v[15] || (exponent == 31 && v[9:0] != 0)) begin
      return 0.0;
    end
    if (exponent == 0) begin
      magnitude = real'(v[9:0]) * 2.0 ** (-24);
    end else begin
      magnitude = real'(1024 + v[9:0]) * 2.0 ** (exponent - 25);
    end
    return magnitude > 1.0 ? 1.0 : magnitude;
  endfunction

  function automatic longint unsigned expected_code(input item_t item);
    longint unsigned top;
    longint unsigned product;
    longint unsigned quotient;
    longint unsigned remainder;
    real q;
    real whole;
    real fraction;
    top = (64'd1 << depth_bits(item.depth)) - 1;
    if (item.fixed) begin
      // Exact integers: q = quotient + remainder / 65535, never a tie
      product   = longint'(item.value) * top;
      quotient  = product / 65535;
      remainder = product % 65535;
      case (item.round_mode)
        ROUND_RHAFZ, ROUND_RHTE: return quotient + (2 * remainder > 65535 ? 1 : 0);
        ROUND_SR:
        return quotient + (65536 * remainder + 65535 * longint'(item.noise) >= 65535 * 65536 ? 1 : 0);
        default: return quotient;
      endcase
    end

    // Reals are exact here: q has at most 40 significant bits
    q = clamped_real(item.value) * real'(top);
    whole = $floor(q);
    fraction = q - whole;
    case (item.round_mode)
      ROUND_RHAFZ: return longint'(whole) + (fraction >= 0.5 ? 1 : 0);
      ROUND_RHTE:
      return longint'(whole) + (fraction > 0.5 || (fraction == 0.5 && longint'(whole) % 2 == 1) ? 1 : 0);
      ROUND_SR: return longint'($floor(q + real'(item.noise) / 65536.0));
      default: return longint'(whole);
    endcase
  endfunction

  function automatic logic [15:0] expected_fp16(input item_t item);
    bit special;
    bit is_nan;
    special = item.value[14:10] == 5'h1F;
    is_nan  = special && item.value[9:0] != 0;
    if (item.fp16_mode == FP16_SET_ZERO && special) return 16'h0000;
    if (item.fp16_mode == FP16_CLIP && is_nan) return 16'h0000;
    if (item.fp16_mode == FP16_CLIP && special) return item.value[15] ? 16'hFBFF : 16'h7BFF;
    return item.value;
  endfunction

  function automatic afl_fp16_warn_t expected_warn(input item_t item);
    afl_fp16_warn_t result;
    bit special;
    special = item.value[14:10] == 5'h1F && !item.fixed;
    result.nan = special && item.value[9:0] != 0;
    result.neg_inf = special && item.value[9:0] == 0 && item.value[15];
    result.pos_inf = special && item.value[9:0] == 0 && !item.value[15];
    return result;
  endfunction

  // Pipeline record: pipe[0] is in the code register, pipe[1] in the
  // product register (it takes the noise) and pipe[2] in the first stage
  item_t driven;

  always @(posedge clk) begin
    advanced = en;
    if (en) begin
      pipe.push_back(driven);
      if (pipe.size() > Latency) begin
        void'(pipe.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    noise = pipe.size() >= 2 ? pipe[pipe.size()-2].noise : 16'($urandom());
    if (advanced && pipe.size() == Latency) begin
      longint unsigned want;
      want = expected_code(pipe[0]);
      checked++;
      mode_checked[int'(pipe[0].round_mode)]++;
      depth_checked[depth_index(pipe[0].depth)]++;
      if (code !== CODE_W'(want) || (!pipe[0].fixed && fp16_out !== expected_fp16(
              pipe[0]
          )) || warn !== expected_warn(
              pipe[2]
          )) begin
        errors++;
        if (errors < 10) begin
          $error("%s %h depth %0d mode %0d noise %h: code %0d fp16 %h warn %b, expected %0d %h %b",
                 pipe[0].fixed ? "code" : "fp16", pipe[0].value, depth_bits(pipe[0].depth),
                 pipe[0].round_mode, pipe[0].noise, code, fp16_out, warn, want, expected_fp16(
                 pipe[0]), expected_warn(pipe[2]));
        end
      end
    end
  end

  // Stimulus
  task automatic drive(input item_t item);
    @(negedge clk);
    en = 1'b1;
    driven = item;
    value = item.value;
    fixed = item.fixed;
    depth = item.depth;
    round_mode = item.round_mode;
    fp16_mode = item.fp16_mode;
    @(posedge clk);
    while ($urandom_range(
        0, 15
    ) == 0) begin
      @(negedge clk);
      en = 1'b0;
      @(posedge clk);
    end
  endtask

  function automatic logic [15:0] pick_noise();
    case ($urandom_range(
        0, 7
    ))
      0: return 16'h0000;
      1: return 16'hFFFF;
      2: return 16'h8000;
      default: return 16'($urandom());
    endcase
  endfunction

  afl_out_depth_e depths[5] = '{DEPTH_2, DEPTH_8, DEPTH_10, DEPTH_12, DEPTH_16};

  initial begin
    item_t item;
    errors = 0;
    checked = 0;
    en = 1'b0;
    value = '0;
    fixed = 1'b0;
    depth = DEPTH_8;
    round_mode = ROUND_TRUNC;
    fp16_mode = FP16_KEEP;
    noise = '0;
    driven = '{default: 0};

    // Every value in both kinds, each depth and mode, mixed from clock to clock
    for (int v = 0; v < Values; v++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int d = 0; d < 5; d++) begin
          for (int m = 0; m < 4; m++) begin
            item.value = 16'(v);
            item.fixed = kind == 1;
            item.depth = depths[(d+v)%5];
            item.round_mode = afl_round_e'((m + v) % 4);
            item.fp16_mode = afl_fp16_mode_e'($urandom_range(0, 2));
            item.noise = pick_noise();
            drive(item);
          end
        end
      end
    end

    // Stochastic ends: the largest values below one step
    for (int d = 0; d < 5; d++) begin
      for (int n = 0; n < 64; n++) begin
        item.value = n < 32 ? 16'hFFFF - 16'(n) : 16'h3BFF - 16'(n - 32);
        item.fixed = n < 32;
        item.depth = depths[d];
        item.round_mode = ROUND_SR;
        item.fp16_mode = FP16_KEEP;
        item.noise = 16'hFFFF - 16'(n % 4);
        drive(item);
      end
    end

    // Drain
    item = '{default: 0};
    for (int n = 0; n < Latency; n++) begin
      drive(item);
    end
    @(negedge clk);
    en = 1'b0;

    if (errors != 0) begin
      $fatal(1, "tb_afl_out_quantize: %0d errors", errors);
    end
    $display(
        "quantize: %0d results checked, by mode %0d %0d %0d %0d, by depth 2:%0d 8:%0d 10:%0d 12:%0d 16:%0d",
        checked, mode_checked[0], mode_checked[1], mode_checked[2], mode_checked[3],
        depth_checked[0], depth_checked[1], depth_checked[2], depth_checked[3], depth_checked[4]);
    $display("PASS");
    $finish;
  end

endmodule
