[tasks]
safety
response
reach

[options]
safety: mode prove
safety: depth 4
response: mode prove
response: depth 9
reach: mode bmc
reach: aigsmt none
reach: depth 80

[engines]
safety: smtbmc yices
response: smtbmc yices
reach: abc bmc3

[script]
safety: read_slang -I . rnv_fifo.v rnv_cpl.v rnv_formal_cpl.sv
response: read_slang -D RNV_FORMAL_FAIR_SINK -I . rnv_fifo.v rnv_cpl.v rnv_formal_cpl.sv
reach: read_slang -D RNV_FORMAL_REACH -I . rnv_fifo.v rnv_cpl.v rnv_formal_cpl.sv
prep -top rnv_formal_cpl

[files]
../rtl/include/rnv_defs.vh
../rtl/common/rnv_fifo.v
../rtl/rnv_cpl.v
rnv_formal_cpl.sv
