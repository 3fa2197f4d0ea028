-f rtl/common/common.f
-f rtl/pre/pre.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_pre_chk.sv
dv/checkers/gv_pre_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/pre/tb_pre.sv
