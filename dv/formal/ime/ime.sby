[tasks]
range
bound
cover

[options]
range: mode prove
range: depth 16
bound: mode prove
bound: depth 16
cover: mode cover
cover: depth 44

[engines]
range: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc yices

[script]
range: read_slang -D GV_PROVE_RANGE -f rtl/common/common.f -f rtl/ime/ime.f dv/formal/ime/gv_ime_formal.sv --top gv_ime_formal
bound: read_slang -f rtl/common/common.f -f rtl/ime/ime.f dv/formal/ime/gv_ime_formal.sv --top gv_ime_formal
cover: read_slang -f rtl/common/common.f -f rtl/ime/ime.f dv/formal/ime/gv_ime_formal.sv --top gv_ime_formal
prep -flatten -top gv_ime_formal
cutpoint gv_ime_formal/w:u_dut.u_sad.out_sad gv_ime_formal/w:u_dut.u_sad.out_mv_cost
opt_clean

[files]
rtl/common rtl/common
rtl/ime rtl/ime
dv/formal/ime/gv_ime_formal.sv dv/formal/ime/gv_ime_formal.sv
