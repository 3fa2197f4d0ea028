rtl/ime/gv_ime_pkg.sv
rtl/refwin/gv_refwin_pkg.sv
rtl/refwin/gv_win_crd_if.sv
rtl/fme/gv_fme_pkg.sv
rtl/fme/gv_fme_pred_if.sv
rtl/fme/gv_fme_mvp.sv
rtl/fme/gv_fme_mvcost.sv
rtl/fme/gv_fme_fetch.sv
rtl/fme/gv_fme_interp.sv
rtl/fme/gv_fme_satd.sv
rtl/fme/gv_fme_chroma.sv
rtl/fme/gv_fme.sv
