rtl/pkg/afl_pkg.sv
dv/env/afl_regmap_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_rd_client_if.sv
rtl/if/afl_tbl_wr_if.sv
rtl/common/macros/afl_macro_1r1w_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/afl_ram_pkg.sv
rtl/common/afl_ram_1r1w.sv
rtl/common/afl_fifo.sv
rtl/frontend/afl_fe_pkg.sv
rtl/common/color/afl_color_pkg.sv
rtl/out_color/afl_out_pkg.sv
rtl/tnr/afl_tnr_pkg.sv
rtl/frontend/afl_fe_apb_regs.sv
rtl/frontend/afl_fe_doorbell.sv
rtl/frontend/afl_fe_reader.sv
rtl/frontend/afl_fe_table_loader.sv
rtl/frontend/afl_fe_cfg_check.sv
rtl/frontend/afl_fe_surface_ids.sv
rtl/frontend/afl_fe_job_ctrl.sv
rtl/frontend/afl_job_frontend.sv
rtl/frontend/afl_job_frontend_chk.sv
rtl/frontend/afl_frontend_bind.sv
dv/unit/frontend/tb_afl_job_frontend.sv
