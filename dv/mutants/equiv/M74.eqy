# Superblock manager bucket limit width, original against the mutated copy
#
# The submodules the mutation does not touch (FIFOs, find trees, the table banks and
# their RAM wrappers) are read as black boxes, so the proof covers the logic of
# rnv_ftl_blk alone and compares the submodules at their pins.

[gold]
read_verilog -I rtl/ftl/include rtl/ftl/rnv_ftl_blk.v
read_verilog -lib -I rtl/ftl/include rtl/common/rnv_fifo.v rtl/common/rnv_find.v rtl/common/rnv_ram_sp.v rtl/ftl/rnv_ftl_blk_table.v
prep -top rnv_ftl_blk

[gate]
read_verilog -I rtl/ftl/include build/mutants/M74/rtl/ftl/rnv_ftl_blk.v
read_verilog -lib -I rtl/ftl/include rtl/common/rnv_fifo.v rtl/common/rnv_find.v rtl/common/rnv_ram_sp.v rtl/ftl/rnv_ftl_blk_table.v
prep -top rnv_ftl_blk

# Prove each partition by a one-cycle induction. Every register is matched, so equal
# state giving equal next state covers all cycles. A deeper sat induction is not used,
# because its base case is empty in eqy and it can pass a register that differs.
[strategy sat]
use sat
depth 1
