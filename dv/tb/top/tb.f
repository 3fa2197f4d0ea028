-f rtl/gv_venc.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_apb_chk.sv
dv/checkers/gv_regs_chk.sv
dv/checkers/gv_regs_bind.sv
dv/checkers/gv_axi_rd_chk.sv
dv/checkers/gv_rdma_chk.sv
dv/checkers/gv_rdma_bind.sv
dv/checkers/gv_axi_wr_chk.sv
dv/checkers/gv_wdma_chk.sv
dv/checkers/gv_wdma_bind.sv
dv/common/gv_axi_mem.sv
dv/common/gv_apb_bfm.sv
dv/tb/top/tb_top.sv
