-f rtl/common/common.f
-f rtl/issue/issue.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_issue_chk.sv
dv/checkers/gv_issue_bind.sv
dv/checkers/gv_nbr_chk.sv
dv/checkers/gv_nbr_bind.sv
dv/common/gv_tb_pkg.sv
dv/tb/issue/tb_issue.sv
