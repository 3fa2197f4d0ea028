[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/common.f -f rtl/bsw/bsw.f dv/formal/bsw/gv_bsw_drop_chk_fv.sv dv/formal/bsw/gv_bsw_drop_bind_fv.sv dv/formal/bsw/gv_bsw_drop_fv.sv --top gv_bsw_drop_fv
prep -flatten -top gv_bsw_drop_fv
setundef -undriven -anyseq
opt_clean

[files]
rtl/common rtl/common
rtl/bsw rtl/bsw
dv/formal/bsw/gv_bsw_drop_chk_fv.sv dv/formal/bsw/gv_bsw_drop_chk_fv.sv
dv/formal/bsw/gv_bsw_drop_bind_fv.sv dv/formal/bsw/gv_bsw_drop_bind_fv.sv
dv/formal/bsw/gv_bsw_drop_fv.sv dv/formal/bsw/gv_bsw_drop_fv.sv
