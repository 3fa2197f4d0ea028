-f rtl/common/common.f
-f rtl/rdma/rdma.f
dv/common/gv_tb_pkg.sv
dv/common/gv_axi_mem.sv
dv/common/gv_axi_rd_mem.sv
dv/checkers/gv_axi_rd_chk.sv
dv/checkers/gv_rdma_chk.sv
dv/checkers/gv_rdma_bind.sv
dv/tb/rdma/tb_rdma.sv
