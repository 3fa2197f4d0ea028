-f rtl/common/common.f
-f rtl/ime/ime.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_ime_chk.sv
dv/checkers/gv_ime_bind.sv
dv/checkers/gv_ime_bound_chk.sv
dv/checkers/gv_ime_bound_bind.sv
dv/common/gv_tb_pkg.sv
dv/common/gv_win_req_delay.sv
dv/tb/ime/tb_ime_win.sv
dv/tb/ime/tb_ime_src.sv
dv/tb/ime/tb_ime.sv
dv/model/gv_ime_model.c
