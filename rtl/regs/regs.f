rtl/regs/gv_regs_pkg.sv
rtl/regs/gv_regs_mul.sv
rtl/regs/gv_regs_check.sv
rtl/regs/gv_regs_queue.sv
rtl/regs/gv_regs_ctx.sv
rtl/regs/gv_regs.sv
