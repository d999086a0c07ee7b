[tasks]
safety

[options]
safety: mode prove
safety: depth 10

[engines]
safety: smtbmc yices

[script]
read_slang -D RNV_NUM_Q=3 -D RNV_ADDR_W=20 -D RNV_PAGE_W=8 -D RNV_FORMAL_RAM_FIRST=4 -D RNV_FORMAL_RAM_WORDS=8 -I . rnv_rr_arb.v rnv_ram_sp_formal.v rnv_qctx_flags.v rnv_qctx_calc.v rnv_qctx_open.v rnv_qctx_step.v rnv_qctx_state.v rnv_qctx.v rnv_formal_qctx.sv
prep -top rnv_formal_qctx

[files]
../rtl/include/rnv_defs.vh
../rtl/common/rnv_rr_arb.v
rnv_ram_sp_formal.v
../rtl/rnv_qctx_flags.v
../rtl/rnv_qctx_calc.v
../rtl/rnv_qctx_open.v
../rtl/rnv_qctx_step.v
../rtl/rnv_qctx_state.v
../rtl/rnv_qctx.v
rnv_formal_qctx.sv
