-f rtl/common/common.f
-f rtl/intra/intra.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_intra_chk.sv
dv/checkers/gv_intra_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/intra/tb_intra_dpi.sv
dv/tb/intra/tb_intra_src.sv
dv/tb/intra/tb_intra_row.sv
dv/tb/intra/tb_intra.sv
dv/model/gv_intra_ref.c
dv/model/gv_i4_ref.c
dv/model/gv_ime_model.c
dv/model/gv_tq_model.c
dv/tb/intra/tb_intra_i4.c
