// LUT lane and its banked curve copy against the reference model's curve
// lookups and direct scalings, for every lane configuration of the design
`timescale 1ps / 1ps
module tb_afl_lut_lane_case
  import afl_color_pkg::*;
  import afl_model_pkg::*;
#(
    parameter afl_lut_addr_e   ADDR      = LUT_ADDR_CODE16,
    parameter afl_lut_result_e RESULT    = LUT_RESULT_FP32,
    parameter int unsigned     INTERVALS = 512,
    parameter bit              SCALING   = 1'b0,
    parameter int unsigned     VECTORS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned WordAddrW = $clog2(INTERVALS / 8);
  localparam int unsigned Latency = LUT_LATENCY;
  localparam int unsigned Curves = 4;

  // Input kinds
  typedef enum int {
    INPUT_RANDOM,
    INPUT_CORNER,
    INPUT_ENTRY,
    INPUT_COUNT
  } input_e;

  logic en;
  logic [31:0] in_value;
  afl_lut_set_t set;
  afl_curve_hdr_t header;
  logic [7:0] wr_mask;
  logic [WordAddrW-1:0] wr_addr;
  logic [7:0][ENTRY_W-1:0] wr_entries;
  logic end_en;
  logic [ENTRY_W-1:0] end_value;
  logic [7:0][WordAddrW-1:0] rd_addr;
  logic [7:0][ENTRY_W-1:0] rd_data;
  logic [ENTRY_W-1:0] end_entry;
  logic [31:0] out_value;

  afl_lut_lane #(
      .ADDR     (ADDR),
      .RESULT   (RESULT),
      .INTERVALS(INTERVALS),
      .SCALING  (SCALING)
  ) u_lane (
      .clk      (clk),
      .en       (en),
      .in_value (in_value),
      .set      (set),
      .header   (header),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .end_entry(end_entry),
      .out_value(out_value)
  );

  afl_lut_bank #(
      .INTERVALS(INTERVALS)
  ) u_bank (
      .clk       (clk),
      .wr_mask   (wr_mask),
      .wr_addr   (wr_addr),
      .wr_entries(wr_entries),
      .end_en    (end_en),
      .end_value (end_value),
      .rd_en     (en),
      .rd_addr   ({rd_addr}),
      .rd_data   ({rd_data}),
      .end_entry (end_entry)
  );

  typedef struct {
    longint want;
    bit [31:0] in_value;
    afl_lut_set_t set;
    input_e kind;
  } item_t;

  afl_curve curve;
  afl_curve_result_e kind;
  item_t expected[$];
  int checked;
  int kind_count[INPUT_COUNT];
  int scaled;
  int direct;
  bit [Latency-1:0] valid_pipe;

  function automatic afl_curve_result_e result_kind();
    case (RESULT)
      LUT_RESULT_P: return CURVE_P;
      LUT_RESULT_CODE: return CURVE_CODE;
      default: return CURVE_FP32;
    endcase
  endfunction

  function automatic int signed_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit [31:0] power32(bit sign, int exponent);
    return {sign, 8'(exponent + 127), 23'd0};
  endfunction

  // Curve entries

  function automatic bit [15:0] random_entry();
    bit [15:0] half;
    if (RESULT != LUT_RESULT_FP32) begin
      case ($urandom_range(
          0, 15
      ))
        0: return 16'h0000;
        1: return 16'hFFFF;
        default: return 16'($urandom());
      endcase
    end
    half = 16'($urandom());
    half[14:10] = 5'($urandom_range(0, 24));
    case ($urandom_range(
        0, 39
    ))
      0: return {half[15], 15'h7C00};
      1: return {half[15], 5'h1F, half[9:0] | 10'd1};
      2: return {half[15], 15'd0};
      3: return {half[15], 5'd0, half[9:0]};
      4: return {half[15], 15'h7BFF};
      5: return {half[15], 15'h0001};
      6: return 16'($urandom());
      default: return half;
    endcase
  endfunction

  // New layout and entries, written one entry at a time in random order as
  // table reads may return them
  task automatic load_curve(int round);
    int unsigned base;
    int unsigned order[$];
    en = 1'b0;
    case (round % 4)
      0: curve.random_layout(0, 1'b0);
      1: curve.random_layout(0, 1'b1);
      2: curve.uniform_layout();
      default: begin
        // one segment holds most of the table, the others a single interval
        foreach (curve.lns[0][k]) curve.lns[0][k] = 3'd0;
        curve.lns[0][$urandom_range(0, 15)] = 3'd7;
      end
    endcase
    foreach (curve.value[0][i]) curve.value[0][i] = random_entry();
    base = 0;
    for (int k = 0; k < SEGMENTS; k++) begin
      header.lns[k]  = curve.lns[0][k];
      header.base[k] = BASE_W'(base);
      base += 1 << curve.lns[0][k];
    end
    for (int i = 0; i <= INTERVALS; i++) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      int unsigned i;
      i = order[n];
      @(negedge clk);
      wr_mask = i == INTERVALS ? '0 : 8'd1 << (i % 8);
      wr_addr = WordAddrW'(i / 8);
      wr_entries = {8{curve.value[0][i]}};
      end_en = i == INTERVALS;
      end_value = curve.value[0][i];
    end
    @(negedge clk);
    wr_mask = '0;
    end_en  = 1'b0;
  endtask

  // Position of entry `index` on a code or light address, with the fraction
  // picked among 0, 1, a half, all ones and random
  function automatic void entry_position(int unsigned index, int unsigned bits,
                                         output int unsigned segment,
                                         output longint unsigned position);
    int unsigned base;
    int unsigned size;
    int unsigned low_bits;
    longint unsigned low;
    bit found;
    base = 0;
    segment = 15;
    found = 1'b0;
    for (int k = 0; k < SEGMENTS; k++) begin
      if (index < base + (1 << curve.lns[0][k])) begin
        segment = k;
        found   = 1'b1;
        break;
      end
      base += 1 << curve.lns[0][k];
    end

    // past the layout: the top of segment 15
    if (!found) begin
      base  = base - (1 << curve.lns[0][15]);
      index = base + (1 << curve.lns[0][15]) - 1;
    end
    size = curve.lns[0][segment];
    low_bits = bits - size;
    case ($urandom_range(
        0, 4
    ))
      0: low = 0;
      1: low = 1;
      2: low = 64'd1 << (low_bits - 1);
      3: low = (64'd1 << low_bits) - 1;
      default: low = {$urandom(), $urandom()} & ((64'd1 << low_bits) - 1);
    endcase
    position = (longint'(index - base) << low_bits) | low;
  endfunction

  function automatic int unsigned random_index();
    int unsigned last;
    last = set.last;
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 1;
      2: return last;
      3: return last == 0 ? 0 : last - 1;
      4: return INTERVALS - 1;
      5: return INTERVALS;
      default: return $urandom_range(0, INTERVALS);
    endcase
  endfunction

  // Code inputs: 20-bit codes or 28-bit P values, sign-extended

  function automatic longint random_code(int unsigned width);
    longint limit = 64'sd1 <<< width;
    case ($urandom_range(
        0, 7
    ))
      0: return -longint'($urandom_range(0, 1000));
      1: return limit + longint'($urandom_range(0, 5000));
      2: return limit - 1;
      3: return -limit - longint'($urandom_range(0, 100));
      default: return longint'({$urandom(), $urandom()} % (2 * limit)) - (limit / 2);
    endcase
  endfunction

  function automatic longint corner_code(int unsigned width);
    longint limit = 64'sd1 <<< width;
    longint top = ADDR == LUT_ADDR_CODE16 ? (64'sd1 <<< 19) - 1 : (64'sd1 <<< 27) - 1;
    longint step = 64'sd1 <<< (width - 4);
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return -1;
      2: return 1;
      3: return limit - 1;
      4: return limit;
      5: return limit + 1;
      6: return -limit + 1;
      7: return -limit;
      8: return top;
      9: return -top - 1;
      10: return step * $urandom_range(1, 15) - longint'($urandom_range(0, 1));
      default: return -(step * $urandom_range(1, 15) - longint'($urandom_range(0, 1)));
    endcase
  endfunction

  function automatic longint entry_code(int unsigned width);
    int unsigned segment;
    longint unsigned position;
    longint value;
    entry_position(random_index(), width - 4, segment, position);
    value = (longint'(segment) <<< (width - 4)) | longint'(position);
    return $urandom_range(0, 3) == 0 ? -value : value;
  endfunction

  // Light inputs: FP32 values of the pipeline and specials. Finite values
  // stay below 65520, because both matrices in front of a light address
  // give an infinity from there on.

  function automatic bit [31:0] random_light();
    bit [15:0] half;
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h7F80_0000 | (32'($urandom_range(0, 1)) << 31);
      1: return 32'h7FC0_0000;
      2: return '0;
      3: return 32'h8000_0000;
      4: return {1'($urandom()), 8'($urandom_range(1, 142)), 23'($urandom())};
      default: begin
        half = 16'($urandom());
        half[14:10] = 5'($urandom_range(0, 30));
        return afl_ref_color::widen(half) | 32'($urandom_range(0, 8191) & 32'h1FFF);
      end
    endcase
  endfunction

  function automatic bit [31:0] random_norm();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'h8000_0000;
      1: return 32'h0000_0000;
      2: return 32'hFFFF_FFFF;
      3: return 32'h0000_0001;
      4: return 32'h1 << $urandom_range(0, 31);
      default: return $urandom();
    endcase
  endfunction

  function automatic bit [31:0] corner_light();
    bit sign;
    sign = 1'($urandom());
    case ($urandom_range(
        0, 13
    ))
      0: return {sign, 31'd0};
      1: return {sign, 8'hFF, 23'd0};
      2: return 32'h7FC0_0000;
      3: return 32'hFFC0_0000;
      4: return {sign, 8'hFF, 23'($urandom()) | 23'd1};
      5: return {sign, 8'd0, 23'($urandom()) | 23'd1};
      6: return {sign, 8'd1, 23'd0};
      7: return {sign, 31'h477F_EFFF};
      8: return afl_ref_color::widen({sign, 15'h0001});
      9: return afl_ref_color::widen({sign, 15'h7BFF});
      10: return afl_ref_color::widen({sign, 15'h03FF});
      11: return power32(sign, signed_range(-60, 15));
      default: return random_light();
    endcase
  endfunction

  // x and F with floor(x F) at a chosen U: F = 2^s and U cut to 24 bits
  function automatic void light_at(longint unsigned light, output bit [31:0] x,
                                   output bit [31:0] norm);
    int shift;
    int top;
    top = afl_fp16::msb(light);
    if (top > 23) light &= ~((64'd1 << (top - 23)) - 1);
    shift = $urandom_range(top > 15 ? top - 15 : 0, 31);
    norm = 32'd1 << shift;
    x = light == 0 ? 32'h0 : afl_ref_color::round32(1'b0, 128'(light), -shift);
    if ($urandom_range(0, 3) == 0) x[31] = 1'b1;
  endfunction

  function automatic longint unsigned corner_u();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 1;
      2: return 64'h1_FFFF;
      3: return 64'h2_0000;
      4: return 64'hFFFF_FFFF;
      5: return 64'h1_0000_0000;
      6: return (64'd1 << $urandom_range(17, 31)) - longint'($urandom_range(0, 1));
      default: return {$urandom_range(0, 1), $urandom()};
    endcase
  endfunction

  function automatic longint unsigned entry_u();
    int unsigned segment;
    longint unsigned position;
    int top;
    entry_position(random_index(), 20, segment, position);
    if (segment == 0) return position >> 3;
    top = segment + 16;
    return top >= 20 ? (64'd1 << top) | (position << (top - 20)) :
        (64'd1 << top) | (position >> (20 - top));
  endfunction

  // FP16 scale of the direct inverse PQ: subnormal, zero, non-finite, largest
  function automatic bit [15:0] random_scale();
    bit [15:0] scale;
    scale = 16'($urandom());
    case ($urandom_range(
        0, 11
    ))
      0: scale[14:0] = 15'h7C00;
      1: scale[14:0] = '0;
      2: scale[14:10] = '0;
      3: scale[14:10] = 5'h1F;
      4: scale[14:0] = 15'h7BFF;
      5: scale[14:0] = 15'h0001;
      6: scale[14:0] = 15'h7E00;
      default: scale[14:10] = 5'($urandom_range(0, 30));
    endcase
    return scale;
  endfunction

  function automatic item_t draw();
    item_t item;
    int pick;
    pick = $urandom_range(0, 9);
    item.kind = pick < 4 ? INPUT_RANDOM : (pick < 7 ? INPUT_CORNER : INPUT_ENTRY);
    set = '0;
    set.mirror = $urandom_range(0, 1);
    set.interp = $urandom_range(0, 4) != 0;
    set.direct = ADDR != LUT_ADDR_CODE24 && $urandom_range(0, 7) == 0;
    set.direct_round = $urandom_range(0, 1);
    set.last = INTERVALS;
    set.scaling = SCALING && $urandom_range(0, 3) == 0;
    set.scale = random_scale();
    if (ADDR == LUT_ADDR_LIGHT) begin
      bit [31:0] x;
      set.norm = random_norm();
      case (item.kind)
        INPUT_RANDOM: x = random_light();
        INPUT_CORNER: begin
          if ($urandom_range(0, 1) == 0) x = corner_light();
          else light_at(corner_u(), x, set.norm);
        end
        default: light_at(entry_u(), x, set.norm);
      endcase
      in_value = x;
      if (set.scaling) begin
        item.want = afl_ref_color::direct_pq(x, set.norm, set.mirror);
      end else begin
        item.want = afl_ref_color::light_lookup(curve, 0, x, set.norm, set.interp, set.mirror, kind,
                                                set.direct, set.direct_round);
      end
    end else begin
      int unsigned width;
      int unsigned valid;
      longint value;
      width = ADDR == LUT_ADDR_CODE16 ? 16 : 24;
      case ($urandom_range(
          0, 5
      ))
        0: valid = $urandom_range(0, INTERVALS + 3);
        1: valid = $urandom_range(1, 3);
        2: valid = INTERVALS + 1;
        default: valid = 0;
      endcase
      set.last = last_index(11'(valid), 11'(INTERVALS));
      case (item.kind)
        INPUT_RANDOM: value = random_code(width);
        INPUT_CORNER: value = corner_code(width);
        default: value = entry_code(width);
      endcase
      if (set.scaling && $urandom_range(0, 1) == 0) begin
        value = longint'($urandom_range(0, 32'h07FF_FFFF)) -
            ($urandom_range(0, 1) ? 0 : 64'sd1 <<< 27);
      end
      in_value = 32'(value);
      if (set.scaling) begin
        item.want = longint'(afl_ref_color::direct_inverse_pq(value, set.scale, set.mirror));
      end else begin
        item.want = afl_ref_color::code_lookup(
            curve,
            0,
            value,
            width,
            valid,
            set.interp,
            set.mirror,
            kind,
            set.direct,
            set.direct_round
        );
      end
    end
    if (RESULT == LUT_RESULT_FP32) item.want &= 64'hFFFF_FFFF;
    item.in_value = in_value;
    item.set = set;
    return item;
  endfunction

  function automatic bit enable_draw(int n);
    case ((n / 1024) % 4)
      0: return $urandom_range(0, 3) != 0;
      1: return 1'b1;
      2: return $urandom_range(0, 3) == 0;
      default: return $urandom_range(0, 1) == 0;
    endcase
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    scaled = 0;
    direct = 0;
    en = 1'b0;
    wr_mask = '0;
    end_en = 1'b0;
    in_value = '0;
    set = '0;
    valid_pipe = '0;
    foreach (kind_count[k]) kind_count[k] = 0;
    kind  = result_kind();
    curve = new("lane", INTERVALS + 1);

    // each curve is loaded into an idle lane, then looked up with stalls
    for (int round = 0; round < Curves; round++) begin
      int fed;
      load_curve(round);
      fed = 0;
      for (int n = 0; fed < VECTORS / Curves || expected.size() != 0; n++) begin
        @(negedge clk);
        en = enable_draw(n);
        if (en) begin
          bit feed;
          item_t item;
          feed = fed < VECTORS / Curves;
          item = draw();
          if (feed) begin
            expected.push_back(item);
            fed++;
            kind_count[item.kind]++;
            scaled += item.set.scaling;
            direct += item.set.direct && !item.set.scaling;
          end
          valid_pipe = {valid_pipe[Latency-2:0], feed};
        end
        @(posedge clk);
        #1;
        if (en && valid_pipe[Latency-1]) begin
          item_t  item;
          longint got;
          item = expected.pop_front();
          got  = RESULT == LUT_RESULT_FP32 ? longint'(out_value) : longint'($signed(out_value));
          checked++;
          if (got != item.want) begin
            errors++;
            if (errors < 8) begin
              $error("lut lane addr %0d result %0d: got %h, expected %h\n  input %h, settings %p",
                     ADDR, RESULT, got, item.want, item.in_value, item.set);
            end
          end
        end
      end
      en = 1'b0;
    end
    $display(
        "lut lane addr %0d result %0d: %0d lookups checked (%0d random, %0d corner, %0d at chosen entries; %0d direct, %0d scaled), %0d errors",
        ADDR, RESULT, checked, kind_count[INPUT_RANDOM], kind_count[INPUT_CORNER],
        kind_count[INPUT_ENTRY], direct, scaled, errors);
    done = 1'b1;
  end

endmodule

module tb_afl_lut_lane;
  import afl_color_pkg::*;

  localparam int unsigned Vectors = 200000;

  logic clk;
  logic [4:0] done;
  int errors[5];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_CODE16),
      .RESULT   (LUT_RESULT_FP32),
      .INTERVALS(512),
      .VECTORS  (Vectors)
  ) u_eotf (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_LIGHT),
      .RESULT   (LUT_RESULT_P),
      .INTERVALS(512),
      .SCALING  (1'b1),
      .VECTORS  (Vectors)
  ) u_pq (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_CODE24),
      .RESULT   (LUT_RESULT_P),
      .INTERVALS(1024),
      .VECTORS  (Vectors)
  ) u_tone (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_CODE24),
      .RESULT   (LUT_RESULT_FP32),
      .INTERVALS(512),
      .SCALING  (1'b1),
      .VECTORS  (Vectors)
  ) u_inverse_pq (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_afl_lut_lane_case #(
      .ADDR     (LUT_ADDR_LIGHT),
      .RESULT   (LUT_RESULT_CODE),
      .INTERVALS(512),
      .VECTORS  (Vectors)
  ) u_oetf (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    wait (done == '1);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total != 0) begin
      $fatal(1, "tb_afl_lut_lane: %0d errors", total);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_afl_lut_lane: watchdog expired");
  end

endmodule
