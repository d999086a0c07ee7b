# Collector zero-count flag clear, original against the mutated copy
#
# The flag is read in the scan and flush states, and every path from C_IDLE to them
# loads it in C_VWAIT, so its value in C_IDLE reaches no state. The superblock manager
# reads sbu_free, which shows the flag, only during an update the collector offers, so
# the harness wrapper rnv_ftl_gc_sbu_view shows it only then, on both sides alike.
# The flag, the state register, the offer register, the wrapper's own register and the
# nets that decode them (live, evt_park) are left unmatched, and the outputs that
# decode the state (sbu_valid, gop_req_raw) are amended into the partitions that read
# them, so that no cut point separates them. Both designs start from the state that
# one reset cycle leaves, and the partitions are proved for every cycle by
# property-directed reachability.

[gold]
read_verilog -I rtl/ftl/include rtl/common/rnv_find.v rtl/ftl/rnv_ftl_gc_lane.v rtl/ftl/rnv_ftl_gc_units.v rtl/ftl/rnv_ftl_gc_raw.v rtl/ftl/rnv_ftl_gc.v dv/mutants/equiv/rnv_ftl_gc_sbu_view.v
prep -top rnv_ftl_gc_sbu_view
flatten
sim -clock clk -reset rst -n 1 -w

[gate]
read_verilog -I rtl/ftl/include rtl/common/rnv_find.v rtl/ftl/rnv_ftl_gc_lane.v rtl/ftl/rnv_ftl_gc_units.v rtl/ftl/rnv_ftl_gc_raw.v build/mutants/M77/rtl/ftl/rnv_ftl_gc.v dv/mutants/equiv/rnv_ftl_gc_sbu_view.v
prep -top rnv_ftl_gc_sbu_view
flatten
sim -clock clk -reset rst -n 1 -w

[match rnv_ftl_gc_sbu_view]
gold-nomatch u_gc.state_reg
gate-nomatch u_gc.state_reg
gold-nomatch u_gc.zero_reg
gate-nomatch u_gc.zero_reg
gold-nomatch u_gc.sbu_valid_reg
gate-nomatch u_gc.sbu_valid_reg
gold-nomatch u_gc.sbu_free
gate-nomatch u_gc.sbu_free
gold-nomatch collector_sbu_free
gate-nomatch collector_sbu_free
gold-nomatch offer_held_reg
gate-nomatch offer_held_reg
gold-nomatch u_gc.live
gate-nomatch u_gc.live
gold-nomatch u_gc.evt_park
gate-nomatch u_gc.evt_park

[collect *]
join *

[partition *]
amend sbu_valid
amend u_gc.sbu_valid
amend /^(u_gc\.)?(gop_req_raw|raw_mode)$/

[strategy pdr]
use sby
engine abc pdr
