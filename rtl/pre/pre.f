rtl/pre/gv_pre_pkg.sv
rtl/pre/gv_pre_roi.sv
rtl/pre/gv_pre_mmap.sv
rtl/pre/gv_pre.sv
