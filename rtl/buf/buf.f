rtl/dbf/gv_dbf_pkg.sv
rtl/dbf/gv_dbf_in_if.sv
rtl/buf/gv_buf_pkg.sv
rtl/buf/gv_srcbuf_fetch.sv
rtl/buf/gv_srcbuf_lookup.sv
rtl/buf/gv_srcbuf.sv
rtl/buf/gv_rowbuf_port.sv
rtl/buf/gv_rowbuf.sv
rtl/buf/gv_recq_copy.sv
rtl/buf/gv_recq.sv
