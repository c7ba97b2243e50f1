// Matrix unit test against the reference model, every parameter set of the design
`timescale 1ps / 1ps
module tb_afl_mat34;
  import afl_color_pkg::*;
  import afl_model_pkg::*;

  localparam int unsigned Vectors = 300000;
  localparam int unsigned Depth = MAT_FLOAT_LATENCY > MAT_FIXED_LATENCY ? MAT_FLOAT_LATENCY :
      MAT_FIXED_LATENCY;

  // Vector kinds
  typedef enum int {
    KIND_RANDOM,
    KIND_CORNER,
    KIND_QUIET,
    KIND_TIE16,
    KIND_TIE32,
    KIND_CANCEL,
    KIND_POWER,
    KIND_OVERFLOW,
    KIND_CARRY,
    KIND_FIXED_TIE,
    KIND_FIXED_SATURATE,
    KIND_FIXED_CANCEL,
    KIND_COUNT
  } kind_e;

  logic clk;
  logic en;
  logic enable;
  afl_pkg::afl_mat34_t matrix;
  logic [2:0][CODE_W-1:0] code_in;
  logic [2:0][CODE_W-1:0] code_out;
  logic [2:0][P_W-1:0] p_in;
  logic [2:0][P_W-1:0] p_out;
  logic [2:0][31:0] light_in;
  logic [2:0][31:0] light_out;
  logic [2:0][31:0] half_out;
  logic [2:0][31:0] wide_in;
  logic [2:0][31:0] wide_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  afl_mat34_fixed #(
      .W(CODE_W)
  ) u_code (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (code_in),
      .out_value(code_out)
  );

  afl_mat34_fixed #(
      .W(P_W)
  ) u_p (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (p_in),
      .out_value(p_out)
  );

  afl_mat34_float #(
      .OUT_FP16(1'b0)
  ) u_fp32 (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (light_in),
      .out_value(light_out)
  );

  afl_mat34_float #(
      .OUT_FP16(1'b1)
  ) u_fp16 (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (light_in),
      .out_value(half_out)
  );

  afl_mat34_float #(
      .OUT_FP16  (1'b1),
      .WIDE_INPUT(1'b1)
  ) u_wide (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .matrix   (matrix),
      .in_value (wide_in),
      .out_value(wide_out)
  );

  typedef struct {
    kind_e kind;
    bit enable;
    int coefficients[12];
    longint codes[3];
    longint values[3];
    bit [31:0] lights[3];
    bit [31:0] wides[3];
  } stimulus_t;

  typedef struct {
    stimulus_t stimulus;
    longint code[3];
    longint p[3];
    bit [31:0] light[3];
    bit [15:0] half[3];
    bit [15:0] wide[3];
  } result_t;

  // Number helpers

  function automatic int signed_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit [31:0] power32(bit sign, int exponent);
    return {sign, 8'(exponent + 127), 23'd0};
  endfunction


  function automatic longint fixed_top(int width);
    return (64'sd1 <<< (width - 1)) - 1;
  endfunction

  function automatic bit [15:0] random_half();
    bit [15:0] half;
    half = 16'($urandom());
    half[14:10] = 5'($urandom_range(0, 30));
    if ($urandom_range(0, 3) == 0) half[14:10] = 5'd0;
    return half;
  endfunction

  // Coefficients

  function automatic int random_coefficient();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h7FFF_FFFF;
      1: return 32'h8000_0000;
      2: return 0;
      3: return 65536 * $urandom_range(0, 40) - 65536 * 20;
      default: return int'($urandom()) >>> $urandom_range(0, 14);
    endcase
  endfunction

  function automatic int corner_coefficient();
    int power;
    power = 1 << $urandom_range(0, 30);
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return 65536;
      2: return -65536;
      3: return 1;
      4: return -1;
      5: return 32'h7FFF_FFFF;
      6: return 32'h8000_0000;
      7: return power;
      8: return -power;
      9: return 32768;
      10: return -32768;
      default: return random_coefficient();
    endcase
  endfunction

  // Fixed-point inputs

  function automatic longint random_fixed(int width);
    longint top = fixed_top(width);
    case ($urandom_range(
        0, 5
    ))
      0: return top;
      1: return -top - 1;
      default: return longint'({$urandom(), $urandom()}) % (top + 1);
    endcase
  endfunction

  function automatic longint corner_fixed(int width);
    longint top = fixed_top(width);
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 1;
      2: return -1;
      3: return top;
      4: return -top - 1;
      5: return top - 1;
      6: return 65535;
      7: return -65536;
      8: return 64'sd1 <<< $urandom_range(0, width - 2);
      default: return random_fixed(width);
    endcase
  endfunction

  // FP32 inputs are multiples of 2^-44 below 2^16, as the curves give them.
  // The wide matrix also takes multiples of 2^-48 below 2^19, the reach of
  // the direct inverse PQ scaling (2^27 times 65504 / 2^24).

  function automatic bit [31:0] random_light(bit wide);
    bit [31:0] value;
    case ($urandom_range(
        0, 11
    ))
      0: return 32'h7F80_0000 | (32'($urandom_range(0, 1)) << 31);
      1: return 32'h7FC0_0000;
      2: return 32'($urandom_range(0, 1)) << 31;
      default: begin
        value = $urandom();
        value[30:23] = wide ? 8'($urandom_range(102, 145)) : 8'($urandom_range(106, 142));
        return value;
      end
    endcase
  endfunction

  function automatic bit [31:0] corner_light(bit wide);
    bit sign;
    int low;
    int high;
    sign = 1'($urandom());
    low  = wide ? -48 : -44;
    high = wide ? 18 : 15;
    case ($urandom_range(
        0, 15
    ))
      0: return {sign, 31'd0};
      1: return power32(sign, low);
      2: return power32(sign, -24);
      3: return power32(sign, -25);
      4: return power32(sign, -14);
      5: return afl_ref_color::widen({sign, 15'h03FF});
      6: return power32(sign, 0);
      7: return afl_ref_color::widen({sign, 15'h7BFF});
      8: return {sign, 8'(high + 127), 23'h7F_FFFF};
      9: return {sign, 8'hFF, 23'd0};
      10: begin
        case ($urandom_range(
            0, 3
        ))
          0: return 32'h7FC0_0000;
          1: return 32'hFFC0_0000;
          2: return 32'h7F80_0001;
          default: return {sign, 8'hFF, 23'($urandom()) | 23'd1};
        endcase
      end
      11: return afl_ref_color::widen(random_half());
      12: return afl_ref_color::round32(sign, 128'($urandom_range(1, 32'h00FF_FFFF)), low);
      13: return power32(sign, signed_range(low, high));
      default: return random_light(wide);
    endcase
  endfunction

  // Random vectors, with every input of a kind drawn alike
  function automatic void fill_random(ref stimulus_t s, input bit corner);
    foreach (s.coefficients[i]) begin
      s.coefficients[i] = corner ? corner_coefficient() : random_coefficient();
    end
    for (int c = 0; c < 3; c++) begin
      s.codes[c]  = corner ? corner_fixed(CODE_W) : random_fixed(CODE_W);
      s.values[c] = corner ? corner_fixed(P_W) : random_fixed(P_W);
      s.lights[c] = corner ? corner_light(1'b0) : random_light(1'b0);
      s.wides[c]  = corner ? corner_light(1'b1) : random_light(1'b1);
    end
  endfunction

  // One row pattern for three FP32 inputs: coefficients of columns 0 to 3
  function automatic void float_pattern(kind_e kind, bit wide, output bit [31:0] x[3],
                                        output int row[4]);
    bit sign;
    int low;
    int high;
    int exponent;
    int scale;
    bit [15:0] half;
    sign = 1'($urandom());
    low = wide ? -48 : -44;
    high = wide ? 18 : 15;
    row = '{65536, 65536, 0, 0};
    x = '{32'h0, 32'h0, power32(1'b0, low)};

    // a tiny third term breaks the tie one way or the other
    if ($urandom_range(0, 2) == 0) row[2] = $urandom_range(0, 1) ? 1 : -1;
    case (kind)
      KIND_TIE16: begin
        half = random_half();
        half[15] = sign;
        if (half[14:0] == 0) half[0] = 1'b1;
        x[0] = afl_ref_color::widen(half);
        x[1] = power32(sign, half[14:10] == 0 ? -25 : int'(half[14:10]) - 26);
        if ($urandom_range(0, 3) == 0) begin
          scale  = 65536 << $urandom_range(0, 3);
          row[0] = scale;
          row[1] = scale;
        end
      end
      KIND_TIE32: begin
        exponent = signed_range(low + 24, high);
        x[0] = {sign, 8'(exponent + 127), 23'($urandom())};
        x[1] = power32(sign, exponent - 24);
      end
      KIND_CANCEL: begin
        x[0] = $urandom_range(0, 1) ? corner_light(wide) : random_light(wide);
        if (x[0][30:23] == 8'hFF) x[0] = power32(sign, 0);
        row[0] = corner_coefficient();
        if (row[0] == 32'h8000_0000) row[0] = 32'h7FFF_FFFF;
        if ($urandom_range(0, 1) == 0) begin
          x[1]   = x[0];
          row[1] = -row[0];
        end else begin
          x[1]   = {~x[0][31], x[0][30:0]};
          row[1] = row[0];
        end
        case ($urandom_range(
            0, 2
        ))
          0: row[2] = 0;
          1: x[2] = 32'h0;
          default: begin
            // offset against one whole term
            x[0]   = power32(sign, 0);
            x[1]   = 32'h0;
            row[0] = int'($urandom()) >>> $urandom_range(1, 16);
            row[1] = corner_coefficient();
            row[2] = 0;
            row[3] = sign ? row[0] : -row[0];
          end
        endcase
      end
      KIND_POWER: begin
        // 2^(e + 1) - 3 2^e gives -2^e
        exponent = signed_range(low, high - 1);
        x[0] = {1'b0, 8'(exponent + 128), 23'h40_0000};
        x[1] = power32(1'b0, exponent + 1);
        row[0] = sign ? -65536 : 65536;
        row[1] = -row[0];
      end
      KIND_CARRY: begin
        // 2^e less the finest step carries through every bit of the sum
        exponent = signed_range(low, high);
        x[0] = power32(1'b0, exponent);
        x[1] = power32(1'b0, low);
        row[0] = sign ? -65536 : 65536;
        row[1] = sign ? 1 : -1;
        row[2] = 0;
        if ($urandom_range(0, 1) == 0) row[3] = sign ? 1 : -1;
      end
      default: begin
        // around 65520, where both results become infinite
        half = $urandom_range(0, 1) ? 16'h7BFF : 16'h7BFE - 16'($urandom_range(0, 3));
        half[15] = sign;
        x[0] = afl_ref_color::widen(half);
        row[1] = 0;
        row[2] = 0;
        row[3] = 65536 * (16 + 32 * (16'h7BFF - 16'(half[14:0]))) + int'($urandom_range(0, 8)) - 4;
        case ($urandom_range(
            0, 3
        ))
          0: row[3] -= 128;
          1: row[3] -= 1;
          default: ;
        endcase
        if (sign) row[3] = -row[3];
      end
    endcase
  endfunction

  // One row pattern for three fixed-point inputs
  function automatic void fixed_pattern(kind_e kind, int width, output longint v[3],
                                        output int row[4]);
    longint top;
    top = fixed_top(width);
    v   = '{random_fixed(width), random_fixed(width), random_fixed(width)};
    row = '{0, 0, 0, 0};
    case (kind)
      KIND_FIXED_TIE: begin
        // an odd multiple of 2^15 rounds up from the half
        v[0]   = random_fixed(width) | 64'sd1;
        row[0] = 32768 * (2 * $urandom_range(0, 6) - 5);
        row[1] = 65536 * ($urandom_range(0, 4) - 2);
        if (v[1] > 32767 || v[1] < -32768) v[1] = v[1] >>> 16;
        row[3] = int'($urandom()) >>> $urandom_range(8, 20);
        if ($urandom_range(0, 3) == 0) begin
          v[2]   = 1;
          row[2] = $urandom_range(0, 1) ? 1 : -1;
        end
      end
      KIND_FIXED_SATURATE: begin
        v[0]   = $urandom_range(0, 1) ? top - longint'($urandom_range(0, 1)) : -top - 1;
        row[0] = 65536;
        case ($urandom_range(
            0, 7
        ))
          0: row[3] = 32767;
          1: row[3] = 32768;
          2: row[3] = 32769;
          3: row[3] = -32768;
          4: row[3] = -32769;
          5: row[3] = 65536;
          6: row[3] = -65536;
          default: row[3] = 0;
        endcase
      end
      default: begin
        row[0] = corner_coefficient();
        if (row[0] == 32'h8000_0000) row[0] = 32'h7FFF_FFFF;
        v[1]   = v[0];
        row[1] = -row[0];
        row[2] = 0;
      end
    endcase
  endfunction

  function automatic stimulus_t draw(bit quiet_only);
    stimulus_t s;
    int row[4];
    int pick;
    s.enable = $urandom_range(0, 7) != 0;
    pick = $urandom_range(0, 99);
    if (quiet_only) s.kind = KIND_QUIET;
    else if (pick < 35) s.kind = KIND_RANDOM;
    else if (pick < 60) s.kind = KIND_CORNER;
    else if (pick < 62) s.kind = KIND_QUIET;
    else if (pick < 69) s.kind = KIND_TIE16;
    else if (pick < 76) s.kind = KIND_TIE32;
    else if (pick < 81) s.kind = KIND_CANCEL;
    else if (pick < 86) s.kind = KIND_POWER;
    else if (pick < 88) s.kind = KIND_OVERFLOW;
    else if (pick < 92) s.kind = KIND_CARRY;
    else if (pick < 94) s.kind = KIND_FIXED_TIE;
    else if (pick < 97) s.kind = KIND_FIXED_SATURATE;
    else s.kind = KIND_FIXED_CANCEL;
    fill_random(s, s.kind != KIND_RANDOM);

    // zero matrix and inputs, so the single results around them stand out
    if (s.kind == KIND_QUIET) begin
      foreach (s.coefficients[i]) s.coefficients[i] = 0;
      for (int c = 0; c < 3; c++) begin
        s.codes[c]  = 0;
        s.values[c] = 0;
        s.lights[c] = 32'h0;
        s.wides[c]  = 32'h0;
      end
    end

    // row 0 takes the pattern, row 1 its negation, row 2 stays random
    if (s.kind == KIND_CARRY) begin
      s.codes[1]  = 1;
      s.values[1] = 1;
    end
    if (s.kind >= KIND_TIE16 && s.kind <= KIND_CARRY) begin
      bit wide;
      bit [31:0] x[3];
      wide = $urandom_range(0, 2) == 0;
      float_pattern(s.kind, wide, x, row);
      for (int c = 0; c < 3; c++) begin
        if (wide) s.wides[c] = x[c];
        else begin
          s.lights[c] = x[c];
          if ($urandom_range(0, 1) == 0) s.wides[c] = x[c];
        end
      end
    end else if (s.kind >= KIND_FIXED_TIE) begin
      longint v[3];
      fixed_pattern(s.kind, CODE_W, v, row);
      if ($urandom_range(0, 1) == 0) begin
        for (int c = 0; c < 3; c++) s.codes[c] = v[c];
      end else begin
        fixed_pattern(s.kind, P_W, v, row);
        for (int c = 0; c < 3; c++) s.values[c] = v[c];
      end
    end
    if (s.kind >= KIND_TIE16) begin
      for (int j = 0; j < 4; j++) begin
        s.coefficients[j]   = row[j];
        s.coefficients[4+j] = -row[j];
      end
      if (s.kind != KIND_CANCEL && s.kind != KIND_FIXED_CANCEL) s.enable = 1'b1;
    end
    return s;
  endfunction

  function automatic result_t predict(stimulus_t s);
    result_t r;
    r.stimulus = s;
    for (int c = 0; c < 3; c++) begin
      if (s.enable) begin
        r.code[c]  = afl_ref_color::fixed_matrix(s.coefficients, c, s.codes);
        r.p[c]     = afl_ref_color::fixed_matrix(s.coefficients, c, s.values, P_W);
        r.light[c] = afl_ref_color::float_matrix(s.coefficients, c, s.lights, 1'b0);
        r.half[c]  = 16'(afl_ref_color::float_matrix(s.coefficients, c, s.lights, 1'b1));
        r.wide[c]  = 16'(afl_ref_color::float_matrix(s.coefficients, c, s.wides, 1'b1));
      end else begin
        r.code[c]  = s.codes[c];
        r.p[c]     = s.values[c];
        r.light[c] = s.lights[c];
        r.half[c]  = afl_ref_color::narrow(s.lights[c]);
        r.wide[c]  = afl_ref_color::narrow(s.wides[c]);
      end
    end
    return r;
  endfunction

  function automatic void apply(stimulus_t s);
    enable = s.enable;
    foreach (s.coefficients[i]) matrix[i] = s.coefficients[i];
    for (int c = 0; c < 3; c++) begin
      code_in[c]  = CODE_W'(s.codes[c]);
      p_in[c]     = P_W'(s.values[c]);
      light_in[c] = s.lights[c];
      wide_in[c]  = s.wides[c];
    end
  endfunction

  function automatic string describe(stimulus_t s);
    string text;
    text = $sformatf("%s enable %0d matrix", s.kind.name(), s.enable);
    foreach (s.coefficients[i]) text = {text, $sformatf(" %h", s.coefficients[i])};
    text = {
      text,
      $sformatf(
          "\n  codes %0d %0d %0d, P %0d %0d %0d",
          s.codes[0],
          s.codes[1],
          s.codes[2],
          s.values[0],
          s.values[1],
          s.values[2]
      )
    };
    text = {
      text,
      $sformatf(
          "\n  light %h %h %h, wide %h %h %h",
          s.lights[0],
          s.lights[1],
          s.lights[2],
          s.wides[0],
          s.wides[1],
          s.wides[2]
      )
    };
    return text;
  endfunction

  result_t expected[$];
  result_t expected_fixed[$];
  int errors;
  int checked;
  int kind_count[KIND_COUNT];
  bit [Depth-1:0] valid_pipe;

  task automatic report(string what, stimulus_t s);
    errors++;
    if (errors < 10) $error("%s\n  %s", what, describe(s));
  endtask

  function automatic bit [1:0] stall_profile(int n);
    case ((n / 2048) % 4)
      0: return 2'd3;
      1: return 2'd0;
      2: return 2'd2;
      default: return 2'd1;
    endcase
  endfunction

  initial begin
    errors = 0;
    checked = 0;
    en = 1'b0;
    enable = 1'b0;
    valid_pipe = '0;
    foreach (kind_count[k]) kind_count[k] = 0;

    // every result is compared at exactly its latency in enabled cycles
    for (int n = 0; n < Vectors || (expected.size() != 0 && n < Vectors + 64 * Depth); n++) begin
      @(negedge clk);
      case (stall_profile(
          n
      ))
        2'd0: en = $urandom_range(0, 3) == 0;
        2'd1: en = $urandom_range(0, 3) != 0;
        2'd2: en = 1'b1;
        default: en = $urandom_range(0, 1) == 0;
      endcase
      if (en) begin
        stimulus_t s;
        bit feed;
        feed = n < Vectors;
        s = draw(n < 4 * Depth || (n % 97 != 0 && n % 97 < 2 * Depth));
        apply(s);
        if (feed) begin
          result_t want;
          want = predict(s);
          expected.push_back(want);
          expected_fixed.push_back(want);
          kind_count[s.kind]++;
        end
        valid_pipe = {valid_pipe[Depth-2:0], feed};
      end
      @(posedge clk);
      #1;
      if (en && valid_pipe[MAT_FIXED_LATENCY-1]) begin
        result_t want;
        want = expected_fixed.pop_front();
        for (int c = 0; c < 3; c++) begin
          if (longint'($signed(code_out[c])) != want.code[c]) begin
            report(
                $sformatf(
                "code matrix row %0d: got %0d, expected %0d", c, $signed(code_out[c]), want.code[c]
                ), want.stimulus);
          end
          if (longint'($signed(p_out[c])) != want.p[c]) begin
            report($sformatf(
                   "P matrix row %0d: got %0d, expected %0d", c, $signed(p_out[c]), want.p[c]),
                   want.stimulus);
          end
        end
      end
      if (en && valid_pipe[MAT_FLOAT_LATENCY-1]) begin
        result_t want;
        want = expected.pop_front();
        checked++;
        for (int c = 0; c < 3; c++) begin
          if (light_out[c] != want.light[c]) begin
            report($sformatf(
                   "FP32 matrix row %0d: got %h, expected %h", c, light_out[c], want.light[c]),
                   want.stimulus);
          end
          if (half_out[c][15:0] != want.half[c]) begin
            report($sformatf(
                   "FP16 matrix row %0d: got %h, expected %h", c, half_out[c][15:0], want.half[c]),
                   want.stimulus);
          end
          if (wide_out[c][15:0] != want.wide[c]) begin
            report(
                $sformatf(
                "wide FP16 matrix row %0d: got %h, expected %h", c, wide_out[c][15:0], want.wide[c]
                ), want.stimulus);
          end
        end
      end
    end
    if (errors != 0) begin
      $fatal(1, "tb_afl_mat34: %0d errors", errors);
    end
    if (checked == 0 || expected.size() != 0) begin
      $fatal(1, "tb_afl_mat34: %0d results checked, %0d never came out", checked, expected.size());
    end
    for (int k = 0; k < KIND_COUNT; k++) begin
      kind_e kind;
      kind = kind_e'(k);
      $display("mat34: %0d vectors of kind %s", kind_count[k], kind.name());
    end
    $display("mat34: %0d matrix products checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
