+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/common/rnv_ram_1r1w.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/rnv_tracker_tags.v
rtl/rnv_tracker_disp.v
rtl/rnv_tracker_pick.v
rtl/rnv_tracker_creq.v
rtl/rnv_tracker.v
dv/checkers/rnv_tracker_checker.sv
dv/unit/tracker/tb_tracker.sv
