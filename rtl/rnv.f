+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_skid.v
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/common/rnv_ram_1r1w.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/rnv_axil_slave.v
rtl/rnv_bar0_regs.v
rtl/rnv_fw_regs.v
rtl/rnv_ctrl_seq.v
rtl/rnv_regs.v
rtl/rnv_qctx_flags.v
rtl/rnv_qctx_calc.v
rtl/rnv_qctx_open.v
rtl/rnv_qctx_step.v
rtl/rnv_qctx_state.v
rtl/rnv_qctx.v
rtl/rnv_sq_fetch.v
rtl/rnv_tracker_tags.v
rtl/rnv_tracker_disp.v
rtl/rnv_tracker_pick.v
rtl/rnv_tracker_creq.v
rtl/rnv_tracker.v
rtl/rnv_prp_check.v
rtl/rnv_prp_issue.v
rtl/rnv_prp_list.v
rtl/rnv_prp_res.v
rtl/rnv_prp.v
rtl/rnv_dma_align.v
rtl/rnv_dma_h2m.v
rtl/rnv_dma_m2h.v
rtl/rnv_axi_rd.v
rtl/rnv_axi_wr.v
rtl/rnv_cpl.v
rtl/rnv_irq.v
rtl/rnv_top.v
