-f rtl/common/common.f
-f rtl/rdma/rdma.f
-f rtl/buf/buf.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_axi_rd_chk.sv
dv/checkers/gv_rdma_chk.sv
dv/checkers/gv_rdma_bind.sv
dv/checkers/gv_recq_chk.sv
dv/checkers/gv_recq_bind.sv
dv/checkers/gv_rowbuf_chk.sv
dv/checkers/gv_rowbuf_bind.sv
dv/common/gv_tb_pkg.sv
dv/common/gv_axi_mem.sv
dv/common/gv_axi_rd_mem.sv
dv/tb/recq/tb_recq.sv
