-f rtl/common/common.f
-f rtl/rdma/rdma.f
-f rtl/refwin/refwin.f
dv/common/gv_tb_pkg.sv
dv/common/gv_axi_mem.sv
dv/common/gv_axi_rd_mem.sv
dv/checkers/gv_axi_rd_chk.sv
dv/checkers/gv_rdma_chk.sv
dv/checkers/gv_rdma_bind.sv
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_refwin_chk.sv
dv/checkers/gv_refwin_bind.sv
dv/tb/refwin/tb_refwin.sv
