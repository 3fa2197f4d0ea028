rtl/ime/gv_ime_pkg.sv
rtl/ime/gv_ime_pred.sv
rtl/ime/gv_ime_mvcost.sv
rtl/ime/gv_ime_sad.sv
rtl/ime/gv_ime.sv
