rtl/pkg/afl_pkg.sv
rtl/if/afl_cfg_if.sv
rtl/if/afl_status_if.sv
rtl/if/afl_wr_client_if.sv
-f dv/unit/common/afl_common_sim.f
rtl/wr_dma/afl_wr_dma_pkg.sv
rtl/wr_dma/afl_wr_gather.sv
rtl/wr_dma/afl_wr_fence.sv
rtl/wr_dma/afl_wr_issue.sv
rtl/wr_dma/afl_wr_wsend.sv
rtl/wr_dma/afl_wr_dma.sv
rtl/wr_dma/afl_wr_dma_chk.sv
rtl/wr_dma/afl_wr_dma_bind.sv
dv/unit/wr_dma/tb_afl_wr_dma.sv
