+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_rr_arb.v
rtl/rnv_sq_fetch.v
dv/checkers/rnv_sq_fetch_checker.sv
dv/unit/sq_fetch/tb_sq_fetch.sv
