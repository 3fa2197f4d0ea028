+define+GV_NETLIST
rtl/common/gv_pkg.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_venc_known_chk.sv
dv/checkers/gv_venc_known_bind.sv
-f dv/tb/top/bench.f
