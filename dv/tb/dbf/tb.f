-f rtl/common/common.f
-f rtl/dbf/dbf.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_dbf_chk.sv
dv/checkers/gv_dbf_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/dbf/tb_dbf.sv
dv/model/gv_dbf_model.c
