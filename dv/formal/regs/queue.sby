[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -f rtl/common/common.f rtl/regs/gv_regs_pkg.sv rtl/regs/gv_regs_queue.sv dv/formal/regs/gv_regs_queue_formal.sv --top gv_regs_queue_formal
prep -flatten -top gv_regs_queue_formal
opt_clean

[files]
rtl/common rtl/common
rtl/regs rtl/regs
dv/formal/regs/gv_regs_queue_formal.sv dv/formal/regs/gv_regs_queue_formal.sv
