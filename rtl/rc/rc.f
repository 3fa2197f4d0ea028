rtl/rc/gv_rc.sv
