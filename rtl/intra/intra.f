rtl/ime/gv_ime_pkg.sv
rtl/fme/gv_fme_pkg.sv
rtl/intra/gv_intra_pkg.sv
rtl/intra/gv_intra_setup.sv
rtl/intra/gv_intra_pred.sv
rtl/intra/gv_intra_satd.sv
rtl/intra/gv_intra_cost.sv
rtl/intra/gv_intra.sv
