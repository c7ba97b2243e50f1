// Bound assertion checkers (simulation only)
rtl/common/afl_arb_chk.sv
rtl/common/afl_arb_wrr_chk.sv
rtl/common/afl_fifo_chk.sv
rtl/common/afl_ram_1r1w_chk.sv
rtl/common/afl_delay_ram_chk.sv
rtl/common/afl_skid_chk.sv
rtl/frontend/afl_job_frontend_chk.sv
rtl/sched/afl_tile_sched_chk.sv
rtl/geom/afl_geom_chk.sv
rtl/geom/afl_geom_strip_walk_chk.sv
rtl/geom/afl_geom_planes_chk.sv
rtl/cache/afl_src_cache_chk.sv
rtl/rd_dma/afl_rd_dma_chk.sv
rtl/unpack/afl_unpack_cups_chk.sv
rtl/resampler/afl_resampler_chk.sv
rtl/resampler/afl_rsmp_horiz_chk.sv
rtl/resampler/afl_rsmp_strip_chk.sv
rtl/resampler/afl_rsmp_strip_path_chk.sv
rtl/in_color/afl_in_color_chk.sv
rtl/blender/afl_blender_chk.sv
rtl/out_color/afl_out_color_chk.sv
rtl/out_color/afl_out_chroma_chk.sv
rtl/tnr/afl_tnr_chk.sv
rtl/wr_dma/afl_wr_dma_chk.sv
rtl/common/afl_common_bind.sv
rtl/frontend/afl_frontend_bind.sv
rtl/sched/afl_sched_bind.sv
rtl/geom/afl_geom_bind.sv
rtl/geom/afl_geom_strip_walk_bind.sv
rtl/geom/afl_geom_planes_bind.sv
rtl/cache/afl_cache_bind.sv
rtl/rd_dma/afl_rd_dma_bind.sv
rtl/unpack/afl_unpack_bind.sv
rtl/resampler/afl_resampler_bind.sv
rtl/resampler/afl_rsmp_horiz_bind.sv
rtl/resampler/afl_rsmp_strip_bind.sv
rtl/resampler/afl_rsmp_strip_path_bind.sv
rtl/in_color/afl_in_color_bind.sv
rtl/blender/afl_blender_bind.sv
rtl/out_color/afl_out_color_bind.sv
rtl/tnr/afl_tnr_bind.sv
rtl/wr_dma/afl_wr_dma_bind.sv
