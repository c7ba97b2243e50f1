// Unit test of the resampler against a model of the interface
// specification's "Filters" section: footprint passes and strip passes in
// one pass order, with segment records and destination items made from the
// rules of "Strip passes" and "Strip buffer" in the design document. FP16
// strip passes also check the UNPACK warnings of the vertical stage.
module tb_afl_resampler;
  import afl_pkg::*;
  import afl_src_pkg::*;

  localparam int unsigned TimeoutCycles = 400_000;
  localparam int unsigned Jobs = 12;
  localparam int unsigned QuadsPerJob = 800;
  localparam int unsigned Block = 5;
  localparam int unsigned Lanes = 2 * PPC;
  localparam int unsigned MaxColumns = STRIP_QUADS * PPC;
  localparam int unsigned MaxLines = 10;
  localparam int unsigned FillCycles = 40;
  localparam string DefaultTables = "doc/rsmp_coef_tables.rst.inc";

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));
  afl_stream_if #(.T(afl_fp_comp_t)) comp_s (.clk(clk));
  afl_stream_if #(.T(afl_strip_item_t)) item_s (.clk(clk));
  afl_stream_if #(.T(afl_src_quad_t)) quad_s (.clk(clk));
  afl_fp16_warn_t strip_warn;

  afl_resampler u_resampler (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .comp_in   (comp_s),
      .strip_in  (item_s),
      .quad_out  (quad_s),
      .tbl       (tbl),
      .strip_warn(strip_warn)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model state
  int default_5tap[3][32][5];
  int default_10tap[3][32][10];
  int scaler_table[NUM_SLOTS][64][10];
  afl_src_quad_t expected[$];
  string expected_what[$];
  afl_fp_comp_t records[$];
  afl_strip_item_t items[$];
  afl_fp16_warn_t warn_expected[$];
  int warn_pulses;
  int unread_quads;
  bit strip_slot[NUM_SLOTS];
  int errors;
  int checked;
  int requests;
  int cycle;
  int in_rate;
  int out_rate;
  int seen_mode[string];
  int strip_passes;
  int unaligned_passes;
  int last_quad_passes;
  int foot_passes;

  // -------------------------------------------------------------------------
  // Numbers
  // -------------------------------------------------------------------------
  function automatic longint code_of(input logic [19:0] word);
    return longint'($signed(word));
  endfunction

  function automatic logic [19:0] sat20(input longint value);
    if (value > 524287) return 20'h7FFFF;
    if (value < -524288) return 20'h80000;
    return 20'(value);
  endfunction

  function automatic int s10(input logic [15:0] field);
    return int'($signed(field[9:0]));
  endfunction

  // Exact value S 2^scale to FP16, nearest even
  function automatic logic [15:0] to_fp16(input longint sum, input int scale);
    real value;
    real magnitude;
    real ulp;
    real scaled;
    real whole;
    int exponent;
    longint mantissa;
    bit sign;
    if (sum == 0) return 16'h0000;
    sign = sum < 0;
    value = real'(sum) * (2.0 ** scale);
    magnitude = sign ? -value : value;
    if (magnitude >= 65520.0) return sign ? 16'hFC00 : 16'h7C00;
    exponent = 0;
    for (int e = 30; e >= 1; e--) begin
      if (magnitude >= 2.0 ** (e - 15)) begin
        exponent = e;
        break;
      end
    end
    ulp = exponent == 0 ? 2.0 ** (-24) : 2.0 ** (exponent - 25);
    scaled = magnitude / ulp;
    whole = $floor(scaled);
    mantissa = longint'(whole);
    if (scaled - whole > 0.5 || (scaled - whole == 0.5 && mantissa % 2 == 1)) mantissa++;
    if (exponent == 0) return {sign, 15'(mantissa)};
    if (mantissa == 2048) begin
      mantissa = 1024;
      exponent++;
    end
    if (exponent == 31) return sign ? 16'hFC00 : 16'h7C00;
    return {sign, 5'(exponent), 10'(mantissa - 1024)};
  endfunction

  // Block floating point terms of one sum
  typedef struct {
    bit nan;
    bit pos_inf;
    bit neg_inf;
    bit any;
    int exponent;
  } sum_class_t;

  function automatic void classify(input logic [15:0] x, input int c, inout sum_class_t cl);
    if (c == 0) return;
    cl.any = 1;
    if (x[14:10] == 5'h1F) begin
      if (x[9:0] != 0) cl.nan = 1;
      else if (x[15] == (c < 0)) cl.pos_inf = 1;
      else cl.neg_inf = 1;
    end else begin
      int e;
      e = x[14:10] == 0 ? 1 : int'(x[14:10]);
      if (e > cl.exponent) cl.exponent = e;
    end
  endfunction

  function automatic logic [15:0] special_of(input sum_class_t cl);
    if (cl.nan || (cl.pos_inf && cl.neg_inf)) return 16'h7E00;
    if (cl.pos_inf) return 16'h7C00;
    return 16'hFC00;
  endfunction

  function automatic longint aligned(input logic [15:0] x, input int exponent);
    longint m;
    int e;
    e = x[14:10] == 0 ? 1 : int'(x[14:10]);
    m = (x[14:10] == 0 ? 0 : 1024) + longint'(x[9:0]);
    m = m * 16;
    if (x[15]) m = -m;
    return m >>> (exponent - e);
  endfunction

  // One tap sum, T(c, s) of the specification
  function automatic logic [19:0] tap_sum(input logic [19:0] tap[], input int coef[],
                                          input bit fp16);
    longint sum;
    sum_class_t cl;
    sum = 0;
    if (!fp16) begin
      foreach (tap[k]) sum += longint'(coef[k]) * code_of(tap[k]);
      return sat20((sum + 128) >>> 8);
    end
    cl = '{default: 0};
    foreach (tap[k]) classify(tap[k][15:0], coef[k], cl);
    if (!cl.any) return 20'h0;
    if (cl.nan || cl.pos_inf || cl.neg_inf) return {4'h0, special_of(cl)};
    foreach (tap[k]) begin
      if (coef[k] != 0) sum += longint'(coef[k]) * aligned(tap[k][15:0], cl.exponent);
    end
    return {4'h0, to_fp16(sum, cl.exponent - 37)};
  endfunction

  // -------------------------------------------------------------------------
  // Coefficients
  // -------------------------------------------------------------------------
  function automatic int taps_of(input afl_filter_len_e length);
    case (length)
      FILTER_1TAP: return 1;
      FILTER_2TAP: return 2;
      FILTER_5TAP: return 5;
      default: return 10;
    endcase
  endfunction

  function automatic int band_of(input logic [31:0] step);
    if (step <= 32'h10000) return 0;
    if (step <= 32'h20000) return 1;
    return 2;
  endfunction

  function automatic void poly_coef(input int slot, input bit vertical, input int phase,
                                    output int coef[]);
    afl_slot_cfg_t s;
    afl_filter_len_e length;
    int taps;
    s = cfg.cfg.slot[slot];
    length = vertical ? s.sclr.length_y : s.sclr.length_x;
    taps = taps_of(length);
    coef = new[taps];
    if (cfg.cfg.filter.coef_override) begin
      for (int k = 0; k < taps; k++) coef[k] = scaler_table[slot][32*int'(vertical)+phase][k];
    end else if (taps == 2) begin
      coef[0] = 256 - 8 * phase;
      coef[1] = 8 * phase;
    end else if (taps == 5) begin
      int band;
      band = band_of(vertical ? s.step_y : s.step_x);
      for (int k = 0; k < 5; k++) coef[k] = default_5tap[band][phase][k];
    end else if (taps == 10) begin
      int band;
      band = band_of(vertical ? s.step_y : s.step_x);
      for (int k = 0; k < 10; k++) coef[k] = default_10tap[band][phase][k];
    end else begin
      coef[0] = 256;
    end
  endfunction

  function automatic void ldc_coef(input int phase, output int coef[]);
    coef = new[4];
    for (int k = 0; k < 4; k++) begin
      if (phase <= 16) coef[k] = s10(cfg.cfg.filter.ldc_coeff[4*phase+k]);
      else coef[k] = s10(cfg.cfg.filter.ldc_coeff[4*(32-phase)+3-k]);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Lane model
  // -------------------------------------------------------------------------
  typedef logic [19:0] block_t[Block][Block];

  function automatic logic [19:0] clamp(input logic [19:0] word, input int slot);
    longint v;
    longint low;
    longint high;
    v = code_of(word);
    low = cfg.cfg.slot[slot].ctrl.pxlg_clamp_mode ? 0 : -98303;
    high = cfg.cfg.slot[slot].ctrl.pxlg_clamp_mode ? 65535 : 163837;
    if (v < low) return 20'(low);
    if (v > high) return 20'(high);
    return word;
  endfunction

  function automatic logic [19:0] convolve(input block_t b, input int comp, input bit fp16);
    afl_conv_cfg_t cc;
    int kernel[6];
    int coef[Block][Block];
    longint sum;
    longint gain;
    bit enhance;
    longint low;
    longint high;
    int size;
    cc = cfg.cfg.filter.conv;
    for (int i = 0; i < 6; i++) kernel[i] = s10(cfg.cfg.filter.conv_coeff[i]);
    for (int r = 0; r < Block; r++) begin
      for (int c = 0; c < Block; c++) begin
        int a;
        int d;
        const int Index[3][3] = '{'{0, 1, 3}, '{1, 2, 4}, '{3, 4, 5}};
        a = c < 2 ? 2 - c : c - 2;
        d = r < 2 ? 2 - r : r - 2;
        coef[r][c] = kernel[Index[a][d]];
      end
    end
    enhance = comp < 3 && cc.edge_enhance_en[comp%3];
    sum = 0;
    if (!fp16) begin
      longint g;
      longint delta;
      for (int r = 0; r < Block; r++)
      for (int c = 0; c < Block; c++) sum += longint'(coef[r][c]) * code_of(b[r][c]);
      g = code_of(
          sat20(
              (longint'(cc.adjust_factor) * sum + (longint'(1) << (7 + cc.log2_coeff_sum)))
                        >>> (8 + cc.log2_coeff_sum))
      );
      if (!enhance) return 20'(g);
      low  = longint'(cc.thresh_low) * 16;
      high = longint'(cc.thresh_high) * 16;
      if ((g < 0 ? -g : g) < low) delta = 0;
      else if (cc.thresh_high != 0 && g > high) delta = high;
      else if (cc.thresh_high != 0 && g < -high) delta = -high;
      else delta = g;
      return sat20(code_of(b[2][2]) + delta);
    end else begin
      sum_class_t cl;
      longint x;
      int shift;
      cl = '{default: 0};
      if (enhance) classify(b[2][2][15:0], 1, cl);
      for (int r = 0; r < Block; r++)
      for (int c = 0; c < Block; c++) classify(b[r][c][15:0], coef[r][c], cl);
      if (!cl.any) return 20'h0;
      if (cl.nan || cl.pos_inf || cl.neg_inf) return {4'h0, special_of(cl)};
      for (int r = 0; r < Block; r++)
      for (int c = 0; c < Block; c++)
      if (coef[r][c] != 0) sum += longint'(coef[r][c]) * aligned(b[r][c][15:0], cl.exponent);
      gain = longint'(cc.adjust_factor) * sum;
      x = gain;
      size = cl.exponent - 37 - int'(cc.log2_coeff_sum);
      if (enhance) begin
        // Exact in units of 2^(size - 5), where the gain, T / 4096 and the center are whole
        longint delta;
        longint fine;
        fine  = gain * 32;
        shift = 30 + int'(cc.log2_coeff_sum) - cl.exponent;
        low   = longint'(cc.thresh_low) << shift;
        high  = longint'(cc.thresh_high) << shift;
        if ((fine < 0 ? -fine : fine) < low) delta = 0;
        else if (cc.thresh_high != 0 && fine > high) delta = high;
        else if (cc.thresh_high != 0 && fine < -high) delta = -high;
        else delta = fine;
        x = (aligned(b[2][2][15:0], cl.exponent) <<< (13 + cc.log2_coeff_sum)) + delta;
        size = size - 5;
      end
      return {4'h0, to_fp16(x, size)};
    end
  endfunction

  // A request's taps: one footprint
  typedef logic [19:0] window_t[FP_ROWS][FP_COLS][4];

  function automatic void window_of(input afl_fp_comp_t item, output window_t w);
    for (int r = 0; r < FP_ROWS; r++) begin
      for (int c = 0; c < FP_COLS; c++) begin
        for (int comp = 0; comp < 4; comp++) w[r][c][comp] = item.pixel[FP_COLS*r+c][comp];
      end
    end
  endfunction

  function automatic logic [19:0] window_tap(input window_t w, input int row, input int col,
                                             input int comp);
    return row < FP_ROWS && col < FP_COLS ? w[row][col][comp] : 20'h0;
  endfunction

  // A lane filtered from its request's footprint
  function automatic afl_src_pixel_t lane_model(input window_t w, input afl_src_rec_t rec,
                                                input int slot, input int lane);
    afl_slot_cfg_t s;
    bit fp16;
    int cx[];
    int cy[];
    int near_col;
    int near_row;
    afl_src_pixel_t out;
    s = cfg.cfg.slot[slot];
    fp16 = s.fmt.pixel_format == FMT_FP16_RGBA;
    case (s.ctrl.filter_mode)
      FILTER_LDC: begin
        ldc_coef(int'(rec.plan.phase_x[lane]), cx);
        ldc_coef(int'(rec.plan.phase_y[lane]), cy);
        near_col = 1 + int'(rec.plan.phase_x[lane][4]);
        near_row = 1 + int'(rec.plan.phase_y[lane][4]);
      end
      FILTER_CONV2D: begin
        near_col = 2;
        near_row = 2;
      end
      default: begin
        poly_coef(slot, 0, int'(rec.plan.phase_x[lane]), cx);
        poly_coef(slot, 1, int'(rec.plan.phase_y[lane]), cy);
        // Scale-mode bypass blocks are 1-tap blocks at the rounded tap
        near_col = 0;
        near_row = 0;
      end
    endcase
    for (int comp = 0; comp < 4; comp++) begin
      block_t b;
      logic [19:0] value;
      for (int r = 0; r < Block; r++) begin
        for (int c = 0; c < Block; c++) begin
          b[r][c] = window_tap(w, int'(rec.plan.row[lane]) + r, int'(rec.plan.col[lane]) + c, comp);
        end
      end
      if (s.ctrl.filter_bypass) begin
        value = b[near_row][near_col];
      end else if (s.ctrl.filter_mode == FILTER_CONV2D) begin
        value = convolve(b, comp, fp16);
      end else begin
        logic [19:0] h[];
        h = new[cy.size()];
        for (int r = 0; r < cy.size(); r++) begin
          logic [19:0] row[];
          row = new[cx.size()];
          for (int k = 0; k < cx.size(); k++) row[k] = b[r][k];
          h[r] = cx.size() == 1 ? row[0] : tap_sum(row, cx, fp16);
        end
        value = cy.size() == 1 ? h[0] : tap_sum(h, cy, fp16);
      end
      out[comp] = fp16 ? value : clamp(value, slot);
    end
    return out;
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------
  function automatic logic [15:0] random_fp16(input int range_kind);
    int pick;
    logic [4:0] e;
    pick = $urandom_range(0, 99);
    if (pick < 2) return {1'($urandom()), 5'h1F, 10'h0};
    if (pick < 4) return {1'($urandom()), 5'h1F, 10'($urandom_range(1, 1023))};
    if (pick < 6) return {1'($urandom()), 15'h0};
    case (range_kind)
      0: e = 5'($urandom_range(0, 30));
      1: e = 5'($urandom_range(26, 30));
      2: e = 5'($urandom_range(0, 3));
      default: e = 5'($urandom_range(12, 16));
    endcase
    return {1'($urandom()), e, 10'($urandom())};
  endfunction

  function automatic logic [19:0] random_code(input int range_kind);
    if (range_kind == 1) return 20'($urandom());
    if (range_kind == 2) return 20'($urandom_range(0, 300));
    return 20'($urandom_range(0, 65535));
  endfunction

  // Job kinds: 0 footprint passes only, with 1-, 2- and 5-tap filters; 1
  // footprint and strip passes, where strip slots take any polyphase filter
  task automatic configure(input int kind);
    afl_desc_t desc;
    desc = afl_desc_t'(0);
    desc.filter.coef_override = 1'($urandom());
    for (int k = 0; k < 68; k++) desc.filter.ldc_coeff[k] = 16'($signed(10'($urandom())));
    for (int k = 0; k < 6; k++)
      desc.filter.conv_coeff[k] = 16'($signed(10'($urandom_range(0, 40) - 12)));
    desc.filter.conv.adjust_factor = 9'($urandom_range(0, 511));
    desc.filter.conv.log2_coeff_sum = 4'($urandom_range(0, 15));
    desc.filter.conv.edge_enhance_en = 3'($urandom());
    desc.filter.conv.thresh_low = 12'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 400));
    desc.filter.conv.thresh_high = 12'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 4095));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      afl_slot_cfg_t s;
      int mode;
      s = desc.slot[slot];
      s.ctrl.enable = 1'b1;
      s.fmt.pixel_format = $urandom_range(0, 1) ? FMT_FP16_RGBA : FMT_A8R8G8B8;
      s.ctrl.filter_bypass = $urandom_range(0, 9) == 0;
      s.ctrl.pxlg_clamp_mode = 1'($urandom());
      s.ctrl.flip_y = 1'($urandom());
      s.ctrl.flip_x = 1'($urandom());
      strip_slot[slot] = kind == 1 && slot != NUM_SLOTS - 1 &&
          (slot == 0 || $urandom_range(0, 1) == 0);
      mode = $urandom_range(0, 3);
      if (strip_slot[slot]) begin
        s.ctrl.geo_mode = GEO_SCALE;
        s.ctrl.filter_mode = FILTER_POLYPHASE;
        s.ctrl.filter_bypass = 1'b0;
        s.sclr.length_x = afl_filter_len_e'($urandom_range(0, 3));
        s.sclr.length_y = afl_filter_len_e'($urandom_range(0, 3));
        s.step_x = $urandom_range(1, 'h40000);
        s.step_y = $urandom_range(1, 'h40000);
      end else if (mode == 2) begin
        s.ctrl.geo_mode = GEO_IPT;
        s.ctrl.filter_mode = FILTER_LDC;
        s.sclr.length_x = FILTER_5TAP;
        s.sclr.length_y = FILTER_5TAP;
      end else if (mode == 3) begin
        s.ctrl.geo_mode = GEO_SCALE;
        s.ctrl.filter_mode = FILTER_CONV2D;
        s.sclr.length_x = FILTER_5TAP;
        s.sclr.length_y = FILTER_5TAP;
        s.step_x = 32'h10000;
        s.step_y = 32'h10000;
      end else begin
        s.ctrl.geo_mode = GEO_SCALE;
        s.ctrl.filter_mode = FILTER_POLYPHASE;
        s.sclr.length_x = afl_filter_len_e'($urandom_range(0, 2));
        s.sclr.length_y = afl_filter_len_e'($urandom_range(0, 2));
        s.step_x = $urandom_range(1, 'h40000);
        s.step_y = $urandom_range(1, 'h40000);
      end
      desc.slot[slot] = s;
    end
    cfg.cfg = desc;
  endtask

  // Override tables over the table bus, four words per row
  task automatic load_tables();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int row = 0; row < 64; row++) begin
        for (int word = 0; word < 3; word++) begin
          logic [63:0] data;
          data = '0;
          for (int k = 0; k < 4; k++) begin
            int tap;
            tap = 4 * word + k;
            if (tap < 10) begin
              int value;
              value = $urandom_range(0, 4) == 0 ? $urandom_range(0, 1023) - 512 :
                  $urandom_range(0, 300) - 40;
              scaler_table[slot][row][tap] = value;
              data[16*k+:16] = 16'(value);
            end
          end
          @(negedge clk);
          tbl.valid = 1'b1;
          tbl.table_id = TABLE_SCALER;
          tbl.slot = SLOT_W'(slot);
          tbl.header = 1'b0;
          tbl.index = TABLE_INDEX_W'(4 * row + word);
          tbl.data = data;
        end
      end
    end
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  // Block size of a lane in one request's footprint for the slot's mode
  function automatic void block_size(input int slot, output int width, output int height);
    afl_slot_cfg_t s;
    s = cfg.cfg.slot[slot];
    if (s.ctrl.filter_mode == FILTER_POLYPHASE && s.ctrl.filter_bypass) begin
      width  = 1;
      height = 1;
    end else if (s.ctrl.filter_mode == FILTER_LDC) begin
      width  = 4;
      height = 4;
    end else if (s.ctrl.filter_mode == FILTER_CONV2D) begin
      width  = 5;
      height = 5;
    end else begin
      width  = taps_of(s.sclr.length_x);
      height = taps_of(s.sclr.length_y);
    end
  endfunction

  function automatic void random_pixels(input int slot, input int range_kind,
                                        inout afl_fp_comp_t item);
    for (int px = 0; px < FP_PIXELS; px++) begin
      for (int comp = 0; comp < 4; comp++) begin
        if (cfg.cfg.slot[slot].fmt.pixel_format == FMT_FP16_RGBA) begin
          item.pixel[px][comp] = {4'h0, random_fp16(range_kind)};
        end else begin
          item.pixel[px][comp] = random_code(range_kind);
        end
      end
    end
  endfunction

  function automatic int pick_slot(input bit strip);
    int slot;
    do slot = $urandom_range(0, NUM_SLOTS - 1); while (strip_slot[slot] != strip);
    return slot;
  endfunction

  // One footprint quad as one to three requests of lanes, with its expected output
  task automatic make_quad(input int slot, input bit pass_end);
    afl_quad_t quad;
    afl_src_quad_t want;
    int parts;
    int range_kind;
    bit nofetch;
    logic [PPC-1:0] served;
    logic [PPC-1:0] part_of[PPC];
    string key;

    nofetch = $urandom_range(0, 19) == 0;
    range_kind = $urandom_range(0, 3);
    quad = '0;
    quad.tile_x = 16'(64 * $urandom_range(0, 60));
    quad.tile_y = 16'(32 * $urandom_range(0, 60));
    quad.tile_box = '{
        x0: quad.tile_x,
        y0: quad.tile_y,
        x1: quad.tile_x + 16'(64),
        y1: quad.tile_y + 16'(32)
    };
    quad.x = quad.tile_x + 16'(PPC * $urandom_range(0, 64 / PPC - 1));
    quad.y = quad.tile_y + 16'($urandom_range(0, 31));
    quad.lanes = nofetch ? '0 : PPC'($urandom());
    quad.fill = quad.lanes & PPC'($urandom_range(0, 3) == 0 ? $urandom() : 0);
    quad.slot = SLOT_W'(slot);
    quad.pass_end = pass_end;
    quad.background = nofetch;
    served = quad.lanes & ~quad.fill;
    parts = nofetch ? 1 : $urandom_range(1, PPC < 3 ? PPC : 3);
    for (int p = 0; p < PPC; p++) part_of[p] = '0;
    for (int lane = 0; lane < PPC; lane++) begin
      if (served[lane]) part_of[$urandom_range(0, parts-1)][lane] = 1'b1;
    end

    want = '0;
    want.quad = quad;
    key = $sformatf(
        "%s%s",
        cfg.cfg.slot[slot].fmt.pixel_format == FMT_FP16_RGBA ? "fp16 " : "code ",
        cfg.cfg.slot[slot].ctrl.filter_bypass ? "bypass" :
                    cfg.cfg.slot[slot].ctrl.filter_mode == FILTER_LDC ? "ldc" :
                    cfg.cfg.slot[slot].ctrl.filter_mode == FILTER_CONV2D ? "conv" :
                    $sformatf(
            "poly %0dx%0d",
            taps_of(
                cfg.cfg.slot[slot].sclr.length_x
            ),
            taps_of(
                cfg.cfg.slot[slot].sclr.length_y
            )
        )
    );
    seen_mode[key]++;

    // Plan and footprint of every part
    for (int p = 0; p < parts; p++) begin
      int shared_phase;
      int width;
      int height;
      afl_src_rec_t rec;
      afl_fp_comp_t item;
      afl_quad_t part_quad;
      window_t w;
      bit transpose;
      bit last;
      last = p == parts - 1;
      block_size(slot, width, height);
      transpose = cfg.cfg.slot[slot].ctrl.filter_mode != FILTER_LDC && $urandom_range(0, 3) == 0;
      shared_phase = $urandom_range(0, 31);
      rec = '0;
      rec.plan.part_lanes = part_of[p];
      rec.plan.part_last = last;
      rec.plan.warp = cfg.cfg.slot[slot].ctrl.filter_mode == FILTER_LDC;
      rec.plan.transpose = transpose;
      for (int lane = 0; lane < PPC; lane++) begin
        // Scale quads share the phase of one axis across their lanes, and
        // lanes outside the request carry zeros
        if (part_of[p][lane]) begin
          rec.plan.col[lane] = $bits(rec.plan.col[lane])'($urandom_range(0, FP_COLS - width));
          rec.plan.row[lane] = FP_ROW_W'($urandom_range(0, FP_ROWS - height));
          rec.plan.phase_x[lane] = PHASE_W'($urandom());
          rec.plan.phase_y[lane] = PHASE_W'($urandom());
          if (cfg.cfg.slot[slot].ctrl.filter_mode != FILTER_LDC) begin
            if (transpose) rec.plan.phase_x[lane] = PHASE_W'(shared_phase);
            else rec.plan.phase_y[lane] = PHASE_W'(shared_phase);
          end
        end
      end
      part_quad = quad;
      part_quad.pass_end = last ? quad.pass_end : 1'b0;
      rec.dest = dest_pack(part_quad);
      item = '0;
      item.nofetch = nofetch;
      item.slot = SLOT_W'(slot);
      random_pixels(slot, range_kind, item);
      item.rec = rec;
      window_of(item, w);
      if (!nofetch) begin
        for (int lane = 0; lane < PPC; lane++) begin
          if (part_of[p][lane]) want.pixel[lane] = lane_model(w, rec, slot, lane);
        end
      end
      records.push_back(item);
    end
    expected.push_back(want);
    expected_what.push_back($sformatf("footprint %s", key));
  endtask

  // A footprint pass: its marker, then its quads
  task automatic make_foot_pass();
    afl_strip_item_t marker;
    int slot;
    int quads;
    slot = pick_slot(1'b0);
    quads = $urandom_range(1, 12);
    marker = '0;
    marker.foot = 1'b1;
    marker.slot = SLOT_W'(slot);
    marker.dest.slot = SLOT_W'(slot);
    items.push_back(marker);
    for (int q = 0; q < quads; q++) make_quad(slot, q == quads - 1);
    foot_passes++;
  endtask

  // -------------------------------------------------------------------------
  // Strip passes, as the geometry engine sends them: segment records band by
  // band in the pass window, and destination quads as items
  // -------------------------------------------------------------------------
  function automatic int clamp_index(input int index, input int count);
    if (index > count - 1) index = count - 1;
    if (index < 0) index = 0;
    return index;
  endfunction

  function automatic int floor_div8(input int value);
    return value >= 0 ? value / 8 : -((-value + 7) / 8);
  endfunction

  function automatic int tap_offset(input int taps);
    return taps == 10 ? 4 : taps == 5 ? 2 : 0;
  endfunction

  function automatic logic [19:0] strip_word(input bit fp16);
    if (fp16) begin
      logic [15:0] half;
      half = 16'($urandom());
      if ($urandom_range(0, 40) != 0 && half[14:10] == 5'h1F) half[14] = 1'b0;
      return {4'h0, half};
    end
    return $urandom_range(0, 4) == 0 ? 20'($urandom()) : 20'($urandom_range(0, 65535));
  endfunction

  // Specials of one source word, as unpack reports them
  function automatic afl_fp16_warn_t word_special(input logic [19:0] word);
    afl_fp16_warn_t special;
    special = '0;
    special.nan = word[14:10] == 5'h1F && word[9:0] != '0;
    special.pos_inf = word[14:10] == 5'h1F && word[9:0] == '0 && !word[15];
    special.neg_inf = word[14:10] == 5'h1F && word[9:0] == '0 && word[15];
    return special;
  endfunction

  function automatic afl_fp_comp_t strip_record(input int slot, input afl_strip_seg_t seg,
                                                input afl_src_pixel_t [FP_PIXELS-1:0] pixels);
    afl_fp_comp_t   item;
    afl_strip_rec_t rec;
    item = '0;
    item.pixel = pixels;
    if (seg.fp16 && seg.take) begin
      for (int p = 0; p < FP_PIXELS; p++) begin
        for (int comp = 0; comp < 4; comp++) begin
          item.special[p] = item.special[p] | word_special(pixels[p][comp]);
        end
      end
    end
    item.nofetch = !seg.take;
    item.slot = SLOT_W'(slot);
    rec = '0;
    rec.strip = 1'b1;
    rec.seg = seg;
    item.rec = rec;
    return item;
  endfunction

  task automatic make_strip_pass();
    int slot;
    int taps_x;
    int taps_y;
    int span_x;
    int span_y;
    int columns;
    int lead;
    int lines;
    int step_x16;
    int step_y16;
    int source_cols;
    int rows;
    int band_max;
    int first_col;
    int last_col;
    int segment_count;
    int quads;
    bit flip_x;
    bit flip_y;
    bit fp16;
    bit unit;
    bit transpose;
    bit empty;
    int tap_col[MaxColumns];
    int done_at[MaxColumns];
    int phase_x[MaxColumns];
    int coef_x[MaxColumns][];
    int phase_y[MaxLines];
    int coef_y[MaxLines][];
    int first_row[MaxLines];
    int low_row[MaxLines];
    logic [19:0] source[][][4];
    logic [19:0] horizontal[][MaxColumns][4];
    afl_fp16_warn_t horizontal_special[][MaxColumns];
    int write_at[$];
    int write_quads[$];
    int write_pair[$];
    afl_quad_t quad;

    slot = pick_slot(1'b1);
    taps_x = taps_of(cfg.cfg.slot[slot].sclr.length_x);
    taps_y = taps_of(cfg.cfg.slot[slot].sclr.length_y);
    span_x = taps_x - 1;
    span_y = taps_y - 1;
    transpose = $urandom_range(0, 3) == 0;
    // A row pass's tile may start past its first quad: ring position d is column
    // tile_x - lead + d, and the tile holds positions lead to lead + TILE_W - 1
    lead = transpose ? 0 : $urandom_range(0, PPC - 1);
    columns = transpose ? $urandom_range(1, TILE_H) : $urandom_range(lead + 1, lead + TILE_W);
    if (!transpose && $urandom_range(0, 7) == 0) columns = lead + TILE_W;
    lines = $urandom_range(1, MaxLines);
    step_x16 = $urandom_range(0, 1) == 0 ? 16 * $urandom_range(1, 4) : $urandom_range(4, 64);
    step_y16 = $urandom_range(0, 1) == 0 ? 16 * $urandom_range(1, 4) : $urandom_range(4, 64);
    flip_x = cfg.cfg.slot[slot].ctrl.flip_x;
    flip_y = cfg.cfg.slot[slot].ctrl.flip_y;
    fp16 = cfg.cfg.slot[slot].fmt.pixel_format == FMT_FP16_RGBA;
    unit = cfg.cfg.slot[slot].ctrl.pxlg_clamp_mode;
    empty = $urandom_range(0, 15) == 0;
    band_max = taps_y == 10 ? 2 : STRIP_BAND_ROWS;
    quads = (columns + PPC - 1) / PPC;
    seen_mode[$sformatf(
        "%s strip %0dx%0d%s", fp16?"fp16" : "code", taps_x, taps_y, empty?" empty" : ""
    )]++;

    // Columns
    first_col = 1 << 30;
    last_col  = -(1 << 30);
    for (int d = 0; d < columns; d++) begin
      int position;
      position   = flip_x ? columns - 1 - d : d;
      tap_col[d] = ((8 + position * step_x16) >> 4) - tap_offset(taps_x);
      if (tap_col[d] < first_col) first_col = tap_col[d];
      if (tap_col[d] + span_x > last_col) last_col = tap_col[d] + span_x;
      phase_x[d] = $urandom_range(0, 31);
      poly_coef(slot, 0, phase_x[d], coef_x[d]);
    end
    source_cols = last_col - $urandom_range(0, 3);
    if (source_cols < 1) source_cols = 1;

    // Rows, counted in walk order
    rows = 1;
    for (int line = 0; line < lines; line++) begin
      int center;
      center = (8 + line * step_y16) >> 4;
      first_row[line] = flip_y ? center - tap_offset(taps_y) + span_y : center - tap_offset(taps_y);
      if (center - tap_offset(taps_y) + span_y + 1 > rows)
        rows = center - tap_offset(taps_y) + span_y + 1;
      phase_y[line] = $urandom_range(0, 31);
      poly_coef(slot, 1, phase_y[line], coef_y[line]);
    end
    rows = rows - $urandom_range(0, 2);
    if (rows < 1) rows = 1;
    if (empty) rows = 0;
    for (int line = 0; line < lines; line++) begin
      low_row[line] = clamp_index(flip_y ? first_row[line] - span_y : first_row[line], rows);
    end

    // Source and the horizontal pass of the specification
    source = new[rows];
    horizontal = new[rows];
    horizontal_special = new[rows];
    foreach (source[r]) begin
      source[r] = new[source_cols];
      for (int c = 0; c < source_cols; c++) begin
        for (int comp = 0; comp < 4; comp++) source[r][c][comp] = strip_word(fp16);
      end
      for (int d = 0; d < MaxColumns; d++) begin
        int dd;
        dd = d < columns ? d : columns - 1;
        horizontal_special[r][d] = '0;
        for (int comp = 0; comp < 4; comp++) begin
          logic [19:0] taps[];
          taps = new[taps_x];
          for (int k = 0; k < taps_x; k++) begin
            taps[k] = source[r][clamp_index(tap_col[dd]+k, source_cols)][comp];
            if (fp16) horizontal_special[r][d] = horizontal_special[r][d] | word_special(taps[k]);
          end
          horizontal[r][d][comp] = taps_x == 1 ? taps[0] : tap_sum(taps, coef_x[dd], fp16);
        end
      end
    end

    // Pairs, at the segment that completes their taps
    segment_count = floor_div8(last_col - first_col) + 1;
    for (int d = 0; d < columns; d++) done_at[d] = floor_div8(tap_col[d] + span_x - first_col);
    for (int pair = 0; pair * Lanes < columns; pair++) begin
      int low;
      int at;
      low = 1 << 30;
      at  = 0;
      for (int d = pair * Lanes; d < (pair + 1) * Lanes && d < columns; d++) begin
        if (tap_col[d] < low) low = tap_col[d];
        if (done_at[d] > at) at = done_at[d];
      end
      if (low - first_col >= 8 * (at - 3)) begin
        write_at.push_back(at);
        write_quads.push_back(pair * Lanes + PPC < columns ? 3 : 1);
        write_pair.push_back(pair);
      end else begin
        for (int half = 0; half < 2 && pair * Lanes + half * PPC < columns; half++) begin
          low = 1 << 30;
          at  = 0;
          for (
              int d = pair * Lanes + half * PPC;
              d < pair * Lanes + (half + 1) * PPC && d < columns;
              d++
          ) begin
            if (tap_col[d] < low) low = tap_col[d];
            if (done_at[d] > at) at = done_at[d];
          end
          write_at.push_back(at);
          write_quads.push_back(1 << half);
          write_pair.push_back(pair);
        end
      end
    end

    // Records band by band: a segment's first pair with the segment, its
    // further pairs as nofetch records. Footprint rows run top to bottom,
    // so a descending band has its first ring row at the bottom.
    if (rows == 0) records.push_back(strip_record(slot, '0, '0));
    for (int band_first = 0; band_first < rows;) begin
      int band_rows;
      band_rows = $urandom_range(1, band_max);
      if (band_rows > rows - band_first) band_rows = rows - band_first;
      for (int s = 0; s < segment_count; s++) begin
        afl_src_pixel_t [FP_PIXELS-1:0] pixels;
        afl_strip_seg_t seg;
        int writes[$];
        for (int r = 0; r < FP_ROWS; r++) begin
          int band_row;
          band_row = r < band_rows ? (flip_y ? band_rows - 1 - r : r) :
              $urandom_range(0, band_rows - 1);
          for (int c = 0; c < FP_COLS; c++) begin
            for (int comp = 0; comp < 4; comp++) begin
              pixels[r*FP_COLS+c][comp] =
                  source[band_first+band_row][clamp_index(first_col+8*s+c, source_cols)][comp];
            end
          end
        end
        foreach (write_at[w]) if (write_at[w] == s) writes.push_back(w);
        seg = '0;
        seg.band_rows = STRIP_BAND_W'(band_rows);
        seg.one = taps_x == 1;
        seg.fp16 = fp16;
        seg.cols = (FP_COL_W + 1)'(FP_COLS);
        if (writes.size() == 0) begin
          seg.take = 1'b1;
          records.push_back(strip_record(slot, seg, pixels));
        end
        foreach (writes[n]) begin
          int w;
          int window_first;
          w = writes[n];
          window_first = first_col + 8 * (s - 3);
          seg.take = n == 0;
          seg.write = 1'b1;
          seg.band_last = s == segment_count - 1 && n == writes.size() - 1;
          seg.pair = STRIP_PAIR_W'(write_pair[w]);
          seg.quad_en = 2'(write_quads[w]);
          for (int lane = 0; lane < Lanes; lane++) begin
            int d;
            d = write_pair[w] * Lanes + lane;
            if (d >= columns) d = columns - 1;
            seg.offset[lane] = STRIP_WINDOW_W'(tap_col[d] - window_first);
            seg.phase[lane]  = PHASE_W'(phase_x[d]);
          end
          records.push_back(strip_record(slot, seg, n == 0 ? pixels : '0));
        end
      end
      band_first += band_rows;
    end

    // Destination quads and the vertical pass of the specification
    quad = '0;
    quad.tile_x = 16'(TILE_W * $urandom_range(0, 60) +
                      (transpose ? $urandom_range(0, PPC - 1) : PPC * $urandom_range(0, 3) + lead));
    quad.tile_y = 16'(TILE_H * $urandom_range(0, 60) + $urandom_range(0, PPC - 1));
    if (quad.tile_x % PPC != 0 || quad.tile_y % PPC != 0) unaligned_passes++;
    if (!transpose && quads == STRIP_QUADS) last_quad_passes++;
    quad.tile_box = '{
        x0: quad.tile_x,
        y0: quad.tile_y,
        x1: quad.tile_x + 16'(transpose ? lines : columns - lead),
        y1: quad.tile_y + 16'(transpose ? columns : lines)
    };
    quad.slot = SLOT_W'(slot);
    quad.column = transpose;
    for (int line = 0; line < lines; line++) begin
      for (int q = 0; q < quads; q++) begin
        afl_strip_item_t it;
        afl_src_quad_t want;
        bit last_of_line;
        bit last_of_pass;
        last_of_line = q == quads - 1;
        last_of_pass = last_of_line && line == lines - 1;
        quad.x = transpose ? quad.tile_x + 16'(line) : quad.tile_x - 16'(lead) + 16'(q * PPC);
        quad.y = transpose ? quad.tile_y + 16'(q * PPC) : quad.tile_y + 16'(line);
        for (int lane = 0; lane < PPC; lane++) begin
          quad.lanes[lane] = q * PPC + lane >= lead && q * PPC + lane < columns;
        end
        // Filled lanes are filtered like the others, but raise no warning
        quad.fill = $urandom_range(0, 3) == 0 ? quad.lanes & PPC'($urandom()) : '0;
        quad.pass_end = last_of_pass;
        it = '0;
        it.nofetch = rows == 0 || $urandom_range(0, 24) == 0;
        if (it.nofetch) quad.lanes = rows == 0 ? quad.lanes : '0;
        it.pass_last = last_of_pass;
        it.rows = STRIP_ROW_W'(rows);
        it.hand_back = rows == 0 ? '0 :
            STRIP_ROW_W'(last_of_line && !last_of_pass ? low_row[line+1] : low_row[line]);
        it.first = rows == 0 ? '0 : (STRIP_ROW_W + 1)'(first_row[line]);
        it.span = STRIP_TAP_W'(span_y);
        it.descend = flip_y;
        it.one = taps_y == 1;
        it.phase = PHASE_W'(phase_y[line]);
        it.slot = SLOT_W'(slot);
        it.quad = STRIP_QUAD_W'(q);
        it.fp16 = fp16;
        it.clamp_unit = unit;
        it.dest = dest_pack(quad);
        items.push_back(it);
        want = '0;
        want.quad = dest_unpack(it.dest);
        if (!it.nofetch && fp16) begin
          afl_fp16_warn_t warn;
          afl_fp16_warn_t unread;
          warn   = '0;
          unread = '0;
          for (int lane = 0; lane < PPC; lane++) begin
            for (int k = 0; k < taps_y; k++) begin
              int row;
              afl_fp16_warn_t special;
              row = flip_y ? first_row[line] - k : first_row[line] + k;
              special = horizontal_special[clamp_index(row, rows)][q*PPC+lane];
              if (quad.lanes[lane] && !quad.fill[lane]) warn = warn | special;
              else unread = unread | special;
            end
          end
          if (warn != '0) warn_expected.push_back(warn);
          if (unread != '0 && warn == '0) unread_quads++;
        end
        if (!it.nofetch) begin
          for (int lane = 0; lane < PPC; lane++) begin
            for (int comp = 0; comp < 4; comp++) begin
              logic [19:0] taps  [];
              logic [19:0] value;
              taps = new[taps_y];
              for (int k = 0; k < taps_y; k++) begin
                int row;
                row = flip_y ? first_row[line] - k : first_row[line] + k;
                taps[k] = horizontal[clamp_index(row, rows)][q*PPC+lane][comp];
              end
              value = taps_y == 1 ? taps[0] : tap_sum(taps, coef_y[line], fp16);
              want.pixel[lane][comp] = fp16 ? value : clamp(value, slot);
            end
          end
        end
        expected.push_back(want);
        expected_what.push_back($sformatf(
                                "strip taps %0dx%0d steps %0d/%0d flips %0d%0d transpose %0d line %0d quad %0d",
                                taps_x,
                                taps_y,
                                step_x16,
                                step_y16,
                                flip_x,
                                flip_y,
                                transpose,
                                line,
                                q
                                ));
      end
    end
    strip_passes++;
  endtask

  // Defaults from the specification's tables
  task automatic read_defaults();
    int file;
    int table_index;
    string line;
    file = $fopen(DefaultTables, "r");
    if (file == 0) $fatal(1, "cannot open %s", DefaultTables);
    table_index = -1;
    while (!$feof(
        file
    )) begin
      int phase;
      int c[10];
      int count;
      void'($fgets(line, file));
      if (line.len() > 8 && line.substr(0, 8) == ".. table:") begin
        table_index++;
        continue;
      end
      count = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d",
          phase,
          c[0],
          c[1],
          c[2],
          c[3],
          c[4],
          c[5],
          c[6],
          c[7],
          c[8],
          c[9]
      );
      if (table_index >= 0 && table_index < 3 && count == 6) begin
        for (int k = 0; k < 5; k++) default_5tap[table_index][phase][k] = c[k];
      end else if (table_index >= 3 && table_index < 6 && count == 11) begin
        for (int k = 0; k < 10; k++) default_10tap[table_index-3][phase][k] = c[k];
      end
    end
    $fclose(file);
  endtask

  // Strip warnings, one pulse per quad whose live lanes read a special
  always @(posedge clk) begin
    if (rst_n && strip_warn != '0) begin
      warn_pulses++;
      if (warn_expected.size() == 0) begin
        errors++;
        $error("resampler: strip warning %b with none expected", strip_warn);
      end else begin
        if (strip_warn !== warn_expected[0]) begin
          errors++;
          $error("resampler: strip warning %b, expected %b", strip_warn, warn_expected[0]);
        end
        void'(warn_expected.pop_front());
      end
    end
  end

  // -------------------------------------------------------------------------
  // Checking
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && quad_s.valid && quad_s.ready) begin
      checked++;
      if (expected.size() == 0) begin
        errors++;
        $error("resampler: quad with nothing expected");
      end else begin
        afl_src_quad_t want;
        string what;
        want = expected.pop_front();
        what = expected_what.pop_front();
        if (quad_s.data !== want) begin
          errors++;
          if (errors < 10) begin
            $error("resampler: quad %0d slot %0d (%s)\n got  %p %p\n want %p %p", checked,
                   want.quad.slot, what, quad_s.data.pixel, quad_s.data.quad, want.pixel,
                   want.quad);
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    quad_s.ready = $urandom_range(0, 99) < out_rate;
  end

  always @(posedge clk) begin
    cycle++;
  end

  // -------------------------------------------------------------------------
  // Drivers
  // -------------------------------------------------------------------------
  task automatic drive_records();
    @(negedge clk);
    while (records.size() != 0) begin
      while ($urandom_range(
          0, 99
      ) >= in_rate) begin
        comp_s.valid = 1'b0;
        @(negedge clk);
      end
      comp_s.valid = 1'b1;
      comp_s.data  = records.pop_front();
      @(posedge clk);
      while (!comp_s.ready) @(posedge clk);
      requests++;
      @(negedge clk);
    end
    comp_s.valid = 1'b0;
  endtask

  task automatic drive_items();
    @(negedge clk);
    while (items.size() != 0) begin
      while ($urandom_range(
          0, 99
      ) >= in_rate) begin
        item_s.valid = 1'b0;
        @(negedge clk);
      end
      item_s.valid = 1'b1;
      item_s.data  = items.pop_front();
      @(posedge clk);
      while (!item_s.ready) @(posedge clk);
      @(negedge clk);
    end
    item_s.valid = 1'b0;
  endtask

  task automatic run_job(input int kind, output int cycles, output int outputs, output int sent);
    int start_checked;
    int start_cycle;
    int start_requests;
    configure(kind);
    load_tables();
    start_checked  = checked;
    start_requests = requests;
    while (expected.size() < QuadsPerJob) begin
      if (kind == 1 && $urandom_range(0, 1) == 0) make_strip_pass();
      else make_foot_pass();
    end
    start_cycle = cycle;
    fork
      drive_records();
      drive_items();
    join
    while (expected.size() != 0) @(posedge clk);
    cycles = cycle - start_cycle;
    outputs = checked - start_checked;
    sent = requests - start_requests;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_resampler: watchdog expired, %0d quads checked, %0d expected", checked,
           expected.size());
  end

  initial begin
    errors = 0;
    checked = 0;
    requests = 0;
    cycle = 0;
    strip_passes = 0;
    unaligned_passes = 0;
    last_quad_passes = 0;
    foot_passes = 0;
    warn_pulses = 0;
    unread_quads = 0;
    in_rate = 100;
    out_rate = 100;
    comp_s.valid = 1'b0;
    comp_s.data = '0;
    item_s.valid = 1'b0;
    item_s.data = '0;
    tbl.valid = 1'b0;
    tbl.table_id = TABLE_SCALER;
    tbl.slot = '0;
    tbl.header = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    cfg.cfg = afl_desc_t'(0);
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    read_defaults();
    rst_n = 1'b0;
    // An all-ones payload with valid low under reset, which a source may hold there.
    // A stage that leaves reset valid then shows as an extra quad.
    comp_s.data = '1;
    item_s.data = '1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int job = 0; job < Jobs; job++) begin
      int cycles;
      int outputs;
      int sent;
      int kind;
      // Full rate with footprint passes only, then strip passes mixed in at
      // full and then random rates
      kind = job == 0 ? 0 : 1;
      in_rate = job < 2 ? 100 : $urandom_range(20, 100);
      out_rate = job < 2 ? 100 : $urandom_range(20, 100);
      run_job(kind, cycles, outputs, sent);
      // One request per clock at full rate, after the pipeline fills
      if (job == 0) begin
        $display("resampler: %0d quads from %0d requests in %0d cycles at full rate", outputs,
                 sent, cycles);
        $display("PERF resampler_requests_per_clock %0.3f", real'(sent) / real'(cycles));
        if (cycles > sent + FillCycles) begin
          errors++;
          $error("%0d requests took %0d cycles at full rate", sent, cycles);
        end
      end
    end

    foreach (seen_mode[key]) $display("resampler: %0d %s", seen_mode[key], key);
    $display("PERF resampler_strip_passes %0d", strip_passes);
    $display("PERF resampler_strip_passes_unaligned_tile %0d", unaligned_passes);
    $display("PERF resampler_strip_passes_last_quad %0d", last_quad_passes);
    if (unaligned_passes == 0 || last_quad_passes == 0) begin
      errors++;
      $error("no strip pass on an unaligned tile or in the ring row's last quad");
    end
    $display("PERF resampler_footprint_passes %0d", foot_passes);
    $display("PERF resampler_strip_warnings %0d", warn_pulses);
    $display("PERF resampler_strip_quads_unread_specials %0d", unread_quads);
    if (warn_expected.size() != 0) begin
      errors++;
      $error("%0d strip warnings missing", warn_expected.size());
    end
    if (warn_pulses == 0 || unread_quads == 0) begin
      errors++;
      $error("no strip warning, or no quad whose specials only dead lanes read");
    end
    if (errors != 0) $fatal(1, "tb_afl_resampler: %0d errors", errors);
    $display("resampler: %0d quads checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
