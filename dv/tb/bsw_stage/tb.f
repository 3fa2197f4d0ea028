-f rtl/common/common.f
-f rtl/bsw/bsw.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_bsw_stage_chk.sv
dv/checkers/gv_bsw_stage_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/bsw_stage/tb_bsw_stage.sv
