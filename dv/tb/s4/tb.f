-f rtl/common/common.f
-f rtl/cavlc/cavlc.f
-f rtl/bsw/bsw.f
-f rtl/wdma/wdma.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_cavlc_chk.sv
dv/checkers/gv_cavlc_bind.sv
dv/checkers/gv_bsw_chk.sv
dv/checkers/gv_bsw_bind.sv
dv/checkers/gv_bsw_stage_chk.sv
dv/checkers/gv_bsw_stage_bind.sv
dv/checkers/gv_axi_wr_chk.sv
dv/checkers/gv_wdma_chk.sv
dv/checkers/gv_wdma_bind.sv
dv/common/gv_tb_pkg.sv
dv/common/gv_axi_mem.sv
dv/common/gv_axi_wr_mem.sv
dv/common/gv_cavlc_syn_pkg.sv
dv/tb/s4/tb_s4.sv
dv/model/gv_cavlc_model.c
dv/tb/s4/tb_s4_io.c
