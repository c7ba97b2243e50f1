// Test classes selected with +test=NAME
`timescale 1ps / 1ps
package afl_tests_pkg;

  import afl_tb_params_pkg::*;
  import afl_tb_pkg::*;

`ifdef AFL_ENV_SELFTEST
  `include "afl_env_selftest_test.svh"
`else
  import afl_regmap_pkg::*;
  import afl_model_pkg::*;

  typedef class afl_job_coverage;

  `include "afl_vpp_test.svh"
  `include "afl_model_selftest.svh"
  `include "afl_blit_tests.svh"
  `include "afl_error_tests.svh"
  `include "afl_reset_tests.svh"
  `include "afl_review_tests.svh"
  `include "afl_tnr_tests.svh"
  `include "afl_tnr_model_tests.svh"
  `include "afl_color_tests.svh"
  `include "afl_tnr_option_tests.svh"
  `include "afl_tnr_format_tests.svh"
  `include "afl_yuv_tests.svh"
  `include "afl_scale_tests.svh"
  `include "afl_warp_tests.svh"
  `include "afl_yuv_smoke_tests.svh"
  `include "afl_bandwidth_tests.svh"
  `include "afl_tap10_tests.svh"
  `include "afl_yuv_filter_tests.svh"
  `include "afl_out_tests.svh"
  `include "afl_color_direct_tests.svh"
  `include "afl_config_check_tests.svh"
  `include "afl_sweep_tests.svh"
  `include "afl_strip_tests.svh"
  `include "afl_strip_case_tests.svh"
  `include "afl_strip_review_tests.svh"
  `include "afl_strip_fp16_tests.svh"
  `include "afl_moment_tests.svh"
  `include "afl_unit_cover_tests.svh"
  `include "afl_bus_order_tests.svh"
  `include "afl_job_coverage.svh"
