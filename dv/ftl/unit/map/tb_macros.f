+define+RNV_MACROS
-f dv/models/macros.f
+incdir+rtl/include
+incdir+rtl/ftl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/common/rnv_ram_1r1w.v
rtl/ftl/rnv_ftl_map_bulk.v
rtl/ftl/rnv_ftl_map_port.v
rtl/ftl/rnv_ftl_map.v
rtl/ftl/rnv_ftl_mcache_flush.v
rtl/ftl/rnv_ftl_mcache.v
dv/ftl/checkers/rnv_ftl_map_checker.sv
dv/ftl/checkers/rnv_ftl_mcache_checker.sv
dv/ftl/unit/map/tb_map.sv
