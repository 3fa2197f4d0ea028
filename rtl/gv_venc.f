-f rtl/common/common.f
rtl/regs/gv_regs_pkg.sv
rtl/regs/gv_regs_mul.sv
rtl/regs/gv_regs_check.sv
rtl/regs/gv_regs_queue.sv
rtl/regs/gv_regs_ctx.sv
rtl/regs/gv_regs.sv
rtl/rdma/gv_rdma_client.sv
rtl/rdma/gv_rdma.sv
rtl/wdma/gv_wdma.sv
rtl/seq/gv_seq.sv
rtl/rc/gv_rc_pkg.sv
rtl/rc/gv_rc_mul.sv
rtl/rc/gv_rc_add.sv
rtl/rc/gv_rc_plan.sv
rtl/rc/gv_rc_engine.sv
rtl/rc/gv_rc_table.sv
rtl/rc/gv_rc_end.sv
rtl/rc/gv_rc.sv
rtl/ime/gv_ime_pkg.sv
rtl/fme/gv_fme_pkg.sv
rtl/issue/gv_issue_fill.sv
rtl/issue/gv_issue_qp.sv
rtl/issue/gv_issue_s2.sv
rtl/issue/gv_issue.sv
rtl/issue/gv_nbr.sv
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
rtl/refwin/gv_refwin_pkg.sv
rtl/refwin/gv_win_crd_if.sv
rtl/refwin/gv_refwin_store.sv
rtl/refwin/gv_refwin_fill.sv
rtl/refwin/gv_refwin_port.sv
rtl/refwin/gv_refwin.sv
rtl/pre/gv_pre_pkg.sv
rtl/pre/gv_pre_rows.sv
rtl/pre/gv_pre_roi.sv
rtl/pre/gv_pre_hist.sv
rtl/pre/gv_pre_thr.sv
rtl/pre/gv_pre_level.sv
rtl/pre/gv_pre_mmap.sv
rtl/pre/gv_pre.sv
rtl/ime/gv_ime_pred.sv
rtl/ime/gv_ime_mvcost.sv
rtl/ime/gv_ime_sad.sv
rtl/ime/gv_ime.sv
rtl/fme/gv_fme_pred_if.sv
rtl/fme/gv_fme_mvp.sv
rtl/fme/gv_fme_mvcost.sv
rtl/fme/gv_fme_fetch.sv
rtl/fme/gv_fme_interp.sv
rtl/fme/gv_fme_satd.sv
rtl/fme/gv_fme_chroma.sv
rtl/fme/gv_fme.sv
rtl/intra/gv_intra_pkg.sv
rtl/intra/gv_intra_setup.sv
rtl/intra/gv_intra_pred.sv
rtl/intra/gv_intra_satd.sv
rtl/intra/gv_intra_cost.sv
rtl/intra/gv_intra.sv
rtl/tq/gv_tq_pkg.sv
rtl/tq/gv_tq_fwd.sv
rtl/tq/gv_tq_quant.sv
rtl/tq/gv_tq_dc.sv
rtl/tq/gv_tq_lvl.sv
rtl/tq/gv_tq_hold.sv
rtl/tq/gv_tq_inv.sv
rtl/tq/gv_tq.sv
rtl/s3/gv_s3_pkg.sv
rtl/s3/gv_s3_fetch.sv
rtl/s3/gv_s3_i16.sv
rtl/s3/gv_s3_chroma.sv
rtl/s3/gv_s3_i4_lane.sv
rtl/s3/gv_s3_i4.sv
rtl/s3/gv_s3_store.sv
rtl/s3/gv_s3_feed.sv
rtl/s3/gv_s3_lvlbuf.sv
rtl/s3/gv_s3_syntax.sv
rtl/s3/gv_s3_ctrl.sv
rtl/s3/gv_s3.sv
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
rtl/bsw/gv_bsw_pkg.sv
rtl/bsw/gv_bsw_hdr.sv
rtl/bsw/gv_bsw_pack.sv
rtl/bsw/gv_bsw_stage.sv
rtl/bsw/gv_bsw_ring.sv
rtl/bsw/gv_bsw_bytes.sv
rtl/bsw/gv_bsw_check.sv
rtl/bsw/gv_bsw.sv
rtl/dbf/gv_dbf_bs.sv
rtl/dbf/gv_dbf_edge.sv
rtl/dbf/gv_dbf_tile.sv
rtl/dbf/gv_dbf_wrq.sv
rtl/dbf/gv_dbf_addr_add.sv
rtl/dbf/gv_dbf_geom.sv
rtl/dbf/gv_dbf_lines.sv
rtl/dbf/gv_dbf_out.sv
rtl/dbf/gv_dbf.sv
rtl/top/gv_venc_top.sv
