+define+RNV_MACROS
-f dv/models/macros.f
+incdir+rtl/ftl/include
+incdir+rtl/include
+incdir+dv/ftl
-f rtl/ftl/rnv_ftl.f
dv/ftl/checkers/rnv_ftl_alloc_checker.sv
dv/ftl/checkers/rnv_ftl_blk_checker.sv
dv/ftl/checkers/rnv_ftl_buf_checker.sv
dv/ftl/checkers/rnv_ftl_cmd_checker.sv
dv/ftl/checkers/rnv_ftl_fsched_checker.sv
dv/ftl/checkers/rnv_ftl_gc_checker.sv
dv/ftl/checkers/rnv_ftl_hdata_checker.sv
dv/ftl/checkers/rnv_ftl_map_checker.sv
dv/ftl/checkers/rnv_ftl_mcache_checker.sv
dv/ftl/checkers/rnv_ftl_regs_checker.sv
dv/ftl/tb_ftl_pkg.sv
dv/ftl/tb_ftl_media.sv
dv/ftl/tb_ftl_map_mem.sv
dv/ftl/tb_ftl_nand.sv
dv/ftl/tb_ftl_fw.sv
dv/ftl/tb_ftl_top.sv
