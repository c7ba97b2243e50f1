// Job configuration, descriptor image, surfaces and guard regions

// Formats the model and builder know
localparam bit [9:0] FMT_A8B8G8R8 = 10'd31;
localparam bit [9:0] FMT_A8R8G8B8 = 10'd32;
localparam bit [9:0] FMT_B8G8R8A8 = 10'd33;
localparam bit [9:0] FMT_R8G8B8A8 = 10'd34;
localparam bit [9:0] FMT_A2R10G10B10 = 10'd40;
localparam bit [9:0] FMT_NV12 = 10'd67;
localparam bit [9:0] FMT_RGBA16F = 10'd121;

// Alpha fill modes
localparam bit [2:0] FILL_OPAQUE = 3'd0;
localparam bit [2:0] FILL_BACKGROUND = 3'd1;
localparam bit [2:0] FILL_DESTINATION = 3'd2;
localparam bit [2:0] FILL_COMPOSITED = 3'd4;
localparam bit [2:0] FILL_SOURCE_ALPHA = 3'd5;

// Blend factor menus
localparam bit [2:0] SRC_C_K1 = 3'd0;
localparam bit [2:0] SRC_C_K1_DST_A = 3'd1;
localparam bit [2:0] SRC_C_ONE_MINUS_K1_DST_A = 3'd2;
localparam bit [2:0] SRC_C_K1_SRC_A = 3'd3;
localparam bit [2:0] SRC_C_ZERO = 3'd4;
localparam bit [2:0] DST_C_K1 = 3'd0;
localparam bit [2:0] DST_C_K2 = 3'd1;
localparam bit [2:0] DST_C_K1_DST_A = 3'd2;
localparam bit [2:0] DST_C_ONE_MINUS_K1_DST_A = 3'd3;
localparam bit [2:0] DST_C_ONE_MINUS_K1_SRC_A = 3'd4;
localparam bit [2:0] DST_C_ZERO = 3'd5;
localparam bit [2:0] DST_C_ONE = 3'd6;
localparam bit [2:0] SRC_A_K1 = 3'd0;
localparam bit [2:0] SRC_A_K2 = 3'd1;
localparam bit [2:0] SRC_A_ONE_MINUS_K1_DST_A = 3'd2;
localparam bit [2:0] SRC_A_ZERO = 3'd3;
localparam bit [2:0] DST_A_K2 = 3'd0;
localparam bit [2:0] DST_A_ONE_MINUS_K1_SRC_A = 3'd1;
localparam bit [2:0] DST_A_ZERO = 3'd2;
localparam bit [2:0] DST_A_ONE = 3'd3;

localparam int unsigned MAX_SLOTS = 8;
localparam int unsigned CLEAR_RECTS = 8;
localparam longint unsigned SCALE_ONE = 64'h1_0000;

function automatic int unsigned format_bytes(bit [9:0] format);
  case (format)
    FMT_RGBA16F: return 8;
    FMT_NV12: return 1;
    default: return 4;
  endcase
endfunction

function automatic bit format_is_argb8(bit [9:0] format);
  return format inside {FMT_A8B8G8R8, FMT_A8R8G8B8, FMT_B8G8R8A8, FMT_R8G8B8A8};
endfunction

// Byte lane of components R, G, B, A within an ARGB8 pixel
function automatic int unsigned argb8_lane(bit [9:0] format, int unsigned component);
  case (format)
    FMT_A8R8G8B8: return component == 3 ? 3 : 2 - component;
    FMT_A8B8G8R8: return component;
    FMT_B8G8R8A8: return component == 3 ? 0 : component + 1;
    default: return component == 3 ? 0 : 3 - component;
  endcase
endfunction

