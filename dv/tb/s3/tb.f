-f rtl/common/common.f
-f rtl/s3/s3.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_tq_chk.sv
dv/checkers/gv_tq_bind.sv
dv/checkers/gv_s3_chk.sv
dv/checkers/gv_s3_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/s3/tb_s3_dpi.sv
dv/tb/s3/tb_s3.sv
dv/model/gv_tq_model.c
dv/model/gv_s3_ref.c
dv/model/gv_i4_ref.c
dv/model/gv_ime_model.c
