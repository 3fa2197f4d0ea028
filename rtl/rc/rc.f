rtl/rc/gv_rc_pkg.sv
rtl/rc/gv_rc_mul.sv
rtl/rc/gv_rc_add.sv
rtl/rc/gv_rc_plan.sv
rtl/rc/gv_rc_engine.sv
rtl/rc/gv_rc_table.sv
rtl/rc/gv_rc_end.sv
rtl/rc/gv_rc.sv
