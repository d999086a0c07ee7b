# Collector zero-count flag clear, original against the mutated copy
#
# The collector reads the flag in the scan and flush states, and every path from C_IDLE
# to them loads it in C_VWAIT. Outside the collector the flag is seen only as sbu_free,
# which the superblock manager reads while it writes an update the collector offers.
# The FTL top is therefore the harness: the collector, the manager and their own
# submodules are read in full, and every other unit is a black box compared at its
# pins, so each read of sbu_free lies inside the proved logic. The manager's RAMs are
# read through a proof-only rnv_ram_sp that shows the address only on an access and the
# data only on a write, which is all a single-port RAM uses.
#
# Both designs start from the state that one reset cycle leaves. The simulator cannot
# run a black box, so the black boxes are empty modules for that one step. Afterwards
# only register outputs, black box pins and ports keep their names, so these are the
# match points, and each net is a partition of its own (solo-join), because grouping
# the input pins of one black box would put most of both units into one partition.
#
# The flag and the collector's state register are unmatched, so every use of the flag
# sees the state sequence that loaded it. gop_req_raw decodes that state and is amended
# wherever it is read, because as a match point it would be free of the state. The
# manager's state and operation registers, the collector's offer register and the RAM
# enables are matched, and their logic is amended into the partitions that read sbu_free
# (the link flag, the free-unit count start, the pending RAM pins and the table write
# data). A read left off that list makes its partition fail, never pass. The four table
# banks get the same write data, so their partitions are merged to prove that logic
# once. The partitions are proved for every cycle by property-directed reachability.

[gold]
read_verilog -I rtl/ftl/include rtl/common/rnv_fifo.v rtl/common/rnv_find.v rtl/ftl/rnv_ftl_gc_lane.v rtl/ftl/rnv_ftl_gc_units.v rtl/ftl/rnv_ftl_gc_raw.v rtl/ftl/rnv_ftl_gc.v rtl/ftl/rnv_ftl_blk_table.v rtl/ftl/rnv_ftl_blk.v rtl/ftl/rnv_ftl_top.v dv/mutants/equiv/rnv_ram_sp.v
read_verilog -lib -I rtl/ftl/include rtl/ftl/rnv_ftl_regs.v rtl/ftl/rnv_ftl_cmd.v rtl/ftl/rnv_ftl_hdata.v rtl/ftl/rnv_ftl_buf.v rtl/ftl/rnv_ftl_map.v rtl/ftl/rnv_ftl_mcache.v rtl/ftl/rnv_ftl_alloc.v rtl/ftl/rnv_ftl_fsched.v dv/mutants/equiv/rnv_ram_sp_access.v
prep -top rnv_ftl_top
setattr -mod -unset blackbox -set keep_hierarchy 1 =A:blackbox
flatten
sim -clock clk -reset rst -n 1 -w
setattr -mod -set blackbox 1 -unset keep_hierarchy =A:keep_hierarchy
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u t:rnv_* %x1 w:* %i %u
rename -hide w:* @keep %d

[gate]
read_verilog -I rtl/ftl/include rtl/common/rnv_fifo.v rtl/common/rnv_find.v rtl/ftl/rnv_ftl_gc_lane.v rtl/ftl/rnv_ftl_gc_units.v rtl/ftl/rnv_ftl_gc_raw.v build/mutants/M77/rtl/ftl/rnv_ftl_gc.v rtl/ftl/rnv_ftl_blk_table.v rtl/ftl/rnv_ftl_blk.v rtl/ftl/rnv_ftl_top.v dv/mutants/equiv/rnv_ram_sp.v
read_verilog -lib -I rtl/ftl/include rtl/ftl/rnv_ftl_regs.v rtl/ftl/rnv_ftl_cmd.v rtl/ftl/rnv_ftl_hdata.v rtl/ftl/rnv_ftl_buf.v rtl/ftl/rnv_ftl_map.v rtl/ftl/rnv_ftl_mcache.v rtl/ftl/rnv_ftl_alloc.v rtl/ftl/rnv_ftl_fsched.v dv/mutants/equiv/rnv_ram_sp_access.v
prep -top rnv_ftl_top
setattr -mod -unset blackbox -set keep_hierarchy 1 =A:blackbox
flatten
sim -clock clk -reset rst -n 1 -w
setattr -mod -set blackbox 1 -unset keep_hierarchy =A:keep_hierarchy
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u t:rnv_* %x1 w:* %i %u
rename -hide w:* @keep %d

[match rnv_ftl_top]
gold-nomatch /^u_gc\.(state_reg|zero_reg)$/
gate-nomatch /^u_gc\.(state_reg|zero_reg)$/

[collect *]
solo-join *

[partition *]
merge /^u_blk\.u_table\.g_bank\[\d\]\.u_ram\.access_wdata$/
amend gop_req_raw
amend /^u_blk\.(u_table\.g_bank\[\d\]\.u_ram|u_pending)\.(ce|write)$/ /^u_blk\.(u_table\.g_bank\[\d\]\.u_ram|u_pending)\.access_(addr|wdata)$/
amend /^(u_blk\.(state_reg|op_reg)|u_gc\.sbu_valid_reg)$/ /^u_blk\.(link_reg|u1_valid_reg|u_pending\.(ce|write|access_addr|access_wdata)|u_table\.g_bank\[\d\]\.u_ram\.access_wdata)$/

[strategy pdr]
use sby
engine abc pdr
