// Unit test of afl_in_color with every stage bypassed
module tb_afl_in_color;
  import afl_pkg::*;
  import afl_fp16_model_pkg::*;

  localparam int unsigned Quads = 20000;
  localparam int unsigned TimeoutCycles = 200_000;

  logic clk;
  logic rst_n;

  afl_cfg_if cfg (.clk(clk));
  afl_status_if status (.clk(clk));
  afl_tbl_wr_if tbl (.clk(clk));
  afl_stream_if #(.T(afl_src_quad_t)) quad_in (.clk(clk));
  afl_stream_if #(.T(afl_quad_pix_t)) quad_out (.clk(clk));

  afl_in_color u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .quad_in (quad_in),
      .quad_out(quad_out),
      .tbl     (tbl),
      .status  (status)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "tb_afl_in_color: watchdog expired");
  end

  afl_quad_pix_t expected[$];
  int errors;
  int checked;
  int ready_percent;

  function automatic afl_quad_pix_t predict(input afl_quad_pix_t item);
    afl_quad_pix_t result;
    result = item;
    if (cfg.cfg.slot[item.quad.slot].fmt.pixel_format != FMT_FP16_RGBA) begin
      for (int i = 0; i < PPC; i++) begin
        for (int c = 0; c < 4; c++) begin
          result.pixel[i][c] = from_u16(item.pixel[i][c]);
        end
      end
    end
    return result;
  endfunction

  always @(negedge clk) begin
    quad_out.ready = $urandom_range(0, 99) < ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && quad_out.valid && quad_out.ready) begin
      if (expected.size() == 0) begin
        errors++;
        $error("in_color: unexpected output");
      end else begin
        afl_quad_pix_t want;
        want = expected.pop_front();
        checked++;
        if (quad_out.data !== want) begin
          errors++;
          if (errors < 10) begin
            $error("in_color: got %h, expected %h", quad_out.data, want);
          end
        end
      end
    end
    if (rst_n && (status.warn_fitp_csc0 != '0 || status.warn_bitp_csc1 != '0)) begin
      errors++;
      $error("in_color: warning raised by a bypassed stage");
    end
  end

  initial begin
    errors = 0;
    checked = 0;
    ready_percent = 100;
    quad_in.valid = 1'b0;
    quad_in.data = '0;
    tbl.valid = 1'b0;
    tbl.table_id = TABLE_EOTF;
    tbl.slot = '0;
    tbl.header = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    cfg.cfg = '0;
    cfg.job_start = 1'b0;
    cfg.job_active = 1'b0;
    cfg.stop = 1'b0;
    cfg.surface_id = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg.cfg.slot[s].fmt.pixel_format = s % 2 == 0 ? FMT_A8R8G8B8 : FMT_FP16_RGBA;
      cfg.cfg.slot[s].ctrl = afl_slot_ctrl_t'($urandom());
      cfg.cfg.slot[s].ctrl.fmt_mat_en = 1'b0;
      cfg.cfg.slot[s].ctrl.eotf_en = 1'b0;
      cfg.cfg.slot[s].ctrl.fitp_csc0_en = 1'b0;
      cfg.cfg.slot[s].ctrl.fitp_lut_en = 1'b0;
      cfg.cfg.slot[s].ctrl.fitp_csc1_en = 1'b0;
      cfg.cfg.slot[s].ctrl.tone_map_en = 1'b0;
      cfg.cfg.slot[s].ctrl.bitp_csc0_en = 1'b0;
      cfg.cfg.slot[s].ctrl.bitp_lut_en = 1'b0;
      cfg.cfg.slot[s].ctrl.bitp_csc1_en = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < Quads; n++) begin
      afl_quad_pix_t item;
      afl_src_quad_t wide;
      if (n == Quads / 2) begin
        ready_percent = 60;
      end
      for (int w = 0; w < $bits(afl_quad_pix_t); w += 32) begin
        item[w+:32] = $urandom();
      end
      item.quad.slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
      if (n < 65536 / (4 * PPC)) begin
        item.quad.slot = '0;
        for (int i = 0; i < PPC; i++) begin
          for (int c = 0; c < 4; c++) begin
            item.pixel[i][c] = 16'((n * PPC + i) * 4 + c);
          end
        end
      end
      wide.quad = item.quad;
      for (int i = 0; i < PPC; i++) begin
        wide.pixel[i] = src_pixel_widen(item.pixel[i]);
      end
      @(negedge clk);
      quad_in.valid = $urandom_range(0, 9) != 0;
      quad_in.data  = wide;
      while (!quad_in.valid) begin
        @(negedge clk);
        quad_in.valid = $urandom_range(0, 9) != 0;
      end
      expected.push_back(predict(item));
      @(posedge clk);
      while (!quad_in.ready) @(posedge clk);
    end
    @(negedge clk);
    quad_in.valid = 1'b0;
    while (expected.size() != 0) @(posedge clk);

    if (errors != 0) begin
      $fatal(1, "tb_afl_in_color: %0d errors", errors);
    end
    $display("in_color: %0d quads checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
