# Queue context pointer word packing, original against the mutated copy

[gold]
read_verilog -I rtl/include rtl/common/rnv_rr_arb.v rtl/rnv_qctx_flags.v rtl/rnv_qctx_calc.v rtl/rnv_qctx_open.v rtl/rnv_qctx_step.v rtl/rnv_qctx_state.v rtl/rnv_qctx.v
read_verilog -lib rtl/common/rnv_ram_sp.v
prep -top rnv_qctx

[gate]
read_verilog -I rtl/include rtl/common/rnv_rr_arb.v rtl/rnv_qctx_flags.v rtl/rnv_qctx_calc.v rtl/rnv_qctx_open.v build/mutants/M06/rtl/rnv_qctx_step.v rtl/rnv_qctx_state.v rtl/rnv_qctx.v
read_verilog -lib rtl/common/rnv_ram_sp.v
prep -top rnv_qctx

# Prove each partition by a one-cycle induction. Every register is matched, so equal
# state giving equal next state covers all cycles. A deeper sat induction is not used,
# because its base case is empty in eqy and it can pass a register that differs.
[strategy sat]
use sat
depth 1
