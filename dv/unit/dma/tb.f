+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_skid.v
rtl/common/rnv_find.v
rtl/common/rnv_rr_find.v
rtl/rnv_dma_align.v
rtl/rnv_dma_h2m.v
rtl/rnv_dma_m2h.v
dv/checkers/rnv_dma_h2m_checker.sv
dv/checkers/rnv_dma_m2h_checker.sv
dv/unit/dma/dma_h2m_bench.sv
dv/unit/dma/dma_m2h_bench.sv
dv/unit/dma/tb_dma.sv
