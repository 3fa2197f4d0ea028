dv/common/gv_tb_pkg.sv
dv/common/gv_axi_mem.sv
dv/common/gv_apb_bfm.sv
dv/tb/top/tb_top_pkg.sv
dv/tb/top/tb_top_out.sv
dv/tb/top/tb_top_drain.sv
dv/tb/top/tb_top_host.sv
dv/tb/top/tb_top_regs.sv
dv/tb/top/tb_top_review.sv
dv/tb/top/tb_top_corner.sv
dv/tb/top/tb_top_i4.sv
dv/tb/top/tb_top_rate.sv
dv/tb/top/tb_top_porch.sv
dv/tb/top/tb_top_fault.sv
dv/tb/top/tb_top_limits.sv
dv/tb/top/tb_top_hist.sv
dv/tb/top/tb_top_rcfault.sv
dv/tb/top/tb_top_close.sv
dv/tb/top/tb_top.sv
dv/tb/top/tb_top_io.c
dv/tb/top/tb_top_model.c
dv/tb/top/tb_top_parse.c
dv/model/gv_enc_model.c
dv/model/gv_enc_rc.c
dv/model/gv_enc_bits.c
dv/model/gv_enc_inter.c
dv/model/gv_enc_mb.c
dv/model/gv_enc_intra.c
dv/model/gv_intra_ref.c
dv/model/gv_s3_ref.c
dv/model/gv_i4_ref.c
dv/model/gv_cavlc_model.c
dv/model/gv_dbf_model.c
dv/model/gv_ep_model.c
dv/model/gv_fme_model.c
dv/model/gv_ime_model.c
dv/model/gv_tq_model.c
