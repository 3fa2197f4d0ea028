-f rtl/common/common.f
-f rtl/rc/rc.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_rc_chk.sv
dv/checkers/gv_rc_bind.sv
dv/checkers/gv_rc_table_chk.sv
dv/checkers/gv_rc_table_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/rc/tb_rc_dpi.sv
dv/tb/rc/tb_rc.sv
dv/model/gv_rc_ref.c
dv/model/gv_enc_rc.c
dv/model/test/gv_rc_rules_test.c
