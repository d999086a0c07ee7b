+incdir+rtl/ftl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_skid.v
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/common/rnv_ram_1r1w.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/ftl/rnv_ftl_regs.v
rtl/ftl/rnv_ftl_cmd.v
rtl/ftl/rnv_ftl_hdata.v
rtl/ftl/rnv_ftl_buf.v
rtl/ftl/rnv_ftl_map.v
rtl/ftl/rnv_ftl_mcache.v
rtl/ftl/rnv_ftl_alloc.v
rtl/ftl/rnv_ftl_fsched.v
rtl/ftl/rnv_ftl_blk.v
rtl/ftl/rnv_ftl_gc.v
rtl/ftl/rnv_ftl_top.v
