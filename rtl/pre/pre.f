rtl/pre/gv_pre_pkg.sv
rtl/pre/gv_pre_rows.sv
rtl/pre/gv_pre_roi.sv
rtl/pre/gv_pre_hist.sv
rtl/pre/gv_pre_thr.sv
rtl/pre/gv_pre_level.sv
rtl/pre/gv_pre_mmap.sv
rtl/pre/gv_pre.sv
