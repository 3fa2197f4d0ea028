rtl/refwin/gv_refwin_pkg.sv
rtl/refwin/gv_win_crd_if.sv
rtl/refwin/gv_refwin_store.sv
rtl/refwin/gv_refwin_fill.sv
rtl/refwin/gv_refwin_port.sv
rtl/refwin/gv_refwin.sv
