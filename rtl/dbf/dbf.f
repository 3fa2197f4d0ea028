rtl/dbf/gv_dbf_pkg.sv
rtl/dbf/gv_dbf_in_if.sv
rtl/dbf/gv_dbf_bs.sv
rtl/dbf/gv_dbf_edge.sv
rtl/dbf/gv_dbf_tile.sv
rtl/dbf/gv_dbf_wrq.sv
rtl/dbf/gv_dbf_addr_add.sv
rtl/dbf/gv_dbf_geom.sv
rtl/dbf/gv_dbf_lines.sv
rtl/dbf/gv_dbf_out.sv
rtl/dbf/gv_dbf.sv
