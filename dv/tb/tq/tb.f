-f rtl/common/common.f
-f rtl/tq/tq.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_tq_chk.sv
dv/checkers/gv_tq_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/tq/tb_tq.sv
dv/model/gv_tq_model.c
