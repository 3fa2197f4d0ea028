rtl/cavlc/gv_cavlc_pkg.sv
rtl/cavlc/gv_cavlc_coeff_token.sv
rtl/cavlc/gv_cavlc_total_zeros.sv
rtl/cavlc/gv_cavlc_run_before.sv
rtl/cavlc/gv_cavlc_cbp_map.sv
rtl/cavlc/gv_cavlc_nc.sv
rtl/cavlc/gv_cavlc_scan.sv
rtl/cavlc/gv_cavlc_items.sv
rtl/cavlc/gv_cavlc_emit.sv
rtl/cavlc/gv_cavlc_code.sv
rtl/cavlc/gv_cavlc_out.sv
rtl/cavlc/gv_cavlc.sv
