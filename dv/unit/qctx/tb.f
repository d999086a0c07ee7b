+incdir+rtl/include
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/rnv_qctx_flags.v
rtl/rnv_qctx_calc.v
rtl/rnv_qctx_open.v
rtl/rnv_qctx_step.v
rtl/rnv_qctx_state.v
rtl/rnv_qctx.v
dv/checkers/rnv_qctx_checker.sv
dv/unit/qctx/tb_qctx.sv
