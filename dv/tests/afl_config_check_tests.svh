// Configuration checks that no other test reaches: sub-frame, clear rectangle, FP16 filter

class afl_config_checks_test extends afl_vpp_test;
  function new(string test_name = "config_checks");
    super.new(test_name);
    watchdog_cycles = 3000000;
  endfunction

  function afl_job base_job(string job_name);
    afl_job job = new_job(job_name);
    job.make_copy(24, 8);
    job.make_layer(1, FMT_A8B8G8R8, 24, 8, 0, 0, 0, 0, 24, 8);
    return job;
  endfunction

  // The job must end in a configuration error with `code`, reading no pixel and writing nothing
  task run_case(string case_name, bit [7:0] code, bit check_slot, bit [2:0] slot);
    afl_job job = base_job(case_name);
    case (case_name)
      "sub-frame out of order": begin
        job.subframe_en = 1'b1;
        job.subframe_left = 16'd12;
        job.subframe_right = 16'd4;
        job.subframe_top = 16'd0;
        job.subframe_bottom = 16'd8;
      end
      "sub-frame outside target": begin
        job.set_target(0, 0, 16, 8);
        job.subframe_en = 1'b1;
        job.subframe_left = 16'd8;
        job.subframe_right = 16'd20;
        job.subframe_top = 16'd0;
        job.subframe_bottom = 16'd8;
      end
      "clear rectangle out of order": begin
        job.set_clear(2, 10, 2, 6, 6);
        job.slots[1].clear_mask = 8'h04;
      end
      "FP16 source with the YUV matrix": begin
        job.make_layer(1, FMT_RGBA16F, 24, 8, 0, 0, 0, 0, 24, 8);
        job.slots[1].color.fmt_mat_en = 1'b1;
      end
      default: afl_log::error(name, {"no case ", case_name});
    endcase
    job.place(heap);
    job.load(sb.image);
    job.add_descriptor_guard(env.mem);
    job.print();
    ring(job);
    check_report(job, END_CONFIG, code, check_slot, slot, check_slot);
    env.mem.wait_idle(10000);
    check_irq(IRQ_ERROR);
    sb.check(job.name);
    run_small_job({"after ", case_name});
  endtask

  virtual task run();
    run_case("sub-frame out of order", ERR_SUBFRAME_RECT, 1'b0, 3'd0);
    run_case("sub-frame outside target", ERR_SUBFRAME_RECT, 1'b0, 3'd0);
    run_case("clear rectangle out of order", ERR_CLEAR_RECT, 1'b0, 3'd0);
    run_case("FP16 source with the YUV matrix", ERR_FP16_FILTER, 1'b1, 3'd1);
  endtask
endclass

// Reserved codes outside the YUV, colour and output tests, the colour chain rules, an FP16
// source with the EOTF and a step past 4:1
class afl_config_reserved_test extends afl_config_checks_test;
  function new();
    super.new("config_reserved");
  endfunction

  // Slot 1 of the base job, or the job, gets one fault
  task run_reserved(string case_name, bit [7:0] code, bit check_slot);
    afl_job job = base_job(case_name);
    afl_slot_cfg slot = job.slots[1];
    case (case_name)
      "geometry mode 0": slot.geo_mode = 2'd0;
      "filter mode 3": begin
        slot.filter_bypass = 1'b0;
        slot.filter_mode = 2'd3;
      end
      "slot FP16 mode 3": slot.fp16_mode = 2'd3;
      "bit pad 3": slot.bit_pad_mode = 2'd3;
      "source colour factor 5": slot.src_fact_c = 3'd5;
      "destination colour factor 7": slot.dst_fact_c = 3'd7;
      "source alpha factor 4": slot.src_fact_a = 3'd4;
      "destination alpha factor 7": slot.dst_fact_a = 3'd7;
      "EOTF LUT mode 3": begin
        slot.color.eotf_en = 1'b1;
        slot.color.eotf_lut_mode = 2'd3;
      end
      "alpha fill 3": job.alpha_fill_mode = 3'd3;
      "alpha fill 6": job.alpha_fill_mode = 3'd6;
      "alpha fill 7": job.alpha_fill_mode = 3'd7;
      "output FP16 mode 3": job.out_fp16_mode = 2'd3;
      "output hub 1": job.color.source = 3'd1;
      "output hub 4": job.color.source = 3'd4;
      "output hub 7": job.color.source = 3'd7;
      "OETF LUT mode 2": begin
        job.color.oetf_en = 1'b1;
        job.color.oetf_lut_mode = 2'd2;
        job.color.source = OUTHUB_OETF;
      end
      "job code before slot code": begin
        job.alpha_fill_mode = 3'd7;
        slot.geo_mode = 2'd0;
      end
      "tone map without PQ": slot.color.tone_map_en = 1'b1;
      "ICtCp matrix without PQ": slot.color.fitp_csc1_en = 1'b1;
      "inverse PQ without PQ": slot.color.bitp_lut_en = 1'b1;
      "PQ without inverse PQ": slot.color.fitp_lut_en = 1'b1;
      "OCSC1 without OETF": job.color.ocsc1_en = 1'b1;
      "FP16 output from the OETF": begin
        job.out_format = FMT_RGBA16F;
        job.color.oetf_en = 1'b1;
        job.color.source = OUTHUB_OETF;
      end
      "FP16 source with the EOTF": begin
        job.make_layer(1, FMT_RGBA16F, 24, 8, 0, 0, 0, 0, 24, 8);
        job.slots[1].color.eotf_en = 1'b1;
      end
      "step past 4:1": slot.step_x = 32'h4_0001;
      default: afl_log::error(name, {"no case ", case_name});
    endcase
    job.place(heap);
    run_config_error(job, code, check_slot, check_slot ? 3'd1 : 3'd0, 1'b1);
    run_small_job({"after ", case_name});
  endtask

  virtual task run();
    run_reserved("geometry mode 0", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("filter mode 3", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("slot FP16 mode 3", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("bit pad 3", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("source colour factor 5", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("destination colour factor 7", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("source alpha factor 4", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("destination alpha factor 7", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("EOTF LUT mode 3", ERR_RESERVED_ENUM, 1'b1);
    run_reserved("alpha fill 3", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("alpha fill 6", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("alpha fill 7", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("output FP16 mode 3", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("output hub 1", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("output hub 4", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("output hub 7", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("OETF LUT mode 2", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("job code before slot code", ERR_RESERVED_ENUM, 1'b0);
    run_reserved("tone map without PQ", ERR_COLOR_CHAIN, 1'b1);
    run_reserved("ICtCp matrix without PQ", ERR_COLOR_CHAIN, 1'b1);
    run_reserved("inverse PQ without PQ", ERR_COLOR_CHAIN, 1'b1);
    run_reserved("PQ without inverse PQ", ERR_COLOR_CHAIN, 1'b1);
    run_reserved("OCSC1 without OETF", ERR_COLOR_CHAIN, 1'b0);
    run_reserved("FP16 output from the OETF", ERR_COLOR_CHAIN, 1'b0);
    run_reserved("FP16 source with the EOTF", ERR_FP16_FILTER, 1'b1);
    run_reserved("step past 4:1", ERR_SCALE_STEP, 1'b1);
  endtask
endclass
