+incdir+rtl/include
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/rnv_irq.v
dv/checkers/rnv_irq_checker.sv
dv/unit/irq/tb_irq.sv
