-f rtl/common/common.f
-f rtl/fme/fme.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_fme_chk.sv
dv/checkers/gv_fme_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/fme/tb_fme_dpi.sv
dv/common/gv_win_req_delay.sv
dv/tb/fme/tb_fme_win.sv
dv/tb/fme/tb_fme_cwin.sv
dv/tb/fme/tb_fme_src.sv
dv/tb/fme/tb_fme.sv
dv/model/gv_fme_model.c
