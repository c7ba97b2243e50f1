rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_fill_if.sv
rtl/if/afl_rd_client_if.sv
-f dv/unit/common/afl_common_sim.f
rtl/rd_dma/afl_rd_tracker.sv
rtl/rd_dma/afl_rd_dma.sv
rtl/rd_dma/afl_rd_dma_chk.sv
rtl/rd_dma/afl_rd_dma_bind.sv
dv/unit/rd_dma/tb_afl_rd_dma.sv
