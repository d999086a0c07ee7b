+define+RNV_MACROS
-f dv/models/macros.f
+incdir+rtl/include
+incdir+dv/tb
-f rtl/rnv.f
dv/checkers/rnv_axi_rd_checker.sv
dv/checkers/rnv_axi_wr_checker.sv
dv/checkers/rnv_cpl_checker.sv
dv/checkers/rnv_dma_h2m_checker.sv
dv/checkers/rnv_dma_m2h_checker.sv
dv/checkers/rnv_irq_checker.sv
dv/checkers/rnv_prp_checker.sv
dv/checkers/rnv_qctx_checker.sv
dv/checkers/rnv_regs_checker.sv
dv/checkers/rnv_sq_fetch_checker.sv
dv/checkers/rnv_tracker_checker.sv
dv/checkers/rnv_top_checker.sv
dv/checkers/rnv_cpl_invariants_checker.sv
dv/checkers/rnv_shutdown_checker.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_ftl.sv
dv/tb/tb_fw.sv
dv/tb/tb_fw_irq_mon.sv
dv/tb/tb_h2m_mon.sv
dv/tb/tb_top.sv
