-f rtl/common/common.f
-f rtl/seq/seq.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_seq_chk.sv
dv/checkers/gv_seq_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/seq/tb_seq.sv
