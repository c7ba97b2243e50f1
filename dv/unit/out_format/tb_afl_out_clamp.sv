// Unit test of afl_out_clamp: codes, FP16 against FP16 limits and FP16 against converted code limits
module tb_afl_out_clamp;
  import afl_pkg::*;
  import afl_out_pkg::*;

  localparam int unsigned Settings = 3000;
  localparam int unsigned ValuesPerSetting = 64;
  localparam int unsigned Settle = 4;

  logic clk;
  logic en;
  logic enable;
  logic fp16_out;
  logic fixed;
  afl_clamp_t limits;
  afl_out_rgb_t in_value;
  afl_out_rgb_t out_value;

  int errors;
  int checked;
  int clamped_low;
  int clamped_high;
  int nan_seen;

  afl_out_clamp u_dut (
      .clk      (clk),
      .en       (en),
      .enable   (enable),
      .fp16_out (fp16_out),
      .fixed    (fixed),
      .limits   (limits),
      .in_value (in_value),
      .out_value(out_value)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model
  function automatic bit is_nan(input logic [15:0] v);
    return v[14:10] == 5'h1F && v[9:0] != 0;
  endfunction

  // FP16 order as a real: -0 equals +0 and infinities lie beyond 65504
  function automatic real order(input logic [15:0] v);
    real magnitude;
    if (v[14:10] == 5'h1F) begin
      magnitude = 1.0e9;
    end else if (v[14:10] == 0) begin
      magnitude = real'(v[9:0]) * 2.0 ** (-24);
    end else begin
      magnitude = real'(1024 + v[9:0]) * 2.0 ** (int'(v[14:10]) - 25);
    end
    return v[15] ? -magnitude : magnitude;
  endfunction

  function automatic logic [15:0] expected(input logic [15:0] v, input logic [15:0] low,
                                           input logic [15:0] high);
    logic [15:0] floor_limit;
    logic [15:0] ceiling_limit;
    if (!enable) return v;
    if (fixed) begin
      v = v > high ? high : v;
      return v < low ? low : v;
    end
    if (is_nan(v)) return v;
    floor_limit   = fp16_out ? low : afl_fp16_model_pkg::from_u16(low);
    ceiling_limit = fp16_out ? high : afl_fp16_model_pkg::from_u16(high);
    if (order(v) > order(ceiling_limit)) v = ceiling_limit;
    if (order(v) < order(floor_limit)) v = floor_limit;
    return v;
  endfunction

  // Stimulus
  function automatic logic [15:0] random_fp16();
    case ($urandom_range(
        0, 11
    ))
      0: return $urandom_range(0, 1) ? 16'h0000 : 16'h8000;
      1: return 16'h7C00 | 16'($urandom_range(0, 1) << 15);
      2: return 16'h7C01 + 16'($urandom_range(0, 1022)) | 16'($urandom_range(0, 1) << 15);
      3: return 16'h3C00;
      4: return 16'($urandom_range(0, 1023)) | 16'($urandom_range(0, 1) << 15);
      5: return 16'h8000 | 16'($urandom_range(0, 16'h7BFF));
      default: return 16'($urandom_range(0, 16'h3FFF));
    endcase
  endfunction

  // Limits: random, equal, swapped, and signed zeros for the FP16 format
  function automatic logic [15:0] random_limit(input bit fp16_limit);
    if (!fp16_limit) begin
      case ($urandom_range(
          0, 5
      ))
        0: return 16'h0000;
        1: return 16'hFFFF;
        default: return 16'($urandom());
      endcase
    end
    case ($urandom_range(
        0, 7
    ))
      0: return $urandom_range(0, 1) ? 16'h0000 : 16'h8000;
      1: return 16'h7C00 | 16'($urandom_range(0, 1) << 15);
      2: return 16'h8000 | 16'($urandom_range(0, 16'h3C00));
      default: return 16'($urandom_range(0, 16'h3C00));
    endcase
  endfunction

  initial begin
    logic [2:0][15:0] low;
    logic [2:0][15:0] high;
    errors = 0;
    checked = 0;
    clamped_low = 0;
    clamped_high = 0;
    nan_seen = 0;
    en = 1'b1;
    in_value = '0;

    for (int setting = 0; setting < Settings; setting++) begin
      @(negedge clk);
      enable   = $urandom_range(0, 7) != 0;
      fixed    = setting % 3 == 0;
      fp16_out = !fixed && setting % 3 == 1;
      for (int c = 0; c < 3; c++) begin
        low[c]  = random_limit(fp16_out);
        high[c] = $urandom_range(0, 7) == 0 ? low[c] : random_limit(fp16_out);
      end
      limits = '{
          r_min: low[0],
          r_max: high[0],
          g_min: low[1],
          g_max: high[1],
          b_min: low[2],
          b_max: high[2]
      };
      // The converted limits settle while the job starts
      repeat (Settle) @(negedge clk);

      for (int n = 0; n < ValuesPerSetting; n++) begin
        for (int lane = 0; lane < PPC; lane++) begin
          for (int c = 0; c < 3; c++) begin
            in_value[lane][c] = fixed ?
                ($urandom_range(0, 3) == 0 ? low[c] + 16'($urandom_range(0, 2)) - 16'd1 :
                 16'($urandom())) : random_fp16();
          end
        end
        #1;
        for (int lane = 0; lane < PPC; lane++) begin
          for (int c = 0; c < 3; c++) begin
            logic [15:0] want;
            want = expected(in_value[lane][c], low[c], high[c]);
            checked++;
            if (enable && want != in_value[lane][c]) begin
              if (fixed ? want == low[c] : order(want) > order(in_value[lane][c])) clamped_low++;
              else clamped_high++;
            end
            if (!fixed && is_nan(in_value[lane][c])) nan_seen++;
            if (out_value[lane][c] !== want) begin
              errors++;
              if (errors < 10) begin
                $error("%s enable %b limits %h %h: %h gave %h, expected %h",
                       fixed ? "code" : fp16_out ? "fp16" : "fp16 with code limits", enable,
                       low[c], high[c], in_value[lane][c], out_value[lane][c], want);
              end
            end
          end
        end
        @(negedge clk);
      end
    end

    if (errors != 0) begin
      $fatal(1, "tb_afl_out_clamp: %0d errors", errors);
    end
    $display(
        "clamp: %0d components checked, %0d raised to the floor, %0d lowered to the ceiling, %0d NaN",
        checked, clamped_low, clamped_high, nan_seen);
    $display("PASS");
    $finish;
  end

endmodule
