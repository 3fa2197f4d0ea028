-f rtl/common/common.f
-f rtl/regs/regs.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_regs_queue_chk.sv
dv/checkers/gv_regs_queue_bind.sv
dv/checkers/gv_apb_chk.sv
dv/checkers/gv_regs_chk.sv
dv/checkers/gv_regs_bind.sv
dv/common/gv_tb_pkg.sv
dv/common/gv_apb_bfm.sv
dv/tb/regs/tb_regs.sv
