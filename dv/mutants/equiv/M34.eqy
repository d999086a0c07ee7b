# Write path second address flag reset value, original against the mutated copy
#
# The flag that records the second burst address is read only in the stream state,
# and every entry into that state loads it with 0, so its reset value cannot reach a
# port. The flag, the state register, its decoded states and the nets that decode the
# flag (burst_ok, emit, cancel, aw_owed) are left unmatched, so that no cut point
# separates a use of the flag from the state. Both designs start from the state that
# one reset cycle leaves, and the partitions that hold them are proved for every cycle
# by property-directed reachability.

[gold]
read_verilog -I rtl/include rtl/common/rnv_fifo.v rtl/common/rnv_skid.v rtl/rnv_dma_align.v rtl/rnv_dma_m2h.v
prep -top rnv_dma_m2h
flatten
sim -clock clk -reset rst -n 1 -w

[gate]
read_verilog -I rtl/include rtl/common/rnv_fifo.v rtl/common/rnv_skid.v rtl/rnv_dma_align.v build/mutants/M34/rtl/rnv_dma_m2h.v
prep -top rnv_dma_m2h
flatten
sim -clock clk -reset rst -n 1 -w

[match rnv_dma_m2h]
gold-nomatch state_reg
gate-nomatch state_reg
gold-nomatch /^in_(idle|resolve|stream|drop)$/
gate-nomatch /^in_(idle|resolve|stream|drop)$/
gold-nomatch aw1_done_reg
gate-nomatch aw1_done_reg
gold-nomatch burst_ok
gate-nomatch burst_ok
gold-nomatch emit
gate-nomatch emit
gold-nomatch cancel
gate-nomatch cancel
gold-nomatch aw_owed
gate-nomatch aw_owed

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
