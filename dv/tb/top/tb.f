-f rtl/gv_venc.f
dv/checkers/gv_chk_pkg.sv
dv/checkers/gv_fifo_chk.sv
dv/checkers/gv_fifo_bind.sv
dv/checkers/gv_apb_chk.sv
dv/checkers/gv_regs_chk.sv
dv/checkers/gv_regs_bind.sv
dv/checkers/gv_axi_rd_chk.sv
dv/checkers/gv_rdma_chk.sv
dv/checkers/gv_rdma_bind.sv
dv/checkers/gv_axi_wr_chk.sv
dv/checkers/gv_wdma_chk.sv
dv/checkers/gv_wdma_bind.sv
dv/checkers/gv_regs_queue_chk.sv
dv/checkers/gv_regs_queue_bind.sv
dv/checkers/gv_seq_chk.sv
dv/checkers/gv_seq_bind.sv
dv/checkers/gv_issue_chk.sv
dv/checkers/gv_issue_bind.sv
dv/checkers/gv_nbr_chk.sv
dv/checkers/gv_nbr_bind.sv
dv/checkers/gv_srcbuf_chk.sv
dv/checkers/gv_srcbuf_bind.sv
dv/checkers/gv_recq_chk.sv
dv/checkers/gv_recq_bind.sv
dv/checkers/gv_rowbuf_chk.sv
dv/checkers/gv_rowbuf_bind.sv
dv/checkers/gv_refwin_chk.sv
dv/checkers/gv_refwin_bind.sv
dv/checkers/gv_pre_chk.sv
dv/checkers/gv_pre_bind.sv
dv/checkers/gv_ime_chk.sv
dv/checkers/gv_ime_bind.sv
dv/checkers/gv_ime_bound_chk.sv
dv/checkers/gv_ime_bound_bind.sv
dv/checkers/gv_fme_chk.sv
dv/checkers/gv_fme_bind.sv
dv/checkers/gv_intra_chk.sv
dv/checkers/gv_intra_bind.sv
dv/checkers/gv_s3_chk.sv
dv/checkers/gv_s3_bind.sv
dv/checkers/gv_tq_chk.sv
dv/checkers/gv_tq_bind.sv
dv/checkers/gv_cavlc_chk.sv
dv/checkers/gv_cavlc_bind.sv
dv/checkers/gv_bsw_chk.sv
dv/checkers/gv_bsw_bind.sv
dv/checkers/gv_rc_chk.sv
dv/checkers/gv_rc_bind.sv
dv/checkers/gv_dbf_chk.sv
dv/checkers/gv_dbf_bind.sv
dv/common/gv_axi_mem.sv
dv/common/gv_apb_bfm.sv
dv/tb/top/tb_top_pkg.sv
dv/tb/top/tb_top_out.sv
dv/tb/top/tb_top_host.sv
dv/tb/top/tb_top_regs.sv
dv/tb/top/tb_top_review.sv
dv/tb/top/tb_top_corner.sv
dv/tb/top/tb_top_i4.sv
dv/tb/top/tb_top_rate.sv
dv/tb/top/tb_top_porch.sv
dv/tb/top/tb_top_fault.sv
dv/tb/top/tb_top_limits.sv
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
dv/checkers/gv_venc_chk.sv
dv/checkers/gv_venc_bind.sv
