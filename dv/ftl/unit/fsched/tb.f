+incdir+rtl/ftl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_1r1w.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/ftl/rnv_ftl_fsched_read.v
rtl/ftl/rnv_ftl_fsched_prog.v
rtl/ftl/rnv_ftl_fsched.v
dv/ftl/checkers/rnv_ftl_fsched_checker.sv
dv/ftl/unit/fsched/tb_fsched.sv
