+define+RNV_MACROS
-f dv/models/macros.f
+incdir+rtl/ftl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_ram_sp.v
rtl/common/rnv_find.v
rtl/ftl/rnv_ftl_blk_table.v
rtl/ftl/rnv_ftl_blk.v
dv/ftl/checkers/rnv_ftl_blk_checker.sv
dv/ftl/unit/blk/tb_blk.sv
