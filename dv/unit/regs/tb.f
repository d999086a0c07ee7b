+incdir+rtl/include
rtl/common/rnv_fifo.v
rtl/common/rnv_rr_arb.v
rtl/rnv_axil_slave.v
rtl/rnv_bar0_regs.v
rtl/rnv_ctrl_seq.v
rtl/rnv_fw_regs.v
rtl/rnv_regs.v
dv/checkers/rnv_regs_checker.sv
dv/unit/regs/tb_regs.sv
