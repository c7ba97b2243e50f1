// Tone map and its gap setup against the reference model's tone map
`timescale 1ps / 1ps
module tb_afl_in_color_tone;
  import afl_pkg::*;
  import afl_color_pkg::*;
  import afl_model_pkg::*;

  localparam int unsigned Rounds = 16;
  localparam int unsigned VectorsPerRound = 40000;
  localparam int unsigned Intervals = TONE_ENTRIES - 1;
  localparam int unsigned WordAddrW = $clog2(Intervals / 8);
  localparam int unsigned SetupLimit = 1000;
  localparam longint PTop = (64'sd1 <<< (P_W - 1)) - 1;

  // Input kinds
  typedef enum int {
    INPUT_RANDOM,
    INPUT_BOUND,
    INPUT_CORNER,
    INPUT_ENTRY,
    INPUT_COUNT
  } input_e;

  logic clk;
  logic rst_n;
  logic start;
  logic en;
  logic enable;
  afl_tm_cfg_t tone;
  logic [$clog2(NUM_SLOTS)-1:0] slot;
  afl_tm_cfg_t [NUM_SLOTS-1:0] slot_tone;
  logic [NUM_SLOTS-1:0][1:0][24:0] slot_gap_inverse;
  logic [1:0][24:0] gap_inverse;
  afl_curve_hdr_t header;
  logic [2:0][P_W-1:0] in_value;
  logic [2:0][P_W-1:0] out_value;
  logic [7:0][WordAddrW-1:0] rd_addr;
  logic [7:0][ENTRY_W-1:0] rd_data;
  logic [ENTRY_W-1:0] end_entry;
  logic [7:0] wr_mask;
  logic [WordAddrW-1:0] wr_addr;
  logic [7:0][ENTRY_W-1:0] wr_entries;
  logic end_en;
  logic [ENTRY_W-1:0] end_value;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  afl_in_color_tone_setup u_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .tone       (slot_tone),
      .gap_inverse(slot_gap_inverse)
  );

  afl_in_color_tone u_tone (
      .clk        (clk),
      .en         (en),
      .enable     (enable),
      .tone       (tone),
      .slot_tone  (slot_tone),
      .slot       (slot),
      .gap_inverse(gap_inverse),
      .header     (header),
      .in_value   (in_value),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .end_entry  (end_entry),
      .out_value  (out_value)
  );

  afl_lut_bank #(
      .INTERVALS(Intervals)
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
    input_e kind;
    int slot;
    bit enable;
    longint in_value[3];
    longint want[3];
  } item_t;

  afl_curve curve;
  afl_slot_color color[NUM_SLOTS];
  item_t expected[$];
  int errors;
  int checked;
  int bypassed;
  int kind_count[INPUT_COUNT];
  int mode_count[4];
  int region_count[5];
  int saturated;
  bit [TONE_LATENCY-1:0] valid_pipe;

  function automatic int signed_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic longint random_p();
    return longint'({$urandom(), $urandom()} % (2 * (PTop + 1))) - PTop - 1;
  endfunction

  // Region settings

  function automatic bit [8:0] random_weight();
    case ($urandom_range(
        0, 7
    ))
      0: return 9'd0;
      1: return 9'd256;
      2: return 9'd511;
      3: return 9'd1;
      default: return 9'($urandom());
    endcase
  endfunction

  function automatic bit [7:0] random_threshold();
    case ($urandom_range(
        0, 5
    ))
      0: return 8'd0;
      1: return 8'd255;
      2: return 8'd128;
      default: return 8'($urandom());
    endcase
  endfunction

  // Bounds in the 14 bits of x, now and then equal, touching, reversed or past x's range
  task automatic draw_bounds(afl_slot_color c);
    int unsigned bounds[4];
    case ($urandom_range(
        0, 9
    ))
      0: begin
        bounds[0] = $urandom_range(0, 16383);
        bounds[1] = bounds[0] + $urandom_range(0, 2);
        bounds[2] = bounds[1] + $urandom_range(0, 2);
        bounds[3] = bounds[2] + $urandom_range(0, 2);
      end
      1: foreach (bounds[k]) bounds[k] = $urandom_range(0, 65535);
      2: foreach (bounds[k]) bounds[k] = $urandom_range(0, 16383);
      3: begin
        // the mid region reversed, so x can lie past mt_end and below mt_start
        foreach (bounds[k]) bounds[k] = $urandom_range(0, 16383);
        bounds.sort();
        bounds = '{bounds[0], bounds[2], bounds[1], bounds[3]};
      end
      4: begin
        bounds = '{0, 0, 16383, 16383};
      end
      5: begin
        bounds = '{16383, 16384, 65534, 65535};
      end
      default: begin
        foreach (bounds[k]) bounds[k] = $urandom_range(0, 16383);
        bounds.sort();
      end
    endcase
    c.lt_end   = 16'(bounds[0]);
    c.mt_start = 16'(bounds[1]);
    c.mt_end   = 16'(bounds[2]);
    c.ht_start = 16'(bounds[3]);
  endtask

  function automatic afl_tm_cfg_t pack_tone(afl_slot_color c);
    afl_tm_cfg_t t;
    t = afl_tm_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    t.lt.weight0 = c.cc_weight0[0];
    t.lt.weight1 = c.cc_weight1[0];
    t.lt.threshold = c.cc_threshold[0];
    t.mt.weight0 = c.cc_weight0[1];
    t.mt.weight1 = c.cc_weight1[1];
    t.mt.threshold = c.cc_threshold[1];
    t.ht.weight0 = c.cc_weight0[2];
    t.ht.weight1 = c.cc_weight1[2];
    t.ht.threshold = c.cc_threshold[2];
    t.lt_end = c.lt_end;
    t.mt_start = c.mt_start;
    t.mt_end = c.mt_end;
    t.ht_start = c.ht_start;
    t.valid_entries = c.tone_valid;
    t.cc_mode = c.cc_mode;
    t.interp = c.tone_interp;
    return t;
  endfunction

  // Curve of a round: random, a straight line through 0, a monotone shape
  // or random on a full layout
  task automatic draw_curve(int round);
    case (round % 4)
      0: begin
        curve.random_layout(1, 1'b0);
        curve.fill_random();
      end
      1: begin
        // slope 1, 2 or 1/2, so that T = t, 2t or t / 2 exactly
        int unsigned slope;
        slope = (round / 4) % 3 == 1 ? 128 : ((round / 4) % 3 == 2 ? 32 : 64);
        curve.uniform_layout();
        foreach (curve.value[1][i]) begin
          curve.value[1][i] = i * slope > 65535 ? 16'hFFFF : 16'(i * slope);
        end
      end
      2: begin
        afl_random_shape shape;
        shape = new(1'b0);
        curve.random_layout(1, 1'b1);
        curve.fill(shape);
      end
      default: begin
        curve.random_layout(1, 1'b1);
        curve.fill_random();
        for (int i = 0; i < 8; i++) begin
          curve.value[1][$urandom_range(0, Intervals)] = $urandom_range(0, 1) ? 16'hFFFF : 16'h0;
        end
      end
    endcase
  endtask

  task automatic load_curve();
    int unsigned base;
    int unsigned order[$];
    base = 0;
    for (int k = 0; k < SEGMENTS; k++) begin
      header.lns[k]  = curve.lns[1][k];
      header.base[k] = BASE_W'(base);
      base += 1 << curve.lns[1][k];
    end
    for (int i = 0; i <= Intervals; i++) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      int unsigned i;
      i = order[n];
      @(negedge clk);
      wr_mask = i == Intervals ? '0 : 8'd1 << (i % 8);
      wr_addr = WordAddrW'(i / 8);
      wr_entries = {8{curve.value[1][i]}};
      end_en = i == Intervals;
      end_value = curve.value[1][i];
    end
    @(negedge clk);
    wr_mask = '0;
    end_en  = 1'b0;
  endtask

  task automatic draw_slots(int round);
    foreach (color[s]) begin
      color[s] = new();
      color[s].tone = curve;
      color[s].tone_map_en = 1'b1;
      color[s].cc_mode = 2'($urandom());
      color[s].tone_interp = $urandom_range(0, 4) != 0;
      case ($urandom_range(
          0, 5
      ))
        0: color[s].tone_valid = 11'($urandom());
        1: color[s].tone_valid = 11'($urandom_range(1, 3));
        2: color[s].tone_valid = 11'd0;
        default: color[s].tone_valid = 11'(TONE_ENTRIES);
      endcase
      if (round % 4 == 1) color[s].tone_valid = 11'(TONE_ENTRIES);
      for (int r = 0; r < 3; r++) begin
        color[s].cc_weight0[r]   = random_weight();
        color[s].cc_weight1[r]   = random_weight();
        color[s].cc_threshold[r] = random_threshold();
      end
      draw_bounds(color[s]);
      slot_tone[s] = pack_tone(color[s]);
    end
  endtask

  // The setup has its inverses some clocks after the start; they must then hold
  function automatic bit setup_ready(bit report);
    bit ready;
    ready = 1'b1;
    foreach (color[s]) begin
      longint gap[2];
      gap[0] = longint'(color[s].mt_start) - longint'(color[s].lt_end);
      gap[1] = longint'(color[s].ht_start) - longint'(color[s].mt_end);
      for (int g = 0; g < 2; g++) begin
        if (gap[g] >= 2 && longint'(slot_gap_inverse[s][g]) != (64'sd1 <<< 24) / gap[g]) begin
          ready = 1'b0;
          if (report) begin
            $error("gap setup slot %0d gap %0d: d %0d gives %0d, expected %0d", s, g, gap[g],
                   slot_gap_inverse[s][g], (64'sd1 <<< 24) / gap[g]);
          end
        end
      end
    end
    return ready;
  endfunction

  // I at the region bounds, the curve's ends and the chosen entries
  function automatic longint bound_intensity(afl_slot_color c);
    longint x;
    case ($urandom_range(
        0, 3
    ))
      0: x = c.lt_end;
      1: x = c.mt_start;
      2: x = c.mt_end;
      default: x = c.ht_start;
    endcase
    x += longint'($urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : 1) - 1;
    if (x < 0) x = 0;
    case ($urandom_range(
        0, 2
    ))
      0: return x <<< 10;
      1: return (x <<< 10) + 1023;
      default: return (x <<< 10) + longint'($urandom_range(0, 1023));
    endcase
  endfunction

  function automatic longint corner_intensity();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return -1;
      2: return 1;
      3: return (64'sd1 <<< 24) - 1;
      4: return 64'sd1 <<< 24;
      5: return (64'sd1 <<< 24) + 1;
      6: return PTop;
      7: return -PTop - 1;
      8: return -longint'($urandom_range(1, 1 << 20));
      default: return (64'sd1 <<< 24) + longint'($urandom_range(0, 1 << 26));
    endcase
  endfunction

  function automatic longint entry_intensity(int slot);
    int unsigned index;
    int unsigned base;
    int unsigned segment;
    int unsigned last;
    int unsigned low_bits;
    longint low;
    last = last_index(color[slot].tone_valid, 11'(Intervals));
    case ($urandom_range(
        0, 4
    ))
      0: index = 0;
      1: index = last;
      2: index = last == 0 ? 0 : last - 1;
      3: index = Intervals - 1;
      default: index = $urandom_range(0, Intervals);
    endcase
    base = 0;
    segment = 16;
    for (int k = 0; k < SEGMENTS; k++) begin
      if (index < base + (1 << curve.lns[1][k])) begin
        segment = k;
        break;
      end
      base += 1 << curve.lns[1][k];
    end
    if (segment == 16) return (64'sd1 <<< 24) - 1;
    low_bits = 20 - curve.lns[1][segment];
    case ($urandom_range(
        0, 3
    ))
      0: low = 0;
      1: low = (64'sd1 <<< low_bits) - 1;
      2: low = 64'sd1 <<< (low_bits - 1);
      default: low = longint'($urandom()) & ((64'sd1 <<< low_bits) - 1);
    endcase
    return (longint'(segment) <<< 20) | (longint'(index - base) <<< low_bits) | low;
  endfunction

  // Chroma at the saturation limits and at rounding halves
  function automatic longint corner_chroma();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 1;
      2: return -1;
      3: return PTop;
      4: return -PTop - 1;
      5: return 64'sd1 <<< 24;
      6: return -(64'sd1 <<< 24);
      7: return (64'sd1 <<< $urandom_range(20, 26)) + longint'($urandom_range(0, 3)) - 1;
      8: return -(64'sd1 <<< $urandom_range(20, 26)) + longint'($urandom_range(0, 3)) - 1;
      default: return random_p();
    endcase
  endfunction

  function automatic int region_of(afl_slot_color c, longint intensity);
    longint t;
    longint x;
    t = intensity < 0 ? 0 : (intensity > 64'h0FF_FFFF ? 64'h0FF_FFFF : intensity);
    x = t >>> 10;
    if (x <= longint'(c.lt_end)) return 0;
    if (x < longint'(c.mt_start)) return 1;
    if (x <= longint'(c.mt_end)) return 2;
    if (x < longint'(c.ht_start)) return 3;
    return 4;
  endfunction

  function automatic item_t draw();
    item_t item;
    longint value[3];
    int pick;
    item.slot = $urandom_range(0, NUM_SLOTS - 1);
    item.enable = $urandom_range(0, 9) != 0;
    pick = $urandom_range(0, 9);
    item.kind = pick < 3 ? INPUT_RANDOM : pick < 6 ? INPUT_BOUND : pick < 8 ? INPUT_CORNER :
        INPUT_ENTRY;
    case (item.kind)
      INPUT_RANDOM: item.in_value[1] = random_p();
      INPUT_BOUND: item.in_value[1] = bound_intensity(color[item.slot]);
      INPUT_CORNER: item.in_value[1] = corner_intensity();
      default: item.in_value[1] = entry_intensity(item.slot);
    endcase
    if (item.kind == INPUT_RANDOM && $urandom_range(0, 1) == 0) begin
      item.in_value[1] = item.in_value[1] & 64'hFF_FFFF;
    end
    item.in_value[0] = $urandom_range(0, 2) == 0 ? corner_chroma() : random_p();
    item.in_value[2] = $urandom_range(0, 2) == 0 ? corner_chroma() : random_p();
    value = item.in_value;
    if (item.enable) afl_ref_color::tone_map(color[item.slot], value);
    item.want = value;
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
    errors = 0;
    checked = 0;
    bypassed = 0;
    saturated = 0;
    foreach (kind_count[k]) kind_count[k] = 0;
    foreach (mode_count[k]) mode_count[k] = 0;
    foreach (region_count[k]) region_count[k] = 0;
    rst_n = 1'b0;
    start = 1'b0;
    en = 1'b0;
    enable = 1'b0;
    wr_mask = '0;
    end_en = 1'b0;
    tone = '0;
    slot = '0;
    gap_inverse = '0;
    in_value = '0;
    valid_pipe = '0;
    curve = new("tone", TONE_ENTRIES);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < Rounds; round++) begin
      int fed;
      int waited;

      // slots, curve and gap setup, with the map idle
      en = 1'b0;
      draw_curve(round);
      draw_slots(round);
      load_curve();
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start  = 1'b0;
      waited = 1;
      while (!setup_ready(
          1'b0
      ) && waited < SetupLimit) begin
        @(negedge clk);
        waited++;
      end
      if (!setup_ready(1'b1)) begin
        errors++;
        $error("gap setup not ready %0d clocks after the start", waited);
      end
      $display("tone round %0d: gap inverses ready %0d clocks after the start", round, waited);

      // items of random slots, with stalls
      fed = 0;
      for (int n = 0; fed < VectorsPerRound || expected.size() != 0; n++) begin
        @(negedge clk);
        if (!setup_ready(1'b0)) begin
          errors++;
          if (errors < 10) $error("gap setup changed during the round");
        end
        en = enable_draw(n);
        if (en) begin
          bit feed;
          item_t item;
          feed = fed < VectorsPerRound;
          item = draw();
          enable = item.enable;
          tone = slot_tone[item.slot];
          slot = item.slot;
          gap_inverse = slot_gap_inverse[item.slot];
          for (int c = 0; c < 3; c++) in_value[c] = P_W'(item.in_value[c]);
          if (feed) begin
            expected.push_back(item);
            fed++;
            kind_count[item.kind]++;
            if (item.enable) begin
              mode_count[color[item.slot].cc_mode]++;
              region_count[region_of(color[item.slot], item.in_value[1])]++;
              if (item.want[0] == PTop || item.want[0] == -PTop - 1 || item.want[2] == PTop ||
                  item.want[2] == -PTop - 1) begin
                saturated++;
              end
            end else bypassed++;
          end
          valid_pipe = {valid_pipe[TONE_LATENCY-2:0], feed};
        end
        @(posedge clk);
        #1;
        if (en && valid_pipe[TONE_LATENCY-1]) begin
          item_t item;
          item = expected.pop_front();
          checked++;
          for (int c = 0; c < 3; c++) begin
            if (longint'($signed(out_value[c])) != item.want[c]) begin
              errors++;
              if (errors < 10) begin
                afl_slot_color sc;
                sc = color[item.slot];
                $error(
                    "tone map channel %0d: got %0d, expected %0d\n  %s enable %0d, I %0d, Ct %0d, Cp %0d, mode %0d, interp %0d, valid %0d, bounds %0d %0d %0d %0d, weights %0d/%0d/%0d %0d/%0d/%0d %0d/%0d/%0d",
                    c, $signed(out_value[c]), item.want[c], item.kind.name(), item.enable,
                    item.in_value[1], item.in_value[2], item.in_value[0], sc.cc_mode,
                    sc.tone_interp, sc.tone_valid, sc.lt_end, sc.mt_start, sc.mt_end, sc.ht_start,
                    sc.cc_weight0[0], sc.cc_weight1[0], sc.cc_threshold[0], sc.cc_weight0[1],
                    sc.cc_weight1[1], sc.cc_threshold[1], sc.cc_weight0[2], sc.cc_weight1[2],
                    sc.cc_threshold[2]);
              end
            end
          end
        end
      end
    end

    $display("tone: %0d items checked, %0d bypassed, %0d with a saturated chroma", checked,
             bypassed, saturated);
    $display("tone: inputs %0d random, %0d at region bounds, %0d corner, %0d at chosen entries",
             kind_count[INPUT_RANDOM], kind_count[INPUT_BOUND], kind_count[INPUT_CORNER],
             kind_count[INPUT_ENTRY]);
    $display("tone: modes %0d %0d %0d %0d, regions low %0d, gap %0d, mid %0d, gap %0d, high %0d",
             mode_count[0], mode_count[1], mode_count[2], mode_count[3], region_count[0],
             region_count[1], region_count[2], region_count[3], region_count[4]);
    if (errors != 0) begin
      $fatal(1, "tb_afl_in_color_tone: %0d errors", errors);
    end
    if (checked == 0) begin
      $fatal(1, "tb_afl_in_color_tone: no result checked");
    end
    $display("PASS");
    $finish;
  end

endmodule
