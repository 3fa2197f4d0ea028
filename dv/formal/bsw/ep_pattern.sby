[options]
mode bmc
depth 32

[engines]
smtbmc yices

[script]
read_slang -D PROVE_EP gv_pkg.sv gv_bsw_pkg.sv gv_bsw_pack.sv gv_bsw_pack_fv.sv --top gv_bsw_pack_fv
prep -top gv_bsw_pack_fv

[files]
rtl/common/gv_pkg.sv
rtl/bsw/gv_bsw_pkg.sv
rtl/bsw/gv_bsw_pack.sv
dv/formal/bsw/gv_bsw_pack_fv.sv
