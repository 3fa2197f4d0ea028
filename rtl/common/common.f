rtl/common/gv_pkg.sv
rtl/common/gv_apb_if.sv
rtl/common/gv_axi_rd_if.sv
rtl/common/gv_axi_wr_if.sv
rtl/common/gv_rd_if.sv
rtl/common/gv_wr_if.sv
rtl/common/gv_err_if.sv
rtl/common/gv_job_if.sv
rtl/common/gv_cpl_if.sv
rtl/common/gv_ctl_if.sv
rtl/common/gv_state_if.sv
rtl/common/gv_ring_if.sv
rtl/common/gv_pic_if.sv
rtl/common/gv_mb_if.sv
rtl/common/gv_mbsyn_if.sv
rtl/common/gv_bits_if.sv
rtl/common/gv_commit_if.sv
rtl/common/gv_flush_if.sv
rtl/common/gv_win_rd_if.sv
rtl/common/gv_src_rd_if.sv
rtl/common/gv_acct_if.sv
rtl/common/gv_picdone_if.sv
rtl/common/gv_rowqp_if.sv
rtl/common/gv_srcbuf_rd_if.sv
rtl/common/gv_rowbuf_rd_if.sv
rtl/common/gv_s2dec_if.sv
rtl/common/gv_nbr_rd_if.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/gv_ram_sp.sv
rtl/common/gv_ram_1r1w.sv
rtl/common/gv_fifo.sv
rtl/common/gv_reset_reg.sv
rtl/common/gv_hadamard4x4.sv
