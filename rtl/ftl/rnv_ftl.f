+incdir+rtl/ftl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_skid.v
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/common/rnv_ram_1r1w.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/ftl/rnv_ftl_regs_log.v
rtl/ftl/rnv_ftl_regs.v
rtl/ftl/rnv_ftl_cmd_fence.v
rtl/ftl/rnv_ftl_cmd_intake.v
rtl/ftl/rnv_ftl_cmd_issue.v
rtl/ftl/rnv_ftl_cmd_reads.v
rtl/ftl/rnv_ftl_cmd_tags.v
rtl/ftl/rnv_ftl_cmd_units.v
rtl/ftl/rnv_ftl_cmd.v
rtl/ftl/rnv_ftl_hdata_in.v
rtl/ftl/rnv_ftl_hdata_out.v
rtl/ftl/rnv_ftl_hdata.v
rtl/ftl/rnv_ftl_buf_banks.v
rtl/ftl/rnv_ftl_buf_slots.v
rtl/ftl/rnv_ftl_buf.v
rtl/ftl/rnv_ftl_map_bulk.v
rtl/ftl/rnv_ftl_map_port.v
rtl/ftl/rnv_ftl_map.v
rtl/ftl/rnv_ftl_mcache_flush.v
rtl/ftl/rnv_ftl_mcache.v
rtl/ftl/rnv_ftl_alloc_stream.v
rtl/ftl/rnv_ftl_alloc_meta.v
rtl/ftl/rnv_ftl_alloc_flush.v
rtl/ftl/rnv_ftl_alloc.v
rtl/ftl/rnv_ftl_fsched_prog.v
rtl/ftl/rnv_ftl_fsched_read.v
rtl/ftl/rnv_ftl_fsched.v
rtl/ftl/rnv_ftl_blk_table.v
rtl/ftl/rnv_ftl_blk.v
rtl/ftl/rnv_ftl_gc_lane.v
rtl/ftl/rnv_ftl_gc_raw.v
rtl/ftl/rnv_ftl_gc_units.v
rtl/ftl/rnv_ftl_gc.v
rtl/ftl/rnv_ftl_top.v