`endif

  function automatic void afl_register_tests();
`ifdef AFL_ENV_SELFTEST
    `AFL_ADD_TEST(afl_env_selftest_test)
`else
    `AFL_ADD_TEST(afl_model_selftest)
    `AFL_ADD_TEST(afl_tnr_copy_test)
    `AFL_ADD_TEST(afl_tnr_transpose_test)
    `AFL_ADD_TEST(afl_tnr_perf_test)
    `AFL_ADD_TEST(afl_tnr_abort_errors_test)
    `AFL_ADD_TEST(afl_tnr_reset_test)
    `AFL_ADD_TEST(afl_tnr_config_test)
    `AFL_ADD_TEST(afl_tnr_model_chain_test)
    `AFL_ADD_TEST(afl_tnr_model_transpose_test)
    `AFL_ADD_TEST(afl_tnr_option_chain_test)
    `AFL_ADD_TEST(afl_tnr_power_save_test)
    `AFL_ADD_TEST(afl_tnr_legacy_test)
    `AFL_ADD_TEST(afl_tnr_alpha_smooth_test)
    `AFL_ADD_TEST(afl_tnr_fast_recover_test)
    `AFL_ADD_TEST(afl_tnr_output_color_test)
    `AFL_ADD_TEST(afl_tnr_format_chain_test)
    `AFL_ADD_TEST(afl_tnr_format_stochastic_test)
    `AFL_ADD_TEST(afl_tnr_format_all_test)
    `AFL_ADD_TEST(afl_tnr_perf_nv12_test)
    `AFL_ADD_TEST(afl_tnr_format_errors_test)
    `AFL_ADD_TEST(afl_tnr_format_config_test)
    `AFL_ADD_TEST(afl_blit_1layer_test)
    `AFL_ADD_TEST(afl_blit_row_test)
    `AFL_ADD_TEST(afl_blit_layers_test)
    `AFL_ADD_TEST(afl_blit_subframe_test)
    `AFL_ADD_TEST(afl_blit_small_slots_test)
    `AFL_ADD_TEST(afl_back_to_back_test)
    `AFL_ADD_TEST(afl_doorbell_full_test)
    `AFL_ADD_TEST(afl_config_errors_test)
    `AFL_ADD_TEST(afl_abort_test)
    `AFL_ADD_TEST(afl_queue_status_test)
    `AFL_ADD_TEST(afl_bus_error_read_test)
    `AFL_ADD_TEST(afl_bus_error_write_test)
    `AFL_ADD_TEST(afl_desc_error_queued_test)
    `AFL_ADD_TEST(afl_reset_idle_test)
    `AFL_ADD_TEST(afl_reset_known_test)
    `AFL_ADD_TEST(afl_reset_traffic_test)
    `AFL_ADD_TEST(afl_random_init_test)
    `AFL_ADD_TEST(afl_fp16_specials_test)
    `AFL_ADD_TEST(afl_perf_4layer_test)
    `AFL_ADD_TEST(afl_scoreboard_selfcheck_test)
    `AFL_ADD_TEST(afl_shared_surface_sizes_test)
    `AFL_ADD_TEST(afl_abort_mid_tile_test)
    `AFL_ADD_TEST(afl_bus_error_mid_tile_test)
    `AFL_ADD_TEST(afl_plane_4k_straddle_test)
    `AFL_ADD_TEST(afl_queued_config_error_order_test)
    `AFL_ADD_TEST(afl_abort_idle_test)
    `AFL_ADD_TEST(afl_report_queue_test)
    `AFL_ADD_TEST(afl_color_model_selftest)
    `AFL_ADD_TEST(afl_color_random_test)
    `AFL_ADD_TEST(afl_color_accuracy_test)
    `AFL_ADD_TEST(afl_color_lut_corners_test)
    `AFL_ADD_TEST(afl_color_overflow_test)
    `AFL_ADD_TEST(afl_color_curve_change_test)
    `AFL_ADD_TEST(afl_color_table_abort_test)
    `AFL_ADD_TEST(afl_color_table_error_test)
    `AFL_ADD_TEST(afl_table_error_stop_test)
    `AFL_ADD_TEST(afl_table_abort_stop_test)
    `AFL_ADD_TEST(afl_write_order_stall_test)
    `AFL_ADD_TEST(afl_color_curves_4layer_test)
    `AFL_ADD_TEST(afl_color_stage_ladder_test)
    `AFL_ADD_TEST(afl_color_eotf_points_test)
    `AFL_ADD_TEST(afl_yuv_formats_test)
    `AFL_ADD_TEST(afl_yuv_partial_420_test)
    `AFL_ADD_TEST(afl_yuv_config_errors_test)
    `AFL_ADD_TEST(afl_yuv_perf_4layer_test)
    `AFL_ADD_TEST(afl_model_warp_selftest)
    `AFL_ADD_TEST(afl_scale_taps_test)
    `AFL_ADD_TEST(afl_scale_transpose_test)
    `AFL_ADD_TEST(afl_scale_fp16_test)
    `AFL_ADD_TEST(afl_scale_conv_test)
    `AFL_ADD_TEST(afl_scale_bypass_test)
    `AFL_ADD_TEST(afl_perf_scale_test)
    `AFL_ADD_TEST(afl_warp_affine_test)
    `AFL_ADD_TEST(afl_warp_fp16_test)
    `AFL_ADD_TEST(afl_warp_perspective_test)
    `AFL_ADD_TEST(afl_warp_invalid_test)
    `AFL_ADD_TEST(afl_warp_edge_modes_test)
    `AFL_ADD_TEST(afl_warp_mesh_test)
    `AFL_ADD_TEST(afl_warp_mesh_wide_test)
    `AFL_ADD_TEST(afl_warp_mesh_errors_test)
    `AFL_ADD_TEST(afl_fill_edges_test)
    `AFL_ADD_TEST(afl_bus_moments_test)
    `AFL_ADD_TEST(afl_tnr_moments_test)
    `AFL_ADD_TEST(afl_mesh_moments_test)
    `AFL_ADD_TEST(afl_perf_warp_test)
    `AFL_ADD_TEST(afl_cache_one_way_test)
    `AFL_ADD_TEST(afl_perf_warp_yuv_test)
    `AFL_ADD_TEST(afl_scale_one_test)
    `AFL_ADD_TEST(afl_warp_one_test)
    `AFL_ADD_TEST(afl_yuv_smoke_test)
    `AFL_ADD_TEST(afl_perf_yuv_4layer_test)
    `AFL_ADD_TEST(afl_yuv_config_test)
    `AFL_ADD_TEST(afl_perf_shapes_test)
    `AFL_ADD_TEST(afl_tap10_scale_test)
    `AFL_ADD_TEST(afl_tap10_orient_test)
    `AFL_ADD_TEST(afl_tap10_override_test)
    `AFL_ADD_TEST(afl_tap10_edges_test)
    `AFL_ADD_TEST(afl_tap10_fp16_test)
    `AFL_ADD_TEST(afl_perf_tap10_test)
    `AFL_ADD_TEST(afl_yuv_poly_test)
    `AFL_ADD_TEST(afl_yuv_conv_bypass_test)
    `AFL_ADD_TEST(afl_yuv_warp_test)
    `AFL_ADD_TEST(afl_yuv_warp_bypass_test)
    `AFL_ADD_TEST(afl_yuv_warp_planar_test)
    `AFL_ADD_TEST(afl_out_formats_test)
    `AFL_ADD_TEST(afl_out_flip_transpose_test)
    `AFL_ADD_TEST(afl_out_stochastic_test)
    `AFL_ADD_TEST(afl_out_partial_test)
    `AFL_ADD_TEST(afl_out_yuv_ffmpeg_test)
    `AFL_ADD_TEST(afl_out_write_weights_test)
    `AFL_ADD_TEST(afl_out_config_test)
    `AFL_ADD_TEST(afl_color_direct_model_test)
    `AFL_ADD_TEST(afl_color_direct_random_test)
    `AFL_ADD_TEST(afl_color_direct_corners_test)
    `AFL_ADD_TEST(afl_color_noise_threshold_test)
    `AFL_ADD_TEST(afl_color_out_u16_test)
    `AFL_ADD_TEST(afl_color_direct_config_test)
    `AFL_ADD_TEST(afl_color_u16_tnr_test)
    `AFL_ADD_TEST(afl_color_oetf_mirror_test)
    `AFL_ADD_TEST(afl_color_direct_tables_test)
    `AFL_ADD_TEST(afl_color_nan_payload_test)
    `AFL_ADD_TEST(afl_config_checks_test)
    `AFL_ADD_TEST(afl_config_reserved_test)
    `AFL_ADD_TEST(afl_filter_sweep_test)
    `AFL_ADD_TEST(afl_strip_model_test)
    `AFL_ADD_TEST(afl_strip_random_test)
    `AFL_ADD_TEST(afl_strip_fp16_test)
    `AFL_ADD_TEST(afl_strip_back_to_back_test)
    `AFL_ADD_TEST(afl_strip_abort_error_test)
    `AFL_ADD_TEST(afl_strip_reset_test)
    `AFL_ADD_TEST(afl_strip_yuv_test)
    `AFL_ADD_TEST(afl_perf_strip_4layer_test)
    `AFL_ADD_TEST(afl_perf_strip_transpose_test)
    `AFL_ADD_TEST(afl_perf_strip_down_test)
    `AFL_ADD_TEST(afl_perf_strip_yuv_test)
    `AFL_ADD_TEST(afl_strip_phase_sets_test)
    `AFL_ADD_TEST(afl_strip_plane_edges_test)
    `AFL_ADD_TEST(afl_strip_boxes_test)
    `AFL_ADD_TEST(afl_strip_mixed_paths_test)
    `AFL_ADD_TEST(afl_strip_abort_mixed_test)
    `AFL_ADD_TEST(afl_strip_far_window_test)
    `AFL_ADD_TEST(afl_strip_yuv_edges_test)
    `AFL_ADD_TEST(afl_strip_fp16_untapped_test)
    `AFL_ADD_TEST(afl_strip_fp16_reach_test)
    `AFL_ADD_TEST(afl_perf_scale_narrow_test)
    `AFL_ADD_TEST(afl_cover_tnr_test)
    `AFL_ADD_TEST(afl_cover_frontend_test)
    `AFL_ADD_TEST(afl_cover_sched_test)
    `AFL_ADD_TEST(afl_cover_wr_dma_test)
    `AFL_ADD_TEST(afl_unpack_widen_saturate_test)
`endif
  endfunction

endpackage
