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
dv/checkers/gv_bsw_stage_chk.sv
dv/checkers/gv_bsw_stage_bind.sv
dv/checkers/gv_rc_chk.sv
dv/checkers/gv_rc_bind.sv
dv/checkers/gv_rc_table_chk.sv
dv/checkers/gv_rc_table_bind.sv
dv/checkers/gv_dbf_chk.sv
dv/checkers/gv_dbf_bind.sv
-f dv/tb/top/bench.f
dv/checkers/gv_venc_chk.sv
dv/checkers/gv_venc_bind.sv
