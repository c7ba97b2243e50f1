// Output format checks of the configuration check, one descriptor per case
module tb_afl_out_cfg_check;
  import afl_pkg::*;

  localparam int unsigned TimeoutCycles = 20_000;

  logic clk;
  logic rst_n;
  afl_desc_t desc;
  logic start;
  logic done;
  logic fail;
  afl_err_code_e code;
  logic [SLOT_W-1:0] slot;
  logic slot_valid;
  int errors;
  int cases;

  afl_fe_cfg_check u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc      (desc),
      .start     (start),
      .done      (done),
      .fail      (fail),
      .code      (code),
      .slot      (slot),
      .slot_valid(slot_valid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_out_cfg_check: watchdog expired");
  end

  // A job that passes: no slot, a 64x32 ARGB8 output
  function automatic afl_desc_t base_desc();
    afl_desc_t d;
    d = '0;
    d.out.fmt.pixel_format = FMT_A8R8G8B8;
    d.out.img_width = 16'd63;
    d.out.img_height = 16'd31;
    d.out.target = '{left: 16'd0, right: 16'd64, top: 16'd0, bottom: 16'd32};
    d.out.plane_addr[0] = 64'h1000;
    d.out.plane_pitch[0] = 32'd256;
    return d;
  endfunction

  // The same output as 8-bit 4:2:0, padded sizes and planes that fit
  function automatic afl_desc_t yuv_desc(input afl_format_e format);
    afl_desc_t d;
    d = base_desc();
    d.out.fmt.pixel_format = format;
    d.out.luma_wpad = 16'd63;
    d.out.luma_hpad = 16'd31;
    d.out.chroma_wpad = 16'd31;
    d.out.chroma_hpad = 16'd15;
    d.out.plane_pitch[0] = 32'd128;
    d.out.plane_addr[1] = 64'h8000;
    d.out.plane_pitch[1] = 32'd128;
    d.out.plane_addr[2] = 64'hC000;
    d.out.plane_pitch[2] = 32'd128;
    return d;
  endfunction

  task automatic check(input string name, input afl_desc_t d, input afl_err_code_e expected);
    @(negedge clk);
    desc = d;
    repeat (4) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done) @(negedge clk);
    cases++;
    if (fail != (expected != ERR_NONE) || (fail && code != expected)) begin
      errors++;
      $error("%s: fail %0d code %s, expected %s", name, fail, code.name(), expected.name());
    end
  endtask

  initial begin
    afl_desc_t d;
    errors = 0;
    cases  = 0;
    start  = 1'b0;
    desc   = base_desc();
    rst_n  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Formats
    check("ARGB8", base_desc(), ERR_NONE);
    check("NV12", yuv_desc(FMT_Y8_UV8_420), ERR_NONE);
    d = base_desc();
    d.out.fmt.pixel_format = afl_format_e'(10'd99);
    check("format 99", d, ERR_FORMAT);

    // Siting 3 only on a subsampled axis
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.fmt.chroma_loc_h = 2'd3;
    check("4:2:0 horizontal siting 3", d, ERR_RESERVED_ENUM);
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.fmt.chroma_loc_v = 2'd3;
    check("4:2:0 vertical siting 3", d, ERR_RESERVED_ENUM);
    d = yuv_desc(FMT_Y8_UV8_422);
    d.out.chroma_hpad = 16'd31;
    d.out.fmt.chroma_loc_v = 2'd3;
    check("4:2:2 vertical siting 3", d, ERR_NONE);
    d = yuv_desc(FMT_Y8_UV8_444);
    d.out.chroma_wpad = 16'd63;
    d.out.chroma_hpad = 16'd31;
    d.out.fmt.chroma_loc_h = 2'd3;
    d.out.fmt.chroma_loc_v = 2'd3;
    check("4:4:4 siting 3", d, ERR_NONE);

    // Corners in memory coordinates
    d = yuv_desc(FMT_Y8_UV8_422);
    d.out.chroma_hpad = 16'd31;
    d.out.target.left = 16'd1;
    check("4:2:2 odd left", d, ERR_ODD_CORNER);
    d.out.target.top  = 16'd1;
    d.out.target.left = 16'd0;
    check("4:2:2 odd top", d, ERR_NONE);
    d = yuv_desc(FMT_Y8_UV8_422);
    d.out.chroma_hpad = 16'd31;
    d.out.ctrl.flip_x = 1'b1;
    d.out.img_width = 16'd62;
    d.out.luma_wpad = 16'd62;
    d.out.target = '{left: 16'd1, right: 16'd63, top: 16'd0, bottom: 16'd32};
    check("4:2:2 flipped odd width, odd edges", d, ERR_NONE);
    d.out.target = '{left: 16'd0, right: 16'd62, top: 16'd0, bottom: 16'd32};
    check("4:2:2 flipped odd width, even edges", d, ERR_ODD_CORNER);
    d = yuv_desc(FMT_Y8_U8_V8_420);
    d.out.ctrl.transpose = 1'b1;
    d.out.img_width = 16'd62;
    d.out.img_height = 16'd31;
    d.out.luma_wpad = 16'd31;
    d.out.luma_hpad = 16'd62;
    d.out.chroma_wpad = 16'd15;
    d.out.chroma_hpad = 16'd31;
    d.out.ctrl.flip_y = 1'b1;
    d.out.target = '{left: 16'd1, right: 16'd63, top: 16'd0, bottom: 16'd32};
    check("4:2:0 transposed, flipped odd height", d, ERR_NONE);
    d.out.ctrl.flip_y = 1'b0;
    check("4:2:0 transposed, odd left", d, ERR_ODD_CORNER);
    d.out.target.left  = 16'd2;
    d.out.target.right = 16'd64;
    check("transposed target beyond the image width", d, ERR_TARGET_RECT);
    d = yuv_desc(FMT_Y10_U10_V10_420);
    d.out.plane_pitch[0] = 32'd128;
    d.out.ctrl.subframe_en = 1'b1;
    d.out.subframe = '{left: 16'd2, right: 16'd40, top: 16'd4, bottom: 16'd9};
    check("4:2:0 odd sub-frame bottom", d, ERR_ODD_CORNER);
    d.out.subframe.bottom = 16'd10;
    check("4:2:0 even sub-frame", d, ERR_NONE);

    // Padded sizes and pitches
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.luma_wpad = 16'd62;
    check("luma padding narrower than the image", d, ERR_IMAGE_SIZE);
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.chroma_hpad = 16'd14;
    check("chroma padding lower than the image", d, ERR_IMAGE_SIZE);
    d = yuv_desc(FMT_Y8_UV8_422);
    check("4:2:2 chroma padding of 4:2:0", d, ERR_IMAGE_SIZE);
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.chroma_wpad = 16'd95;
    check("chroma pitch below a padded row", d, ERR_ALIGNMENT);
    d = yuv_desc(FMT_Y16_U16_V16_420);
    d.out.plane_addr[2] = 64'hC010;
    check("plane 2 misaligned", d, ERR_ALIGNMENT);
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.plane_addr[2] = 64'hC010;
    check("plane 2 of a semi-planar output", d, ERR_NONE);
    d = base_desc();
    d.out.luma_wpad = 16'd3;
    d.out.chroma_wpad = 16'd3;
    check("ARGB8 ignores padded sizes", d, ERR_NONE);

    // No alpha bytes
    d = yuv_desc(FMT_Y8_UV8_420);
    d.out.alpha.fill_mode = ALPHA_FILL_DESTINATION;
    check("DESTINATION fill on YUV", d, ERR_ALPHA_FILL);

    if (errors != 0) begin
      $fatal(1, "tb_afl_out_cfg_check: %0d of %0d cases failed", errors, cases);
    end
    $display("%0d cases", cases);
    $display("PASS");
    $finish;
  end

endmodule
