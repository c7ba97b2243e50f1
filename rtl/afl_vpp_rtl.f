// Aflao-VPP RTL sources shared by both builds (synthesis view: no models, checkers or binds)
rtl/pkg/afl_pkg.sv
rtl/common/fp16/afl_fp16_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/geom/afl_src_pkg.sv
rtl/resampler/afl_rsmp_coef_pkg.sv
rtl/resampler/afl_rsmp_pkg.sv
rtl/geom/afl_geom_pkg.sv
rtl/unpack/afl_cups_pkg.sv
rtl/cache/afl_cache_pkg.sv
rtl/frontend/afl_fe_pkg.sv
rtl/wr_dma/afl_wr_dma_pkg.sv
rtl/out_color/afl_out_pkg.sv
rtl/tnr/afl_tnr_pkg.sv
rtl/blender/afl_blender_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_fill_if.sv
rtl/if/afl_rd_client_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_stream_if.sv
rtl/if/afl_tbl_wr_if.sv
rtl/if/afl_wr_client_if.sv
rtl/common/afl_arb_rr.sv
rtl/common/afl_arb_wrr.sv
rtl/common/afl_fifo.sv
rtl/common/afl_onehot_enc.sv
rtl/common/afl_recip_seed.sv
rtl/common/afl_mul.sv
rtl/common/afl_recip.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_ram_1r1w.sv
rtl/common/afl_ram_sp.sv
rtl/common/afl_ram_nr1w.sv
rtl/common/afl_skid.sv
rtl/common/afl_delay.sv
rtl/common/afl_delay_ram.sv
rtl/common/fp16/afl_fp16_class.sv
rtl/common/fp16/afl_fp16_dot2.sv
rtl/common/fp16/afl_fp16_from_u16.sv
rtl/common/fp16/afl_fp16_from_u1p16.sv
rtl/common/fp16/afl_fp16_to_u1p16.sv
rtl/common/fp16/afl_u1p16_mul.sv
rtl/common/fp16/afl_fp16_from_code.sv
rtl/common/color/afl_mat34_fixed.sv
rtl/common/color/afl_mat34_float.sv
rtl/common/color/afl_lut_lane.sv
rtl/common/color/afl_lut_bank.sv
rtl/common/color/afl_lut_capture.sv
rtl/common/color/afl_lut_table.sv
rtl/common/color/afl_quotient.sv
rtl/frontend/afl_fe_apb_regs.sv
rtl/frontend/afl_fe_cfg_check.sv
rtl/frontend/afl_fe_doorbell.sv
rtl/frontend/afl_fe_job_ctrl.sv
rtl/frontend/afl_fe_reader.sv
rtl/frontend/afl_fe_surface_ids.sv
rtl/frontend/afl_fe_table_loader.sv
rtl/frontend/afl_job_frontend.sv
rtl/sched/afl_sched_walk.sv
rtl/sched/afl_tile_sched.sv
rtl/geom/afl_geom.sv
rtl/geom/afl_geom_fp.sv
rtl/geom/afl_geom_split.sv
rtl/geom/afl_geom_items.sv
rtl/geom/afl_geom_req_merge.sv
rtl/geom/afl_geom_setup.sv
rtl/geom/afl_geom_walk.sv
rtl/geom/afl_geom_strip_walk.sv
rtl/geom/afl_geom_persp_lane.sv
rtl/geom/afl_geom_persp.sv
rtl/geom/afl_geom_mesh_map.sv
rtl/geom/afl_geom_mesh_fetch.sv
rtl/geom/afl_geom_mesh.sv
rtl/geom/afl_geom_warp.sv
rtl/geom/afl_geom_planes.sv
rtl/cache/afl_cache_addr.sv
rtl/cache/afl_cache_data.sv
rtl/cache/afl_cache_fill_buf.sv
rtl/cache/afl_cache_fill_req.sv
rtl/cache/afl_cache_latency_fifo.sv
rtl/cache/afl_cache_tags.sv
rtl/cache/afl_cache_ways.sv
rtl/cache/afl_src_cache.sv
rtl/rd_dma/afl_rd_dma.sv
rtl/rd_dma/afl_rd_tracker.sv
rtl/unpack/afl_cups.sv
rtl/unpack/afl_cups_axes.sv
rtl/unpack/afl_cups_plan.sv
rtl/unpack/afl_cups_row.sv
rtl/unpack/afl_cups_window.sv
rtl/unpack/afl_unpack_cups.sv
rtl/unpack/afl_unpack_fmt.sv
rtl/resampler/afl_resampler.sv
rtl/resampler/afl_rsmp_coef.sv
rtl/resampler/afl_rsmp_dot.sv
rtl/resampler/afl_rsmp_round.sv
rtl/resampler/afl_rsmp_block.sv
rtl/resampler/afl_rsmp_setup.sv
rtl/resampler/afl_rsmp_taps.sv
rtl/resampler/afl_rsmp_horiz.sv
rtl/resampler/afl_rsmp_strip.sv
rtl/resampler/afl_rsmp_phase_coef.sv
rtl/resampler/afl_rsmp_strip_path.sv
rtl/resampler/afl_rsmp_expand.sv
rtl/in_color/afl_in_color.sv
rtl/in_color/afl_in_color_curves.sv
rtl/in_color/afl_in_color_delay.sv
rtl/in_color/afl_in_color_stage.sv
rtl/in_color/afl_in_color_tone.sv
rtl/in_color/afl_in_color_tone_setup.sv
rtl/blender/afl_blender.sv
rtl/blender/afl_blender_acc.sv
rtl/blender/afl_blender_drain.sv
rtl/blender/afl_blender_lane.sv
rtl/out_color/afl_out_addr.sv
rtl/out_color/afl_out_chroma.sv
rtl/out_color/afl_out_clamp.sv
rtl/out_color/afl_out_color.sv
rtl/out_color/afl_out_emit.sv
rtl/out_color/afl_out_ocsc0.sv
rtl/out_color/afl_out_ocsc1.sv
rtl/out_color/afl_out_oetf.sv
rtl/out_color/afl_out_pack.sv
rtl/out_color/afl_out_quantize.sv
rtl/out_color/afl_out_dither.sv
rtl/tnr/afl_tnr_rd_rows.sv
rtl/tnr/afl_tnr_fetch.sv
rtl/tnr/afl_tnr_intake.sv
rtl/tnr/afl_tnr_window.sv
rtl/tnr/afl_tnr_walk.sv
rtl/tnr/afl_tnr_sad.sv
rtl/tnr/afl_tnr_alpha.sv
rtl/tnr/afl_tnr_bilateral.sv
rtl/tnr/afl_tnr_blend.sv
rtl/tnr/afl_tnr_core.sv
rtl/tnr/afl_tnr_pack.sv
rtl/tnr/afl_tnr_format.sv
rtl/tnr/afl_tnr_writer.sv
rtl/tnr/afl_tnr.sv
rtl/wr_dma/afl_wr_dma.sv
rtl/wr_dma/afl_wr_fence.sv
rtl/wr_dma/afl_wr_gather.sv
rtl/wr_dma/afl_wr_issue.sv
rtl/wr_dma/afl_wr_wsend.sv
rtl/top/afl_tnr_tieoff.sv
rtl/top/afl_vpp_top.sv
