-f rtl/common/common.f
-f rtl/wdma/wdma.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_axi_wr_chk.sv
dv/checkers/gv_wdma_chk.sv
dv/checkers/gv_wdma_bind.sv
dv/common/gv_tb_pkg.sv
dv/common/gv_axi_mem.sv
dv/common/gv_axi_wr_mem.sv
dv/tb/wdma/tb_wdma_client.sv
dv/tb/wdma/tb_wdma.sv
