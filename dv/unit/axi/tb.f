+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_skid.v
rtl/common/rnv_rr_arb.v
rtl/rnv_axi_rd.v
rtl/rnv_axi_wr.v
dv/checkers/rnv_axi_rd_checker.sv
dv/checkers/rnv_axi_wr_checker.sv
dv/unit/axi/tb_axi.sv
