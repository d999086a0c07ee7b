# Queue context pointer word packing, original against the mutated copy

[gold]
read_verilog -I rtl/include rtl/common/rnv_rr_arb.v rtl/rnv_qctx_flags.v rtl/rnv_qctx_calc.v rtl/rnv_qctx_open.v rtl/rnv_qctx_step.v rtl/rnv_qctx_state.v rtl/rnv_qctx.v
read_verilog -lib rtl/common/rnv_ram_sp.v
prep -top rnv_qctx

[gate]
read_verilog -I rtl/include rtl/common/rnv_rr_arb.v rtl/rnv_qctx_flags.v rtl/rnv_qctx_calc.v rtl/rnv_qctx_open.v build/mutants/M06/rtl/rnv_qctx_step.v rtl/rnv_qctx_state.v rtl/rnv_qctx.v
read_verilog -lib rtl/common/rnv_ram_sp.v
prep -top rnv_qctx

[strategy sat]
use sat
depth 5
