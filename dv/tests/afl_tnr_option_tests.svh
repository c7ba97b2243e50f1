// TNR precision, smoothing and fast-recovery options, and TNR behind the output colour stages

// Chains with the options drawn per frame on images that end in a partial tile
class afl_tnr_option_chain_test extends afl_tnr_model_test;
  function new();
    super.new("tnr_option_chain");
  endfunction

  // The first frame of every chain smooths a varying a0, so both image sides see AlphaSmooth
  virtual function void adjust_settings(afl_tnr_cfg cfg, int unsigned frame);
    if (frame != 0) return;
    cfg.alpha_smooth = 1'b1;
    cfg.spread_alpha();
  endfunction

  virtual task run();
    afl_tnr_cfg::allow_options = 1'b1;
    run_chain("tnr options 130x70", 130, 70, 3, 1'b0);
    run_chain("tnr options 93x45 FP16", 93, 45, 3, 1'b0, FMT_RGBA16F);
    run_chain("tnr options 66x40 A2R10G10B10", 66, 40, 3, 1'b0, FMT_A2R10G10B10);
  endtask
endclass

// One option alone over two short chains, with the settings that let it show
virtual class afl_tnr_one_option_test extends afl_tnr_model_test;

  string option;

  function new(string name, string option);
    super.new(name);
    this.option = option;
  endfunction

  virtual function void adjust_settings(afl_tnr_cfg cfg, int unsigned frame);
    cfg.alpha_smooth = option == "smooth";
    cfg.fast_recover = option == "recover";
    cfg.legacy = option == "legacy";
    cfg.power_save = option == "power save";
    foreach (cfg.recover_lut[i]) cfg.recover_lut[i] = 16'($urandom_range(0, 1100));
    cfg.alpha_blend = 1'b1;
    case (option)
      "smooth": cfg.spread_alpha();
      "recover": begin
        cfg.temp_restrict = 1'b1;
        cfg.inc_cap = $urandom_range(0, 64);
      end
      default:  cfg.beta_blend = 1'b1;
    endcase
  endfunction

  virtual task run();
    run_chain({"tnr ", option, " 100x40"}, 100, 40, 3, 1'b0);
    run_chain({"tnr ", option, " 70x36 FP16"}, 70, 36, 2, 1'b0, FMT_RGBA16F);
  endtask
endclass

class afl_tnr_power_save_test extends afl_tnr_one_option_test;
  function new();
    super.new("tnr_power_save", "power save");
  endfunction
endclass

class afl_tnr_legacy_test extends afl_tnr_one_option_test;
  function new();
    super.new("tnr_legacy", "legacy");
  endfunction
endclass

class afl_tnr_alpha_smooth_test extends afl_tnr_one_option_test;
  function new();
    super.new("tnr_alpha_smooth", "smooth");
  endfunction
endclass

class afl_tnr_fast_recover_test extends afl_tnr_one_option_test;
  function new();
    super.new("tnr_fast_recover", "recover");
  endfunction
endclass

// TNR fed by OCSC0, the OETF or OCSC1 with the output colour stages on
class afl_tnr_output_color_test extends afl_tnr_model_test;
  function new();
    super.new("tnr_output_color");
  endfunction

  // Near-identity OCSC0 with offsets that push some values below zero, all of them finite
  static function void gentle_matrix(output int matrix[12]);
    for (int i = 0; i < 12; i++) begin
      real value = (i % 4 == 3) ? afl_color_stim::random_real(
          -0.3, 0.1
      ) : afl_color_stim::random_real(
          -0.5, 0.5
      );
      if (i % 5 == 0) value += 1.0;
      matrix[i] = afl_color_math::to_s5_16(value);
    end
  endfunction

  // OCSC1 rows whose sums run from below zero to past 1.0, so TNR's clamp of code inputs acts
  static function void mixing_matrix(output int matrix[12]);
    for (int i = 0; i < 12; i++) begin
      real value = (i % 4 == 3) ? afl_color_stim::random_real(
          -0.3, 0.3
      ) : afl_color_stim::random_real(
          -0.6, 0.9
      );
      matrix[i] = afl_color_math::to_s5_16(value);
    end
  endfunction

  virtual function void adjust_job(afl_job job, int unsigned frame);
    afl_out_color color = job.color;
    bit [2:0] hubs[3] = '{OUTHUB_OCSC0, OUTHUB_OETF, OUTHUB_OCSC1};
    color.ocsc0_en = $urandom_range(0, 3) != 0;
    color.oetf_en  = 1'b1;
    color.ocsc1_en = $urandom_range(0, 3) != 0;
    color.source   = hubs[$urandom_range(0, 2)];
    color.clamp_en = $urandom_range(0, 2) == 0;
    for (int c = 0; c < 3; c++) begin
      color.clamp_min[c] = 16'($urandom_range(0, 20000));
      color.clamp_max[c] = 16'($urandom_range(30000, 65535));
    end
    color.oetf_lut_mode = 2'($urandom_range(0, 4) == 0);
    color.oetf_interp = $urandom_range(0, 3) != 0;
    color.oetf_mirror = $urandom_range(0, 1);
    color.oetf_direct_round = $urandom_range(0, 1);
    color.oetf_noise_threshold = $urandom_range(0, 1) ? 6'($urandom()) : 6'd0;
    color.oetf_fp_norm = afl_color_stim::random_norm();
    gentle_matrix(color.ocsc0);
    mixing_matrix(color.ocsc1);
    afl_color_stim::random_curve(color.oetf, 1'b0, 1'b1);
    afl_log::info(name, $sformatf(
                  "%s: OCSC0 %0d OETF %0d mirror %0d OCSC1 %0d output hub %0d clamp %0d",
                  job.name,
                  color.ocsc0_en,
                  color.oetf_en,
                  color.oetf_mirror,
                  color.ocsc1_en,
                  color.source,
                  color.clamp_en
                  ));
  endfunction

  // Mostly OCSC1 or the OETF, now and then OCSC0
  virtual function void adjust_settings(afl_tnr_cfg cfg, int unsigned frame);
    int unsigned draw = $urandom_range(0, 9);
    cfg.src_sel = draw < 2 ? OUTHUB_OCSC0 : draw < 5 ? OUTHUB_OETF : OUTHUB_OCSC1;
  endfunction

  virtual task run();
    afl_tnr_cfg::allow_options = 1'b1;
    run_chain("tnr colour 96x64", 96, 64, 3, 1'b0);
    run_chain("tnr colour 130x40 A2R10G10B10", 130, 40, 3, 1'b0, FMT_A2R10G10B10);
  endtask
endclass
