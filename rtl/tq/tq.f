rtl/tq/gv_tq_pkg.sv
rtl/tq/gv_tq_fwd.sv
rtl/tq/gv_tq_quant.sv
rtl/tq/gv_tq_dc.sv
rtl/tq/gv_tq_lvl.sv
rtl/tq/gv_tq_hold.sv
rtl/tq/gv_tq_inv.sv
rtl/tq/gv_tq.sv