// Bump allocator over the test address space
class afl_heap;

  afl_addr_t next;

  function new(afl_addr_t base = 40'h01_0000_0000);
    next = base;
  endfunction

  // A 4 KB gap after every block keeps over-reads off the neighbours
  function afl_addr_t alloc(longint unsigned size, longint unsigned align = 4096);
    afl_addr_t address = afl_addr_t'((next + align - 1) / align * align);
    next = afl_addr_t'(address + size + 4096);
    return address;
  endfunction

endclass

class afl_slot_cfg;

  bit enable;
  bit flip_x;
  bit flip_y;
  bit transpose;
  bit [1:0] geo_mode = 2'd1;
  bit filter_bypass = 1'b1;
  bit [1:0] fp16_mode;
  bit [1:0] bit_pad_mode;
  bit [1:0] filter_mode;
  bit src_mask_fill;
  bit [7:0] clear_mask;
  bit [9:0] format = FMT_A8R8G8B8;
  bit [2:0] line_shape;
  bit [1:0] filter_length_x;
  bit [1:0] filter_length_y;
  // Chroma upsampling, 2-tap unless a test asks otherwise
  bit [1:0] chroma_length_x = 2'd1;
  bit [1:0] chroma_length_y = 2'd1;

  // U14.16 source, U14 destination
  bit [31:0] src_left;
  bit [31:0] src_right;
  bit [31:0] src_top;
  bit [31:0] src_bottom;
  bit [15:0] dst_left;
  bit [15:0] dst_right;
  bit [15:0] dst_top;
  bit [15:0] dst_bottom;
  bit [31:0] step_x = 32'h1_0000;
  bit [31:0] step_y = 32'h1_0000;

  // Surface sizes in pixels (the descriptor holds them minus 1)
  int unsigned img_width;
  int unsigned img_height;
  int unsigned luma_wpad;
  int unsigned luma_hpad;
  int unsigned chroma_wpad;
  int unsigned chroma_hpad;
  afl_addr_t plane_addr[3];
  bit [31:0] plane_pitch[3];

  // Blender
  bit [15:0] k1 = 16'hFFFF;
  bit [15:0] k2;
  bit [15:0] override_a;
  bit [15:0] override_r;
  bit [15:0] override_g;
  bit [15:0] override_b;
  bit [2:0] src_fact_c = SRC_C_K1;
  bit [2:0] dst_fact_c = DST_C_ZERO;
  bit [2:0] src_fact_a = SRC_A_K1;
  bit [2:0] dst_fact_a = DST_A_ZERO;
  bit [3:0] use_override;
  bit [3:0] mask;

  afl_slot_color color = new();
  afl_slot_yuv yuv = new();
  afl_slot_geom geom = new();

  function int unsigned plane_count();
    if (afl_yuv_format::is_yuv(format)) return afl_yuv_format::plane_count(format);
    return format == FMT_NV12 ? 2 : 1;
  endfunction

  function int unsigned plane_rows(int unsigned plane);
    return plane == 0 ? luma_hpad : chroma_hpad;
  endfunction

  function int unsigned plane_row_bytes(int unsigned plane);
    if (afl_yuv_format::is_yuv(format))
      return afl_yuv_format::row_bytes(format, plane, plane == 0 ? luma_wpad : chroma_wpad);
    if (format == FMT_NV12) return plane == 0 ? luma_wpad : 2 * chroma_wpad;
    return luma_wpad * format_bytes(format);
  endfunction

  // Whole-pixel source rectangle covering the source box, destination the same size
  function void set_rects(int unsigned src_x, int unsigned src_y, int unsigned dst_x,
                          int unsigned dst_y, int unsigned width, int unsigned height);
    src_left = src_x << 16;
    src_right = (src_x + width) << 16;
    src_top = src_y << 16;
    src_bottom = (src_y + height) << 16;
    dst_left = 16'(dst_x);
    dst_right = 16'(dst_x + width);
    dst_top = 16'(dst_y);
    dst_bottom = 16'(dst_y + height);
  endfunction

  function string sprint(int unsigned index);
    return $sformatf(
        {
          "slot %0d: format %0d src [%0d.%04h, %0d.%04h) x [%0d.%04h, %0d.%04h) img %0dx%0d ",
          "dst [%0d, %0d) x [%0d, %0d) factors C %0d/%0d A %0d/%0d K1 %04h K2 %04h clear %02h ",
          "override %b mask %b pad %0d"
        },
        index,
        format,
        src_left >> 16,
        src_left[15:0],
        src_right >> 16,
        src_right[15:0],
        src_top >> 16,
        src_top[15:0],
        src_bottom >> 16,
        src_bottom[15:0],
        img_width,
        img_height,
        dst_left,
        dst_right,
        dst_top,
        dst_bottom,
        src_fact_c,
        dst_fact_c,
        src_fact_a,
        dst_fact_a,
        k1,
        k2,
        clear_mask,
        use_override,
        mask,
        bit_pad_mode
    );
  endfunction

endclass

class afl_job;

  // Knobs
  rand bit [3:0] layer_count;
  rand bit [1:0] size_class;
  rand bit [3:0] clear_count;
  rand bit subframe_knob;
  rand bit [2:0] fill_knob;
  rand bit [1:0] order_knob;
  constraint knobs_c {
    layer_count inside {[1 : 8]};
    clear_count <= 8;
  }

  // Limits the random fill keeps to
  int unsigned num_slots = MAX_SLOTS;
  int unsigned max_width = 96;
  int unsigned max_height = 48;
  bit allow_a2r10 = 1'b1;
  bit allow_fp16 = 1'b1;

  string name = "job";
  bit [31:0] tag;
  bit [15:0] seq;
  afl_addr_t desc_addr;

  // Output
  bit [9:0] out_format = FMT_A8R8G8B8;
  int unsigned out_width;
  int unsigned out_height;
  bit [15:0] target_left;
  bit [15:0] target_right;
  bit [15:0] target_top;
  bit [15:0] target_bottom;
  bit subframe_en;
  bit [15:0] subframe_left;
  bit [15:0] subframe_right;
  bit [15:0] subframe_top;
  bit [15:0] subframe_bottom;
  bit [2:0] alpha_fill_mode = FILL_OPAQUE;
  bit [3:0] alpha_fill_slot;
  bit [15:0] background_a;
  bit [15:0] background_r;
  bit [15:0] background_g;
  bit [15:0] background_b;
  bit [1:0] round_mode = 2'd2;
  bit [1:0] out_fp16_mode;
  afl_addr_t out_addr;
  bit [31:0] out_pitch;

  // Output flips, transpose, chroma planes and siting, rounding seed, write weights
  bit out_flip_x;
  bit out_flip_y;
  bit out_transpose;
  afl_addr_t out_chroma_addr[2];
  bit [31:0] out_chroma_pitch[2];
  bit [1:0] out_siting_x;
  bit [1:0] out_siting_y;
  bit [15:0] out_seed;
  // Padded plane sizes of a YUV output in samples; 0 fits them to the image when placed
  int unsigned out_luma_wpad;
  int unsigned out_luma_hpad;
  int unsigned out_chroma_wpad;
  int unsigned out_chroma_hpad;
  bit [2:0] weight_out = 3'd4;
  bit [2:0] weight_tnr = 3'd2;
  bit [2:0] weight_alpha = 3'd1;

  bit [15:0] clear_left[CLEAR_RECTS];
  bit [15:0] clear_right[CLEAR_RECTS];
  bit [15:0] clear_top[CLEAR_RECTS];
  bit [15:0] clear_bottom[CLEAR_RECTS];

  afl_slot_cfg slots[MAX_SLOTS];
  afl_out_color color = new();

  // Filter section: LDC table, 2D convolution, edge enhancement
  afl_filter_cfg filter = new();

  function new(string name = "job");
    this.name = name;
    foreach (slots[i]) slots[i] = new();
    foreach (clear_left[i]) set_clear(i, 0, 0, 1, 1);
  endfunction

  function void set_target(int unsigned left, int unsigned top, int unsigned right,
                           int unsigned bottom);
    target_left = 16'(left);
    target_top = 16'(top);
    target_right = 16'(right);
    target_bottom = 16'(bottom);
  endfunction

  function void set_clear(int unsigned index, int unsigned left, int unsigned top,
                          int unsigned right, int unsigned bottom);
    clear_left[index] = 16'(left);
    clear_top[index] = 16'(top);
    clear_right[index] = 16'(right);
    clear_bottom[index] = 16'(bottom);
  endfunction

  // ------------------------------------------------------------------
  // Ready-made configurations

  // One ARGB8 layer copied 1:1 over the whole output image
  function void make_copy(int unsigned width, int unsigned height, bit [9:0] format = FMT_A8R8G8B8);
    out_width  = width;
    out_height = height;
    out_format = format;
    set_target(0, 0, width, height);
    make_layer(0, format, width, height, 0, 0, 0, 0, width, height);
    tag = $urandom();
  endfunction

  // Enables a slot over a source image of img_width x img_height
  function void make_layer(int unsigned index, bit [9:0] format, int unsigned img_width,
                           int unsigned img_height, int unsigned src_x, int unsigned src_y,
                           int unsigned dst_x, int unsigned dst_y, int unsigned width,
                           int unsigned height);
    afl_slot_cfg slot = slots[index];
    slot.enable = 1'b1;
    slot.format = format;
    slot.img_width = img_width;
    slot.img_height = img_height;
    slot.luma_wpad = img_width;
    slot.luma_hpad = img_height;
    slot.chroma_wpad = img_width;
    slot.chroma_hpad = img_height;
    slot.set_rects(src_x, src_y, dst_x, dst_y, width, height);
  endfunction

  // ------------------------------------------------------------------
  // Random fill after randomize()

  function bit [9:0] random_format();
    int unsigned pick = $urandom_range(9, 0);
    if (pick == 8 && allow_a2r10) return FMT_A2R10G10B10;
    if (pick == 9 && allow_fp16) return FMT_RGBA16F;
    return 10'(FMT_A8B8G8R8 + (pick % 4));
  endfunction

  // Random FP16 in [-0.25, 1.75] for FP16 sources and background
  function bit [15:0] random_half();
    case ($urandom_range(
        7, 0
    ))
      0: return 16'h0000;
      1: return 16'h3C00;
      2: return 16'(16'h0001 + $urandom_range(16'h03FF, 0));
      3: return 16'(16'hB000 + $urandom_range(16'h03FF, 0));
      default: return 16'($urandom_range(16'h3EFF, 16'h0000));
    endcase
  endfunction

  function void random_rect(int unsigned width, int unsigned height, output int unsigned left,
                            output int unsigned top, output int unsigned right,
                            output int unsigned bottom);
    left = $urandom_range(width - 1, 0);
    right = $urandom_range(width, left + 1);
    top = $urandom_range(height - 1, 0);
    bottom = $urandom_range(height, top + 1);
  endfunction

  function void post_randomize();
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    int unsigned layers = layer_count > num_slots ? num_slots : layer_count;
    int unsigned enabled_slots[$];

    // output image and target
    case (size_class)
      0: begin
        out_width  = $urandom_range(24, 4);
        out_height = $urandom_range(12, 2);
      end
      1: begin
        out_width  = $urandom_range(max_width, 40);
        out_height = $urandom_range(max_height, 20);
      end
      default: begin
        out_width  = $urandom_range(max_width, 64);
        out_height = $urandom_range(max_height, 33);
      end
    endcase
    out_format = random_format();
    if ($urandom_range(3, 0) == 0) set_target(0, 0, out_width, out_height);
    else begin
      random_rect(out_width, out_height, left, top, right, bottom);
      set_target(left, top, right, bottom);
    end
    subframe_en = subframe_knob;
    if (subframe_en) begin
      subframe_left = 16'($urandom_range(target_right - 1, target_left));
      subframe_right = 16'($urandom_range(target_right, subframe_left + 1));
      subframe_top = 16'($urandom_range(target_bottom - 1, target_top));
      subframe_bottom = 16'($urandom_range(target_bottom, subframe_top + 1));
    end

    // background and fill
    background_a = 16'($urandom());
    background_r = random_half();
    background_g = random_half();
    background_b = random_half();
    case (fill_knob)
      0, 6: alpha_fill_mode = FILL_OPAQUE;
      1: alpha_fill_mode = FILL_BACKGROUND;
      2: alpha_fill_mode = out_format == FMT_A2R10G10B10 ? FILL_COMPOSITED : FILL_DESTINATION;
      3, 7: alpha_fill_mode = FILL_COMPOSITED;
      default: alpha_fill_mode = FILL_SOURCE_ALPHA;
    endcase
    round_mode = 2'($urandom_range(2, 0));
    out_fp16_mode = 2'($urandom_range(2, 0));
    tag = $urandom();

    // clear rectangles
    for (int unsigned i = 0; i < CLEAR_RECTS; i++) begin
      if (i < clear_count) begin
        random_rect(out_width, out_height, left, top, right, bottom);
        set_clear(i, left, top, right, bottom);
      end else begin
        set_clear(i, 0, 0, 1, 1);
      end
    end

    // slots: a random choice of `layers` of the build's slots
    for (int unsigned s = 0; s < num_slots; s++) enabled_slots.push_back(s);
    enabled_slots.shuffle();
    while (enabled_slots.size() > layers) void'(enabled_slots.pop_back());
    foreach (slots[s]) slots[s] = new();
    foreach (enabled_slots[i]) random_slot(enabled_slots[i]);
    alpha_fill_slot = 4'(enabled_slots[$urandom_range(enabled_slots.size()-1, 0)]);
  endfunction

  function void random_slot(int unsigned index);
    afl_slot_cfg slot = slots[index];
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    int unsigned width;
    int unsigned height;
    int unsigned src_x;
    int unsigned src_y;
    bit [9:0] format = random_format();

    // destination anywhere in the image; mostly a source of the same size
    random_rect(out_width, out_height, left, top, right, bottom);
    if ($urandom_range(4, 0) == 0) begin
      left = 0;
      top = 0;
      right = out_width;
      bottom = out_height;
    end
    width  = right - left;
    height = bottom - top;
    src_x  = $urandom_range(5, 0);
    src_y  = $urandom_range(3, 0);
    make_layer(index, format, src_x + width + $urandom_range(3, 0), src_y + height + $urandom_range(
               2, 0), src_x, src_y, left, top, width, height);

    // a smaller source now and then, so sampling clamps at its edges
    if ($urandom_range(5, 0) == 0) begin
      slot.src_right  = slot.src_right - ($urandom_range(width - 1, 0) << 16);
      slot.src_bottom = slot.src_bottom - ($urandom_range(height - 1, 0) << 16);
    end
    slot.luma_wpad = slot.img_width + $urandom_range(40, 0);
    slot.luma_hpad = slot.img_height + $urandom_range(2, 0);
    slot.chroma_wpad = slot.luma_wpad;
    slot.chroma_hpad = slot.luma_hpad;
    slot.line_shape = 3'($urandom_range(3, 0));
    slot.bit_pad_mode = 2'($urandom_range(2, 0));
    slot.fp16_mode = 2'($urandom_range(2, 0));
    slot.filter_bypass = 1'($urandom_range(1, 0));
    slot.clear_mask = 8'(($urandom() & ((1 << clear_count) - 1)));

    // blender
    slot.k1 = $urandom_range(1, 0) ? 16'hFFFF : 16'($urandom());
    slot.k2 = $urandom_range(2, 0) == 0 ? 16'hFFFF : 16'($urandom());
    slot.src_fact_c = 3'($urandom_range(4, 0));
    slot.dst_fact_c = 3'($urandom_range(6, 0));
    slot.src_fact_a = 3'($urandom_range(3, 0));
    slot.dst_fact_a = 3'($urandom_range(3, 0));
    slot.override_a = 16'($urandom());
    slot.override_r = random_half();
    slot.override_g = random_half();
    slot.override_b = random_half();
    if ($urandom_range(3, 0) == 0) slot.use_override = 4'($urandom());
    if ($urandom_range(3, 0) == 0) slot.mask = 4'($urandom());
  endfunction

  // Classic source-over for a layer: src * K1*srcA + dst * (1 - K1*srcA)
  function void source_over(int unsigned index);
    slots[index].src_fact_c = SRC_C_K1_SRC_A;
    slots[index].dst_fact_c = DST_C_ONE_MINUS_K1_SRC_A;
    slots[index].src_fact_a = SRC_A_K1;
    slots[index].dst_fact_a = DST_A_ONE_MINUS_K1_SRC_A;
  endfunction

  // ------------------------------------------------------------------
  // Placement

  function void place(afl_heap heap);
    desc_addr = heap.alloc(DESC_SIZE, 256);
    afl_out_layout::place(this, heap);
    color.place(heap);
    foreach (slots[s]) begin
      afl_slot_cfg slot = slots[s];
      if (!slot.enable) continue;
      slot.color.place(heap);
      for (int unsigned p = 0; p < slot.plane_count(); p++) begin
        slot.plane_pitch[p] =
            32'((slot.plane_row_bytes(p) + 31) / 32 * 32 + 32 * $urandom_range(1, 0));
        slot.plane_addr[p] = heap.alloc(longint'(slot.plane_pitch[p]) * slot.plane_rows(p));
      end
      slot.geom.place(heap, slot);
    end
  endfunction

  // ------------------------------------------------------------------
  // Descriptor image

  static function void put(ref bit [7:0] image[], input int unsigned offset, input int unsigned lsb,
                           input int unsigned width, input longint unsigned value);
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned position = offset * 8 + lsb + b;
      image[position/8][position%8] = value[b];
    end
  endfunction

  static function void put_wide(ref bit [7:0] image[], input int unsigned offset,
                                input int unsigned bytes, input longint unsigned value);
    for (int unsigned b = 0; b < bytes; b++) image[offset+b] = 8'(value >> (8 * b));
  endfunction

  function void pack(output bit [7:0] image[]);
    int unsigned base;
    image = new[DESC_SIZE];
    foreach (image[i]) image[i] = 8'h00;

    // header and output
    put(image, D_HEADER_JOBTAG, 0, 32, tag);
    filter.pack(image);
    put(image, D_OUT_OUTGROUNDMODE, D_OUT_OUTGROUNDMODE_LSB, D_OUT_OUTGROUNDMODE_WIDTH, round_mode);
    put(image, D_OUT_OUTGFP16HANDLEMODE, D_OUT_OUTGFP16HANDLEMODE_LSB,
        D_OUT_OUTGFP16HANDLEMODE_WIDTH, out_fp16_mode);
    put(image, D_OUT_SUBFRAMEEN, D_OUT_SUBFRAMEEN_LSB, 1, subframe_en);
    put(image, D_OUT_OUTPIXELFORMAT, D_OUT_OUTPIXELFORMAT_LSB, D_OUT_OUTPIXELFORMAT_WIDTH,
        out_format);
    put(image, D_OUT_TARGETRECTLEFT, D_OUT_TARGETRECTLEFT_LSB, 16, target_left);
    put(image, D_OUT_TARGETRECTRIGHT, D_OUT_TARGETRECTRIGHT_LSB, 16, target_right);
    put(image, D_OUT_TARGETRECTTOP, D_OUT_TARGETRECTTOP_LSB, 16, target_top);
    put(image, D_OUT_TARGETRECTBOTTOM, D_OUT_TARGETRECTBOTTOM_LSB, 16, target_bottom);
    put(image, D_OUT_OUTIMGWIDTH, D_OUT_OUTIMGWIDTH_LSB, 16, out_width - 1);
    put(image, D_OUT_OUTIMGHEIGHT, D_OUT_OUTIMGHEIGHT_LSB, 16, out_height - 1);
    put(image, D_OUT_ALPHAFILLMODE, D_OUT_ALPHAFILLMODE_LSB, D_OUT_ALPHAFILLMODE_WIDTH,
        alpha_fill_mode);
    put(image, D_OUT_ALPHAFILLSLOT, D_OUT_ALPHAFILLSLOT_LSB, D_OUT_ALPHAFILLSLOT_WIDTH,
        alpha_fill_slot);
    put(image, D_OUT_BACKGROUNDA, D_OUT_BACKGROUNDA_LSB, 16, background_a);
    put(image, D_OUT_BACKGROUNDR, D_OUT_BACKGROUNDR_LSB, 16, background_r);
    put(image, D_OUT_BACKGROUNDG, D_OUT_BACKGROUNDG_LSB, 16, background_g);
    put(image, D_OUT_BACKGROUNDB, D_OUT_BACKGROUNDB_LSB, 16, background_b);
    put(image, D_OUT_SUBFRAMERECTLEFT, D_OUT_SUBFRAMERECTLEFT_LSB, 16, subframe_left);
    put(image, D_OUT_SUBFRAMERECTRIGHT, D_OUT_SUBFRAMERECTRIGHT_LSB, 16, subframe_right);
    put(image, D_OUT_SUBFRAMERECTTOP, D_OUT_SUBFRAMERECTTOP_LSB, 16, subframe_top);
    put(image, D_OUT_SUBFRAMERECTBOTTOM, D_OUT_SUBFRAMERECTBOTTOM_LSB, 16, subframe_bottom);
    put(image, D_OUT_WEIGHTOUT, D_OUT_WEIGHTOUT_LSB, D_OUT_WEIGHTOUT_WIDTH, weight_out);
    put(image, D_OUT_WEIGHTTNR, D_OUT_WEIGHTTNR_LSB, D_OUT_WEIGHTTNR_WIDTH, weight_tnr);
    put(image, D_OUT_WEIGHTALPHA, D_OUT_WEIGHTALPHA_LSB, D_OUT_WEIGHTALPHA_WIDTH, weight_alpha);
    put_wide(image, D_OUT_OUTPLANE0ADDR, 8, out_addr);
    put(image, D_OUT_OUTPLANE0PITCH, 0, 32, out_pitch);

    // output flips, chroma planes, siting and seed
    put(image, D_OUT_OUTFLIPX, D_OUT_OUTFLIPX_LSB, 1, out_flip_x);
    put(image, D_OUT_OUTFLIPY, D_OUT_OUTFLIPY_LSB, 1, out_flip_y);
    put(image, D_OUT_OUTTRANSPOSE, D_OUT_OUTTRANSPOSE_LSB, 1, out_transpose);
    put_wide(image, D_OUT_OUTPLANE1ADDR, 8, out_chroma_addr[0]);
    put_wide(image, D_OUT_OUTPLANE2ADDR, 8, out_chroma_addr[1]);
    put(image, D_OUT_OUTPLANE1PITCH, 0, 32, out_chroma_pitch[0]);
    put(image, D_OUT_OUTPLANE2PITCH, 0, 32, out_chroma_pitch[1]);
    put(image, D_OUT_OUTCHROMALOCHORIZ, D_OUT_OUTCHROMALOCHORIZ_LSB, 2, out_siting_x);
    put(image, D_OUT_OUTCHROMALOCVERT, D_OUT_OUTCHROMALOCVERT_LSB, 2, out_siting_y);
    put(image, D_OUT_OUTGRANDOMSEED, D_OUT_OUTGRANDOMSEED_LSB, 16, out_seed);
    color.pack(image);

    // clear rectangles
    for (int unsigned i = 0; i < CLEAR_RECTS; i++) begin
      put(image, D_CLEAR_RECT_CLEARRECT0LEFT + 8 * i, 0, 16, clear_left[i]);
      put(image, D_CLEAR_RECT_CLEARRECT0RIGHT + 8 * i, 16, 16, clear_right[i]);
      put(image, D_CLEAR_RECT_CLEARRECT0TOP + 8 * i, 0, 16, clear_top[i]);
      put(image, D_CLEAR_RECT_CLEARRECT0BOTTOM + 8 * i, 16, 16, clear_bottom[i]);
    end

    // slots
    foreach (slots[s]) begin
      afl_slot_cfg slot = slots[s];
      base = DESC_SLOT_BASE + s * DESC_SLOT_SIZE;
      if (!slot.enable) continue;
      put(image, base + D_SLOT_SLOTENABLE, D_SLOT_SLOTENABLE_LSB, 1, 1);
      put(image, base + D_SLOT_SLOTFLIPX, D_SLOT_SLOTFLIPX_LSB, 1, slot.flip_x);
      put(image, base + D_SLOT_SLOTFLIPY, D_SLOT_SLOTFLIPY_LSB, 1, slot.flip_y);
      put(image, base + D_SLOT_SLOTTRANSPOSE, D_SLOT_SLOTTRANSPOSE_LSB, 1, slot.transpose);
      put(image, base + D_SLOT_GEOTRANMODE, D_SLOT_GEOTRANMODE_LSB, D_SLOT_GEOTRANMODE_WIDTH,
          slot.geo_mode);
      put(image, base + D_SLOT_SCFP16HANDLEMODE, D_SLOT_SCFP16HANDLEMODE_LSB,
          D_SLOT_SCFP16HANDLEMODE_WIDTH, slot.fp16_mode);
      put(image, base + D_SLOT_PXLGFILTERBYPASSEN, D_SLOT_PXLGFILTERBYPASSEN_LSB, 1,
          slot.filter_bypass);
      put(image, base + D_SLOT_BITDEPTHUPCONVMODE, D_SLOT_BITDEPTHUPCONVMODE_LSB,
          D_SLOT_BITDEPTHUPCONVMODE_WIDTH, slot.bit_pad_mode);
      put(image, base + D_SLOT_PXLGFILTERMODE, D_SLOT_PXLGFILTERMODE_LSB,
          D_SLOT_PXLGFILTERMODE_WIDTH, slot.filter_mode);
      put(image, base + D_SLOT_SRCMASKPIXELFILLMODE, D_SLOT_SRCMASKPIXELFILLMODE_LSB, 1,
          slot.src_mask_fill);
      put(image, base + D_SLOT_CLEARRECTMASK, D_SLOT_CLEARRECTMASK_LSB, 8, slot.clear_mask);
      put(image, base + D_SLOT_SLOTPIXELFORMAT, D_SLOT_SLOTPIXELFORMAT_LSB,
          D_SLOT_SLOTPIXELFORMAT_WIDTH, slot.format);
      put(image, base + D_SLOT_SLOTCACHEWIDTH, D_SLOT_SLOTCACHEWIDTH_LSB,
          D_SLOT_SLOTCACHEWIDTH_WIDTH, slot.line_shape);
      put(image, base + D_SLOT_SOURCERECTLEFT, 0, 32, slot.src_left);
      put(image, base + D_SLOT_SOURCERECTRIGHT, 0, 32, slot.src_right);
      put(image, base + D_SLOT_SOURCERECTTOP, 0, 32, slot.src_top);
      put(image, base + D_SLOT_SOURCERECTBOTTOM, 0, 32, slot.src_bottom);
      put(image, base + D_SLOT_DESTRECTLEFT, D_SLOT_DESTRECTLEFT_LSB, 16, slot.dst_left);
      put(image, base + D_SLOT_DESTRECTRIGHT, D_SLOT_DESTRECTRIGHT_LSB, 16, slot.dst_right);
      put(image, base + D_SLOT_DESTRECTTOP, D_SLOT_DESTRECTTOP_LSB, 16, slot.dst_top);
      put(image, base + D_SLOT_DESTRECTBOTTOM, D_SLOT_DESTRECTBOTTOM_LSB, 16, slot.dst_bottom);
      put(image, base + D_SLOT_SLOTIMGWIDTH, D_SLOT_SLOTIMGWIDTH_LSB, 16, slot.img_width - 1);
      put(image, base + D_SLOT_SLOTIMGHEIGHT, D_SLOT_SLOTIMGHEIGHT_LSB, 16, slot.img_height - 1);
      put(image, base + D_SLOT_SLOTLUMASFCWPAD, D_SLOT_SLOTLUMASFCWPAD_LSB, 16, slot.luma_wpad - 1);
      put(image, base + D_SLOT_SLOTLUMASFCHPAD, D_SLOT_SLOTLUMASFCHPAD_LSB, 16, slot.luma_hpad - 1);
      put(image, base + D_SLOT_SLOTCHROMASFCWPAD, D_SLOT_SLOTCHROMASFCWPAD_LSB, 16,
          slot.chroma_wpad - 1);
      put(image, base + D_SLOT_SLOTCHROMASFCHPAD, D_SLOT_SLOTCHROMASFCHPAD_LSB, 16,
          slot.chroma_hpad - 1);
      put(image, base + D_SLOT_FILTERLENGTHX, D_SLOT_FILTERLENGTHX_LSB, 2, slot.filter_length_x);
      put(image, base + D_SLOT_FILTERLENGTHY, D_SLOT_FILTERLENGTHY_LSB, 2, slot.filter_length_y);
      put(image, base + D_SLOT_CHROMAUPLENGTHX, D_SLOT_CHROMAUPLENGTHX_LSB, 2, slot.chroma_length_x);
      put(image, base + D_SLOT_CHROMAUPLENGTHY, D_SLOT_CHROMAUPLENGTHY_LSB, 2, slot.chroma_length_y);
      put(image, base + D_SLOT_STEPX, 0, 32, slot.step_x);
      put(image, base + D_SLOT_STEPY, 0, 32, slot.step_y);
      slot.geom.pack(image, base);
      put(image, base + D_SLOT_ALPHAK1, D_SLOT_ALPHAK1_LSB, 16, slot.k1);
      put(image, base + D_SLOT_ALPHAK2, D_SLOT_ALPHAK2_LSB, 16, slot.k2);
      put(image, base + D_SLOT_OVERRIDEA, D_SLOT_OVERRIDEA_LSB, 16, slot.override_a);
      put(image, base + D_SLOT_OVERRIDER, D_SLOT_OVERRIDER_LSB, 16, slot.override_r);
      put(image, base + D_SLOT_OVERRIDEG, D_SLOT_OVERRIDEG_LSB, 16, slot.override_g);
      put(image, base + D_SLOT_OVERRIDEB, D_SLOT_OVERRIDEB_LSB, 16, slot.override_b);
      put(image, base + D_SLOT_SRCFACTCMATCHSELECT, D_SLOT_SRCFACTCMATCHSELECT_LSB, 3,
          slot.src_fact_c);
      put(image, base + D_SLOT_DSTFACTCMATCHSELECT, D_SLOT_DSTFACTCMATCHSELECT_LSB, 3,
          slot.dst_fact_c);
      put(image, base + D_SLOT_SRCFACTAMATCHSELECT, D_SLOT_SRCFACTAMATCHSELECT_LSB, 3,
          slot.src_fact_a);
      put(image, base + D_SLOT_DSTFACTAMATCHSELECT, D_SLOT_DSTFACTAMATCHSELECT_LSB, 3,
          slot.dst_fact_a);
      put(image, base + D_SLOT_USEOVERRIDER, D_SLOT_USEOVERRIDER_LSB, 1, slot.use_override[0]);
      put(image, base + D_SLOT_USEOVERRIDEG, D_SLOT_USEOVERRIDEG_LSB, 1, slot.use_override[1]);
      put(image, base + D_SLOT_USEOVERRIDEB, D_SLOT_USEOVERRIDEB_LSB, 1, slot.use_override[2]);
      put(image, base + D_SLOT_USEOVERRIDEA, D_SLOT_USEOVERRIDEA_LSB, 1, slot.use_override[3]);
      put(image, base + D_SLOT_MASKR, D_SLOT_MASKR_LSB, 1, slot.mask[0]);
      put(image, base + D_SLOT_MASKG, D_SLOT_MASKG_LSB, 1, slot.mask[1]);
      put(image, base + D_SLOT_MASKB, D_SLOT_MASKB_LSB, 1, slot.mask[2]);
      put(image, base + D_SLOT_MASKA, D_SLOT_MASKA_LSB, 1, slot.mask[3]);
      for (int unsigned p = 0; p < 3; p++) begin
        put_wide(image, base + D_SLOT_PLANE0ADDR + 8 * p, 8, slot.plane_addr[p]);
        put(image, base + D_SLOT_PLANE0PITCH + 4 * p, 0, 32, slot.plane_pitch[p]);
      end
      slot.color.pack(image, base);
      slot.yuv.pack(image, base);
    end
  endfunction

  static function longint unsigned get(ref bit [7:0] image[], input int unsigned offset,
                                       input int unsigned lsb, input int unsigned width);
    longint unsigned value = 0;
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned position = offset * 8 + lsb + b;
      value[b] = image[position/8][position%8];
    end
    return value;
  endfunction

  static function longint unsigned get_wide(ref bit [7:0] image[], input int unsigned offset,
                                            input int unsigned bytes);
    longint unsigned value = 0;
    for (int unsigned b = 0; b < bytes; b++) value |= longint'(image[offset+b]) << (8 * b);
    return value;
  endfunction

  // The fields that pack() writes, read back from a descriptor image
  function void unpack(ref bit [7:0] image[]);
    int unsigned base;
    tag = 32'(get(image, D_HEADER_JOBTAG, 0, 32));
    filter.unpack(image);
    round_mode = 2'(get(image, D_OUT_OUTGROUNDMODE, D_OUT_OUTGROUNDMODE_LSB, 2));
    out_fp16_mode = 2'(get(image, D_OUT_OUTGFP16HANDLEMODE, D_OUT_OUTGFP16HANDLEMODE_LSB, 2));
    subframe_en = 1'(get(image, D_OUT_SUBFRAMEEN, D_OUT_SUBFRAMEEN_LSB, 1));
    out_format = 10'(get(image, D_OUT_OUTPIXELFORMAT, D_OUT_OUTPIXELFORMAT_LSB, 10));
    target_left = 16'(get(image, D_OUT_TARGETRECTLEFT, D_OUT_TARGETRECTLEFT_LSB, 16));
    target_right = 16'(get(image, D_OUT_TARGETRECTRIGHT, D_OUT_TARGETRECTRIGHT_LSB, 16));
    target_top = 16'(get(image, D_OUT_TARGETRECTTOP, D_OUT_TARGETRECTTOP_LSB, 16));
    target_bottom = 16'(get(image, D_OUT_TARGETRECTBOTTOM, D_OUT_TARGETRECTBOTTOM_LSB, 16));
    out_width = int'(get(image, D_OUT_OUTIMGWIDTH, D_OUT_OUTIMGWIDTH_LSB, 16)) + 1;
    out_height = int'(get(image, D_OUT_OUTIMGHEIGHT, D_OUT_OUTIMGHEIGHT_LSB, 16)) + 1;
    alpha_fill_mode = 3'(get(image, D_OUT_ALPHAFILLMODE, D_OUT_ALPHAFILLMODE_LSB, 3));
    alpha_fill_slot = 4'(get(image, D_OUT_ALPHAFILLSLOT, D_OUT_ALPHAFILLSLOT_LSB, 4));
    background_a = 16'(get(image, D_OUT_BACKGROUNDA, D_OUT_BACKGROUNDA_LSB, 16));
    background_r = 16'(get(image, D_OUT_BACKGROUNDR, D_OUT_BACKGROUNDR_LSB, 16));
    background_g = 16'(get(image, D_OUT_BACKGROUNDG, D_OUT_BACKGROUNDG_LSB, 16));
    background_b = 16'(get(image, D_OUT_BACKGROUNDB, D_OUT_BACKGROUNDB_LSB, 16));
    subframe_left = 16'(get(image, D_OUT_SUBFRAMERECTLEFT, D_OUT_SUBFRAMERECTLEFT_LSB, 16));
    subframe_right = 16'(get(image, D_OUT_SUBFRAMERECTRIGHT, D_OUT_SUBFRAMERECTRIGHT_LSB, 16));
    subframe_top = 16'(get(image, D_OUT_SUBFRAMERECTTOP, D_OUT_SUBFRAMERECTTOP_LSB, 16));
    subframe_bottom = 16'(get(image, D_OUT_SUBFRAMERECTBOTTOM, D_OUT_SUBFRAMERECTBOTTOM_LSB, 16));
    out_addr = afl_addr_t'(get_wide(image, D_OUT_OUTPLANE0ADDR, 8));
    out_pitch = 32'(get(image, D_OUT_OUTPLANE0PITCH, 0, 32));
    out_flip_x = 1'(get(image, D_OUT_OUTFLIPX, D_OUT_OUTFLIPX_LSB, 1));
    out_flip_y = 1'(get(image, D_OUT_OUTFLIPY, D_OUT_OUTFLIPY_LSB, 1));
    out_transpose = 1'(get(image, D_OUT_OUTTRANSPOSE, D_OUT_OUTTRANSPOSE_LSB, 1));
    out_chroma_addr[0] = afl_addr_t'(get_wide(image, D_OUT_OUTPLANE1ADDR, 8));
    out_chroma_addr[1] = afl_addr_t'(get_wide(image, D_OUT_OUTPLANE2ADDR, 8));
    out_chroma_pitch[0] = 32'(get(image, D_OUT_OUTPLANE1PITCH, 0, 32));
    out_chroma_pitch[1] = 32'(get(image, D_OUT_OUTPLANE2PITCH, 0, 32));
    out_siting_x = 2'(get(image, D_OUT_OUTCHROMALOCHORIZ, D_OUT_OUTCHROMALOCHORIZ_LSB, 2));
    out_siting_y = 2'(get(image, D_OUT_OUTCHROMALOCVERT, D_OUT_OUTCHROMALOCVERT_LSB, 2));
    out_seed = 16'(get(image, D_OUT_OUTGRANDOMSEED, D_OUT_OUTGRANDOMSEED_LSB, 16));
    weight_out = 3'(get(image, D_OUT_WEIGHTOUT, D_OUT_WEIGHTOUT_LSB, 3));
    weight_tnr = 3'(get(image, D_OUT_WEIGHTTNR, D_OUT_WEIGHTTNR_LSB, 3));
    weight_alpha = 3'(get(image, D_OUT_WEIGHTALPHA, D_OUT_WEIGHTALPHA_LSB, 3));
    color.unpack(image);
    for (int unsigned i = 0; i < CLEAR_RECTS; i++) begin
      clear_left[i] = 16'(get(image, D_CLEAR_RECT_CLEARRECT0LEFT + 8 * i, 0, 16));
      clear_right[i] = 16'(get(image, D_CLEAR_RECT_CLEARRECT0RIGHT + 8 * i, 16, 16));
      clear_top[i] = 16'(get(image, D_CLEAR_RECT_CLEARRECT0TOP + 8 * i, 0, 16));
      clear_bottom[i] = 16'(get(image, D_CLEAR_RECT_CLEARRECT0BOTTOM + 8 * i, 16, 16));
    end
    foreach (slots[s]) begin
      afl_slot_cfg slot = new();
      slots[s] = slot;
      base = DESC_SLOT_BASE + s * DESC_SLOT_SIZE;
      slot.enable = 1'(get(image, base + D_SLOT_SLOTENABLE, D_SLOT_SLOTENABLE_LSB, 1));
      slot.flip_x = 1'(get(image, base + D_SLOT_SLOTFLIPX, D_SLOT_SLOTFLIPX_LSB, 1));
      slot.flip_y = 1'(get(image, base + D_SLOT_SLOTFLIPY, D_SLOT_SLOTFLIPY_LSB, 1));
      slot.transpose = 1'(get(image, base + D_SLOT_SLOTTRANSPOSE, D_SLOT_SLOTTRANSPOSE_LSB, 1));
      slot.geo_mode = 2'(get(image, base + D_SLOT_GEOTRANMODE, D_SLOT_GEOTRANMODE_LSB, 2));
      slot.fp16_mode =
          2'(get(image, base + D_SLOT_SCFP16HANDLEMODE, D_SLOT_SCFP16HANDLEMODE_LSB, 2));
      slot.filter_bypass =
          1'(get(image, base + D_SLOT_PXLGFILTERBYPASSEN, D_SLOT_PXLGFILTERBYPASSEN_LSB, 1));
      slot.bit_pad_mode =
          2'(get(image, base + D_SLOT_BITDEPTHUPCONVMODE, D_SLOT_BITDEPTHUPCONVMODE_LSB, 2));
      slot.filter_mode = 2'(get(image, base + D_SLOT_PXLGFILTERMODE, D_SLOT_PXLGFILTERMODE_LSB, 2));
      slot.src_mask_fill =
          1'(get(image, base + D_SLOT_SRCMASKPIXELFILLMODE, D_SLOT_SRCMASKPIXELFILLMODE_LSB, 1));
      slot.clear_mask = 8'(get(image, base + D_SLOT_CLEARRECTMASK, D_SLOT_CLEARRECTMASK_LSB, 8));
      slot.format = 10'(get(image, base + D_SLOT_SLOTPIXELFORMAT, D_SLOT_SLOTPIXELFORMAT_LSB, 10));
      slot.line_shape = 3'(get(image, base + D_SLOT_SLOTCACHEWIDTH, D_SLOT_SLOTCACHEWIDTH_LSB, 3));
      slot.src_left = 32'(get(image, base + D_SLOT_SOURCERECTLEFT, 0, 32));
      slot.src_right = 32'(get(image, base + D_SLOT_SOURCERECTRIGHT, 0, 32));
      slot.src_top = 32'(get(image, base + D_SLOT_SOURCERECTTOP, 0, 32));
      slot.src_bottom = 32'(get(image, base + D_SLOT_SOURCERECTBOTTOM, 0, 32));
      slot.dst_left = 16'(get(image, base + D_SLOT_DESTRECTLEFT, D_SLOT_DESTRECTLEFT_LSB, 16));
      slot.dst_right = 16'(get(image, base + D_SLOT_DESTRECTRIGHT, D_SLOT_DESTRECTRIGHT_LSB, 16));
      slot.dst_top = 16'(get(image, base + D_SLOT_DESTRECTTOP, D_SLOT_DESTRECTTOP_LSB, 16));
      slot.dst_bottom =
          16'(get(image, base + D_SLOT_DESTRECTBOTTOM, D_SLOT_DESTRECTBOTTOM_LSB, 16));
      slot.img_width = int'(get(image, base + D_SLOT_SLOTIMGWIDTH, D_SLOT_SLOTIMGWIDTH_LSB, 16)) +
          1;
      slot.img_height =
          int'(get(image, base + D_SLOT_SLOTIMGHEIGHT, D_SLOT_SLOTIMGHEIGHT_LSB, 16)) + 1;
      slot.luma_wpad =
          int'(get(image, base + D_SLOT_SLOTLUMASFCWPAD, D_SLOT_SLOTLUMASFCWPAD_LSB, 16)) + 1;
      slot.luma_hpad =
          int'(get(image, base + D_SLOT_SLOTLUMASFCHPAD, D_SLOT_SLOTLUMASFCHPAD_LSB, 16)) + 1;
      slot.chroma_wpad =
          int'(get(image, base + D_SLOT_SLOTCHROMASFCWPAD, D_SLOT_SLOTCHROMASFCWPAD_LSB, 16)) + 1;
      slot.chroma_hpad =
          int'(get(image, base + D_SLOT_SLOTCHROMASFCHPAD, D_SLOT_SLOTCHROMASFCHPAD_LSB, 16)) + 1;
      slot.filter_length_x =
          2'(get(image, base + D_SLOT_FILTERLENGTHX, D_SLOT_FILTERLENGTHX_LSB, 2));
      slot.filter_length_y =
          2'(get(image, base + D_SLOT_FILTERLENGTHY, D_SLOT_FILTERLENGTHY_LSB, 2));
      slot.chroma_length_x =
          2'(get(image, base + D_SLOT_CHROMAUPLENGTHX, D_SLOT_CHROMAUPLENGTHX_LSB, 2));
      slot.chroma_length_y =
          2'(get(image, base + D_SLOT_CHROMAUPLENGTHY, D_SLOT_CHROMAUPLENGTHY_LSB, 2));
      slot.step_x = 32'(get(image, base + D_SLOT_STEPX, 0, 32));
      slot.step_y = 32'(get(image, base + D_SLOT_STEPY, 0, 32));
      slot.geom.unpack(image, base);
      slot.k1 = 16'(get(image, base + D_SLOT_ALPHAK1, D_SLOT_ALPHAK1_LSB, 16));
      slot.k2 = 16'(get(image, base + D_SLOT_ALPHAK2, D_SLOT_ALPHAK2_LSB, 16));
      slot.override_a = 16'(get(image, base + D_SLOT_OVERRIDEA, D_SLOT_OVERRIDEA_LSB, 16));
      slot.override_r = 16'(get(image, base + D_SLOT_OVERRIDER, D_SLOT_OVERRIDER_LSB, 16));
      slot.override_g = 16'(get(image, base + D_SLOT_OVERRIDEG, D_SLOT_OVERRIDEG_LSB, 16));
      slot.override_b = 16'(get(image, base + D_SLOT_OVERRIDEB, D_SLOT_OVERRIDEB_LSB, 16));
      slot.src_fact_c =
          3'(get(image, base + D_SLOT_SRCFACTCMATCHSELECT, D_SLOT_SRCFACTCMATCHSELECT_LSB, 3));
      slot.dst_fact_c =
          3'(get(image, base + D_SLOT_DSTFACTCMATCHSELECT, D_SLOT_DSTFACTCMATCHSELECT_LSB, 3));
      slot.src_fact_a =
          3'(get(image, base + D_SLOT_SRCFACTAMATCHSELECT, D_SLOT_SRCFACTAMATCHSELECT_LSB, 3));
      slot.dst_fact_a =
          3'(get(image, base + D_SLOT_DSTFACTAMATCHSELECT, D_SLOT_DSTFACTAMATCHSELECT_LSB, 3));
      slot.use_override = {
        1'(get(image, base + D_SLOT_USEOVERRIDEA, D_SLOT_USEOVERRIDEA_LSB, 1)),
        1'(get(image, base + D_SLOT_USEOVERRIDEB, D_SLOT_USEOVERRIDEB_LSB, 1)),
        1'(get(image, base + D_SLOT_USEOVERRIDEG, D_SLOT_USEOVERRIDEG_LSB, 1)),
        1'(get(image, base + D_SLOT_USEOVERRIDER, D_SLOT_USEOVERRIDER_LSB, 1))
      };
      slot.mask = {
        1'(get(image, base + D_SLOT_MASKA, D_SLOT_MASKA_LSB, 1)),
        1'(get(image, base + D_SLOT_MASKB, D_SLOT_MASKB_LSB, 1)),
        1'(get(image, base + D_SLOT_MASKG, D_SLOT_MASKG_LSB, 1)),
        1'(get(image, base + D_SLOT_MASKR, D_SLOT_MASKR_LSB, 1))
      };
      for (int unsigned p = 0; p < 3; p++) begin
        slot.plane_addr[p]  = afl_addr_t'(get_wide(image, base + D_SLOT_PLANE0ADDR + 8 * p, 8));
        slot.plane_pitch[p] = 32'(get(image, base + D_SLOT_PLANE0PITCH + 4 * p, 0, 32));
      end
      slot.color.unpack(image, base);
      slot.yuv.unpack(image, base);
    end
  endfunction

  // ------------------------------------------------------------------
  // Memory contents and guards

  // Writes the descriptor, random source planes and a random output plane
  function void load(afl_image image);
    bit [7:0] descriptor[];
    pack(descriptor);
    foreach (descriptor[i]) image.poke(afl_addr_t'(desc_addr + i), descriptor[i]);
    afl_out_layout::load(this, image);
    foreach (slots[s]) begin
      afl_slot_cfg slot = slots[s];
      if (!slot.enable) continue;
      slot.geom.load(image, slot);
      for (int unsigned p = 0; p < slot.plane_count(); p++)
      for (int unsigned y = 0; y < slot.plane_rows(p); y++)
      fill_source_row(image, slot, p,
                      afl_addr_t'(slot.plane_addr[p] + longint'(y) * slot.plane_pitch[p]));
    end
    afl_color_tables::load(this, image);
  endfunction

  function void fill_source_row(afl_image image, afl_slot_cfg slot, int unsigned plane,
                                afl_addr_t row);
    int unsigned bytes = slot.plane_row_bytes(plane);
    if (slot.format != FMT_RGBA16F) begin
      image.fill_random(row, bytes);
      return;
    end
    for (int unsigned x = 0; x < bytes; x += 2) begin
      bit [15:0] half = random_half();
      image.poke(afl_addr_t'(row + x), half[7:0]);
      image.poke(afl_addr_t'(row + x + 1), half[15:8]);
    end
  endfunction

  function void add_descriptor_guard(afl_axi_mem mem);
    mem.add_guard({name, " descriptor"}, desc_addr, DESC_SIZE, AFL_ACCESS_READ);
  endfunction

  // Source planes may be read anywhere inside their padded surface
  function void add_source_guards(afl_axi_mem mem);
    foreach (slots[s]) begin
      afl_slot_cfg slot = slots[s];
      if (!slot.enable) continue;
      for (int unsigned p = 0; p < slot.plane_count(); p++)
      mem.add_guard($sformatf("%s slot %0d plane %0d", name, s, p), slot.plane_addr[p],
                    longint'(slot.plane_pitch[p]) * slot.plane_rows(p), AFL_ACCESS_READ);
      slot.geom.add_guards(mem, $sformatf("%s slot %0d", name, s), slot);
    end
  endfunction

  // Only the pixels of target and sub-frame may be written
  function void add_output_guards(afl_axi_mem mem);
    afl_out_layout::add_guards(this, mem);
  endfunction

  function void add_guards(afl_axi_mem mem);
    add_descriptor_guard(mem);
    add_source_guards(mem);
    add_output_guards(mem);
    afl_color_tables::add_guards(this, mem);
  endfunction

  // Target, cut by the sub-frame when that is enabled
  function void written_box(output int unsigned left, output int unsigned top,
                            output int unsigned right, output int unsigned bottom);
    left = target_left;
    top = target_top;
    right = target_right;
    bottom = target_bottom;
    if (subframe_en) begin
      if (subframe_left > left) left = subframe_left;
      if (subframe_top > top) top = subframe_top;
      if (subframe_right < right) right = subframe_right;
      if (subframe_bottom < bottom) bottom = subframe_bottom;
    end
    if (right < left) right = left;
    if (bottom < top) bottom = top;
  endfunction

  function void print();
    afl_log::info(name, $sformatf(
                  {
                    "tag %08h out %0dx%0d format %0d target [%0d, %0d) x [%0d, %0d) subframe %0d ",
                    "[%0d, %0d) x [%0d, %0d) fill %0d slot %0d round %0d bg %04h %04h %04h %04h"
                  },
                  tag,
                  out_width,
                  out_height,
                  out_format,
                  target_left,
                  target_right,
                  target_top,
                  target_bottom,
                  subframe_en,
                  subframe_left,
                  subframe_right,
                  subframe_top,
                  subframe_bottom,
                  alpha_fill_mode,
                  alpha_fill_slot,
                  round_mode,
                  background_r,
                  background_g,
                  background_b,
                  background_a
                  ));
    for (int unsigned i = 0; i < CLEAR_RECTS; i++)
    afl_log::debug(name, $sformatf(
                   "clear %0d [%0d, %0d) x [%0d, %0d)",
                   i,
                   clear_left[i],
                   clear_right[i],
                   clear_top[i],
                   clear_bottom[i]
                   ));
    foreach (slots[s]) if (slots[s].enable) afl_log::info(name, slots[s].sprint(s));
    foreach (slots[s])
    if (slots[s].enable && (slots[s].geo_mode != GEO_SCALE || slots[s].filter_length_x != TAPS_1 ||
                            slots[s].filter_length_y != TAPS_1))
      afl_log::info(name, $sformatf("slot %0d: %s", s, slots[s].geom.sprint(slots[s])));
  endfunction

endclass
