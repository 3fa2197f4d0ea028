rtl/bsw/gv_bsw_pkg.sv
rtl/bsw/gv_bsw_hdr.sv
rtl/bsw/gv_bsw_pack.sv
rtl/bsw/gv_bsw_stage.sv
rtl/bsw/gv_bsw_ring.sv
rtl/bsw/gv_bsw_bytes.sv
rtl/bsw/gv_bsw_check.sv
rtl/bsw/gv_bsw.sv
