-f rtl/common/common.f
-f rtl/cavlc/cavlc.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_cavlc_chk.sv
dv/checkers/gv_cavlc_bind.sv
dv/common/gv_tb_pkg.sv
dv/common/gv_cavlc_syn_pkg.sv
dv/tb/cavlc/tb_cavlc.sv
dv/model/gv_cavlc_model.c
