+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/rnv_cpl.v
dv/checkers/rnv_cpl_checker.sv
dv/unit/cpl/tb_cpl.sv
